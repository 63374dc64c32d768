-I../../rtl/include
../../rtl/common/mtn_sync_2ff.sv
tb_sync_2ff.sv
