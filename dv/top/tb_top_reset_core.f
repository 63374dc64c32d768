-F harness.f
tb_top_reset_core.sv
