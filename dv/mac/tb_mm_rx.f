-I../../rtl/include
-I.
../../rtl/pkg/mtn_pkg.sv
-F ../../rtl/common/common.f
-F ../../rtl/time/time.f
-F ../../rtl/mac/mac.f
mac_tb_pkg.sv
mm_rx_bench.sv
mm_regs_bench.sv
mm_loop_bench.sv
tb_mm_rx.sv
