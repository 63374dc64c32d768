-F harness.f
tb_top_smoke.sv
