+incdir+../../rtl/include
+incdir+.
../../rtl/pkg/mtn_pkg.sv
-F ../../rtl/common/common.f
-F ../../rtl/fwd/fwd.f
fwd_pipeline_bench.sv
tb_fwd_pipeline.sv
