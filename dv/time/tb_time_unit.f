-I../../rtl/include
-I.
../../rtl/pkg/mtn_pkg.sv
../../rtl/common/mtn_sync_2ff.sv
../../rtl/common/mtn_ram_1r1w.sv
../../rtl/common/mtn_sync_fifo.sv
../../rtl/time/mtn_time_clock.sv
../../rtl/time/mtn_time_capture.sv
../../rtl/time/mtn_time_unit.sv
tb_time_unit.sv
