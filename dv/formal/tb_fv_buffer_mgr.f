-I../../rtl/include
../../rtl/pkg/mtn_pkg.sv
../../rtl/buf/mtn_store_pkg.sv
../../rtl/common/mtn_ram_1r1w.sv
../../rtl/common/mtn_sync_fifo.sv
../../rtl/buf/mtn_buffer_mgr.sv
fv_buffer_mgr.sv
tb_fv_buffer_mgr.sv
