// One line port: MAC receive and transmit, lane FIFOs, registers and counters.

`include "mtn_assert.svh"

module mtn_port
  import mtn_pkg::*;
  import mtn_mac_pkg::*;
#(
    parameter bit XGMII = 1'b0,
    parameter int unsigned RX_FIFO_DEPTH = XGMII ? 8 : 4,
    parameter int unsigned TX_FIFO_DEPTH = 32,
    localparam int unsigned TX_WRITTEN_W = 4,
    localparam int unsigned TX_SENT_DEPTH = 8
) (
    // core domain
    input  logic                                                 clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input  logic                                                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                 core_ready_i,
    input  reg_req_t                                             reg_req_i,
    output reg_rsp_t                                             reg_rsp_o,
    input  time_bcast_t                                          time_bcast_i,
    input  logic        [     CELL_W:0]                          buffer_use_i,
    output logic                                                 irq_error_o,
    input  logic                                                 mm_hold_i,
    input  gate_gen_t                                            gate_generation_i,
    output logic                                                 preempt_active_o,
    output logic                                                 irq_merge_o,
    output logic        [          1:0]                          rx_valid_o,
    output lane_word_t  [          1:0]                          rx_word_o,
    input  logic        [          1:0]                          rx_ready_i,
    output logic                                                 rx_flush_o,
    output logic        [RX_LOST_W-1:0]                          rx_lost_o,
    input  logic        [          1:0]                          tx_valid_i,
    input  lane_word_t  [          1:0]                          tx_word_i,
    output logic        [          1:0]                          tx_ready_o,
    output logic        [          1:0][$clog2(TX_FIFO_DEPTH):0] tx_space_o,
    output logic                                                 tx_active_o,
    output logic                                                 tx_flush_o,
    output logic                                                 txrec_valid_o,
    output tx_record_t                                           txrec_o,
    input  logic                                                 txrec_ready_i,
    output logic                                                 tx_written_valid_o,
    output logic        [          1:0][       TX_WRITTEN_W-1:0] tx_written_o,
    output logic        [          1:0][      TX_SENT_DEPTH-1:0] tx_sent_o,
    // line side
    input  logic                                                 rx_clk_i,
    input  logic                                                 rx_rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only the interface that XGMII selects is read.
    input  logic        [          7:0]                          gmii_rxd_i,
    input  logic                                                 gmii_rx_dv_i,
    input  logic                                                 gmii_rx_er_i,
    input  logic        [         63:0]                          xgmii_rxd_i,
    input  logic        [          7:0]                          xgmii_rxc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                 tx_clk_i,
    input  logic                                                 tx_rst_ni,
    output logic        [          7:0]                          gmii_txd_o,
    output logic                                                 gmii_tx_en_o,
    output logic                                                 gmii_tx_er_o,
    output logic        [         63:0]                          xgmii_txd_o,
    output logic        [          7:0]                          xgmii_txc_o
);

  localparam int unsigned BYTES = XGMII ? 8 : 1;
  localparam int unsigned PERIOD_NS_Q16 = XGMII ? 419_430 : 524_288;  // 6.4 ns, 8 ns
  localparam int unsigned RECORD_DEPTH = 16;
  localparam int unsigned STEP_W = 8;
  localparam int unsigned OCTET_W = 16;
  localparam int unsigned RX_SPACE_W = $clog2(RX_FIFO_DEPTH) + 1;
  localparam int unsigned RECORD_SPACE_W = $clog2(RECORD_DEPTH) + 1;
  localparam rx_config_t RX_DEFAULTS = '{max_length: LEN_W'(1522), pause_enable: 1'b0};

  // Status outputs of the crossing wrappers that this port does not need are
  // left open.
  // verilator lint_off PINCONNECTEMPTY

  // TIME REPLICAS
  ptp_time_t rx_time;
  ptp_time_t tx_time;
  logic      rx_time_valid;
  logic      tx_time_valid;

  mtn_time_replica #(
      .PERIOD_NS_Q16(PERIOD_NS_Q16)
  ) u_rx_time (
      .core_clk_i (clk_i),
      .core_rst_ni(rst_ni),
      .bcast_i    (time_bcast_i),
      .line_clk_i (rx_clk_i),
      .line_rst_ni(rx_rst_ni),
      .time_o     (rx_time),
      .valid_o    (rx_time_valid)
  );

  mtn_time_replica #(
      .PERIOD_NS_Q16(PERIOD_NS_Q16)
  ) u_tx_time (
      .core_clk_i (clk_i),
      .core_rst_ni(rst_ni),
      .bcast_i    (time_bcast_i),
      .line_clk_i (tx_clk_i),
      .line_rst_ni(tx_rst_ni),
      .time_o     (tx_time),
      .valid_o    (tx_time_valid)
  );

  // SETTINGS AND LEVELS ACROSS DOMAINS
  rx_config_t core_rx_config;
  tx_config_t core_tx_config;
  logic       core_congested;
  rx_config_t rx_config_sync;
  tx_config_t tx_config_sync;
  logic       rx_config_valid;
  logic       tx_config_valid;
  rx_config_t rx_config_q;
  tx_config_t tx_config_q;
  logic       rx_core_ready;
  logic       tx_core_ready;
  logic       tx_congested;

  // Settings are sent again and again, so a line domain that leaves reset
  // picks them up within one transfer.
  mtn_bundle_sync #(
      .WIDTH($bits(rx_config_t))
  ) u_rx_config (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_valid_i(1'b1),
      .src_data_i (core_rx_config),
      .src_ready_o(),
      .dst_clk_i  (rx_clk_i),
      .dst_rst_ni (rx_rst_ni),
      .dst_valid_o(rx_config_valid),
      .dst_data_o (rx_config_sync)
  );

  mtn_bundle_sync #(
      .WIDTH($bits(tx_config_t))
  ) u_tx_config (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_valid_i(1'b1),
      .src_data_i (core_tx_config),
      .src_ready_o(),
      .dst_clk_i  (tx_clk_i),
      .dst_rst_ni (tx_rst_ni),
      .dst_valid_o(tx_config_valid),
      .dst_data_o (tx_config_sync)
  );

  always_ff @(posedge rx_clk_i or negedge rx_rst_ni) begin
    if (!rx_rst_ni) begin
      rx_config_q <= RX_DEFAULTS;
    end else if (rx_config_valid) begin
      rx_config_q <= rx_config_sync;
    end
  end

  always_ff @(posedge tx_clk_i or negedge tx_rst_ni) begin
    if (!tx_rst_ni) begin
      tx_config_q <= '0;
    end else if (tx_config_valid) begin
      tx_config_q <= tx_config_sync;
    end
  end

  mtn_sync_2ff #(
      .WIDTH(1)
  ) u_core_ready_sync (
      .clk_i (rx_clk_i),
      .rst_ni(rx_rst_ni),
      .d_i   (core_ready_i),
      .q_o   (rx_core_ready)
  );

  mtn_sync_2ff #(
      .WIDTH(1)
  ) u_tx_core_ready_sync (
      .clk_i (tx_clk_i),
      .rst_ni(tx_rst_ni),
      .d_i   (core_ready_i),
      .q_o   (tx_core_ready)
  );

  mtn_sync_2ff #(
      .WIDTH(1)
  ) u_congested_sync (
      .clk_i (tx_clk_i),
      .rst_ni(tx_rst_ni),
      .d_i   (core_congested),
      .q_o   (tx_congested)
  );

  // RECEIVE DECODER
  logic               start;
  ts_t                start_ts;
  smd_t               start_smd;
  logic               smd_error;
  logic               beat_valid;
  logic [8*BYTES-1:0] beat_data;
  logic [        3:0] beat_bytes;
  logic               frame_end;
  logic               end_error;
  logic               align_error;
  logic               symbol_error;
  logic               rx_local_fault;
  logic               rx_remote_fault;

  if (XGMII) begin : g_xgmii_rx
    mtn_xgmii_rx u_decoder (
        .clk_i         (rx_clk_i),
        .rst_ni        (rx_rst_ni),
        .time_i        (rx_time),
        .rxd_i         (xgmii_rxd_i),
        .rxc_i         (xgmii_rxc_i),
        .start_o       (start),
        .start_ts_o    (start_ts),
        .start_smd_o   (start_smd),
        .beat_valid_o  (beat_valid),
        .beat_data_o   (beat_data),
        .beat_bytes_o  (beat_bytes),
        .end_o         (frame_end),
        .end_error_o   (end_error),
        .align_error_o (align_error),
        .symbol_error_o(symbol_error),
        .smd_error_o   (smd_error),
        .local_fault_o (rx_local_fault),
        .remote_fault_o(rx_remote_fault)
    );
  end else begin : g_gmii_rx
    mtn_gmii_rx u_decoder (
        .clk_i         (rx_clk_i),
        .rst_ni        (rx_rst_ni),
        .time_i        (rx_time),
        .rxd_i         (gmii_rxd_i),
        .rx_dv_i       (gmii_rx_dv_i),
        .rx_er_i       (gmii_rx_er_i),
        .start_o       (start),
        .start_ts_o    (start_ts),
        .start_smd_o   (start_smd),
        .beat_valid_o  (beat_valid),
        .beat_data_o   (beat_data),
        .beat_bytes_o  (beat_bytes),
        .end_o         (frame_end),
        .end_error_o   (end_error),
        .align_error_o (align_error),
        .symbol_error_o(symbol_error),
        .smd_error_o   (smd_error)
    );
    assign rx_local_fault  = 1'b0;
    assign rx_remote_fault = 1'b0;
  end

  // MAC RECEIVE
  logic                           rx_lane_valid;
  lane_word_t                     rx_lane_word;
  logic                           rx_lane_ready;
  logic          [RX_SPACE_W-1:0] rx_lane_space;
  logic                           rx_lane_active;
  logic                           pause_valid;
  logic          [          15:0] pause_quanta;
  logic          [ RX_EVENTS-1:0] rx_events;
  logic          [ RX_EVENTS-1:0] rx_frame_events;
  logic          [          15:0] rx_octets;
  logic                           rx_preempt_valid;
  lane_word_t                     rx_preempt_word;
  logic                           rx_preempt_ready;
  logic          [RX_SPACE_W-1:0] rx_preempt_space;
  logic                           rx_preempt_active;
  logic          [           1:0] rx_lane_ended;
  logic          [           1:0] rx_lane_unended;
  mm_rx_verify_t                  rx_merge_verify;

  mtn_mac_rx #(
      .BYTES     (BYTES),
      .FIFO_DEPTH(RX_FIFO_DEPTH)
  ) u_mac_rx (
      .clk_i           (rx_clk_i),
      .rst_ni          (rx_rst_ni),
      .config_i        (rx_config_q),
      .core_ready_i    (rx_core_ready && rx_time_valid),
      .start_i         (start),
      .start_ts_i      (start_ts),
      .start_smd_i     (start_smd),
      .beat_valid_i    (beat_valid),
      .beat_data_i     (beat_data),
      .beat_bytes_i    (beat_bytes),
      .end_i           (frame_end),
      .end_error_i     (end_error),
      .smd_error_i     (smd_error),
      .lane_valid_o    (rx_lane_valid),
      .lane_word_o     (rx_lane_word),
      .lane_ready_i    (rx_lane_ready),
      .lane_space_i    (rx_lane_space),
      .lane_active_i   (rx_lane_active),
      .preempt_valid_o (rx_preempt_valid),
      .preempt_word_o  (rx_preempt_word),
      .preempt_ready_i (rx_preempt_ready),
      .preempt_space_i (rx_preempt_space),
      .preempt_active_i(rx_preempt_active),
      .lane_ended_o    (rx_lane_ended),
      .lane_unended_o  (rx_lane_unended),
      .verify_o        (rx_merge_verify),
      .pause_valid_o   (pause_valid),
      .pause_quanta_o  (pause_quanta),
      .events_o        (rx_frame_events),
      .octets_o        (rx_octets)
  );

  always_comb begin
    rx_events = rx_frame_events;
    rx_events[RX_EV_ALIGN] = align_error;
    rx_events[RX_EV_SYMBOL] = rx_frame_events[RX_EV_SYMBOL] || symbol_error;
  end

  // RX LANE CROSSING
  logic [1:0][RX_SPACE_W-1:0] rx_cross_space;
  logic [1:0]                 rx_cross_ready;
  logic [1:0]                 rx_cross_active;

  mtn_rx_crossing #(
      .CROSS_DEPTH(RX_FIFO_DEPTH)
  ) u_rx_crossing (
      .rx_clk_i      (rx_clk_i),
      .rx_rst_ni     (rx_rst_ni),
      .lane_valid_i  ({rx_preempt_valid, rx_lane_valid}),
      .lane_word_i   ({rx_preempt_word, rx_lane_word}),
      .lane_ready_o  (rx_cross_ready),
      .lane_space_o  (rx_cross_space),
      .lane_active_o (rx_cross_active),
      .lane_ended_i  (rx_lane_ended),
      .lane_unended_i(rx_lane_unended),
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rx_valid_o    (rx_valid_o),
      .rx_word_o     (rx_word_o),
      .rx_ready_i    (rx_ready_i),
      .rx_flush_o    (rx_flush_o),
      .rx_lost_o     (rx_lost_o)
  );

  assign {rx_preempt_ready, rx_lane_ready}   = rx_cross_ready;
  assign {rx_preempt_space, rx_lane_space}   = rx_cross_space;
  assign {rx_preempt_active, rx_lane_active} = rx_cross_active;

  // RX LEVELS TO OTHER DOMAINS
  // The fault and in-service decodes can glitch between edges, so every
  // synchronizer takes them from these flops.
  logic [1:0] rx_fault_q;  // remote, local
  logic       rx_lane_active_q;

  always_ff @(posedge rx_clk_i or negedge rx_rst_ni) begin
    if (!rx_rst_ni) begin
      rx_fault_q       <= '0;
      rx_lane_active_q <= 1'b0;
    end else begin
      rx_fault_q       <= {rx_remote_fault, rx_local_fault};
      rx_lane_active_q <= rx_lane_active;
    end
  end

  // RX EVENT SOURCES
  // The received PAUSE and the verify and respond requests are events, so
  // the rx side of their crossings is cleared only while rx and tx are both
  // in reset. An rx reset alone still delivers what had arrived before it.
  logic tx_alive;  // tx out of reset, rx clock
  logic rx_event_rst_n;

  mtn_reset_sync u_tx_reset (
      .clk_i (rx_clk_i),
      .rst_ni(tx_rst_ni),
      .rst_no(tx_alive)
  );

  assign rx_event_rst_n = rx_rst_ni || tx_alive;

  // RECEIVED PAUSE TO THE TRANSMIT SIDE
  logic        pause_pending_q;
  logic [15:0] pause_pending_quanta_q;
  logic        pause_send_ready;
  logic        tx_pause_valid;
  logic [15:0] tx_pause_quanta;

  always_ff @(posedge rx_clk_i or negedge rx_event_rst_n) begin
    if (!rx_event_rst_n) begin
      pause_pending_q        <= 1'b0;
      pause_pending_quanta_q <= '0;
    end else if (pause_valid) begin
      pause_pending_q        <= 1'b1;
      pause_pending_quanta_q <= pause_quanta;
    end else if (pause_send_ready) begin
      pause_pending_q <= 1'b0;
    end
  end

  mtn_bundle_sync #(
      .WIDTH(16)
  ) u_pause_sync (
      .src_clk_i  (rx_clk_i),
      .src_rst_ni (rx_event_rst_n),
      .src_valid_i(pause_pending_q),
      .src_data_i (pause_pending_quanta_q),
      .src_ready_o(pause_send_ready),
      .dst_clk_i  (tx_clk_i),
      .dst_rst_ni (tx_rst_ni),
      .dst_valid_o(tx_pause_valid),
      .dst_data_o (tx_pause_quanta)
  );

  logic tx_local_fault;
  logic tx_remote_fault;

  mtn_sync_2ff #(
      .WIDTH(2)
  ) u_fault_tx_sync (
      .clk_i (tx_clk_i),
      .rst_ni(tx_rst_ni),
      .d_i   (rx_fault_q),
      .q_o   ({tx_remote_fault, tx_local_fault})
  );

  // TX LANES
  logic          [1:0] tx_lane_valid;
  tx_lane_word_t [1:0] tx_lane_word;
  tx_side_t      [1:0] tx_lane_side;
  logic          [1:0] tx_lane_ready;
  logic          [3:0] tx_read_active;
  logic          [3:0] tx_read_flush;

  mtn_tx_lanes #(
      .LANE_DEPTH (TX_FIFO_DEPTH),
      .CROSS_DEPTH(XGMII ? 8 : 4)
  ) u_tx_lanes (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tx_valid_i   (tx_valid_i),
      .tx_word_i    (tx_word_i),
      .tx_ready_o   (tx_ready_o),
      .tx_space_o   (tx_space_o),
      .tx_active_o  (tx_active_o),
      .tx_flush_o   (tx_flush_o),
      .tx_clk_i     (tx_clk_i),
      .tx_rst_ni    (tx_rst_ni),
      .lane_valid_o (tx_lane_valid),
      .lane_word_o  (tx_lane_word),
      .lane_side_o  (tx_lane_side),
      .lane_ready_i (tx_lane_ready),
      .read_active_o(tx_read_active),
      .read_flush_o (tx_read_flush)
  );

  // MAC MERGE ACROSS DOMAINS
  mm_rx_verify_t tx_merge_verify;
  logic          tx_hold;
  mm_status_t    tx_merge_status;
  logic          merge_status_valid;
  mm_status_t    merge_status_sync;
  mm_status_t    merge_status_q;

  mtn_sync_2ff #(
      .WIDTH(1)
  ) u_hold_sync (
      .clk_i (tx_clk_i),
      .rst_ni(tx_rst_ni),
      .d_i   (mm_hold_i),
      .q_o   (tx_hold)
  );

  // GATE GENERATION
  // Sent again and again, so a new generation reaches MAC tx within about
  // two round trips of the crossing.
  gate_gen_t tx_gate_generation;

  mtn_bundle_sync #(
      .WIDTH(GATE_GEN_W)
  ) u_generation_sync (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_valid_i(1'b1),
      .src_data_i (gate_generation_i),
      .src_ready_o(),
      .dst_clk_i  (tx_clk_i),
      .dst_rst_ni (tx_rst_ni),
      .dst_valid_o(),
      .dst_data_o (tx_gate_generation)
  );

  mtn_pulse_sync u_verify_sync (
      .src_clk_i  (rx_clk_i),
      .src_rst_ni (rx_event_rst_n),
      .src_pulse_i(rx_merge_verify.verify),
      .dst_clk_i  (tx_clk_i),
      .dst_rst_ni (tx_rst_ni),
      .dst_pulse_o(tx_merge_verify.verify)
  );

  mtn_pulse_sync u_respond_sync (
      .src_clk_i  (rx_clk_i),
      .src_rst_ni (rx_event_rst_n),
      .src_pulse_i(rx_merge_verify.respond),
      .dst_clk_i  (tx_clk_i),
      .dst_rst_ni (tx_rst_ni),
      .dst_pulse_o(tx_merge_verify.respond)
  );

  // The status is sent again and again, like the settings
  mtn_bundle_sync #(
      .WIDTH($bits(mm_status_t))
  ) u_merge_status_sync (
      .src_clk_i  (tx_clk_i),
      .src_rst_ni (tx_rst_ni),
      .src_valid_i(1'b1),
      .src_data_i (tx_merge_status),
      .src_ready_o(),
      .dst_clk_i  (clk_i),
      .dst_rst_ni (rst_ni),
      .dst_valid_o(merge_status_valid),
      .dst_data_o (merge_status_sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_status_q <= '{verify: VERIFY_INITIAL, active: 1'b0};
    end else if (merge_status_valid) begin
      merge_status_q <= merge_status_sync;
    end
  end

  assign preempt_active_o = merge_status_q.active && tx_active_o;

  // MAC TRANSMIT
  logic                            record_valid;
  tx_record_t                      record;
  logic                            record_ready;
  logic       [RECORD_SPACE_W-1:0] record_space;
  logic       [     TX_EVENTS-1:0] tx_events;
  logic       [              15:0] tx_octets;
  logic                            tx_paused;
  logic                            record_write_active;
  logic                            record_active_q;
  logic       [               3:0] lane_flushed_q;
  logic                            core_alive;

  // CORE SIDE IN SERVICE
  // The record FIFO leaves service within a few tx clocks of a core reset,
  // while the tx lanes may still hold words written before it until their
  // own flush. The MAC stays cut from the record FIFO leaving service until
  // the word and sideband crossings of both lanes have flushed and the core
  // is ready.
  always_ff @(posedge tx_clk_i or negedge tx_rst_ni) begin
    if (!tx_rst_ni) begin
      record_active_q <= 1'b0;
      lane_flushed_q  <= '0;
    end else begin
      record_active_q <= record_write_active;
      if (record_active_q && !record_write_active) begin
        lane_flushed_q <= '0;
      end else begin
        lane_flushed_q <= lane_flushed_q | tx_read_flush;
      end
    end
  end

  assign core_alive = record_write_active && (&lane_flushed_q) && (&tx_read_active) && tx_core_ready;

  mtn_mac_tx #(
      .XGMII       (XGMII),
      .RECORD_DEPTH(RECORD_DEPTH)
  ) u_mac_tx (
      .clk_i                  (tx_clk_i),
      .rst_ni                 (tx_rst_ni),
      .time_i                 (tx_time),
      .config_i               (tx_config_q),
      .congested_i            (tx_congested),
      .pause_received_valid_i (tx_pause_valid),
      .pause_received_quanta_i(tx_pause_quanta),
      .local_fault_i          (tx_local_fault),
      .remote_fault_i         (tx_remote_fault),
      .time_valid_i           (tx_time_valid),
      .core_alive_i           (core_alive),
      .hold_i                 (tx_hold),
      .gate_generation_i      (tx_gate_generation),
      .rx_verify_i            (tx_merge_verify),
      .merge_status_o         (tx_merge_status),
      .lane_valid_i           (tx_lane_valid),
      .lane_word_i            (tx_lane_word),
      .lane_side_i            (tx_lane_side),
      .lane_ready_o           (tx_lane_ready),
      .record_valid_o         (record_valid),
      .record_o               (record),
      .record_ready_i         (record_ready),
      .record_space_i         (record_space),
      .gmii_txd_o             (gmii_txd_o),
      .gmii_tx_en_o           (gmii_tx_en_o),
      .gmii_tx_er_o           (gmii_tx_er_o),
      .xgmii_txd_o            (xgmii_txd_o),
      .xgmii_txc_o            (xgmii_txc_o),
      .events_o               (tx_events),
      .octets_o               (tx_octets),
      .paused_o               (tx_paused)
  );

  // The PAUSE time decode can glitch between edges, like the rx levels
  logic tx_paused_q;

  always_ff @(posedge tx_clk_i or negedge tx_rst_ni) begin
    if (!tx_rst_ni) begin
      tx_paused_q <= 1'b0;
    end else begin
      tx_paused_q <= tx_paused;
    end
  end

  mtn_tx_records #(
      .RECORD_DEPTH(RECORD_DEPTH),
      .WRITTEN_W   (TX_WRITTEN_W),
      .SENT_DEPTH  (TX_SENT_DEPTH)
  ) u_tx_records (
      .tx_clk_i          (tx_clk_i),
      .tx_rst_ni         (tx_rst_ni),
      .record_valid_i    (record_valid),
      .record_i          (record),
      .record_ready_o    (record_ready),
      .record_space_o    (record_space),
      .record_active_o   (record_write_active),
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (tx_flush_o),
      .txrec_valid_o     (txrec_valid_o),
      .txrec_o           (txrec_o),
      .txrec_ready_i     (txrec_ready_i),
      .tx_written_valid_o(tx_written_valid_o),
      .tx_written_o      (tx_written_o),
      .tx_sent_o         (tx_sent_o)
  );

  // COUNTERS
  logic                             rx_step_valid;
  logic [RX_EVENTS-1:0][STEP_W-1:0] rx_steps;
  logic [  OCTET_W+3:0]             rx_octet_step;
  logic                             tx_step_valid;
  logic [TX_EVENTS-1:0][STEP_W-1:0] tx_steps;
  logic [  OCTET_W+3:0]             tx_octet_step;

  mtn_mac_count_link #(
      .EVENTS (RX_EVENTS),
      .STEP_W (STEP_W),
      .OCTET_W(OCTET_W)
  ) u_rx_counts (
      .line_clk_i  (rx_clk_i),
      .line_rst_ni (rx_rst_ni),
      .events_i    (rx_events),
      .octets_i    (rx_octets),
      .core_clk_i  (clk_i),
      .core_rst_ni (rst_ni),
      .step_valid_o(rx_step_valid),
      .steps_o     (rx_steps),
      .octets_o    (rx_octet_step)
  );

  mtn_mac_count_link #(
      .EVENTS (TX_EVENTS),
      .STEP_W (STEP_W),
      .OCTET_W(OCTET_W)
  ) u_tx_counts (
      .line_clk_i  (tx_clk_i),
      .line_rst_ni (tx_rst_ni),
      .events_i    (tx_events),
      .octets_i    (tx_octets),
      .core_clk_i  (clk_i),
      .core_rst_ni (rst_ni),
      .step_valid_o(tx_step_valid),
      .steps_o     (tx_steps),
      .octets_o    (tx_octet_step)
  );

  // Status levels to the core domain
  logic [3:0] core_status;
  logic       rx_in_service;

  mtn_sync_2ff #(
      .WIDTH(4)
  ) u_status_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({tx_paused_q, rx_lane_active_q, rx_fault_q}),
      .q_o   (core_status)
  );

  assign rx_in_service = core_status[2];

  mtn_mac_counters #(
      .STEP_W      (STEP_W),
      .OCTET_STEP_W(OCTET_W + 4)
  ) u_counters (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp_o),
      .buffer_use_i   (buffer_use_i),
      .rx_step_valid_i(rx_step_valid),
      .rx_steps_i     (rx_steps),
      .rx_octets_i    (rx_octet_step),
      .tx_step_valid_i(tx_step_valid),
      .tx_steps_i     (tx_steps),
      .tx_octets_i    (tx_octet_step),
      .status_i       ({core_status[3], tx_active_o, rx_in_service, core_status[1:0]}),
      .rx_config_o    (core_rx_config),
      .tx_config_o    (core_tx_config),
      .mm_status_i    (merge_status_q),
      .congested_o    (core_congested),
      .irq_error_o    (irq_error_o),
      .irq_merge_o    (irq_merge_o)
  );

  // verilator lint_on PINCONNECTEMPTY


endmodule
