[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -I. -G N_LINE_PORTS=1 -G N_QENTRIES=4 -G USED_QUEUES=641 --top fv_queue_mgr mtn_pkg.sv mtn_ram_1r1w.sv mtn_sync_fifo.sv mtn_queue_mgr.sv fv_queue_mgr.sv
prep -top fv_queue_mgr

[files]
rtl/include/mtn_assert.svh
rtl/pkg/mtn_pkg.sv
rtl/common/mtn_ram_1r1w.sv
rtl/common/mtn_sync_fifo.sv
rtl/egr/mtn_queue_mgr.sv
dv/formal/fv_queue_mgr.sv
