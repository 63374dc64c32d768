+incdir+../../rtl/include
../../rtl/pkg/mtn_pkg.sv
../../rtl/common/mtn_ram_sp.sv
../../rtl/common/mtn_ram_1r1w.sv
../../rtl/common/mtn_sync_fifo.sv
-F ../../rtl/buf/buf.f
store_bench.sv
tb_store_arbiter.sv
