-I../../rtl/include
../../rtl/common/mtn_reset_sync.sv
tb_reset_sync.sv
