+incdir+../../rtl/include
+incdir+../egr
../../rtl/pkg/mtn_pkg.sv
../../rtl/common/mtn_ram_sp.sv
../../rtl/common/mtn_ram_1r1w.sv
../../rtl/common/mtn_sync_fifo.sv
-F ../../rtl/egr/egr.f
sched_model_pkg.sv
sched_tb_pkg.sv
sched_link_model.sv
sched_bench.sv
tb_sched_hold_accept_extension.sv
