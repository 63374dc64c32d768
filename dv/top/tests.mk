# Top-level tests of the cell switch. All but tb_top_bfm run in the one
# harness dv/top/tb_top, which picks its test by +TEST=<name>. Every one
# starts the switch core from a random register state.
TOP_HARNESS_TESTS := tb_top_cell tb_top_egress_rate tb_top_exhaust tb_top_exhaust_frer \
  tb_top_express tb_top_flood tb_top_frer tb_top_frer_wrap tb_top_gates tb_top_host \
  tb_top_learning tb_top_merge_verify tb_top_psfp tb_top_psfp_change tb_top_psfp_yellow \
  tb_top_ptp_step tb_top_reset_core tb_top_reset_port tb_top_smoke tb_top_streams tb_top_trap \
  tb_top_tsfifo tb_top_unicast tb_top_vlan tb_top_gate_midframe tb_top_reset_alltx tb_top_jumbo \
  tb_perf_latency tb_perf_linerate_64 tb_perf_linerate_1518 tb_perf_linerate_mixed \
  tb_perf_tsn_64 tb_perf_tsn_1518 tb_perf_tsn_mixed
TOP_HARNESS_TESTS += tb_perf_cyclic

HARNESS_TESTS += $(TOP_HARNESS_TESTS)
$(foreach t,$(TOP_HARNESS_TESTS),$(eval HARNESS_$(t) := dv/top/tb_top))
$(foreach t,$(TOP_HARNESS_TESTS),$(eval DUT_$(t) := mtn_switch_core))

# Tests with a top of their own: the loopback check of the link partners,
# which has no switch, and any test still written as its own module
TOP_OWN_TESTS := $(filter-out $(TOP_HARNESS_TESTS), \
  $(basename $(notdir $(wildcard dv/top/tb_top_*.f dv/top/tb_perf_*.f))))
$(foreach t,$(filter-out tb_top_bfm,$(TOP_OWN_TESTS)),$(eval DUT_$(t) := mtn_switch_core))
TOP_TESTS := $(TOP_HARNESS_TESTS) $(TOP_OWN_TESTS)

# The longest runs first, so that make starts them first
LONG_TESTS := tb_perf_tsn_1518 tb_perf_linerate_1518 tb_perf_tsn_mixed tb_perf_linerate_mixed \
  tb_top_gates tb_top_exhaust_frer tb_top_egress_rate tb_top_frer_wrap tb_top_frer \
  tb_top_psfp tb_top_cell tb_top_merge_verify tb_top_psfp_change tb_top_express tb_top_flood \
  tb_top_exhaust tb_top_reset_port tb_top_reset_core tb_top_ptp_step tb_bridge_ring

# SEEDS
# The long runs take one seed, and the line-rate and latency runs (tb_perf_*)
# take several minutes each.
SEEDS_tb_top_bfm := 1
SEEDS_tb_top_streams := 1
SEEDS_tb_top_cell := 1
SEEDS_tb_top_exhaust := 1
SEEDS_tb_top_ptp_step := 1
SEEDS_tb_top_egress_rate := 1
$(foreach t,$(filter tb_perf_%,$(TOP_TESTS)),$(eval SEEDS_$(t) := 1))
SEEDS_tb_top_psfp := 1 2
SEEDS_tb_top_exhaust_frer := 1
SEEDS_tb_bridge_ring := 1
DUT_tb_bridge_ring := mtn_switch_core
SEEDS_tb_top_gates := 1
SEEDS_tb_top_frer := 1 2
SEEDS_tb_top_merge_verify := 1
SEEDS_tb_top_psfp_change := 1
SEEDS_tb_top_gate_midframe := 1
SEEDS_tb_top_reset_alltx := 1
SEEDS_tb_top_jumbo := 1
