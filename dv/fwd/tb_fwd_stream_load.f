+incdir+../../rtl/include
+incdir+.
../../rtl/pkg/mtn_pkg.sv
-F ../../rtl/common/common.f
-F ../../rtl/fwd/fwd.f
fwd_stream_load_bench.sv
tb_fwd_stream_load.sv
