-F harness.f
tb_perf_latency.sv
