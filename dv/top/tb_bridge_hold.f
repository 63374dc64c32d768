-F ../../rtl/drive_bridge.f
+incdir+../topregs
../topregs/topregs_gmii_partner.sv
tb_bridge_hold.sv
