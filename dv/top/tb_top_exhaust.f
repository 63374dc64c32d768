-F harness.f
tb_top_exhaust.sv
