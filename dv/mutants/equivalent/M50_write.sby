[tasks]
prove default

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -I rtl/include --top M50_write rtl/pkg/mtn_pkg.sv rtl/buf/mtn_store_pkg.sv rtl/common/mtn_ram_1r1w.sv rtl/common/mtn_sync_fifo.sv rtl/buf/mtn_rx_lane.sv rtl/buf/mtn_slot_arbiter.sv rtl/buf/mtn_write_side.sv M50_write.sv
prep -top M50_write

[files]
rtl
M50_write.sv dv/mutants/equivalent/M50_write.sv
