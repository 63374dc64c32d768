-I../../rtl/include
../../rtl/pkg/mtn_pkg.sv
-F ../../rtl/common/common.f
../../rtl/mac/mtn_ts_fifo.sv
tb_ts_fifo.sv
