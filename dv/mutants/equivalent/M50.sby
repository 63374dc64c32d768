[tasks]
prove default
reach

[options]
prove: mode bmc
reach: mode cover
depth 14

[engines]
prove: abc bmc3
reach: smtbmc yices

# Both buffer managers are the design's own. The mutated line is written out
# in both forms in the harness, so the mutant itself is not read.
[script]
read_slang -DSYNTHESIS -DFORMAL -I rtl/include --top M50_read rtl/pkg/mtn_pkg.sv rtl/buf/mtn_store_pkg.sv rtl/common/mtn_ram_1r1w.sv rtl/common/mtn_sync_fifo.sv rtl/buf/mtn_buffer_mgr.sv M50_read.sv
prep -top M50_read
# Registers without reset start at zero on both sides, since two free start
# states would differ in data that neither side has written yet.
setundef -zero -init -params

[files]
rtl
M50_read.sv dv/mutants/equivalent/M50_read.sv
