# Store tests: every one starts the store from a random register state.
STORE_TESTS := tb_store_traffic tb_store_arbiter tb_store_pool tb_store_rate64 tb_store_rate65 tb_store_rate1518 \
  tb_store_congestion tb_store_entries tb_store_core_reset tb_store_exhaust tb_store_bridge \
  tb_store_frer tb_store_limit_write

$(foreach t,$(STORE_TESTS),$(eval DUT_$(t) := mtn_store))
SEEDS_tb_store_traffic := 1 2 3
SEEDS_tb_store_frer := 1 2 3
SEEDS_tb_store_limit_write := 1 2 3
