-F tb_psfp.f
tb_psfp_bridge_step_ends.sv
