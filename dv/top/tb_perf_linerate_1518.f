-F harness.f
tb_perf_linerate_1518.sv
