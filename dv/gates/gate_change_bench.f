+incdir+.
+incdir+../../rtl/include
../../rtl/pkg/mtn_pkg.sv
../../rtl/common/mtn_ram_sp.sv
../../rtl/egr/mtn_gate_pkg.sv
../../rtl/egr/mtn_gate_modulo.sv
../../rtl/egr/mtn_gate_timeline.sv
../../rtl/egr/mtn_gate_runs.sv
../../rtl/egr/mtn_gate_remain.sv
../../rtl/egr/mtn_gate_step.sv
../../rtl/egr/mtn_gate_prepare.sv
../../rtl/egr/mtn_gate_clock.sv
../../rtl/egr/mtn_gate_list.sv
../../rtl/egr/mtn_gates.sv
gate_change_bench.sv
