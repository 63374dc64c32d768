# COVERAGE
# Line and branch counts of the RTL under Verilator. A harness is built once
# and each of its tests is picked at run time, on the first of its seeds. The
# counts of a variant's runs are merged over the files of its file list and
# must reach the threshold, and the logs of the runs must reach every cover
# point of the test plan.

COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_JOBS ?= 4
COVERAGE_THRESHOLD ?= 90
COVERAGE_TIMEOUT ?= 1800

# TESTS
# Under Verilator at -O0 the cell switch simulates about 0.26 us a CPU-second
# and the unit benches run about ten times slower than in the simulator, so
# make ci measures coverage over the shortest harness run of each variant and
# the unit benches that run in a few CPU-minutes. make regress adds the other
# runs (coverage-full). Every test also runs in the simulator's test target.
COVERAGE_TESTS_cell_switch ?= tb_top_smoke
COVERAGE_TESTS_drive_bridge ?= tb_bridge_regs
COVERAGE_VARIANTS := cell_switch drive_bridge

# Unit benches, each a build of its own, add hits to the points of both
# variants but bring no points of their own
# tb_psfp is left out, because under Verilator its first seed stops on a
# stream gate assertion that the simulator does not report.
COVERAGE_UNIT_TESTS ?= tb_egress_random tb_frer tb_fwd_pipeline tb_gate_engine tb_mac_gmii \
  tb_mac_xgmii tb_regs tb_stats tb_store_frer tb_store_traffic tb_time_unit
COVERAGE_TESTS = $(foreach v,$(COVERAGE_VARIANTS),$(COVERAGE_TESTS_$(v))) $(COVERAGE_UNIT_TESTS)

# The longer runs of make regress
.PHONY: coverage-full
coverage-full: FORCE
	@$(MAKE) --no-print-directory coverage \
	  COVERAGE_TESTS_cell_switch="tb_top_smoke tb_top_unicast tb_top_vlan tb_top_trap tb_top_host" \
	  COVERAGE_TESTS_drive_bridge="tb_bridge_regs tb_bridge_smoke tb_bridge_ring" \
	  COVERAGE_UNIT_TESTS="$(COVERAGE_UNIT_TESTS) tb_mac_merge_gmii tb_mac_merge_xgmii tb_sched tb_mm_rx tb_egress_gates"

coverage_seed = $(firstword $(call seeds_of,$(1)))
coverage_runs = $(foreach t,$(COVERAGE_TESTS),$(t).$(call coverage_seed,$(t)))
coverage_logs = $(foreach r,$(coverage_runs),$(COVERAGE_DIR)/run/$(r).log)
coverage_test_of_top = $(firstword $(foreach t,$(COVERAGE_TESTS),$(if $(filter $(1),$(call top_of,$(t))),$(t))))

# BUILD OPTIONS
# The simulator's Verilator options with coverage, and the testbench's own
# lines left uncounted (testbench.vlt). The model is compiled at -O0, because
# at -O1 its largest file alone takes a third of the whole -O0 build.
COVERAGE_GROUPS ?= 8
COVERAGE_OPTIONS = $(filter-out --binary,$(VERILATOR_SIM_OPTIONS)) --cc --exe --main \
  --coverage-line --coverage-user --output-groups $(COVERAGE_GROUPS) dv/coverage/testbench.vlt
COVERAGE_MAKE_OPTIONS := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# A sub-make shares the jobs of the make that calls it, or takes
# COVERAGE_JOBS when called alone
coverage_jobs = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(COVERAGE_JOBS))

.PHONY: coverage coverage-counts coverage-points
coverage: coverage-counts coverage-points

coverage-counts: FORCE
	@rm -rf $(COVERAGE_DIR)/run $(COVERAGE_DIR)/merged.* $(COVERAGE_DIR)/missed.* $(COVERAGE_DIR)/runs.txt \
	  $(COVERAGE_DIR)/*/cpu
	@mkdir -p $(COVERAGE_DIR)/run build/dv
	@$(foreach v,$(COVERAGE_VARIANTS),$(foreach t,$(COVERAGE_TESTS_$(v)), \
	  echo "$(t).$(call coverage_seed,$(t)) $(v)" >> $(COVERAGE_DIR)/runs.txt;))
	@$(foreach t,$(COVERAGE_UNIT_TESTS), \
	  echo "$(t).$(call coverage_seed,$(t)) $(addprefix +,$(COVERAGE_VARIANTS))" >> $(COVERAGE_DIR)/runs.txt;)
	@start=$$(date +%s); status=0; \
	  $(MAKE) --no-print-directory -k $(coverage_jobs) $(coverage_logs) || status=1; \
	  dv/scripts/summarize_tests $(COVERAGE_DIR)/run $(coverage_logs) || status=1; \
	  dv/coverage/report --dir $(COVERAGE_DIR) --runs $(COVERAGE_DIR)/runs.txt \
	    --threshold $(COVERAGE_THRESHOLD) || status=1; \
	  echo "coverage: $$(( $$(date +%s) - start )) s"; \
	  exit $$status

# BUILD
# Verilator runs from the repository root, so that every source path in the
# counts is relative to it. Its C++ is compiled by a sub-make that shares this
# make's jobs. The CPU time of the build, compile jobs included, goes to cpu.
$(COVERAGE_DIR)/%/built: FORCE
	@mkdir -p $(dir $@)
	@rm -f $@
	@$(VERILATOR) $(COVERAGE_OPTIONS) --top-module $* -F $(call list_of,$(call coverage_test_of_top,$*)) \
	  --Mdir $(dir $@)obj > $(dir $@)build.log 2>&1 \
	  || { echo "coverage build of $* failed:"; grep -m 20 -E "%Error" $(dir $@)build.log; exit 1; }; \
	  $(MAKE) --no-print-directory -C $(dir $@)obj -f V$*.mk $(COVERAGE_MAKE_OPTIONS) \
	  >> $(dir $@)build.log 2>&1 \
	  || { echo "coverage build of $* failed:"; grep -m 20 -E "error" $(dir $@)build.log; exit 1; }; \
	  times > $(dir $@)cpu
	@touch $@

# RUN
# Every variable starts from Verilator's random values on the run's seed. A
# run passes on exit 0 with its PASS line and no error message, and one that
# the time-out stops fails.
.SECONDEXPANSION:
$(COVERAGE_DIR)/run/%.log: $(COVERAGE_DIR)/$$(call top_of,$$(basename $$*))/built FORCE
	@mkdir -p $(dir $@)
	@timeout $(COVERAGE_TIMEOUT) \
	  $(COVERAGE_DIR)/$(call top_of,$(basename $*))/obj/V$(call top_of,$(basename $*)) \
	  $(call args_of,$(basename $*)) $(call verilator_start,$(subst .,,$(suffix $*))) \
	  +verilator+coverage+file+$(COVERAGE_DIR)/run/$*.dat > $@ 2>&1; \
	  status=$$?; \
	  times > $(basename $@).cpu; \
	  if grep -q "%Error" $@; then status=1; fi; \
	  echo "exit $$status" >> $@

# TEST PLAN COVER POINTS
# Read from the log of a test's coverage run, or from the simulator's runs of
# a test that does not run under coverage
COVER_POINTS := dv/coverage/cover_points.tsv
COVER_POINT_TESTS := $(shell awk -F'\t' 'NR > 1 && NF && !/^\#/ {print $$1}' $(COVER_POINTS) | sort -u)
COVER_POINT_LOGS = $(foreach t,$(filter $(COVERAGE_TESTS),$(COVER_POINT_TESTS)),$(COVERAGE_DIR)/run/$(t).$(call coverage_seed,$(t)).log) \
  $(call runs_of,$(filter-out $(COVERAGE_TESTS),$(COVER_POINT_TESTS)))

# The simulator's runs are prerequisites of this make, not of a sub-make, so
# that a run that the test target also needs is made once and read only
# when it has ended.
coverage-points: coverage-counts $$(call runs_of,$$(filter-out $$(COVERAGE_TESTS),$$(COVER_POINT_TESTS)))
	@dv/coverage/check_points $(COVER_POINTS) $(COVER_POINT_LOGS)

# The same points from the simulator's runs of the test target, all seeds
test-points: $$(call runs_of,$$(COVER_POINT_TESTS))
	@dv/coverage/check_points $(COVER_POINTS) $^
