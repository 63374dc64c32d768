-I../../rtl/include
../../rtl/common/mtn_ram_1r1w.sv
../../rtl/common/mtn_sync_fifo.sv
sync_fifo_checker.sv
tb_sync_fifo.sv
