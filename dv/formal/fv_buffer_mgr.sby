[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 23
cover: mode cover
cover: depth 23

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -I. -G N_CELLS=8 --top fv_buffer_mgr mtn_pkg.sv mtn_store_pkg.sv mtn_ram_1r1w.sv mtn_sync_fifo.sv mtn_buffer_mgr.sv fv_buffer_mgr.sv
prep -top fv_buffer_mgr

[files]
rtl/include/mtn_assert.svh
rtl/pkg/mtn_pkg.sv
rtl/buf/mtn_store_pkg.sv
rtl/common/mtn_ram_1r1w.sv
rtl/common/mtn_sync_fifo.sv
rtl/buf/mtn_buffer_mgr.sv
dv/formal/fv_buffer_mgr.sv
