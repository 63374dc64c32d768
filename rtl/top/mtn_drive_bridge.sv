// Drive bridge: two GMII ring ports and the host port toward the local end station.

module mtn_drive_bridge
  import mtn_pkg::*;
#(
  localparam int unsigned N_GMII = 2,
  localparam int unsigned N_XGMII = 0
) (
  // Core clock, 360 MHz
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // GMII ports, 125 MHz
  input  logic [N_GMII-1:0]         gmii_rx_clk_i,
  input  logic [N_GMII-1:0]         gmii_rx_rst_ni,
  input  logic [N_GMII-1:0][7:0]    gmii_rxd_i,
  input  logic [N_GMII-1:0]         gmii_rx_dv_i,
  input  logic [N_GMII-1:0]         gmii_rx_er_i,
  input  logic                      gmii_tx_clk_i,
  input  logic [N_GMII-1:0]         gmii_tx_rst_ni,
  output logic [N_GMII-1:0][7:0]    gmii_txd_o,
  output logic [N_GMII-1:0]         gmii_tx_en_o,
  output logic [N_GMII-1:0]         gmii_tx_er_o,
  // Host AXI4-Stream, core clock
  input  logic [63:0]               s_axis_tdata_i,
  input  logic [7:0]                s_axis_tkeep_i,
  input  logic                      s_axis_tvalid_i,
  input  logic                      s_axis_tlast_i,
  output logic                      s_axis_tready_o,
  output logic [63:0]               m_axis_tdata_o,
  output logic [7:0]                m_axis_tkeep_o,
  output logic                      m_axis_tvalid_o,
  output logic                      m_axis_tlast_o,
  input  logic                      m_axis_tready_i,
  // AXI4-Lite slave, core clock
  input  logic [19:0]               s_axil_awaddr_i,
  input  logic                      s_axil_awvalid_i,
  output logic                      s_axil_awready_o,
  input  logic [31:0]               s_axil_wdata_i,
  input  logic [3:0]                s_axil_wstrb_i,
  input  logic                      s_axil_wvalid_i,
  output logic                      s_axil_wready_o,
  output logic [1:0]                s_axil_bresp_o,
  output logic                      s_axil_bvalid_o,
  input  logic                      s_axil_bready_i,
  input  logic [19:0]               s_axil_araddr_i,
  input  logic                      s_axil_arvalid_i,
  output logic                      s_axil_arready_o,
  output logic [31:0]               s_axil_rdata_o,
  output logic [1:0]                s_axil_rresp_o,
  output logic                      s_axil_rvalid_o,
  input  logic                      s_axil_rready_i,
  // Interrupt, time
  output logic                      irq_o,
  output logic                      pps_o,
  input  logic [1:0]                capture_i
);

  // The core's XGMII outputs are idle in this variant.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [0:0][63:0] xgmii_txd_idle;
  logic [0:0][7:0]  xgmii_txc_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  mtn_switch_core #(
    .N_GMII       (N_GMII),
    .N_XGMII      (N_XGMII),
    .N_CELLS      (512),
    .N_STREAMS    (128),
    .N_STREAM_SETS(64),
    .N_QENTRIES   (512),
    .VARIANT      (8'd1)
  ) u_core (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .gmii_rx_clk_i   (gmii_rx_clk_i),
    .gmii_rx_rst_ni  (gmii_rx_rst_ni),
    .gmii_rxd_i      (gmii_rxd_i),
    .gmii_rx_dv_i    (gmii_rx_dv_i),
    .gmii_rx_er_i    (gmii_rx_er_i),
    .gmii_tx_clk_i   (gmii_tx_clk_i),
    .gmii_tx_rst_ni  (gmii_tx_rst_ni),
    .gmii_txd_o      (gmii_txd_o),
    .gmii_tx_en_o    (gmii_tx_en_o),
    .gmii_tx_er_o    (gmii_tx_er_o),
    .xgmii_rx_clk_i  (1'b0),
    .xgmii_rx_rst_ni (1'b0),
    .xgmii_rxd_i     ('0),
    .xgmii_rxc_i     ('0),
    .xgmii_tx_clk_i  (1'b0),
    .xgmii_tx_rst_ni (1'b0),
    .xgmii_txd_o     (xgmii_txd_idle),
    .xgmii_txc_o     (xgmii_txc_idle),
    .s_axis_tdata_i  (s_axis_tdata_i),
    .s_axis_tkeep_i  (s_axis_tkeep_i),
    .s_axis_tvalid_i (s_axis_tvalid_i),
    .s_axis_tlast_i  (s_axis_tlast_i),
    .s_axis_tready_o (s_axis_tready_o),
    .m_axis_tdata_o  (m_axis_tdata_o),
    .m_axis_tkeep_o  (m_axis_tkeep_o),
    .m_axis_tvalid_o (m_axis_tvalid_o),
    .m_axis_tlast_o  (m_axis_tlast_o),
    .m_axis_tready_i (m_axis_tready_i),
    .s_axil_awaddr_i (s_axil_awaddr_i),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_wdata_i  (s_axil_wdata_i),
    .s_axil_wstrb_i  (s_axil_wstrb_i),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bready_i (s_axil_bready_i),
    .s_axil_araddr_i (s_axil_araddr_i),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (s_axil_rready_i),
    .irq_o           (irq_o),
    .pps_o           (pps_o),
    .capture_i       (capture_i)
  );

endmodule
