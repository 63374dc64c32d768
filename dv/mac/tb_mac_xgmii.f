-I../../rtl/include
-I.
../../rtl/pkg/mtn_pkg.sv
-F ../../rtl/common/common.f
-F ../../rtl/time/time.f
-F ../../rtl/mac/mac.f
mac_tb_pkg.sv
mac_bench.sv
tb_mac_xgmii.sv
