-F harness.f
tb_top_streams.sv
