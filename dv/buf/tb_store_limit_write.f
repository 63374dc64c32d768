+incdir+../../rtl/include
../../rtl/pkg/mtn_pkg.sv
../../rtl/egr/mtn_gate_pkg.sv
../../rtl/common/mtn_ram_sp.sv
../../rtl/common/mtn_ram_1r1w.sv
../../rtl/common/mtn_sync_fifo.sv
../../rtl/egr/mtn_gate_modulo.sv
../../rtl/egr/mtn_gate_timeline.sv
../../rtl/egr/mtn_gate_runs.sv
../../rtl/egr/mtn_gate_remain.sv
../../rtl/egr/mtn_gate_step.sv
../../rtl/egr/mtn_gate_prepare.sv
../../rtl/egr/mtn_gate_clock.sv
../../rtl/egr/mtn_gate_list.sv
-F ../../rtl/buf/buf.f
tb_store_limit_write.sv
