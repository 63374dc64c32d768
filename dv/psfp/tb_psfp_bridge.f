-F tb_psfp.f
tb_psfp_bridge.sv
