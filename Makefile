# Morbihan-TSN build and check targets

SHELL := /bin/bash
BUILD ?= build
VARIANTS := cell_switch drive_bridge

include tools/tools.mk

.PHONY: all lint test elab model clean
all: lint test elab

# TESTS
# Every dv/<area>/tb_<name>.f is one self-checking test with top tb_<name>.
# A test may set SEEDS_tb_<name> and DUT_tb_<name> (the module that starts
# from a random state). A run passes when the simulator exits 0 and the log
# holds the testbench's own "PASS tb_<name>" line.
TEST_LISTS := $(sort $(wildcard dv/*/tb_*.f))
TEST_NAMES := $(basename $(notdir $(TEST_LISTS)))
SEEDS ?= 1 2
seeds_of = $(or $(SEEDS_$(1)),$(SEEDS))
list_of = $(filter %/$(1).f,$(TEST_LISTS))

-include dv/*/tests.mk

TEST_RUNS := $(foreach t,$(TEST_NAMES),$(foreach s,$(call seeds_of,$(t)),$(BUILD)/test/$(t).$(s).log))

test: $(TEST_RUNS)
	@dv/scripts/summarize_tests $(BUILD)/test $(TEST_RUNS)

$(BUILD)/test/%.log: FORCE
	@mkdir -p $(dir $@)
	@name=$(basename $*); seed=$(subst .,,$(suffix $*)); \
	  $(call sim_run,$(call list_of,$(basename $*)),$(basename $*),$(subst .,,$(suffix $*)),$@,$(DUT_$(basename $*))); \
	  echo "exit $$?" >> $@

# test-<name>: one test on its seeds
test-%: FORCE
	@$(MAKE) --no-print-directory $(foreach s,$(call seeds_of,$*),$(BUILD)/test/$*.$(s).log)
	@dv/scripts/summarize_tests $(BUILD)/test $(foreach s,$(call seeds_of,$*),$(BUILD)/test/$*.$(s).log)

clean:
	rm -rf $(BUILD)

FORCE:
