mtn_gate_pkg.sv
mtn_gate_modulo.sv
mtn_gate_timeline.sv
mtn_gate_runs.sv
mtn_gate_remain.sv
mtn_gate_step.sv
mtn_gate_prepare.sv
mtn_gate_clock.sv
mtn_gate_list.sv
mtn_gates.sv
mtn_gate_watch.sv
mtn_egr_arbiter.sv
mtn_cbs.sv
mtn_queue_mgr.sv
mtn_scheduler_latest.sv
mtn_scheduler.sv
mtn_read_engine.sv
mtn_tx_returned.sv
mtn_tx_overrun.sv
mtn_tx_tracker.sv
mtn_host_rx.sv
mtn_host_tx.sv
mtn_egress_regs.sv
mtn_egress.sv
