-I../../rtl/include
../../rtl/pkg/mtn_pkg.sv
../../rtl/common/mtn_ram_1r1w.sv
../../rtl/common/mtn_sync_fifo.sv
../../rtl/egr/mtn_queue_mgr.sv
fv_queue_mgr.sv
tb_fv_queue_mgr.sv
