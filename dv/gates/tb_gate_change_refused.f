-F gate_change_bench.f
tb_gate_change_refused.sv
