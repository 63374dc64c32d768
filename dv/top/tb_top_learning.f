-F harness.f
tb_top_learning.sv
