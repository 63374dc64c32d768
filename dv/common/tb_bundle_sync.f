-I../../rtl/include
../../rtl/common/mtn_sync_2ff.sv
../../rtl/common/mtn_bundle_sync.sv
tb_bundle_sync.sv
