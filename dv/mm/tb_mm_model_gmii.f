+incdir+.
+incdir+../mac
../../rtl/pkg/mtn_pkg.sv
../../rtl/mac/mtn_mac_pkg.sv
../mac/mac_tb_pkg.sv
mm_tb_pkg.sv
mm_line_driver.sv
mm_line_monitor.sv
mm_partner.sv
mm_port_model.sv
mm_bench.sv
tb_mm_model_gmii.sv
