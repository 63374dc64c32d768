-F harness.f
tb_top_trap.sv
