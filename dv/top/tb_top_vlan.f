-F harness.f
tb_top_vlan.sv
