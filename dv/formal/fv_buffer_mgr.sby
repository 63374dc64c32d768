[tasks]
bmc cells8 check
cover cells8 reach
bmc_links links check
cover_links links reach

[options]
check: mode bmc
reach: mode cover
cells8: depth 23
links: depth 30

[engines]
check: abc bmc3
reach: smtbmc yices

[script]
cells8: read_slang -DFORMAL -DSYNTHESIS -I. -G N_CELLS=8 --top fv_buffer_mgr mtn_pkg.sv mtn_store_pkg.sv mtn_ram_1r1w.sv mtn_sync_fifo.sv mtn_buffer_mgr.sv fv_buffer_mgr.sv
links: read_slang -DFORMAL -DSYNTHESIS -DFV_EAGER -I. -G N_CELLS=4 --top fv_buffer_mgr mtn_pkg.sv mtn_store_pkg.sv mtn_ram_1r1w.sv mtn_sync_fifo.sv mtn_buffer_mgr.sv fv_buffer_mgr.sv
prep -top fv_buffer_mgr

[files]
rtl/include/mtn_assert.svh
rtl/pkg/mtn_pkg.sv
rtl/buf/mtn_store_pkg.sv
rtl/common/mtn_ram_1r1w.sv
rtl/common/mtn_sync_fifo.sv
rtl/buf/mtn_buffer_mgr.sv
dv/formal/fv_buffer_mgr.sv
