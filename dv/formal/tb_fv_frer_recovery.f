-I../../rtl/include
../../rtl/pkg/mtn_pkg.sv
../../rtl/buf/mtn_store_pkg.sv
../../rtl/common/mtn_ram_1r1w.sv
../../rtl/buf/mtn_frer_counters.sv
../../rtl/buf/mtn_frer_recovery.sv
fv_frer_recovery.sv
tb_fv_frer_recovery.sv
