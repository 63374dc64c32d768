+incdir+../../rtl/include
../../rtl/pkg/mtn_pkg.sv
-F ../../rtl/regs/regs.f
tb_regs_unit.sv
tb_regs.sv
