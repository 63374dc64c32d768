-F tb_psfp.f
tb_psfp_step_ends.sv
