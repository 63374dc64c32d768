SEEDS_tb_async_fifo := 1 2 3 4
DUT_tb_async_fifo := mtn_async_fifo
SEEDS_tb_bundle_sync := 1 2 3
DUT_tb_bundle_sync := mtn_bundle_sync
DUT_tb_sync_fifo := mtn_sync_fifo
