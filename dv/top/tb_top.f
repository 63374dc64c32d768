+incdir+tests
-F harness.f
tb_psfp_probe.sv
tb_top.sv
