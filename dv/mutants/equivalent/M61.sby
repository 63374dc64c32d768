[tasks]
prove default
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 16

[engines]
smtbmc yices

# The design is read as it is. The mutated line is written out in both forms
# in the harness, so the mutant itself is not read.
[script]
read_slang -DSYNTHESIS -I rtl/include --top M61_lost rtl/pkg/mtn_pkg.sv rtl/common/mtn_sync_fifo.sv rtl/egr/mtn_egr_arbiter.sv rtl/egr/mtn_tx_tracker.sv M61_lost.sv
prep -top M61_lost

[files]
rtl
M61_lost.sv dv/mutants/equivalent/M61_lost.sv
