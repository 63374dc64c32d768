-F tb_psfp_meter_extremes.f
tb_psfp_meter_saturation.sv
