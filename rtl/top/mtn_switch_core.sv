// Switch core shared by the cell switch and the drive bridge.

`include "mtn_assert.svh"

module mtn_switch_core
  import mtn_pkg::*;
#(
  parameter int unsigned N_GMII = CS_GMII,
  parameter int unsigned N_XGMII = CS_XGMII,
  parameter int unsigned N_CELLS = CS_CELLS,
  parameter int unsigned N_STREAMS = CS_STREAMS,
  parameter int unsigned N_STREAM_SETS = CS_STREAM_SETS,
  parameter int unsigned N_QENTRIES = CS_CELLS,
  parameter logic [7:0] VARIANT = 8'd0,
  localparam int unsigned N_XG = (N_XGMII > 0) ? N_XGMII : 1
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  // GMII ports
  input  logic [N_GMII-1:0]          gmii_rx_clk_i,
  input  logic [N_GMII-1:0]          gmii_rx_rst_ni,
  input  logic [N_GMII-1:0][7:0]     gmii_rxd_i,
  input  logic [N_GMII-1:0]          gmii_rx_dv_i,
  input  logic [N_GMII-1:0]          gmii_rx_er_i,
  input  logic                       gmii_tx_clk_i,
  input  logic [N_GMII-1:0]          gmii_tx_rst_ni,
  output logic [N_GMII-1:0][7:0]     gmii_txd_o,
  output logic [N_GMII-1:0]          gmii_tx_en_o,
  output logic [N_GMII-1:0]          gmii_tx_er_o,
  // XGMII ports
  input  logic [N_XG-1:0]            xgmii_rx_clk_i,
  input  logic [N_XG-1:0]            xgmii_rx_rst_ni,
  input  logic [N_XG-1:0][63:0]      xgmii_rxd_i,
  input  logic [N_XG-1:0][7:0]       xgmii_rxc_i,
  input  logic                       xgmii_tx_clk_i,
  input  logic [N_XG-1:0]            xgmii_tx_rst_ni,
  output logic [N_XG-1:0][63:0]      xgmii_txd_o,
  output logic [N_XG-1:0][7:0]       xgmii_txc_o,
  // Host AXI4-Stream
  input  logic [63:0]                s_axis_tdata_i,
  input  logic [7:0]                 s_axis_tkeep_i,
  input  logic                       s_axis_tvalid_i,
  input  logic                       s_axis_tlast_i,
  output logic                       s_axis_tready_o,
  output logic [63:0]                m_axis_tdata_o,
  output logic [7:0]                 m_axis_tkeep_o,
  output logic                       m_axis_tvalid_o,
  output logic                       m_axis_tlast_o,
  input  logic                       m_axis_tready_i,
  // AXI4-Lite
  input  logic [19:0]                s_axil_awaddr_i,
  input  logic                       s_axil_awvalid_i,
  output logic                       s_axil_awready_o,
  input  logic [31:0]                s_axil_wdata_i,
  input  logic [3:0]                 s_axil_wstrb_i,
  input  logic                       s_axil_wvalid_i,
  output logic                       s_axil_wready_o,
  output logic [1:0]                 s_axil_bresp_o,
  output logic                       s_axil_bvalid_o,
  input  logic                       s_axil_bready_i,
  input  logic [19:0]                s_axil_araddr_i,
  input  logic                       s_axil_arvalid_i,
  output logic                       s_axil_arready_o,
  output logic [31:0]                s_axil_rdata_o,
  output logic [1:0]                 s_axil_rresp_o,
  output logic                       s_axil_rvalid_o,
  input  logic                       s_axil_rready_i,
  // Misc
  output logic                       irq_o,
  output logic                       pps_o,
  input  logic [1:0]                 capture_i
);

  localparam int unsigned N_LINE_PORTS = N_GMII + N_XGMII;
  localparam int unsigned N_LANES = 2 * N_LINE_PORTS + 1;
  localparam int unsigned HOST_LANE = 2 * N_LINE_PORTS;
  localparam int unsigned TX_FIFO_DEPTH = 32;
  localparam int unsigned TX_SPACE_W = $clog2(TX_FIFO_DEPTH) + 1;

  // CORE RESET
  logic rst_n;

  mtn_reset_sync u_core_reset_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // REGISTER AND TABLE BUSES
  reg_req_t [NUM_REGIONS-1:1]    unit_req;
  reg_rsp_t [NUM_REGIONS-1:1]    unit_rsp;
  reg_req_t [N_LINE_PORTS-1:0]   port_req;
  reg_rsp_t [N_LINE_PORTS-1:0]   port_rsp;
  tbl_req_t [NUM_TBL_UNITS-1:0]  tbl_req;
  tbl_rsp_t [NUM_TBL_UNITS-1:0]  tbl_rsp;
  logic     [NUM_IRQ-1:0]        irq_src;

  // READINESS
  logic fwd_init_done;
  logic store_init_done;
  logic [mtn_pkg::NUM_CLASSES-1:0] sched_classes;
  logic egress_init_done;
  logic stats_init_done;
  logic core_ready_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      core_ready_q <= 1'b0;
    end else begin
      core_ready_q <= fwd_init_done && store_init_done && egress_init_done && stats_init_done;
    end
  end

  // TIME
  ptp_time_t   now;
  time_bcast_t time_bcast;
  logic [1:0]  irq_capture;
  logic        irq_pps;

  mtn_time_unit u_time (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .reg_req_i    (unit_req[REGION_TIME]),
    .reg_rsp_o    (unit_rsp[REGION_TIME]),
    .now_o        (now),
    .bcast_o      (time_bcast),
    .pps_o        (pps_o),
    .capture_i    (capture_i),
    .irq_capture_o(irq_capture),
    .irq_pps_o    (irq_pps)
  );

  // LINE PORTS
  logic       [N_LANES-1:0]                    lane_valid;
  lane_word_t [N_LANES-1:0]                    lane_word;
  logic       [N_LANES-1:0]                    lane_ready;
  logic       [N_LINE_PORTS-1:0]               rx_flush;
  logic       [N_LINE_PORTS-1:0][RX_LOST_W-1:0] rx_lost;
  logic       [2*N_LINE_PORTS-1:0]             txl_valid;
  lane_word_t [2*N_LINE_PORTS-1:0]             txl_word;
  logic       [2*N_LINE_PORTS-1:0]             txl_ready;
  logic       [2*N_LINE_PORTS-1:0][TX_SPACE_W-1:0] txl_space;
  logic       [N_LINE_PORTS-1:0]               tx_active;
  logic       [N_LINE_PORTS-1:0]               tx_flush;
  logic       [N_LINE_PORTS-1:0]               tx_written_valid;
  logic       [N_LINE_PORTS-1:0][1:0][3:0]     tx_written;
  logic       [N_LINE_PORTS-1:0][1:0][7:0]     tx_sent;
  logic       [N_LINE_PORTS-1:0]               txrec_valid;
  tx_record_t [N_LINE_PORTS-1:0]               txrec;
  logic       [N_LINE_PORTS-1:0]               txrec_ready;
  logic       [N_LINE_PORTS-1:0][CELL_W:0]     port_use;
  logic       [N_LINE_PORTS-1:0]               port_irq_error;
  logic       [N_LINE_PORTS-1:0]               mm_hold;
  gate_gen_t  [N_LINE_PORTS-1:0]               gate_generation;
  logic       [N_LINE_PORTS-1:0]               preempt_active;
  logic       [N_LINE_PORTS-1:0]               port_irq_merge;

  for (genvar p = 0; p < N_LINE_PORTS; p++) begin : g_port
    localparam bit IS_XGMII = (p >= N_GMII);
    localparam int unsigned XG_INDEX = IS_XGMII ? p - N_GMII : 0;
    localparam int unsigned GM_INDEX = IS_XGMII ? 0 : p;

    logic rx_clk;
    logic rx_rst_raw_n;
    logic tx_clk;
    logic tx_rst_raw_n;
    logic rx_rst_n;
    logic tx_rst_n;
    logic [7:0] gmii_rxd;
    logic gmii_rx_dv;
    logic gmii_rx_er;
    logic [63:0] xgmii_rxd;
    logic [7:0] xgmii_rxc;
    // Each port drives the outputs of both widths, and only one set is used.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [7:0] gmii_txd;
    logic gmii_tx_en;
    logic gmii_tx_er;
    logic [63:0] xgmii_txd;
    logic [7:0] xgmii_txc;
    /* verilator lint_on UNUSEDSIGNAL */

    if (IS_XGMII) begin : g_xgmii
      assign rx_clk       = xgmii_rx_clk_i[XG_INDEX];
      assign rx_rst_raw_n = xgmii_rx_rst_ni[XG_INDEX];
      assign tx_clk       = xgmii_tx_clk_i;
      assign tx_rst_raw_n = xgmii_tx_rst_ni[XG_INDEX];
      assign gmii_rxd     = '0;
      assign gmii_rx_dv   = 1'b0;
      assign gmii_rx_er   = 1'b0;
      assign xgmii_rxd    = xgmii_rxd_i[XG_INDEX];
      assign xgmii_rxc    = xgmii_rxc_i[XG_INDEX];
      assign xgmii_txd_o[XG_INDEX] = xgmii_txd;
      assign xgmii_txc_o[XG_INDEX] = xgmii_txc;
    end else begin : g_gmii
      assign rx_clk       = gmii_rx_clk_i[GM_INDEX];
      assign rx_rst_raw_n = gmii_rx_rst_ni[GM_INDEX];
      assign tx_clk       = gmii_tx_clk_i;
      assign tx_rst_raw_n = gmii_tx_rst_ni[GM_INDEX];
      assign gmii_rxd     = gmii_rxd_i[GM_INDEX];
      assign gmii_rx_dv   = gmii_rx_dv_i[GM_INDEX];
      assign gmii_rx_er   = gmii_rx_er_i[GM_INDEX];
      assign xgmii_rxd    = '0;
      assign xgmii_rxc    = '0;
      assign gmii_txd_o[GM_INDEX]   = gmii_txd;
      assign gmii_tx_en_o[GM_INDEX] = gmii_tx_en;
      assign gmii_tx_er_o[GM_INDEX] = gmii_tx_er;
    end

    mtn_reset_sync u_rx_reset_sync (
      .clk_i (rx_clk),
      .rst_ni(rx_rst_raw_n),
      .rst_no(rx_rst_n)
    );

    mtn_reset_sync u_tx_reset_sync (
      .clk_i (tx_clk),
      .rst_ni(tx_rst_raw_n),
      .rst_no(tx_rst_n)
    );

    mtn_port #(
      .XGMII        (IS_XGMII),
      .TX_FIFO_DEPTH(TX_FIFO_DEPTH)
    ) u_port (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .core_ready_i (core_ready_q),
      .reg_req_i    (port_req[p]),
      .reg_rsp_o    (port_rsp[p]),
      .time_bcast_i (time_bcast),
      .buffer_use_i (port_use[p]),
      .irq_error_o  (port_irq_error[p]),
      .mm_hold_i    (mm_hold[p]),
      .gate_generation_i(gate_generation[p]),
      .preempt_active_o(preempt_active[p]),
      .irq_merge_o  (port_irq_merge[p]),
      .rx_valid_o   (lane_valid[2*p+:2]),
      .rx_word_o    (lane_word[2*p+:2]),
      .rx_ready_i   (lane_ready[2*p+:2]),
      .rx_flush_o   (rx_flush[p]),
      .rx_lost_o    (rx_lost[p]),
      .tx_valid_i   (txl_valid[2*p+:2]),
      .tx_word_i    (txl_word[2*p+:2]),
      .tx_ready_o   (txl_ready[2*p+:2]),
      .tx_space_o   (txl_space[2*p+:2]),
      .tx_active_o  (tx_active[p]),
      .tx_flush_o   (tx_flush[p]),
      .tx_written_valid_o(tx_written_valid[p]),
      .tx_written_o (tx_written[p]),
      .tx_sent_o    (tx_sent[p]),
      .txrec_valid_o(txrec_valid[p]),
      .txrec_o      (txrec[p]),
      .txrec_ready_i(txrec_ready[p]),
      .rx_clk_i     (rx_clk),
      .rx_rst_ni    (rx_rst_n),
      .gmii_rxd_i   (gmii_rxd),
      .gmii_rx_dv_i (gmii_rx_dv),
      .gmii_rx_er_i (gmii_rx_er),
      .xgmii_rxd_i  (xgmii_rxd),
      .xgmii_rxc_i  (xgmii_rxc),
      .tx_clk_i     (tx_clk),
      .tx_rst_ni    (tx_rst_n),
      .gmii_txd_o   (gmii_txd),
      .gmii_tx_en_o (gmii_tx_en),
      .gmii_tx_er_o (gmii_tx_er),
      .xgmii_txd_o  (xgmii_txd),
      .xgmii_txc_o  (xgmii_txc)
    );
  end

  // The drive bridge has no XGMII port: its unused outputs are held idle
  if (N_XGMII == 0) begin : g_no_xgmii
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_xgmii_inputs;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_xgmii_inputs = ^{xgmii_rx_clk_i, xgmii_rx_rst_ni, xgmii_rxd_i, xgmii_rxc_i,
                                   xgmii_tx_clk_i, xgmii_tx_rst_ni};
    assign xgmii_txd_o = {N_XG{64'h0707_0707_0707_0707}};
    assign xgmii_txc_o = {N_XG{8'hff}};
  end

  // FORWARDING PIPELINE
  logic       hdr_valid;
  hdr_req_t   hdr;
  logic       dec_valid;
  decision_t  dec;
  logic       learn_valid;
  learn_req_t learn;
  logic       irq_learn_drop;

  mtn_fwd_pipeline #(
    .N_LINE_PORTS (N_LINE_PORTS),
    .N_STREAMS    (N_STREAMS),
    .N_STREAM_SETS(N_STREAM_SETS)
  ) u_fwd (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .hdr_valid_i     (hdr_valid),
    .hdr_i           (hdr),
    .dec_valid_o     (dec_valid),
    .dec_o           (dec),
    .learn_valid_i   (learn_valid),
    .learn_i         (learn),
    .tbl_req_i       (tbl_req[TBL_UNIT_FWD]),
    .tbl_rsp_o       (tbl_rsp[TBL_UNIT_FWD]),
    .reg_req_i       (unit_req[REGION_FWD]),
    .reg_rsp_o       (unit_rsp[REGION_FWD]),
    .init_done_o     (fwd_init_done),
    .irq_learn_drop_o(irq_learn_drop)
  );

  // STORE: WRITE SIDE, BUFFER, COMMIT
  logic        enq_valid;
  enqueue_t    enq;
  logic        rd_slot;
  logic        rd_req_valid;
  cell_t       rd_req_cell;
  lane_t       rd_req_lane;
  logic        rd_word_valid;
  logic [WORD_W-1:0] rd_word;
  lane_t       rd_word_lane;
  logic [1:0]  rd_word_index;
  cell_t       rd_next;
  logic        rel_valid;
  release_t    rel;
  logic        ingress_sev_valid;
  stat_event_t ingress_sev;
  logic        egress_sev_valid;
  stat_event_t egress_sev;
  logic        egress_sev_ready;
  logic        rx_tsev_valid;
  ts_event_t   rx_tsev;
  logic        tx_tsev_valid;
  ts_event_t   tx_tsev;

  // POLICING AND REPLICATION REGIONS
  localparam int unsigned N_STREAM_GATES = (N_STREAMS > DB_STREAMS) ? 32 : 8;
  localparam int unsigned N_METERS = (N_STREAMS > DB_STREAMS) ? 256 : 32;

  reg_req_t frer_reg_req;
  reg_rsp_t frer_reg_rsp;
  reg_req_t psfp_reg_req;
  reg_rsp_t psfp_reg_rsp;
  logic     irq_frer_latent;
  logic     irq_psfp;

  assign frer_reg_req          = unit_req[REGION_FRER];
  assign unit_rsp[REGION_FRER] = frer_reg_rsp;
  assign psfp_reg_req          = unit_req[REGION_PSFP];
  assign unit_rsp[REGION_PSFP] = psfp_reg_rsp;

  mtn_store #(
    .N_LINE_PORTS  (N_LINE_PORTS),
    .N_GMII        (N_GMII),
    .N_LANES       (N_LANES),
    .N_CELLS       (N_CELLS),
    .N_QENTRIES    (N_QENTRIES),
    .N_STREAMS     (N_STREAMS),
    .N_STREAM_GATES(N_STREAM_GATES),
    .N_METERS      (N_METERS)
  ) u_store (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .now_i          (now),
    .time_bcast_i   (time_bcast),
    .lane_valid_i   (lane_valid),
    .lane_word_i    (lane_word),
    .lane_ready_o   (lane_ready),
    .rx_flush_i     (rx_flush),
    .rx_lost_i      (rx_lost),
    .hdr_valid_o    (hdr_valid),
    .hdr_o          (hdr),
    .dec_valid_i    (dec_valid),
    .dec_i          (dec),
    .learn_valid_o  (learn_valid),
    .learn_o        (learn),
    .enq_valid_o    (enq_valid),
    .enq_o          (enq),
    .rd_slot_o      (rd_slot),
    .rd_req_valid_i (rd_req_valid),
    .rd_req_cell_i  (rd_req_cell),
    .rd_req_lane_i  (rd_req_lane),
    .rd_word_valid_o(rd_word_valid),
    .rd_word_o      (rd_word),
    .rd_word_lane_o (rd_word_lane),
    .rd_word_index_o(rd_word_index),
    .rd_next_o      (rd_next),
    .rel_valid_i    (rel_valid),
    .rel_i          (rel),
    .sev_valid_o    (ingress_sev_valid),
    .sev_o          (ingress_sev),
    .tsev_valid_o   (rx_tsev_valid),
    .tsev_o         (rx_tsev),
    .port_use_o     (port_use),
    .tbl_req_i      (tbl_req[TBL_UNIT_STORE]),
    .tbl_rsp_o      (tbl_rsp[TBL_UNIT_STORE]),
    .reg_req_i      (unit_req[REGION_BUF]),
    .reg_rsp_o      (unit_rsp[REGION_BUF]),
    .frer_reg_req_i (frer_reg_req),
    .frer_reg_rsp_o (frer_reg_rsp),
    .psfp_reg_req_i (psfp_reg_req),
    .psfp_reg_rsp_o (psfp_reg_rsp),
    .sched_o        (sched_classes),
    .init_done_o    (store_init_done),
    .irq_frer_latent_o(irq_frer_latent),
    .irq_psfp_o     (irq_psfp)
  );

  // EGRESS: QUEUES, SCHEDULER, READ ENGINE, HOST PORT
  reg_req_t gate_reg_req;
  reg_rsp_t gate_reg_rsp;
  logic     irq_gate_change;

  assign gate_reg_req          = unit_req[REGION_GATE];
  assign unit_rsp[REGION_GATE] = gate_reg_rsp;

  mtn_egress #(
    .N_LINE_PORTS(N_LINE_PORTS),
    .N_LANES     (N_LANES),
    .N_QENTRIES  (N_QENTRIES),
    .N_GMII      (N_GMII)
  ) u_egress (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .core_ready_i   (core_ready_q),
    .now_i          (now),
    .time_bcast_i   (time_bcast),
    .enq_valid_i    (enq_valid),
    .enq_i          (enq),
    .rd_slot_i      (rd_slot),
    .rd_req_valid_o (rd_req_valid),
    .rd_req_cell_o  (rd_req_cell),
    .rd_req_lane_o  (rd_req_lane),
    .rd_word_valid_i(rd_word_valid),
    .rd_word_i      (rd_word),
    .rd_word_lane_i (rd_word_lane),
    .rd_word_index_i(rd_word_index),
    .rd_next_i      (rd_next),
    .rel_valid_o    (rel_valid),
    .rel_o          (rel),
    .txl_valid_o    (txl_valid),
    .txl_word_o     (txl_word),
    .txl_ready_i    (txl_ready),
    .txl_space_i    (txl_space),
    .tx_active_i    (tx_active),
    .preempt_active_i(preempt_active),
    .mm_hold_o      (mm_hold),
    .gate_generation_o(gate_generation),
    .gate_status_i  ('0),
    .tx_flush_i     (tx_flush),
    .tx_written_valid_i(tx_written_valid),
    .tx_written_i   (tx_written),
    .tx_sent_i      (tx_sent),
    .txrec_valid_i  (txrec_valid),
    .txrec_i        (txrec),
    .txrec_ready_o  (txrec_ready),
    .s_axis_tdata_i (s_axis_tdata_i),
    .s_axis_tkeep_i (s_axis_tkeep_i),
    .s_axis_tvalid_i(s_axis_tvalid_i),
    .s_axis_tlast_i (s_axis_tlast_i),
    .s_axis_tready_o(s_axis_tready_o),
    .m_axis_tdata_o (m_axis_tdata_o),
    .m_axis_tkeep_o (m_axis_tkeep_o),
    .m_axis_tvalid_o(m_axis_tvalid_o),
    .m_axis_tlast_o (m_axis_tlast_o),
    .m_axis_tready_i(m_axis_tready_i),
    .host_valid_o   (lane_valid[HOST_LANE]),
    .host_word_o    (lane_word[HOST_LANE]),
    .host_ready_i   (lane_ready[HOST_LANE]),
    .sev_valid_o    (egress_sev_valid),
    .sev_o          (egress_sev),
    .sev_ready_i    (egress_sev_ready),
    .tsev_valid_o   (tx_tsev_valid),
    .tsev_o         (tx_tsev),
    .tbl_req_i      (tbl_req[TBL_UNIT_EGR]),
    .tbl_rsp_o      (tbl_rsp[TBL_UNIT_EGR]),
    .reg_req_i      (unit_req[REGION_EGR]),
    .reg_rsp_o      (unit_rsp[REGION_EGR]),
    .gate_reg_req_i (gate_reg_req),
    .gate_reg_rsp_o (gate_reg_rsp),
    .irq_gate_change_o(irq_gate_change),
    .sched_classes_i(sched_classes),
    .init_done_o    (egress_init_done)
  );

  // HOST TIMESTAMP FIFO
  logic irq_tsfifo;
  logic irq_tsfifo_overflow;

  mtn_ts_fifo u_ts_fifo (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .rx_valid_i     (rx_tsev_valid),
    .rx_event_i     (rx_tsev),
    .tx_valid_i     (tx_tsev_valid),
    .tx_event_i     (tx_tsev),
    .reg_req_i      (unit_req[REGION_TSFIFO]),
    .reg_rsp_o      (unit_rsp[REGION_TSFIFO]),
    .irq_not_empty_o(irq_tsfifo),
    .irq_overflow_o (irq_tsfifo_overflow)
  );

  // STATISTICS
  logic irq_snapshot;

  mtn_stats #(
    .N_LINE_PORTS(N_LINE_PORTS),
    .N_STREAMS   (N_STREAMS)
  ) u_stats (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .now_i         (now),
    .iev_valid_i   (ingress_sev_valid),
    .iev_i         (ingress_sev),
    .eev_valid_i   (egress_sev_valid),
    .eev_i         (egress_sev),
    .eev_ready_o   (egress_sev_ready),
    .tbl_req_i     (tbl_req[TBL_UNIT_STATS]),
    .tbl_rsp_o     (tbl_rsp[TBL_UNIT_STATS]),
    .reg_req_i     (unit_req[REGION_STATS]),
    .reg_rsp_o     (unit_rsp[REGION_STATS]),
    .irq_snapshot_o(irq_snapshot),
    .init_done_o   (stats_init_done)
  );

  // REGISTERS AND INTERRUPTS
  always_comb begin
    irq_src                    = '0;
    irq_src[IRQ_TSFIFO]        = irq_tsfifo;
    irq_src[IRQ_TSFIFO_OVF]    = irq_tsfifo_overflow;
    irq_src[IRQ_CAPTURE0]      = irq_capture[0];
    irq_src[IRQ_CAPTURE1]      = irq_capture[1];
    irq_src[IRQ_PPS]           = irq_pps;
    irq_src[IRQ_SNAPSHOT_DONE] = irq_snapshot;
    irq_src[IRQ_LEARN_DROP]    = irq_learn_drop;
    irq_src[IRQ_CORE_READY]    = core_ready_q;
    irq_src[IRQ_PORT_ERROR]    = |port_irq_error;
    irq_src[IRQ_MAC_MERGE]     = |port_irq_merge;
    irq_src[IRQ_GATE_CHANGE]   = irq_gate_change;
    irq_src[IRQ_FRER_LATENT]   = irq_frer_latent;
    irq_src[IRQ_PSFP]          = irq_psfp;
  end

  mtn_regs #(
    .N_LINE_PORTS(N_LINE_PORTS),
    .VARIANT     (VARIANT)
  ) u_regs (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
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
    .unit_req_o      (unit_req),
    .unit_rsp_i      (unit_rsp),
    .port_req_o      (port_req),
    .port_rsp_i      (port_rsp),
    .tbl_req_o       (tbl_req),
    .tbl_rsp_i       (tbl_rsp),
    .core_ready_i    (core_ready_q),
    .irq_src_i       (irq_src),
    .irq_o           (irq_o)
  );

  // ASSERTIONS
  `MTN_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_n)
  `MTN_ASSERT_KNOWN(a_axis_tready_known, s_axis_tready_o, clk_i, rst_n)
  `MTN_ASSERT(a_no_axis_before_ready, !core_ready_q |-> !s_axis_tready_o, clk_i, rst_n)

endmodule
