[tasks]
flops3_prove flops3 prove
flops4_prove flops4 prove
flops3_cover flops3 cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc boolector
cover: smtbmc yices

[script]
flops3: read_slang -DFORMAL -DSYNTHESIS -I. -G WIDTH=4 -G DEPTH=3 --top fv_sync_fifo mtn_ram_1r1w.sv mtn_sync_fifo.sv fv_sync_fifo.sv
flops4: read_slang -DFORMAL -DSYNTHESIS -I. -G WIDTH=4 -G DEPTH=4 --top fv_sync_fifo mtn_ram_1r1w.sv mtn_sync_fifo.sv fv_sync_fifo.sv
prep -top fv_sync_fifo

[files]
rtl/include/mtn_assert.svh
rtl/common/mtn_ram_1r1w.sv
rtl/common/mtn_sync_fifo.sv
dv/formal/fv_sync_fifo.sv
