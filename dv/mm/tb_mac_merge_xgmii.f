-I../../rtl/include
+incdir+.
+incdir+../mac
../../rtl/pkg/mtn_pkg.sv
-F ../../rtl/common/common.f
-F ../../rtl/time/time.f
-F ../../rtl/mac/mac.f
../mac/mac_tb_pkg.sv
mm_tb_pkg.sv
mm_line_driver.sv
mm_line_monitor.sv
mm_partner.sv
mm_port_dut.sv
mm_bench.sv
tb_mac_merge_xgmii.sv
