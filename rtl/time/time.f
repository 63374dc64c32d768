mtn_time_clock.sv
mtn_time_capture.sv
mtn_time_unit.sv
mtn_time_replica.sv
