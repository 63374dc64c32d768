mtn_stats_pkg.sv
mtn_stats_front.sv
mtn_stats_update.sv
mtn_stats_divider.sv
mtn_stats_regs.sv
mtn_stats.sv
