+incdir+tests
-F harness.f
tb_psfp_probe.sv
tb_latency_monitor.sv
tb_top.sv
