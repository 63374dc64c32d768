mtn_regs_pkg.sv
mtn_regs_global.sv
mtn_regs.sv
