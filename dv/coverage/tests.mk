# COVERAGE
# Every test is built again under Verilator with line, branch and cover point
# counting and run on its own seeds. The counts are merged and reported for
# rtl/ only. The figure is printed and not gated yet.

COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_JOBS ?= 8

# Random initial state replaces the simulator's per-module random start, so
# every register without a reset value, testbench ones included, starts random.
COVERAGE_FLAGS := --binary --timing --assert --coverage-line --coverage-user \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style

# The Verilator runtime is the same in every build, so a compiler cache, where
# installed, saves compiling it again for each test.
COVERAGE_CACHE := $(if $(shell command -v ccache),OBJCACHE=ccache CCACHE_DIR=$(abspath $(COVERAGE_DIR))/ccache)

# NOT YET BUILT
# Each top-level test is a whole-switch build of several CPU-minutes, which
# does not fit the target's time yet, so they are left out for now.
COVERAGE_NOT_BUILT = $(TOP_TESTS)

COVERAGE_TESTS = $(filter-out $(COVERAGE_NOT_BUILT),$(TEST_NAMES))
COVERAGE_DONE = $(foreach t,$(COVERAGE_TESTS),$(COVERAGE_DIR)/$(t)/done)
COVERAGE_RUNS = $(foreach t,$(COVERAGE_TESTS),$(foreach s,$(call seeds_of,$(t)),$(COVERAGE_DIR)/run/$(t).$(s).log))

# The lists are expanded in the recipe, after every tests.mk has been read.
coverage: FORCE
	@rm -rf $(COVERAGE_DIR)/run $(COVERAGE_DIR)/merged.*
	@mkdir -p $(COVERAGE_DIR)/run
	@start=$$(date +%s); status=0; \
	  $(MAKE) --no-print-directory -k -j $(COVERAGE_JOBS) $(COVERAGE_DONE) || status=1; \
	  dv/scripts/summarize_tests $(COVERAGE_DIR)/run $(COVERAGE_RUNS) || status=1; \
	  dv/coverage/report --merge $(COVERAGE_DIR) --not-built "$(COVERAGE_NOT_BUILT)" || status=1; \
	  echo "coverage: $$(( $$(date +%s) - start )) s"; \
	  exit $$status

# One Verilator build per test, from the repository root so that every source
# path in the counts is relative to it. Its C++ compile joins this make's job
# server, so COVERAGE_JOBS bounds the compilers as well. The seeds of a test
# run once it is built.
$(COVERAGE_DIR)/%/built: FORCE
	@mkdir -p $(dir $@)
	@rm -f $@
	@$(COVERAGE_CACHE) $(VERILATOR) $(COVERAGE_FLAGS) --top-module $* -F $(call list_of,$*) \
	  --Mdir $(dir $@)obj > $(dir $@)build.log 2>&1 \
	  || { echo "coverage build of $* failed:"; grep -m 20 -E "%Error|error:" $(dir $@)build.log; exit 1; }
	@touch $@

.PRECIOUS: $(COVERAGE_DIR)/%/built

$(COVERAGE_DIR)/%/done: $(COVERAGE_DIR)/%/built
	@$(MAKE) --no-print-directory $(foreach s,$(call seeds_of,$*),$(COVERAGE_DIR)/run/$*.$(s).log)
	@touch $@

# A run passes on exit 0 with the PASS line and no error message.
$(COVERAGE_DIR)/run/%.log: FORCE
	@mkdir -p $(dir $@)
	@name=$(basename $*); seed=$(subst .,,$(suffix $*)); \
	  $(COVERAGE_DIR)/$$name/obj/V$$name +verilator+seed+$$seed +verilator+rand+reset+2 \
	    +verilator+coverage+file+$(COVERAGE_DIR)/run/$*.dat > $@ 2>&1; \
	  status=$$?; \
	  if grep -q "%Error" $@; then status=1; fi; \
	  echo "exit $$status" >> $@
