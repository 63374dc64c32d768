[tasks]
bmc_in_service in_service bmc
cover_in_service in_service cover
bmc_any_reset any_reset bmc
bmc_any_reset_8 any_reset_8 bmc

[options]
bmc: mode bmc
in_service: depth 64
any_reset: depth 60
any_reset_8: depth 60
cover: mode cover
cover: depth 64
multiclock on

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
in_service: read_slang -DFORMAL -DSYNTHESIS -DFV_RESET_IN_SERVICE -I. -G DEPTH=2 -G EPOCH_W=2 -G INDEX_W=3 --top fv_async_fifo mtn_reset_sync.sv mtn_sync_2ff.sv mtn_async_fifo.sv fv_async_fifo.sv
any_reset: read_slang -DFORMAL -DSYNTHESIS -I. -G DEPTH=4 --top fv_async_fifo mtn_reset_sync.sv mtn_sync_2ff.sv mtn_async_fifo.sv fv_async_fifo.sv
any_reset_8: read_slang -DFORMAL -DSYNTHESIS -I. -G DEPTH=8 --top fv_async_fifo mtn_reset_sync.sv mtn_sync_2ff.sv mtn_async_fifo.sv fv_async_fifo.sv
prep -top fv_async_fifo

[files]
rtl/include/mtn_assert.svh
rtl/common/mtn_reset_sync.sv
rtl/common/mtn_sync_2ff.sv
rtl/common/mtn_async_fifo.sv
dv/formal/fv_async_fifo.sv
