SEEDS_tb_psfp := 1 2 3
DUT_tb_psfp := mtn_psfp
SEEDS_tb_psfp_bridge := 1 2
DUT_tb_psfp_bridge := mtn_psfp
SEEDS_tb_psfp_step_ends := 1
DUT_tb_psfp_step_ends := mtn_psfp
SEEDS_tb_psfp_bridge_step_ends := 1
DUT_tb_psfp_bridge_step_ends := mtn_psfp
