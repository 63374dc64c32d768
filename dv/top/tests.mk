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
TOP_HARNESS_TESTS += tb_top_gate_long_window
TOP_HARNESS_TESTS += tb_perf_cyclic
TOP_HARNESS_TESTS += tb_top_reset_lanes tb_top_psfp_window tb_top_gate_admin
TOP_HARNESS_TESTS += tb_top_gate_refused tb_top_mac_counts_reset tb_top_hold_change
TOP_HARNESS_TESTS += tb_top_hold_step_pending
TOP_HARNESS_TESTS += tb_top_hold_accept_extension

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
  tb_top_exhaust tb_top_reset_port tb_top_reset_core tb_top_ptp_step tb_bridge_ring \
  tb_top_reset_lanes tb_top_psfp_window tb_top_gate_admin

# SEEDS
# A seed of the whole switch takes minutes of CPU, so CI runs every
# top-level test on seed 1 alone. The tests that had a second seed keep it in
# make regress (REGRESS_SEEDS_<test>).
$(foreach t,$(TOP_TESTS) tb_bridge_ring,$(eval SEEDS_$(t) := 1))
TOP_SECOND_SEED := tb_top_flood tb_top_frer tb_top_frer_wrap tb_top_express tb_top_host \
  tb_top_learning tb_top_psfp tb_top_psfp_yellow tb_top_reset_core tb_top_reset_port tb_top_smoke \
  tb_top_trap tb_top_tsfifo tb_top_unicast tb_top_vlan
$(foreach t,$(TOP_SECOND_SEED),$(eval REGRESS_SEEDS_$(t) := 2))
# Seed 2 of tb_top_unicast reaches the test plan's cover point of a receive
# error before 65 bytes, which seed 1 does not.
SEEDS_tb_top_unicast := 1 2
REGRESS_SEEDS_tb_top_unicast :=
# Seed 1 of tb_top_hold_step_pending steps into the next gate cycle. Seeds 6
# and 5 step two and three cycles on, and seed 4 onto the change time.
REGRESS_SEEDS_tb_top_hold_step_pending := 4 5 6
# Seed 3 gives the three advances to other ports, and seed 6 requests the
# change nearest the early end of its window.
REGRESS_SEEDS_tb_top_hold_accept_extension := 3 6
DUT_tb_bridge_ring := mtn_switch_core

# MAC hold tests of the drive bridge, in the bench dv/top/tb_bridge_hold,
# which picks its test by +TEST=<name> as tb_top does
BRIDGE_HOLD_TESTS := tb_bridge_hold_step_pending tb_bridge_hold_accept_extension
HARNESS_TESTS += $(BRIDGE_HOLD_TESTS)
$(foreach t,$(BRIDGE_HOLD_TESTS),$(eval HARNESS_$(t) := dv/top/tb_bridge_hold) \
  $(eval DUT_$(t) := mtn_switch_core) $(eval SEEDS_$(t) := 1))
# Seed 1 steps two cycles on, seeds 9 and 2 one and three, seed 3 onto Tc
REGRESS_SEEDS_tb_bridge_hold_step_pending := 2 3 9
