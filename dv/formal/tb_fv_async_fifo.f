-I../../rtl/include
../../rtl/common/mtn_reset_sync.sv
../../rtl/common/mtn_sync_2ff.sv
../../rtl/common/mtn_async_fifo.sv
fv_async_fifo.sv
tb_fv_async_fifo.sv
