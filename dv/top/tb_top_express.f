-F harness.f
tb_top_express.sv
