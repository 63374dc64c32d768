-I../../rtl/include
../../rtl/pkg/mtn_pkg.sv
-F ../../rtl/common/common.f
-F ../../rtl/time/time.f
-F ../../rtl/mac/mac.f
../../rtl/egr/mtn_egr_arbiter.sv
../../rtl/egr/mtn_tx_returned.sv
../../rtl/egr/mtn_tx_overrun.sv
../../rtl/egr/mtn_tx_tracker.sv
mac_tb_pkg.sv
tx_written_bench.sv
tb_tx_written_gmii.sv
