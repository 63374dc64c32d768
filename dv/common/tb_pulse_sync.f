-I../../rtl/include
../../rtl/common/mtn_sync_2ff.sv
../../rtl/common/mtn_pulse_sync.sv
tb_pulse_sync.sv
