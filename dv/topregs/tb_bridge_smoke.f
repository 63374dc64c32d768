-F ../../rtl/drive_bridge.f
+incdir+.
topregs_gmii_partner.sv
tb_bridge_smoke.sv
