SEEDS_tb_stats := 1 2 3
DUT_tb_stats := mtn_stats
SEEDS_tb_stats_bridge := 1 2
DUT_tb_stats_bridge := mtn_stats
SEEDS_tb_stats_full := 1
DUT_tb_stats_full := mtn_stats
