-F ../../rtl/cell_switch.f
+incdir+.
+incdir+../topregs
tb_regs_header.sv
