# Tool commands for the Makefile. Every call of the simulator, synthesis,
# the router and the equivalence checker goes through these variables.

SIM ?= poppy
SYN ?= gatesyn
PNR ?= laypnr
EQC ?= eqcheck

# $(call sim_run,FILELIST,TOP,SEED,LOG,DUT_MODULE)
# Every register of the DUT module starts from a random state drawn from SEED.
sim_run = $(SIM) sim -F $(1) --top $(2) --seed $(3) \
  $(if $(5),--two-state=random:$(3) --two-state-module $(5)) > $(4) 2>&1

# $(call sim_lint,FILELIST,TOP)
sim_lint = $(SIM) sim -F $(1) --top $(2) --lint-only

# $(call syn_lint,FILELIST,TOP,LOG)
syn_lint = $(SYN) lint --top $(2) --rules chip --no-latches --blackbox mtn_clock_gate -f $(1) > $(3) 2>&1
