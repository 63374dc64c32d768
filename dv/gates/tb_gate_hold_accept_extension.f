-F gate_change_bench.f
tb_gate_hold_accept_extension.sv
