mtn_fwd_pkg.sv
mtn_fwd_parser.sv
mtn_fwd_ways.sv
mtn_fwd_fdb.sv
mtn_fwd_stream_id.sv
mtn_fwd_tables.sv
mtn_fwd_regs.sv
mtn_fwd_decide.sv
mtn_fwd_pipeline.sv
