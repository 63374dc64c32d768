+incdir+../../rtl/include
+incdir+../frer
../../rtl/pkg/mtn_pkg.sv
../../rtl/egr/mtn_gate_pkg.sv
../../rtl/buf/mtn_psfp_pkg.sv
../../rtl/common/mtn_ram_sp.sv
../../rtl/common/mtn_ram_1r1w.sv
../../rtl/egr/mtn_gate_modulo.sv
../../rtl/egr/mtn_gate_timeline.sv
../../rtl/egr/mtn_gate_runs.sv
../../rtl/egr/mtn_gate_remain.sv
../../rtl/egr/mtn_gate_step.sv
../../rtl/egr/mtn_gate_prepare.sv
../../rtl/egr/mtn_gate_clock.sv
../../rtl/egr/mtn_gate_list.sv
../../rtl/buf/mtn_psfp_meter.sv
../../rtl/buf/mtn_psfp_gate_state.sv
../../rtl/buf/mtn_psfp_gate_engine.sv
../../rtl/buf/mtn_psfp_gate_change.sv
../../rtl/buf/mtn_psfp_gate_place.sv
../../rtl/buf/mtn_psfp_gates.sv
../../rtl/buf/mtn_psfp.sv
tb_psfp_meter_extremes.sv
