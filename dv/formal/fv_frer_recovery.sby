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
read_slang -DFORMAL -DSYNTHESIS -I. -G DEPTH=2 -G OFFSET_W=3 --top fv_frer_recovery mtn_pkg.sv mtn_store_pkg.sv mtn_ram_1r1w.sv mtn_frer_counters.sv mtn_frer_recovery.sv fv_frer_recovery.sv
prep -top fv_frer_recovery

[files]
rtl/include/mtn_assert.svh
rtl/pkg/mtn_pkg.sv
rtl/buf/mtn_store_pkg.sv
rtl/common/mtn_ram_1r1w.sv
rtl/buf/mtn_frer_counters.sv
rtl/buf/mtn_frer_recovery.sv
dv/formal/fv_frer_recovery.sv
