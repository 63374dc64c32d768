SEEDS_tb_fwd_pipeline := 1 2 3
DUT_tb_fwd_pipeline := mtn_fwd_pipeline
SEEDS_tb_fwd_stream_load := 1 2
DUT_tb_fwd_stream_load := mtn_fwd_pipeline
