mtn_sync_2ff.sv
mtn_reset_sync.sv
mtn_pulse_sync.sv
mtn_bundle_sync.sv
mtn_clock_gate.sv
mtn_ram_sp.sv
mtn_ram_1r1w.sv
mtn_sync_fifo.sv
mtn_async_fifo.sv
