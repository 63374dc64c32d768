// Copies on their way to the wire: tx records, port-reset drops and events.

`include "mtn_assert.svh"

module mtn_tx_tracker #(
    parameter int unsigned N_LINE_PORTS = 10,
    parameter int unsigned PENDING_DEPTH = 8,
    localparam int unsigned NUM_PORTS = N_LINE_PORTS + 1,
    localparam int unsigned NUM_TX_LANES = 2 * N_LINE_PORTS + 1,
    localparam int unsigned WIRE_W = 12
) (
    input  logic                                          clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // copies whose first word went to a line lane
    input  logic                                          pend_valid_i,
    input  mtn_pkg::lane_t                                pend_lane_i,
    input  mtn_pkg::copy_t                                pend_copy_i,
    output logic                 [NUM_TX_LANES-1:0]       pending_full_o,
    // tx records
    input  logic                 [N_LINE_PORTS-1:0]       txrec_valid_i,
    input  mtn_pkg::tx_record_t  [N_LINE_PORTS-1:0]       txrec_i,
    output logic                 [N_LINE_PORTS-1:0]       txrec_ready_o,
    input  logic                 [N_LINE_PORTS-1:0]       tx_flush_i,
    output logic                 [N_LINE_PORTS-1:0]       flush_busy_o,
    // aborted copies that never reached a FIFO, taken in the cycle given
    input  logic                                          drop_valid_i,
    input  mtn_pkg::port_t                                drop_port_i,
    input  mtn_pkg::copy_t                                drop_copy_i,
    // host copies sent
    input  logic                                          host_sent_valid_i,
    input  mtn_pkg::copy_t                                host_sent_copy_i,
    input  mtn_pkg::ts_t                                  host_sent_ts_i,
    output logic                                          host_sent_ready_o,
    // selections
    input  logic                                          sel_valid_i,
    input  mtn_pkg::port_t                                sel_port_i,
    input  logic                 [      WIRE_W-1:0]       sel_bytes_i,
    // events
    output logic                                          sev_valid_o,
    output mtn_pkg::stat_event_t                          sev_o,
    output logic                                          tsev_valid_o,
    output mtn_pkg::ts_event_t                            tsev_o,
    // counters
    output logic                 [   NUM_PORTS-1:0][31:0] projection_o,
    output logic                 [   NUM_PORTS-1:0][31:0] sent_count_o,
    output logic                 [   NUM_PORTS-1:0][31:0] drop_count_o
);

  localparam int unsigned NUM_LINE_LANES = 2 * N_LINE_PORTS;
  localparam int unsigned COPY_W = $bits(mtn_pkg::copy_t);
  localparam int unsigned COUNT_W = $clog2(PENDING_DEPTH) + 1;
  localparam int unsigned PORT_INDEX_W = (N_LINE_PORTS > 1) ? $clog2(N_LINE_PORTS) : 1;
  localparam int unsigned MIN_WIRE_BYTES = mtn_pkg::MIN_FRAME_BYTES;
  localparam int unsigned WIRE_OVERHEAD = 24;

  logic                 [        NUM_LINE_LANES-1:0]              pend_push;
  logic                 [        NUM_LINE_LANES-1:0]              pend_pop;
  logic                 [        NUM_LINE_LANES-1:0]              pend_valid;
  logic                 [        NUM_LINE_LANES-1:0]              pend_ready;
  mtn_pkg::copy_t       [        NUM_LINE_LANES-1:0]              pend_head;
  logic                 [        NUM_LINE_LANES-1:0][COUNT_W-1:0] pend_count;

  logic                 [          N_LINE_PORTS-1:0]              flush_q;
  logic                                                           walk_valid;
  logic                 [          PORT_INDEX_W-1:0]              walk_port;
  logic                                                           walk_pop;
  logic                 [$clog2(NUM_LINE_LANES)-1:0]              walk_lane;

  logic                                                           rec_any;
  logic                 [          PORT_INDEX_W-1:0]              rec_port;
  logic                                                           rec_take;
  logic                                                           rec_known;
  logic                                                           rec_tier;
  logic                 [$clog2(NUM_LINE_LANES)-1:0]              rec_lane;

  logic                                                           ev_valid;
  mtn_pkg::stat_event_t                                           ev;
  mtn_pkg::len_t                                                  ev_wire_length;
  logic                                                           ev_ts_valid;
  mtn_pkg::ts_event_t                                             ev_ts;

  function automatic logic [WIRE_W-1:0] wire_bytes_of(mtn_pkg::len_t wire_length);
    mtn_pkg::len_t bytes;
    bytes = wire_length;
    if (bytes < mtn_pkg::len_t'(MIN_WIRE_BYTES)) begin
      bytes = mtn_pkg::len_t'(MIN_WIRE_BYTES);
    end
    return WIRE_W'(bytes + mtn_pkg::len_t'(WIRE_OVERHEAD));
  endfunction

  // PENDING COPIES PER LINE LANE
  for (genvar l = 0; l < NUM_LINE_LANES; l++) begin : g_pending
    assign pend_push[l] = pend_valid_i && (32'(pend_lane_i) == l);

    mtn_sync_fifo #(
        .WIDTH(COPY_W),
        .DEPTH(PENDING_DEPTH)
    ) u_pending (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .flush_i   (1'b0),
        .wr_valid_i(pend_push[l]),
        .wr_data_i (pend_copy_i),
        .wr_ready_o(pend_ready[l]),
        .rd_valid_o(pend_valid[l]),
        .rd_data_o (pend_head[l]),
        .rd_ready_i(pend_pop[l]),
        .count_o   (pend_count[l])
    );

    assign pending_full_o[l] = (pend_count[l] == COUNT_W'(PENDING_DEPTH));
  end

  assign pending_full_o[NUM_TX_LANES-1] = 1'b0;

  // FLUSH WALK
  // After a tx flush every pending copy of the port becomes a port-reset
  // drop, one per cycle when no aborted copy takes the event slot.
  always_comb begin
    walk_valid = 1'b0;
    walk_port  = '0;
    for (int p = N_LINE_PORTS - 1; p >= 0; p--) begin
      if (flush_q[p]) begin
        walk_valid = 1'b1;
        walk_port  = PORT_INDEX_W'(p);
      end
    end
    walk_lane = {walk_port, 1'b0};
    if (!pend_valid[walk_lane]) begin
      walk_lane = {walk_port, 1'b1};
    end
    walk_pop = walk_valid && !drop_valid_i && pend_valid[walk_lane];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= '0;
    end else begin
      for (int p = 0; p < N_LINE_PORTS; p++) begin
        if (tx_flush_i[p]) begin
          flush_q[p] <= 1'b1;
        end else if (walk_valid && (32'(walk_port) == p) && !drop_valid_i &&
                     !pend_valid[2*p] && !pend_valid[2*p+1]) begin
          flush_q[p] <= 1'b0;
        end
      end
    end
  end

  assign flush_busy_o = flush_q;

  // TX RECORDS
  mtn_egr_arbiter #(
      .WIDTH(N_LINE_PORTS),
      .TIERS(1)
  ) u_record_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (txrec_valid_i),
      .advance_i    (rec_take),
      .grant_valid_o(rec_any),
      .grant_index_o(rec_port),
      .grant_tier_o (rec_tier)
  );

  assign rec_take  = rec_any && !drop_valid_i && !walk_pop;
  assign rec_lane  = {rec_port, txrec_i[rec_port].preempt};

  // A record with no pending copy is taken and dropped without an event, so
  // that a stale record can never count against a stream or pop a later copy.
  assign rec_known = rec_take && pend_valid[rec_lane];

  always_comb begin
    txrec_ready_o = '0;
    txrec_ready_o[rec_port] = rec_take;
    pend_pop = '0;
    if (walk_pop) begin
      pend_pop[walk_lane] = 1'b1;
    end
    if (rec_known) begin
      pend_pop[rec_lane] = 1'b1;
    end
  end

  assign host_sent_ready_o = !drop_valid_i && !walk_pop && !rec_take;

  // EVENT SELECT
  // An event takes the stream, timestamps and tag of its copy, not its cells or edits.
  /* verilator lint_off UNUSEDSIGNAL */
  mtn_pkg::copy_t copy;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    copy = '0;
    ev = '0;
    ev_ts = '0;
    ev_ts_valid = 1'b0;
    ev_valid = 1'b1;
    if (drop_valid_i) begin
      copy = drop_copy_i;
      ev.kind = mtn_pkg::STAT_EGRESS_DROP;
      ev.reason = mtn_pkg::DROP_PORT_RESET;
      ev.port = drop_port_i;
      ev.ingress_ts = drop_copy_i.ingress_ts;
    end else if (walk_pop) begin
      copy = pend_head[walk_lane];
      ev.kind = mtn_pkg::STAT_EGRESS_DROP;
      ev.reason = mtn_pkg::DROP_PORT_RESET;
      ev.port = mtn_pkg::port_t'(walk_port);
      ev.ingress_ts = copy.ingress_ts;
    end else if (rec_known) begin
      copy = pend_head[rec_lane];
      ev.port = mtn_pkg::port_t'(rec_port);
      ev.ingress_ts = copy.ingress_ts;
      if (txrec_i[rec_port].sent) begin
        ev.kind = mtn_pkg::STAT_SENT;
        ev.reason = mtn_pkg::DROP_NONE;
        ev.egress_ts = txrec_i[rec_port].egress_ts;
        ev_ts_valid = copy.ts_req;
        ev_ts.egress = 1'b1;
        ev_ts.port = mtn_pkg::port_t'(rec_port);
        ev_ts.host_tagged = 1'b1;
        ev_ts.seq_id_or_tag = 16'(copy.ts_tag);
        ev_ts.ts = txrec_i[rec_port].egress_ts;
      end else begin
        ev.kind   = mtn_pkg::STAT_EGRESS_DROP;
        ev.reason = mtn_pkg::DROP_PORT_RESET;
      end
    end else if (host_sent_valid_i && !rec_take) begin
      copy = host_sent_copy_i;
      ev.kind = mtn_pkg::STAT_SENT;
      ev.reason = mtn_pkg::DROP_NONE;
      ev.port = mtn_pkg::port_t'(N_LINE_PORTS);
      ev.ingress_ts = host_sent_copy_i.ingress_ts;
      ev.egress_ts = host_sent_ts_i;
    end else begin
      ev_valid = 1'b0;
    end
    ev.stream_valid = copy.stream_valid;
    ev.stream = copy.stream;
    ev_wire_length = copy.wire_length;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sev_valid_o  <= 1'b0;
      sev_o        <= '0;
      tsev_valid_o <= 1'b0;
      tsev_o       <= '0;
    end else begin
      sev_valid_o  <= ev_valid;
      tsev_valid_o <= ev_ts_valid;
      if (ev_valid) begin
        sev_o <= ev;
      end
      if (ev_ts_valid) begin
        tsev_o <= ev_ts;
      end
    end
  end

  // PROJECTION AND COUNTERS
  // The projection holds the wire bytes selected on a port and not yet
  // accounted by a tx record, a drop or the host output.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      projection_o <= '0;
      sent_count_o <= '0;
      drop_count_o <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [31:0] add;
        logic [31:0] remove;
        add = (sel_valid_i && (32'(sel_port_i) == p)) ? 32'(sel_bytes_i) : '0;
        remove = (ev_valid && (32'(ev.port) == p)) ? 32'(wire_bytes_of(ev_wire_length)) : '0;
        projection_o[p] <= projection_o[p] + add - remove;
        if (ev_valid && (32'(ev.port) == p)) begin
          if (ev.kind == mtn_pkg::STAT_SENT) begin
            sent_count_o[p] <= sent_count_o[p] + 1'b1;
          end else begin
            drop_count_o[p] <= drop_count_o[p] + 1'b1;
          end
        end
      end
    end
  end

  // CHECKS
  `MTN_ASSERT_NEVER(RecordWithoutCopy, rec_take && !pend_valid[rec_lane], clk_i, rst_ni)
  `MTN_ASSERT_NEVER(PendingOverflow, |(pend_push & ~pend_ready), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(RecordTier, rec_any && (rec_tier != '0), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(PendingForHost, pend_valid_i && (32'(pend_lane_i) >= NUM_LINE_LANES), clk_i,
                    rst_ni)
  `MTN_ASSERT_HANDSHAKE(HostSentHeld, host_sent_valid_i, host_sent_ready_o, host_sent_copy_i,
                        clk_i, rst_ni)

endmodule
