-F harness.f
tb_top_bfm.sv
