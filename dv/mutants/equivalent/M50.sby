[tasks]
prove default
reach

# Bounded at 24 cycles: the 8-cell link sweep and the read slots after it.
[options]
prove: mode bmc
reach: mode cover
depth 24

[engines]
prove: abc bmc3
reach: smtbmc yices

# The copy is elaborated first at the sizes of the miter and renamed, so that
# both stores stand in one design. Its file list is the store's own with the
# copy in place of mtn_store.sv.
[script]
read_slang -DSYNTHESIS --allow-use-before-declare -I rtl/include --top mtn_store -G N_LINE_PORTS=1 -G N_CELLS=8 -G N_QENTRIES=8 -G N_STREAMS=8 -G N_STREAM_GATES=2 -G N_METERS=2 rtl/pkg/mtn_pkg.sv -F rtl/common/common.f -F rtl/egr/egr.f rtl/buf/mtn_store_pkg.sv rtl/buf/mtn_psfp_pkg.sv rtl/buf/mtn_rx_lane.sv rtl/buf/mtn_slot_arbiter.sv rtl/buf/mtn_write_side.sv rtl/buf/mtn_cell_buffer.sv rtl/buf/mtn_buffer_mgr.sv rtl/buf/mtn_frame_table.sv rtl/buf/mtn_admission.sv rtl/buf/mtn_psfp_meter.sv rtl/buf/mtn_psfp_gates.sv rtl/buf/mtn_psfp.sv rtl/buf/mtn_frer_counters.sv rtl/buf/mtn_frer_recovery.sv rtl/buf/mtn_frer_regs.sv rtl/buf/mtn_frer.sv rtl/buf/mtn_commit_admit.sv rtl/buf/mtn_commit.sv rtl/buf/mtn_store_regs.sv mutant_store.sv
hierarchy -top mtn_store
flatten
rename mtn_store mtn_store_m50
hierarchy -top mtn_store_m50
read_slang -DSYNTHESIS --allow-use-before-declare -I rtl/include --top M50_miter rtl/pkg/mtn_pkg.sv -F rtl/common/common.f -F rtl/egr/egr.f -F rtl/buf/buf.f M50_miter.sv
prep -top M50_miter
# Both sides start from one state. Registers without reset and RAM contents
# start at zero on both, since two free start states would differ in data
# that neither side has written yet.
setundef -zero -init -params

[files]
rtl
mutant_store.sv build/mutants/M50/rtl/buf/mtn_store.sv
M50_miter.sv dv/mutants/equivalent/M50_miter.sv
