-I../../rtl/include
../../rtl/common/mtn_ram_1r1w.sv
../../rtl/common/mtn_sync_fifo.sv
fv_sync_fifo.sv
tb_fv_sync_fifo.sv
