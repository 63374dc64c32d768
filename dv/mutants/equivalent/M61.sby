[tasks]
prove default
reach

[options]
prove: mode bmc
reach: mode cover
depth 12

[engines]
prove: abc bmc3
reach: smtbmc yices

# The copy is elaborated first at the sizes of the miter and renamed, so that
# both trackers stand in one design.
[script]
read_slang -DSYNTHESIS -I rtl/include --top mtn_tx_tracker -G N_LINE_PORTS=1 -G PENDING_DEPTH=8 -G N_GMII=1 rtl/pkg/mtn_pkg.sv rtl/common/mtn_sync_fifo.sv rtl/egr/mtn_egr_arbiter.sv rtl/egr/mtn_tx_returned.sv rtl/egr/mtn_tx_overrun.sv mutant_tracker.sv
hierarchy -top mtn_tx_tracker
rename mtn_tx_tracker mtn_tx_tracker_m61
read_slang -DSYNTHESIS -I rtl/include --top M61_miter rtl/pkg/mtn_pkg.sv rtl/common/mtn_sync_fifo.sv rtl/egr/mtn_egr_arbiter.sv rtl/egr/mtn_tx_returned.sv rtl/egr/mtn_tx_overrun.sv rtl/egr/mtn_tx_tracker.sv M61_miter.sv
prep -top M61_miter
# Registers without reset start at zero on both sides, since two free start
# states would differ in data that neither side has written yet.
setundef -zero -init -params

[files]
rtl
mutant_tracker.sv build/mutants/M61/rtl/egr/mtn_tx_tracker.sv
M61_miter.sv dv/mutants/equivalent/M61_miter.sv
