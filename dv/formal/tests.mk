# FORMAL
# SymbiYosys runs at small sizes, each named <harness>.<task> after
# dv/formal/fv_<harness>.sby, and one eqy proof for every row of
# dv/mutants/equivalent.tsv. A run passes only when the solver proves the
# property, finds every cover or proves the mutant equivalent, so a failure,
# a timeout or an undecided proof fails the target. The longest runs come
# first, so that parallel jobs finish together.
SBY ?= sby
FORMAL_RUNS := frer_recovery.bmc queue_mgr.bmc \
  async_fifo.bmc_any_reset async_fifo.bmc_in_service async_fifo.cover_in_service \
  buffer_mgr.bmc_links buffer_mgr.cover_links buffer_mgr.bmc buffer_mgr.cover \
  frer_recovery.cover queue_mgr.cover \
  sync_fifo.flops3_prove sync_fifo.flops4_prove sync_fifo.flops3_cover

FORMAL_TIMEOUT ?= 600
EQUIVALENT_TABLE := dv/mutants/equivalent.tsv
EQUIVALENT_IDS := $(shell awk -F'\t' 'NR > 1 && $$1 != "" {print $$1}' $(EQUIVALENT_TABLE) 2>/dev/null)
EQUIVALENT_JOBS ?= 2
EQUIVALENT_TIMEOUT ?= 900

formal_status = $(addprefix $(BUILD)/formal/,$(addsuffix .status,$(1)))
equivalent_status = $(addprefix $(BUILD)/formal/equivalent_,$(addsuffix .status,$(1)))

.PHONY: formal
formal: $(call equivalent_status,$(EQUIVALENT_IDS)) $(call formal_status,$(FORMAL_RUNS))
	@test -f $(EQUIVALENT_TABLE) || { echo "formal: $(EQUIVALENT_TABLE) is missing"; exit 1; }
	@echo "formal: $(words $(FORMAL_RUNS)) runs and $(words $(EQUIVALENT_IDS)) equivalence proofs passed"

$(BUILD)/formal/%.status: FORCE
	@mkdir -p $(BUILD)/formal
	@rm -rf $(BUILD)/formal/$* $@
	@timeout $(FORMAL_TIMEOUT) $(SBY) -f dv/formal/fv_$(basename $*).sby $(subst .,,$(suffix $*)) \
	  -d $(BUILD)/formal/$* > $(BUILD)/formal/$*.log 2>&1 \
	  && { grep -h "summary: Elapsed clock" $(BUILD)/formal/$*.log | sed 's/^.*\]/$*/'; echo pass > $@; } \
	  || { tail -20 $(BUILD)/formal/$*.log; echo "FAIL $*"; exit 1; }

# The proof reads the mutated file from its own folder, never from the
# mutant copies of dv/mutants/run.
$(BUILD)/formal/equivalent_%.status: FORCE
	@mkdir -p $(BUILD)/formal
	@rm -f $@
	@dv/formal/equivalent $* $(BUILD)/formal/equivalent_$* --timeout $(EQUIVALENT_TIMEOUT) \
	  --jobs $(EQUIVALENT_JOBS) && echo pass > $@ || { echo "FAIL equivalent $*"; exit 1; }

SEEDS_tb_fv_sync_fifo := 1 2 3
SEEDS_tb_fv_async_fifo := 1 2 3
SEEDS_tb_fv_buffer_mgr := 1 2 3
SEEDS_tb_fv_async_fifo_cex := 1
SEEDS_tb_fv_queue_mgr := 1 2 3
SEEDS_tb_fv_frer_recovery := 1 2 3

# Proofs too long for the CI budget run in make regress.
FORMAL_REGRESS_RUNS := async_fifo.bmc_any_reset_8

.PHONY: formal-regress
formal-regress: $(call formal_status,$(FORMAL_REGRESS_RUNS))
	@echo "formal-regress: $(words $(FORMAL_REGRESS_RUNS)) runs passed"
