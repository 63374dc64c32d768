mtn_mac_pkg.sv
mtn_mm_tx_pkg.sv
mtn_crc32_d8.sv
mtn_crc32_d64.sv
mtn_gmii_rx.sv
mtn_xgmii_rx.sv
mtn_mm_rx.sv
mtn_mac_rx.sv
mtn_mac_count_link.sv
mtn_tag_editor.sv
mtn_pause.sv
mtn_mm_verify.sv
mtn_gmii_tx.sv
mtn_xgmii_tx.sv
mtn_mac_tx.sv
mtn_mac_counters.sv
mtn_rx_crossing_core.sv
mtn_rx_crossing.sv
mtn_tx_lanes.sv
mtn_tx_records.sv
mtn_port.sv
mtn_ts_fifo.sv
