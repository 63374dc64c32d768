-F harness.f
tb_top_flood.sv
