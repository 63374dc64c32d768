# The write side with its free list inputs replaced outside phase 3 against
# the write side as it is. The replaced wires are left unmatched, and every
# other register and output must be proved equal.
read_slang -DSYNTHESIS -I rtl/include --top M50_write -G PERTURB=0 rtl/pkg/mtn_pkg.sv rtl/buf/mtn_store_pkg.sv rtl/common/mtn_ram_1r1w.sv rtl/common/mtn_sync_fifo.sv rtl/buf/mtn_rx_lane.sv rtl/buf/mtn_slot_arbiter.sv rtl/buf/mtn_write_side.sv dv/mutants/equivalent/M50_write.sv
rename M50_write gold
read_slang -DSYNTHESIS -I rtl/include --top M50_write -G PERTURB=1 rtl/pkg/mtn_pkg.sv rtl/buf/mtn_store_pkg.sv rtl/common/mtn_ram_1r1w.sv rtl/common/mtn_sync_fifo.sv rtl/buf/mtn_rx_lane.sv rtl/buf/mtn_slot_arbiter.sv rtl/buf/mtn_write_side.sv dv/mutants/equivalent/M50_write.sv
rename M50_write gate
proc
memory_collect
memory_map
opt_clean
async2sync
equiv_make -blacklist dv/mutants/equivalent/M50_write.blacklist gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
