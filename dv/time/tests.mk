DUT_tb_time_unit := mtn_time_unit
SEEDS_tb_time_replica := 1 2 3
DUT_tb_time_replica := mtn_time_replica
