-F harness.f
tb_top_ptp_step.sv
