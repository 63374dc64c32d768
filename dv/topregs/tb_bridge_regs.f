-F ../../rtl/drive_bridge.f
+incdir+.
tb_bridge_regs.sv
