-F harness.f
tb_top_unicast.sv
