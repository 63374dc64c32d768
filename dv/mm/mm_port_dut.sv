// The port under test behind the testbench's port interface.

module mm_port
  import mtn_pkg::*;
#(
    parameter bit XGMII = 1'b0,
    parameter int unsigned TX_FIFO_DEPTH = 32
) (
`include "mm_port_ports.svh"
);

  mtn_port #(
      .XGMII        (XGMII),
      .TX_FIFO_DEPTH(TX_FIFO_DEPTH)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .core_ready_i    (core_ready_i),
      .reg_req_i       (reg_req_i),
      .reg_rsp_o       (reg_rsp_o),
      .time_bcast_i    (time_bcast_i),
      .buffer_use_i    (buffer_use_i),
      .irq_error_o     (irq_error_o),
      .mm_hold_i       (mm_hold_i),
      .gate_generation_i('0),
      .preempt_active_o(preempt_active_o),
      .irq_merge_o     (irq_merge_o),
      .rx_valid_o      (rx_valid_o),
      .rx_word_o       (rx_word_o),
      .rx_ready_i      (rx_ready_i),
      .rx_flush_o      (rx_flush_o),
      .tx_valid_i      (tx_valid_i),
      .tx_word_i       (tx_word_i),
      .tx_ready_o      (tx_ready_o),
      .tx_space_o      (tx_space_o),
      .tx_active_o     (tx_active_o),
      .tx_flush_o      (tx_flush_o),
      .txrec_valid_o   (txrec_valid_o),
      .txrec_o         (txrec_o),
      .txrec_ready_i   (txrec_ready_i),
      .rx_clk_i        (rx_clk_i),
      .rx_rst_ni       (rx_rst_ni),
      .gmii_rxd_i      (gmii_rxd_i),
      .gmii_rx_dv_i    (gmii_rx_dv_i),
      .gmii_rx_er_i    (gmii_rx_er_i),
      .xgmii_rxd_i     (xgmii_rxd_i),
      .xgmii_rxc_i     (xgmii_rxc_i),
      .tx_clk_i        (tx_clk_i),
      .tx_rst_ni       (tx_rst_ni),
      .gmii_txd_o      (gmii_txd_o),
      .gmii_tx_en_o    (gmii_tx_en_o),
      .gmii_tx_er_o    (gmii_tx_er_o),
      .xgmii_txd_o     (xgmii_txd_o),
      .xgmii_txc_o     (xgmii_txc_o)
  );

endmodule
