-F harness.f
tb_perf_linerate_mixed.sv
