-F ../../rtl/cell_switch.f
+incdir+.
tb_top_regs.sv
