// MAC transmit: express and preemptable MACs, PAUSE frames, MAC merge and tx records.

`include "mtn_assert.svh"

module mtn_mac_tx
  import mtn_pkg::*;
  import mtn_mac_pkg::*;
#(
    parameter bit XGMII = 1'b0,
    parameter int unsigned RECORD_DEPTH = 16,
    localparam int unsigned RECORD_SPACE_W = $clog2(RECORD_DEPTH) + 1
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input ptp_time_t time_i,
    input tx_config_t config_i,
    input logic congested_i,
    input logic pause_received_valid_i,
    input logic [15:0] pause_received_quanta_i,
    input logic local_fault_i,
    input logic remote_fault_i,
    input logic time_valid_i,  // no egress timestamp before the replica runs
    input logic core_alive_i,  // core side in service, lanes flushed since it left
    // MAC merge
    input logic hold_i,  // synchronized hold request of the scheduler
    input gate_gen_t gate_generation_i,
    input mm_rx_verify_t rx_verify_i,  // pulses, already in this domain
    output mm_status_t merge_status_o,
    // tx lane FIFOs, index 0 express
    input logic [1:0] lane_valid_i,
    input tx_lane_word_t [1:0] lane_word_i,
    input tx_side_t [1:0] lane_side_i,  // with the second word of a copy
    output logic [1:0] lane_ready_o,
    // tx records
    output logic record_valid_o,
    output tx_record_t record_o,
    input logic record_ready_i,
    input logic [RECORD_SPACE_W-1:0] record_space_i,
    // pins
    output logic [7:0] gmii_txd_o,
    output logic gmii_tx_en_o,
    output logic gmii_tx_er_o,
    output logic [63:0] xgmii_txd_o,
    output logic [7:0] xgmii_txc_o,
    // counters and status
    output logic [TX_EVENTS-1:0] events_o,
    output logic [15:0] octets_o,
    output logic paused_o
);

  localparam int unsigned CYCLES_PER_QUANTUM = XGMII ? 8 : 64;
  localparam int unsigned CYCLES_PER_MS = XGMII ? 156_250 : 125_000;
  // Frames between lane choice and record: editor, framer register, wire
  localparam int unsigned FRAMES_IN_FLIGHT = 4;
  localparam int unsigned PAUSE_WORDS = 4;

  // PAUSE TIMERS
  logic        pause_hold;
  logic        pause_request;
  logic [15:0] pause_quanta;
  logic        pause_taken;
  logic        pause_started;

  mtn_pause #(
      .CYCLES_PER_QUANTUM(CYCLES_PER_QUANTUM)
  ) u_pause (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (config_i.pause_enable),
      .xoff_quanta_i    (config_i.xoff_quanta),
      .received_valid_i (pause_received_valid_i),
      .received_quanta_i(pause_received_quanta_i),
      .congested_i      (congested_i),
      .hold_o           (pause_hold),
      .request_o        (pause_request),
      .request_quanta_o (pause_quanta),
      .request_taken_i  (pause_taken),
      .request_started_i(pause_started),
      .flush_i          (!core_alive_i)
  );

  assign paused_o = pause_hold;

  // PAUSE FRAME WORDS
  logic          [ 1:0] pause_index_q;
  logic          [15:0] pause_quanta_q;
  tx_lane_word_t        pause_word;
  tx_side_t             pause_side;

  always_comb begin
    pause_side = '0;
    pause_side.edit.length = LEN_W'(MIN_WIRE_BYTES - 4);
  end

  always_comb begin
    pause_word            = '0;
    pause_word.sof        = (pause_index_q == 2'd0);
    pause_word.eof        = (pause_index_q == 2'(PAUSE_WORDS - 1));
    pause_word.last_bytes = 4'(MIN_WIRE_BYTES - 4 - 1);
    unique case (pause_index_q)
      2'd0: begin
        pause_word.data = {
          wire_order16(PAUSE_OPCODE),
          wire_order16(MAC_CONTROL_TYPE),
          wire_order48(config_i.source_mac),
          wire_order48(PAUSE_ADDRESS)
        };
      end
      2'd1: pause_word.data = 128'(wire_order16(pause_quanta_q));
      default: ;
    endcase
  end

  // EXPRESS MAC INPUT
  // PAUSE frames share the express MAC and go ahead of the next copy.
  logic          locked_q;
  logic          pause_source_q;
  logic          pause_source;
  logic          express_valid;
  tx_lane_word_t express_word;
  tx_side_t      express_side;
  logic          express_editor_ready;
  logic          express_take;
  logic          data_allowed;

  assign data_allowed = !pause_hold && (record_space_i >= RECORD_SPACE_W'(FRAMES_IN_FLIGHT))
      && !local_fault_i && !remote_fault_i && time_valid_i && core_alive_i;

  always_comb begin
    pause_source = locked_q ? pause_source_q : pause_request;
    if (pause_source) begin
      express_valid = core_alive_i && (locked_q || pause_request);
      express_word  = pause_word;
      express_side  = pause_side;
    end else begin
      express_valid = lane_valid_i[0] && core_alive_i && (locked_q || data_allowed);
      express_word  = lane_word_i[0];
      express_side  = lane_side_i[0];
    end
  end

  assign express_take    = express_valid && express_editor_ready;
  assign lane_ready_o[0] = express_take && !pause_source;
  assign pause_taken     = express_take && pause_source && !locked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q       <= 1'b0;
      pause_source_q <= 1'b0;
      pause_index_q  <= '0;
      pause_quanta_q <= '0;
    end else if (!core_alive_i) begin
      // The frame being taken is given up, and the editor and framer end it
      locked_q      <= 1'b0;
      pause_index_q <= '0;
    end else begin
      if (express_take) begin
        locked_q       <= !express_word.eof;
        pause_source_q <= pause_source;
      end
      // Quanta are latched with word 0, because a newer request may replace them
      if (pause_taken) begin
        pause_quanta_q <= pause_quanta;
      end
      if (express_take && pause_source) begin
        pause_index_q <= pause_word.eof ? 2'd0 : pause_index_q + 1'b1;
      end
    end
  end

  // PREEMPTABLE MAC INPUT
  logic preempt_locked_q;
  logic preempt_valid;
  logic preempt_editor_ready;

  assign preempt_valid   = lane_valid_i[1] && core_alive_i && (preempt_locked_q || data_allowed);
  assign lane_ready_o[1] = preempt_valid && preempt_editor_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preempt_locked_q <= 1'b0;
    end else if (!core_alive_i) begin
      preempt_locked_q <= 1'b0;
    end else if (lane_ready_o[1]) begin
      preempt_locked_q <= !lane_word_i[1].eof;
    end
  end

  // TAG EDITS
  logic          [1:0]            edited_valid;
  tx_word_t      [1:0]            edited_word;
  logic          [1:0]            edited_ready;
  // verilator lint_off UNUSEDSIGNAL
  // Express frames are never cut, so their length is not needed.
  logic          [1:0][LEN_W-1:0] edited_length;
  // verilator lint_on UNUSEDSIGNAL
  latest_start_t [1:0]            edited_latest;

  mtn_tag_editor u_express_editor (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (!core_alive_i),
      .in_valid_i   (express_valid),
      .in_word_i    (express_word),
      .in_side_i    (express_side),
      .in_preempt_i (1'b0),
      .in_internal_i(pause_source),
      .in_ready_o   (express_editor_ready),
      .out_valid_o  (edited_valid[0]),
      .out_word_o   (edited_word[0]),
      .out_length_o (edited_length[0]),
      .out_latest_o (edited_latest[0]),
      .out_ready_i  (edited_ready[0])
  );

  mtn_tag_editor u_preempt_editor (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (!core_alive_i),
      .in_valid_i   (preempt_valid),
      .in_word_i    (lane_word_i[1]),
      .in_side_i    (lane_side_i[1]),
      .in_preempt_i (1'b1),
      .in_internal_i(1'b0),
      .in_ready_o   (preempt_editor_ready),
      .out_valid_o  (edited_valid[1]),
      .out_word_o   (edited_word[1]),
      .out_length_o (edited_length[1]),
      .out_latest_o (edited_latest[1]),
      .out_ready_i  (edited_ready[1])
  );

  // VERIFY AND STATUS
  logic link_ok;
  logic verify_request;
  logic verify_taken;
  logic respond_request;
  logic respond_taken;
  logic active;
  logic hold_active;
  logic hold_q;

  // GMII has no link indication, so only a tx reset or a new setting restarts
  // the handshake there.
  assign link_ok = !local_fault_i && !remote_fault_i;

  mtn_mm_verify #(
      .CYCLES_PER_MS(CYCLES_PER_MS)
  ) u_verify (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .config_i         (config_i.merge),
      .link_ok_i        (link_ok),
      .received_i       (rx_verify_i),
      .verify_request_o (verify_request),
      .verify_taken_i   (verify_taken),
      .respond_request_o(respond_request),
      .respond_taken_i  (respond_taken),
      .status_o         (merge_status_o)
  );

  assign active      = merge_status_o.active;
  assign hold_active = hold_i && active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold_i;
    end
  end

  // FRAMER
  logic     done_valid;
  tx_done_t done;
  logic     done_late;
  logic     fragment;
  logic     start_allowed;

  assign start_allowed = data_allowed;

  if (XGMII) begin : g_xgmii
    mtn_xgmii_tx u_framer (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .time_i           (time_i),
        .flush_i          (!core_alive_i),
        .local_fault_i    (local_fault_i),
        .remote_fault_i   (remote_fault_i),
        .start_allowed_i  (start_allowed),
        .active_i         (active),
        .hold_i           (hold_active),
        .add_frag_size_i  (config_i.merge.add_frag_size),
        .verify_request_i (verify_request),
        .verify_taken_o   (verify_taken),
        .respond_request_i(respond_request),
        .respond_taken_o  (respond_taken),
        .word_valid_i     (edited_valid),
        .word_i           (edited_word),
        .preempt_length_i (edited_length[1]),
        .latest_i         (edited_latest),
        .generation_i     (gate_generation_i),
        .word_ready_o     (edited_ready),
        .txd_o            (xgmii_txd_o),
        .txc_o            (xgmii_txc_o),
        .done_valid_o     (done_valid),
        .done_o           (done),
        .done_late_o      (done_late),
        .fragment_o       (fragment),
        .internal_start_o (pause_started)
    );
    assign gmii_txd_o   = '0;
    assign gmii_tx_en_o = 1'b0;
    assign gmii_tx_er_o = 1'b0;
  end else begin : g_gmii
    mtn_gmii_tx u_framer (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .time_i           (time_i),
        .flush_i          (!core_alive_i),
        .start_allowed_i  (start_allowed),
        .active_i         (active),
        .hold_i           (hold_active),
        .add_frag_size_i  (config_i.merge.add_frag_size),
        .verify_request_i (verify_request),
        .verify_taken_o   (verify_taken),
        .respond_request_i(respond_request),
        .respond_taken_o  (respond_taken),
        .word_valid_i     (edited_valid),
        .word_i           (edited_word),
        .preempt_length_i (edited_length[1]),
        .latest_i         (edited_latest),
        .generation_i     (gate_generation_i),
        .word_ready_o     (edited_ready),
        .txd_o            (gmii_txd_o),
        .tx_en_o          (gmii_tx_en_o),
        .tx_er_o          (gmii_tx_er_o),
        .done_valid_o     (done_valid),
        .done_o           (done),
        .done_late_o      (done_late),
        .fragment_o       (fragment),
        .internal_start_o (pause_started)
    );
    assign xgmii_txd_o = {8{8'h07}};
    assign xgmii_txc_o = 8'hFF;
  end

  // RECORDS AND COUNTERS
  // Copies taken before the core side went out of service are forgotten by
  // the core, so they return no record.
  assign record_valid_o = done_valid && !done.internal && !done.flushed && core_alive_i;
  assign record_o = '{
          preempt: done.preempt,
          sent: done.sent,
          late: done_late,
          egress_ts: done.egress_ts,
          frag_end: done.frag_end
      };

  always_comb begin
    events_o = '0;
    events_o[TX_EV_GOOD] = done_valid && done.sent;
    events_o[TX_EV_PAUSE] = done_valid && done.sent && done.internal;
    events_o[TX_EV_UNDERRUN] = done_valid && !done.sent && !done_late;
    events_o[TX_EV_LATE] = done_valid && done_late;
    events_o[TX_EV_FRAGMENT] = fragment;
    events_o[TX_EV_HOLD] = hold_i && !hold_q && active;
  end

  assign octets_o = (done_valid && done.sent) ? 16'(done.octets) : '0;

  `MTN_ASSERT_NEVER(RecordLost, record_valid_o && !record_ready_i, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(HeadlessLane, !locked_q && express_take && !express_word.sof, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(HeadlessPreemptLane,
                    !preempt_locked_q && lane_ready_o[1] && !lane_word_i[1].sof, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(LateAndSent, done_valid && done_late && done.sent, clk_i, rst_ni)

endmodule
