mtn_store_pkg.sv
mtn_psfp_pkg.sv
mtn_rx_lane.sv
mtn_slot_arbiter.sv
mtn_write_side.sv
mtn_cell_buffer.sv
mtn_buffer_mgr.sv
mtn_frame_table.sv
mtn_admission.sv
mtn_psfp_meter.sv
mtn_psfp_gate_state.sv
mtn_psfp_gate_engine.sv
mtn_psfp_gate_change.sv
mtn_psfp_gate_place.sv
mtn_psfp_gates.sv
mtn_psfp.sv
mtn_frer_counters.sv
mtn_frer_recovery.sv
mtn_frer_regs.sv
mtn_frer.sv
mtn_commit_admit.sv
mtn_commit.sv
mtn_store_regs.sv
mtn_store.sv
