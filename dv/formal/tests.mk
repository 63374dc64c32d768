# FORMAL
# SymbiYosys runs at small sizes, each named <harness>.<task> after
# dv/formal/fv_<harness>.sby. A run passes only when the solver proves the
# property or finds every cover, so a failure, a timeout or an undecided
# induction fails the target.
SBY ?= sby
FORMAL_RUNS := sync_fifo.flops3_prove sync_fifo.flops4_prove sync_fifo.flops3_cover \
  async_fifo.bmc_in_service async_fifo.cover_in_service \
  async_fifo.bmc_any_reset \
  buffer_mgr.bmc buffer_mgr.cover

FORMAL_TIMEOUT ?= 600

formal_status = $(addprefix $(BUILD)/formal/,$(addsuffix .status,$(1)))

.PHONY: formal
formal: $(call formal_status,$(FORMAL_RUNS))
	@echo "formal: $(words $(FORMAL_RUNS)) runs passed"

$(BUILD)/formal/%.status: FORCE
	@mkdir -p $(BUILD)/formal
	@rm -rf $(BUILD)/formal/$* $@
	@timeout $(FORMAL_TIMEOUT) $(SBY) -f dv/formal/fv_$(basename $*).sby $(subst .,,$(suffix $*)) \
	  -d $(BUILD)/formal/$* > $(BUILD)/formal/$*.log 2>&1 \
	  && { grep -h "summary: Elapsed clock" $(BUILD)/formal/$*.log | sed 's/^.*\]/$*/'; echo pass > $@; } \
	  || { tail -20 $(BUILD)/formal/$*.log; echo "FAIL $*"; exit 1; }

SEEDS_tb_fv_sync_fifo := 1 2 3
SEEDS_tb_fv_async_fifo := 1 2 3
SEEDS_tb_fv_buffer_mgr := 1 2 3
SEEDS_tb_fv_async_fifo_cex := 1
