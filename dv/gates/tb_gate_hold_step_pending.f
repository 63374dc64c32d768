-F gate_change_bench.f
tb_gate_hold_step_pending.sv
