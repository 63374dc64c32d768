+incdir+include
pkg/mtn_pkg.sv
-F common/common.f
-F time/time.f
-F mac/mac.f
-F fwd/fwd.f
-F buf/buf.f
-F egr/egr.f
-F stats/stats.f
-F regs/regs.f
top/mtn_switch_core.sv
top/mtn_cell_switch.sv
