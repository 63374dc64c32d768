SEEDS_tb_egress_random := 1 2 3
SEEDS_tb_egress_resets := 1 2 3
SEEDS_tb_egress_shapers := 1 2
SEEDS_tb_egress_underrun := 1 2
DUT_tb_egress_random := mtn_egress
DUT_tb_egress_resets := mtn_egress
DUT_tb_egress_shapers := mtn_egress
DUT_tb_egress_underrun := mtn_egress
