# COVERAGE
# Line and branch counts of the RTL under Verilator, over the top-level tests
# of each variant. A harness is built once and each of its tests is picked at
# run time, on the first of its seeds. The counts of a variant's runs are
# merged over the files of its file list and must reach the threshold, and
# the logs of the same runs must reach every cover point of the test plan.

COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_JOBS ?= 4
COVERAGE_THRESHOLD ?= 90
COVERAGE_TIMEOUT ?= 1800

# TESTS
# The line-rate and latency runs (tb_perf_*) are left out, because they take
# the longest.
COVERAGE_TESTS_cell_switch = $(filter-out tb_perf_%,$(TOP_HARNESS_TESTS))
COVERAGE_TESTS_drive_bridge := tb_bridge_ring tb_bridge_smoke tb_bridge_regs
COVERAGE_VARIANTS := cell_switch drive_bridge
COVERAGE_TESTS = $(foreach v,$(COVERAGE_VARIANTS),$(COVERAGE_TESTS_$(v)))

coverage_seed = $(firstword $(call seeds_of,$(1)))
coverage_runs = $(foreach t,$(COVERAGE_TESTS),$(t).$(call coverage_seed,$(t)))
coverage_logs = $(foreach r,$(coverage_runs),$(COVERAGE_DIR)/run/$(r).log)
coverage_test_of_top = $(firstword $(foreach t,$(COVERAGE_TESTS),$(if $(filter $(1),$(call top_of,$(t))),$(t))))

# BUILD OPTIONS
# The same options as the simulator's Verilator runs, with coverage. The model
# is split into several files that this make's jobs compile side by side.
# The model is compiled at -O0 (the runtime library at -O1), because the whole
# switch is about 300 MB of C++ and -O1 compiles it several times slower.
COVERAGE_GROUPS ?= 8
COVERAGE_OPTIONS = $(filter-out --binary,$(VERILATOR_SIM_OPTIONS)) --cc --exe --main \
  --coverage-line --coverage-user --output-groups $(COVERAGE_GROUPS)
COVERAGE_MAKE_OPTIONS := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# The Verilator runtime is the same in every build, so a compiler cache, where
# installed, compiles it only once.
COVERAGE_CACHE := $(if $(shell command -v ccache),OBJCACHE=ccache CCACHE_DIR=$(abspath $(COVERAGE_DIR))/ccache)

.PHONY: coverage coverage-points
coverage: FORCE
	@rm -rf $(COVERAGE_DIR)/run $(COVERAGE_DIR)/merged.* $(COVERAGE_DIR)/missed.* $(COVERAGE_DIR)/runs.txt
	@mkdir -p $(COVERAGE_DIR)/run build/dv
	@$(foreach v,$(COVERAGE_VARIANTS),$(foreach t,$(COVERAGE_TESTS_$(v)), \
	  echo "$(t).$(call coverage_seed,$(t)) $(v)" >> $(COVERAGE_DIR)/runs.txt;))
	@start=$$(date +%s); status=0; \
	  $(MAKE) --no-print-directory -k -j $(COVERAGE_JOBS) $(coverage_logs) || status=1; \
	  dv/scripts/summarize_tests $(COVERAGE_DIR)/run $(coverage_logs) || status=1; \
	  dv/coverage/report --dir $(COVERAGE_DIR) --runs $(COVERAGE_DIR)/runs.txt \
	    --threshold $(COVERAGE_THRESHOLD) || status=1; \
	  $(MAKE) --no-print-directory coverage-points || status=1; \
	  echo "coverage: $$(( $$(date +%s) - start )) s with $(COVERAGE_JOBS) jobs"; \
	  exit $$status

# BUILD
# Verilator runs from the repository root, so that every source path in the
# counts is relative to it. Its C++ is compiled by a sub-make that shares this
# make's jobs.
$(COVERAGE_DIR)/%/built: FORCE
	@mkdir -p $(dir $@)
	@rm -f $@
	@$(VERILATOR) $(COVERAGE_OPTIONS) --top-module $* -F $(call list_of,$(call coverage_test_of_top,$*)) \
	  --Mdir $(dir $@)obj > $(dir $@)build.log 2>&1 \
	  || { echo "coverage build of $* failed:"; grep -m 20 -E "%Error" $(dir $@)build.log; exit 1; }
	@$(MAKE) --no-print-directory -C $(dir $@)obj -f V$*.mk $(COVERAGE_MAKE_OPTIONS) $(COVERAGE_CACHE) \
	  >> $(dir $@)build.log 2>&1 \
	  || { echo "coverage build of $* failed:"; grep -m 20 -E "error" $(dir $@)build.log; exit 1; }
	@touch $@

# RUN
# Every variable starts at zero. Verilator's random start reaches the
# testbench's own variables as well, not the switch core alone as in the
# simulator, and tb_bridge_ring fails under it. A run passes on exit 0 with
# its PASS line and no error message, and one that the time-out stops fails.
.SECONDEXPANSION:
$(COVERAGE_DIR)/run/%.log: $(COVERAGE_DIR)/$$(call top_of,$$(basename $$*))/built FORCE
	@mkdir -p $(dir $@)
	@timeout $(COVERAGE_TIMEOUT) \
	  $(COVERAGE_DIR)/$(call top_of,$(basename $*))/obj/V$(call top_of,$(basename $*)) \
	  $(call args_of,$(basename $*)) +verilator+seed+$(subst .,,$(suffix $*)) +verilator+rand+reset+0 \
	  +verilator+coverage+file+$(COVERAGE_DIR)/run/$*.dat > $@ 2>&1; \
	  status=$$?; \
	  if grep -q "%Error" $@; then status=1; fi; \
	  echo "exit $$status" >> $@

# TEST PLAN COVER POINTS
# Read from the logs of the coverage runs
COVER_POINTS := dv/coverage/cover_points.tsv
COVER_POINT_TESTS := $(shell awk -F'\t' 'NR > 1 && NF && !/^\#/ {print $$1}' $(COVER_POINTS) | sort -u)

coverage-points: FORCE
	@dv/coverage/check_points $(COVER_POINTS) \
	  $(foreach t,$(COVER_POINT_TESTS),$(COVERAGE_DIR)/run/$(t).$(call coverage_seed,$(t)).log)

# The same points from the simulator's runs of the test target, all seeds
test-points: $$(call runs_of,$$(COVER_POINT_TESTS))
	@dv/coverage/check_points $(COVER_POINTS) $^
