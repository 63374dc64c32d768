-F harness.f
tb_top_host.sv
