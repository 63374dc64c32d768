+incdir+../../rtl/include
+incdir+.
../../rtl/pkg/mtn_pkg.sv
../../rtl/common/mtn_ram_1r1w.sv
../../rtl/common/mtn_ram_sp.sv
../../rtl/common/mtn_sync_fifo.sv
-F ../../rtl/egr/egr.f
egr_tb_pkg.sv
egr_link_model.sv
egr_bench.sv
tb_egress_gates.sv
