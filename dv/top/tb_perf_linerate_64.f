-F harness.f
tb_perf_linerate_64.sv
