// Copies on their way to the wire: tx records, returned copies, drops, releases and events.

`include "mtn_assert.svh"

module mtn_tx_tracker #(
    parameter int unsigned N_LINE_PORTS = 10,
    parameter int unsigned PENDING_DEPTH = 8,
    parameter int unsigned N_GMII = 8,
    localparam int unsigned NUM_PORTS = N_LINE_PORTS + 1,
    localparam int unsigned NUM_TX_LANES = 2 * N_LINE_PORTS + 1,
    localparam int unsigned NUM_LINE_LANES = 2 * N_LINE_PORTS,
    localparam int unsigned NUM_CLASSES = mtn_pkg::NUM_CLASSES,
    localparam int unsigned QUEUE_W = mtn_pkg::PORT_W + mtn_pkg::CLASS_W,
    localparam int unsigned WIRE_W = 12,
    localparam int unsigned PROJ_W = 17
) (
    input logic clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // copies whose first word went to a line lane
    input logic pend_valid_i,
    input mtn_pkg::lane_t pend_lane_i,
    input mtn_pkg::copy_t pend_copy_i,
    input mtn_pkg::class_t pend_class_i,
    input mtn_pkg::latest_start_t pend_close_i,
    input logic pend_return_i,  // the copy was taken from the returned copies
    output logic [NUM_TX_LANES-1:0] pending_full_o,
    output logic [NUM_TX_LANES-1:0] pending_empty_o,
    // tx records
    input logic [N_LINE_PORTS-1:0] txrec_valid_i,
    input mtn_pkg::tx_record_t [N_LINE_PORTS-1:0] txrec_i,
    output logic [N_LINE_PORTS-1:0] txrec_ready_o,
    input logic [N_LINE_PORTS-1:0] tx_flush_i,
    // records the MAC wrote per lane since its last tx reset, final at the flush
    input logic [N_LINE_PORTS-1:0] tx_written_valid_i,
    input logic [N_LINE_PORTS-1:0][1:0][3:0] tx_written_i,
    // sent bit of each of the last eight records per lane, bit 0 the last
    input logic [N_LINE_PORTS-1:0][1:0][7:0] tx_sent_i,
    output logic [N_LINE_PORTS-1:0] flush_busy_o,
    // copies returned late, front of each class of each line lane
    output logic [NUM_LINE_LANES-1:0][NUM_CLASSES-1:0] ret_valid_o,
    output mtn_pkg::len_t [NUM_LINE_LANES-1:0][NUM_CLASSES-1:0] ret_length_o,
    output logic [NUM_LINE_LANES-1:0][NUM_CLASSES-1:0] ret_classes_o,  // classes held anywhere
    input logic ret_take_i,  // the front copy is selected again
    input mtn_pkg::lane_t ret_take_lane_i,
    input mtn_pkg::class_t ret_take_class_i,
    input logic ret_drop_i,  // the front copy of that lane and class is dropped as too long
    output mtn_pkg::copy_t ret_copy_o,  // copy taken or dropped in the cycle before
    // aborted copies that never reached a FIFO, taken in the cycle given
    input logic drop_valid_i,
    input mtn_pkg::lane_t drop_lane_i,
    input mtn_pkg::class_t drop_class_i,
    input mtn_pkg::copy_t drop_copy_i,
    input logic drop_return_i,
    // head copies dropped as too long
    input logic discard_valid_i,
    input mtn_pkg::port_t discard_port_i,
    input mtn_pkg::class_t discard_class_i,
    input mtn_pkg::copy_t discard_copy_i,
    output logic discard_room_o,
    // host copies sent
    input logic host_sent_valid_i,
    input mtn_pkg::copy_t host_sent_copy_i,
    input mtn_pkg::ts_t host_sent_ts_i,
    output logic host_sent_ready_o,
    // selections
    input logic sel_valid_i,
    input mtn_pkg::lane_t sel_lane_i,
    input logic [WIRE_W-1:0] sel_bytes_i,
    // toward the scheduler
    output logic refund_valid_o,
    output logic [QUEUE_W-1:0] refund_queue_o,
    output logic [WIRE_W-1:0] refund_bytes_o,
    output logic done_valid_o,
    output logic [QUEUE_W-1:0] done_queue_o,
    // releases
    input logic rel_claim_i,  // read engine releases next cycle
    output logic rel_valid_o,
    output mtn_pkg::release_t rel_o,
    // events
    output logic sev_valid_o,
    output mtn_pkg::stat_event_t sev_o,
    input logic sev_ready_i,  // statistics room, nothing new starts while low
    output logic tsev_valid_o,
    output mtn_pkg::ts_event_t tsev_o,
    // counters
    output logic [NUM_LINE_LANES-1:0][PROJ_W-1:0] lane_projection_o,
    output logic [NUM_PORTS-1:0][31:0] projection_o,
    output logic [NUM_PORTS-1:0][31:0] sent_count_o,
    output logic [NUM_PORTS-1:0][31:0] drop_count_o,
    output logic [N_LINE_PORTS-1:0][31:0] late_count_o,
    output logic [N_LINE_PORTS-1:0][31:0] too_long_count_o,
    output logic [N_LINE_PORTS-1:0][31:0] overrun_count_o
);

  localparam int unsigned COPY_W = $bits(mtn_pkg::copy_t);
  localparam int unsigned CLOSE_W = $bits(mtn_pkg::latest_start_t);
  localparam int unsigned ENTRY_W = COPY_W + mtn_pkg::CLASS_W;
  localparam int unsigned PEND_W = ENTRY_W + CLOSE_W + 1;
  localparam int unsigned COUNT_W = $clog2(PENDING_DEPTH) + 1;
  localparam int unsigned RETURN_DEPTH = 2 * PENDING_DEPTH;
  localparam int unsigned RETURN_COUNT_W = $clog2(RETURN_DEPTH) + 1;
  localparam int unsigned RETURN_INDEX_W = $clog2(RETURN_DEPTH);
  localparam int unsigned PORT_INDEX_W = (N_LINE_PORTS > 1) ? $clog2(N_LINE_PORTS) : 1;
  localparam int unsigned LANE_INDEX_W = $clog2(NUM_LINE_LANES);
  localparam int unsigned MIN_WIRE_BYTES = mtn_pkg::MIN_FRAME_BYTES;
  localparam int unsigned WIRE_OVERHEAD = 24;
  localparam int unsigned HOST_LANE = NUM_LINE_LANES;
  localparam int unsigned DISCARD_DEPTH = 4;

  logic [NUM_LINE_LANES-1:0] pend_push;
  logic [NUM_LINE_LANES-1:0] pend_pop;
  logic [NUM_LINE_LANES-1:0] pend_valid;
  logic [NUM_LINE_LANES-1:0] pend_ready;
  mtn_pkg::copy_t [NUM_LINE_LANES-1:0] pend_head;
  mtn_pkg::class_t [NUM_LINE_LANES-1:0] pend_head_class;
  logic [NUM_LINE_LANES-1:0][COUNT_W-1:0] pend_count;
  mtn_pkg::latest_start_t [NUM_LINE_LANES-1:0] pend_head_close;

  logic [NUM_LINE_LANES-1:0] ret_push;
  logic [NUM_LINE_LANES-1:0] ret_finish;  // a front copy on its way again has its outcome
  logic [NUM_LINE_LANES-1:0] ret_leave;  // and leaves
  mtn_pkg::class_t [NUM_LINE_LANES-1:0] ret_finish_class;
  logic [NUM_LINE_LANES-1:0] pend_head_return;
  logic [NUM_LINE_LANES-1:0] ret_room;
  logic [NUM_LINE_LANES-1:0][RETURN_COUNT_W-1:0] ret_waiting;
  logic [NUM_LINE_LANES-1:0][NUM_CLASSES-1:0][RETURN_INDEX_W-1:0] ret_front;
  mtn_pkg::copy_t [NUM_LINE_LANES-1:0] ret_read_copy;
  logic [LANE_INDEX_W-1:0] ret_read_lane_q;
  logic [RETURN_INDEX_W-1:0] ret_read_index_q;

  logic [N_LINE_PORTS-1:0] flush_q;
  logic walk_valid;
  logic [PORT_INDEX_W-1:0] walk_port;
  logic walk_pop;
  logic [LANE_INDEX_W-1:0] walk_lane;
  logic walk_lost;  // the copy's record was lost in a flush
  logic walk_sent;  // and that record said sent
  logic [NUM_LINE_LANES-1:0][3:0] taken_q;  // records taken since the flush
  logic [NUM_LINE_LANES-1:0][3:0] lost_q;  // records lost in the flush
  logic [NUM_LINE_LANES-1:0][7:0] lost_sent_q;  // their sent bits, the next one at lost_q - 1

  logic rec_any;
  logic [PORT_INDEX_W-1:0] rec_port;
  logic rec_take;
  logic rec_known;
  logic rec_late;
  logic rec_tier;
  logic [LANE_INDEX_W-1:0] rec_lane;
  logic rec_blocked;

  logic discard_out_valid;
  logic discard_pop;
  logic discard_ready;
  logic [$clog2(DISCARD_DEPTH):0] discard_count;
  mtn_pkg::port_t discard_out_port;
  mtn_pkg::class_t discard_out_class;
  mtn_pkg::copy_t discard_out_copy;

  logic ev_valid;
  mtn_pkg::stat_event_t ev;
  logic ev_ts_valid;
  mtn_pkg::ts_event_t ev_ts;
  logic ev_release;
  mtn_pkg::release_t ev_rel;
  logic ev_projected;  // the copy is in a projection
  logic [LANE_INDEX_W:0] ev_lane;
  logic ev_done;
  logic [QUEUE_W-1:0] ev_queue;
  logic ev_too_long;

  function automatic logic [WIRE_W-1:0] wire_bytes_of(mtn_pkg::len_t wire_length);
    mtn_pkg::len_t bytes;
    bytes = wire_length;
    if (bytes < mtn_pkg::len_t'(MIN_WIRE_BYTES)) begin
      bytes = mtn_pkg::len_t'(MIN_WIRE_BYTES);
    end
    return WIRE_W'(bytes + mtn_pkg::len_t'(WIRE_OVERHEAD));
  endfunction

  // PENDING AND RETURNED COPIES PER LINE LANE
  for (genvar l = 0; l < NUM_LINE_LANES; l++) begin : g_lane
    logic [ PEND_W-1:0] pend_word;
    logic [ENTRY_W-1:0] pend_entry;

    assign pend_push[l] = pend_valid_i && (32'(pend_lane_i) == l);

    mtn_sync_fifo #(
        .WIDTH(PEND_W),
        .DEPTH(PENDING_DEPTH)
    ) u_pending (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .flush_i   (1'b0),
        .wr_valid_i(pend_push[l]),
        .wr_data_i ({pend_return_i, pend_close_i, pend_class_i, pend_copy_i}),
        .wr_ready_o(pend_ready[l]),
        .rd_valid_o(pend_valid[l]),
        .rd_data_o (pend_word),
        .rd_ready_i(pend_pop[l]),
        .count_o   (pend_count[l])
    );

    assign pend_entry = pend_word[ENTRY_W-1:0];
    assign pend_head_close[l] = mtn_pkg::latest_start_t'(pend_word[PEND_W-2:ENTRY_W]);
    assign pend_head_return[l] = pend_word[PEND_W-1];
    assign pend_head[l] = mtn_pkg::copy_t'(pend_entry[COPY_W-1:0]);
    assign pend_head_class[l] = mtn_pkg::class_t'(pend_entry[ENTRY_W-1:COPY_W]);

    // A late copy moves from the pending FIFO to the returned copies of its
    // lane, where the scheduler takes the front copy of each class ahead of
    // its queue. The front copy stays while it is on its way again, so that
    // it keeps its place in its class if it comes back late once more.
    mtn_tx_returned #(
        .DEPTH(RETURN_DEPTH)
    ) u_returned (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .push_i         (ret_push[l]),
        .push_class_i   (pend_head_class[l]),
        .push_copy_i    (pend_head[l]),
        .room_o         (ret_room[l]),
        .take_i         (ret_take_i && (32'(ret_take_lane_i) == l)),
        .take_class_i   (ret_take_class_i),
        .finish_i       (ret_finish[l]),
        .finish_class_i (ret_finish_class[l]),
        .finish_leave_i (ret_leave[l]),
        .discard_i      (ret_drop_i && (32'(ret_take_lane_i) == l)),
        .discard_class_i(ret_take_class_i),
        .ready_o        (ret_valid_o[l]),
        .held_o         (ret_classes_o[l]),
        .length_o       (ret_length_o[l]),
        .front_o        (ret_front[l]),
        .read_index_i   (ret_read_index_q),
        .read_copy_o    (ret_read_copy[l]),
        .waiting_o      (ret_waiting[l])
    );

    // The lane starts no copy while its pending and returned copies fill
    // the pending depth, so the returned copies never overflow. A returned
    // copy on its way again counts once.
    assign pending_full_o[l] = ((RETURN_COUNT_W + 1)'(pend_count[l]) +
                                (RETURN_COUNT_W + 1)'(ret_waiting[l])) >=
        (RETURN_COUNT_W + 1)'(PENDING_DEPTH);
    assign pending_empty_o[l] = (pend_count[l] == '0);
  end

  // The copy taken or dropped is read from its entry in the next cycle, which
  // keeps the class choice off the late selection path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_read_lane_q  <= '0;
      ret_read_index_q <= '0;
    end else if (ret_take_i || ret_drop_i) begin
      ret_read_lane_q  <= LANE_INDEX_W'(ret_take_lane_i);
      ret_read_index_q <= ret_front[LANE_INDEX_W'(ret_take_lane_i)][ret_take_class_i];
    end
  end

  assign ret_copy_o = ret_read_copy[ret_read_lane_q];

  assign pending_full_o[HOST_LANE] = 1'b0;
  assign pending_empty_o[HOST_LANE] = 1'b1;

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
    walk_pop  = walk_valid && sev_ready_i && !drop_valid_i && !rel_claim_i && pend_valid[walk_lane];
    walk_lost = (lost_q[walk_lane] != '0);
    walk_sent = walk_lost && lost_sent_q[walk_lane][3'(lost_q[walk_lane]-1'b1)];
  end

  // RECORDS LOST IN A FLUSH
  // The MAC counts the records it writes per lane. The records that a tx
  // reset flushed from the crossing belong to the first pending copies of
  // the lane, and the MAC's sent bits of its last records tell the walk
  // which of those left the wire. Every record taken from the crossing
  // counts, a stray one included, because the MAC counted it when it wrote
  // it. A second pulse while the walk still
  // waits adds its lost records to those the walk has not reported yet. A
  // count left over once the lane has no pending copy is stale and is not
  // added. The sum stays within the pending FIFO, so it needs no saturation.
  logic [NUM_LINE_LANES-1:0][3:0] taken;
  logic [NUM_LINE_LANES-1:0][4:0] lost_sum;
  logic [NUM_LINE_LANES-1:0][3:0] new_lost;

  always_comb begin
    for (int l = 0; l < NUM_LINE_LANES; l++) begin
      logic [3:0] left;
      logic [3:0] lost;
      taken[l] = taken_q[l] + 4'(rec_take && (32'(rec_lane) == l));
      left = lost_q[l] - 4'(walk_pop && (32'(walk_lane) == l) && walk_lost);
      if (!flush_q[l/2] || !pend_valid[l]) begin
        left = '0;
      end
      lost = tx_written_valid_i[l/2] ? tx_written_i[l/2][l%2] - taken[l] : '0;
      lost_sum[l] = 5'(left) + 5'(lost);
      new_lost[l] = lost;
    end
  end

  // Records still to be reported from an earlier pulse are older than the
  // new ones, so their sent bits move up by the new count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q     <= '0;
      lost_q      <= '0;
      lost_sent_q <= '0;
    end else begin
      for (int l = 0; l < NUM_LINE_LANES; l++) begin
        if (tx_flush_i[l/2]) begin
          logic [7:0] new_mask;
          new_mask = (new_lost[l] >= 4'd8) ? 8'hff : ((8'd1 << new_lost[l]) - 8'd1);
          taken_q[l] <= '0;
          lost_q[l]  <= lost_sum[l][3:0];
          lost_sent_q[l] <= (new_lost[l] >= 4'd8) ? tx_sent_i[l/2][l%2] :
              ((lost_sent_q[l] << new_lost[l]) | (tx_sent_i[l/2][l%2] & new_mask));
        end else begin
          taken_q[l] <= taken[l];
          if (walk_pop && (32'(walk_lane) == l) && walk_lost) begin
            lost_q[l] <= lost_q[l] - 1'b1;
          end
        end
      end
    end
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

  assign rec_lane = {rec_port, txrec_i[rec_port].preempt};
  assign rec_late = txrec_i[rec_port].late && !txrec_i[rec_port].sent;

  // A late record needs room in the returned copies, unless its copy is
  // still there. Any other record releases its copy and so waits for a
  // cycle in which the read engine does not release.
  assign rec_blocked = rec_late ? (!ret_room[rec_lane] && !pend_head_return[rec_lane]) :
      rel_claim_i;
  assign rec_take = rec_any && sev_ready_i && !drop_valid_i && !walk_pop && !rec_blocked;

  // A record with no pending copy is taken and dropped without an event, so
  // that a stale record can never count against a stream or pop a later copy.
  assign rec_known = rec_take && pend_valid[rec_lane];

  always_comb begin
    txrec_ready_o = '0;
    txrec_ready_o[rec_port] = rec_take;
    pend_pop = '0;
    ret_push = '0;
    ret_finish = '0;
    ret_leave = '0;
    ret_finish_class = pend_head_class;
    if (walk_pop) begin
      pend_pop[walk_lane]   = 1'b1;
      ret_finish[walk_lane] = pend_head_return[walk_lane];
      ret_leave[walk_lane]  = 1'b1;
    end
    if (rec_known) begin
      pend_pop[rec_lane]   = 1'b1;
      ret_push[rec_lane]   = rec_late && !pend_head_return[rec_lane];
      ret_finish[rec_lane] = pend_head_return[rec_lane];
      ret_leave[rec_lane]  = !rec_late;
    end
    if (drop_valid_i && drop_return_i && (32'(drop_lane_i) < NUM_LINE_LANES)) begin
      ret_finish[LANE_INDEX_W'(drop_lane_i)]       = 1'b1;
      ret_leave[LANE_INDEX_W'(drop_lane_i)]        = 1'b1;
      ret_finish_class[LANE_INDEX_W'(drop_lane_i)] = drop_class_i;
    end
  end

  assign host_sent_ready_o = sev_ready_i && !drop_valid_i && !walk_pop && !rec_take;

  // DISCARDED HEAD COPIES
  mtn_sync_fifo #(
      .WIDTH(mtn_pkg::PORT_W + mtn_pkg::CLASS_W + COPY_W),
      .DEPTH(DISCARD_DEPTH)
  ) u_discards (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(discard_valid_i),
      .wr_data_i ({discard_port_i, discard_class_i, discard_copy_i}),
      .wr_ready_o(discard_ready),
      .rd_valid_o(discard_out_valid),
      .rd_data_o ({discard_out_port, discard_out_class, discard_out_copy}),
      .rd_ready_i(discard_pop),
      .count_o   (discard_count)
  );

  // Two discards can be on their way when the room is judged.
  assign discard_room_o = (32'(discard_count) + 2 < DISCARD_DEPTH);
  assign discard_pop = discard_out_valid && sev_ready_i && !drop_valid_i && !walk_pop &&
      !rec_take && !(host_sent_valid_i && host_sent_ready_o) && !rel_claim_i;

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
    ev_release = 1'b0;
    ev_rel = '0;
    ev_projected = 1'b1;
    ev_lane = '0;
    ev_done = 1'b0;
    ev_queue = '0;
    ev_too_long = 1'b0;
    if (drop_valid_i) begin
      copy = drop_copy_i;
      ev.kind = mtn_pkg::STAT_EGRESS_DROP;
      ev.reason = mtn_pkg::DROP_PORT_RESET;
      ev.port = (32'(drop_lane_i) == HOST_LANE) ? mtn_pkg::port_t'(N_LINE_PORTS) :
          mtn_pkg::port_t'(drop_lane_i >> 1);
      ev.ingress_ts = drop_copy_i.ingress_ts;
      ev_lane = (LANE_INDEX_W + 1)'(drop_lane_i);
      ev_done = (32'(drop_lane_i) != HOST_LANE);
      ev_queue = {ev.port, drop_class_i};
    end else if (walk_pop) begin
      copy = pend_head[walk_lane];
      if (walk_sent) begin
        // The egress time is lost. Reason port reset tells the statistics
        // to take no latency sample, and the inverted epoch keeps any
        // reader that looks at the epochs alone from taking one.
        ev.kind = mtn_pkg::STAT_SENT;
        ev.reason = mtn_pkg::DROP_PORT_RESET;
        ev.egress_ts = '{epoch: ~copy.ingress_ts.epoch, sec: '0, ns: '0};
      end else begin
        ev.kind   = mtn_pkg::STAT_EGRESS_DROP;
        ev.reason = mtn_pkg::DROP_PORT_RESET;
      end
      ev.port = mtn_pkg::port_t'(walk_port);
      ev.ingress_ts = copy.ingress_ts;
      ev_lane = {1'b0, walk_lane};
      ev_done = 1'b1;
      ev_queue = {ev.port, pend_head_class[walk_lane]};
      ev_release = 1'b1;
      ev_rel = '{head: copy.head, port: ev.port, tclass: pend_head_class[walk_lane]};
    end else if (rec_known) begin
      copy = pend_head[rec_lane];
      ev.port = mtn_pkg::port_t'(rec_port);
      ev.ingress_ts = copy.ingress_ts;
      ev_lane = {1'b0, rec_lane};
      ev_done = 1'b1;
      ev_queue = {ev.port, pend_head_class[rec_lane]};
      ev_release = !rec_late;
      ev_rel = '{head: copy.head, port: ev.port, tclass: pend_head_class[rec_lane]};
      if (rec_late) begin
        ev_valid = 1'b0;
      end else if (txrec_i[rec_port].sent) begin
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
    end else if (host_sent_valid_i && host_sent_ready_o) begin
      copy = host_sent_copy_i;
      ev.kind = mtn_pkg::STAT_SENT;
      ev.reason = mtn_pkg::DROP_NONE;
      ev.port = mtn_pkg::port_t'(N_LINE_PORTS);
      ev.ingress_ts = host_sent_copy_i.ingress_ts;
      ev.egress_ts = host_sent_ts_i;
      ev_lane = (LANE_INDEX_W + 1)'(HOST_LANE);
    end else if (discard_pop) begin
      copy = discard_out_copy;
      ev.kind = mtn_pkg::STAT_EGRESS_DROP;
      ev.reason = mtn_pkg::DROP_TOO_LONG;
      ev.port = discard_out_port;
      ev.ingress_ts = discard_out_copy.ingress_ts;
      ev_projected = 1'b0;
      ev_too_long = 1'b1;
      ev_release = 1'b1;
      ev_rel = '{head: copy.head, port: ev.port, tclass: discard_out_class};
    end else begin
      ev_valid = 1'b0;
      ev_projected = 1'b0;
    end
    ev.stream_valid = copy.stream_valid;
    ev.stream = copy.stream;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sev_valid_o    <= 1'b0;
      sev_o          <= '0;
      tsev_valid_o   <= 1'b0;
      tsev_o         <= '0;
      rel_valid_o    <= 1'b0;
      rel_o          <= '0;
      refund_valid_o <= 1'b0;
      refund_queue_o <= '0;
      refund_bytes_o <= '0;
      done_valid_o   <= 1'b0;
      done_queue_o   <= '0;
    end else begin
      sev_valid_o    <= ev_valid;
      tsev_valid_o   <= ev_ts_valid;
      rel_valid_o    <= ev_release;
      refund_valid_o <= rec_known && rec_late;
      done_valid_o   <= ev_done;
      if (ev_valid) begin
        sev_o <= ev;
      end
      if (ev_ts_valid) begin
        tsev_o <= ev_ts;
      end
      if (ev_release) begin
        rel_o <= ev_rel;
      end
      if (ev_done) begin
        done_queue_o   <= ev_queue;
        refund_queue_o <= ev_queue;
        refund_bytes_o <= wire_bytes_of(copy.wire_length);
      end
    end
  end

  // PROJECTION AND COUNTERS
  // The projection holds the wire bytes selected on a lane and not yet
  // accounted by a tx record, a drop or the host output.
  logic [NUM_TX_LANES-1:0][PROJ_W-1:0] lane_projection_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_projection_q <= '0;
    end else begin
      for (int l = 0; l < NUM_TX_LANES; l++) begin
        logic [PROJ_W-1:0] add;
        logic [PROJ_W-1:0] remove;
        add = (sel_valid_i && (32'(sel_lane_i) == l)) ? PROJ_W'(sel_bytes_i) : '0;
        remove = (ev_projected && (32'(ev_lane) == l)) ? PROJ_W'(wire_bytes_of(copy.wire_length)) :
            '0;
        lane_projection_q[l] <= lane_projection_q[l] + add - remove;
      end
    end
  end

  assign lane_projection_o = lane_projection_q[NUM_LINE_LANES-1:0];

  always_comb begin
    for (int p = 0; p < N_LINE_PORTS; p++) begin
      projection_o[p] = 32'(lane_projection_q[2*p]) + 32'(lane_projection_q[2*p+1]);
    end
    projection_o[N_LINE_PORTS] = 32'(lane_projection_q[HOST_LANE]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_count_o     <= '0;
      drop_count_o     <= '0;
      late_count_o     <= '0;
      too_long_count_o <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (ev_valid && (32'(ev.port) == p)) begin
          if (ev.kind == mtn_pkg::STAT_SENT) begin
            sent_count_o[p] <= sent_count_o[p] + 1'b1;
          end else begin
            drop_count_o[p] <= drop_count_o[p] + 1'b1;
          end
        end
      end
      for (int p = 0; p < N_LINE_PORTS; p++) begin
        if (rec_known && rec_late && (32'(rec_port) == p)) begin
          late_count_o[p] <= late_count_o[p] + 1'b1;
        end
        if (ev_too_long && (32'(ev.port) == p)) begin
          too_long_count_o[p] <= too_long_count_o[p] + 1'b1;
        end
      end
    end
  end

  // TRANSMISSION OVERRUN
  mtn_tx_overrun #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_GMII      (N_GMII)
  ) u_overrun (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .record_valid_i (rec_known),
      .record_port_i  (rec_port),
      .record_i       (txrec_i[rec_port]),
      .wire_length_i  (pend_head[rec_lane].wire_length),
      .close_i        (pend_head_close[rec_lane]),
      .overrun_count_o(overrun_count_o)
  );

  // CHECKS
  `MTN_ASSERT_NEVER(RecordWithoutCopy, rec_take && !pend_valid[rec_lane], clk_i, rst_ni)
  `MTN_ASSERT_NEVER(PendingOverflow, |(pend_push & ~pend_ready), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(DiscardOverflow, discard_valid_i && !discard_ready, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(RecordTier, rec_any && (rec_tier != '0), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(PendingForHost, pend_valid_i && (32'(pend_lane_i) >= NUM_LINE_LANES), clk_i,
                    rst_ni)
  `MTN_ASSERT_NEVER(ReleaseCollision, rel_claim_i && ev_release, clk_i, rst_ni)
  `MTN_ASSERT_HANDSHAKE(HostSentHeld, host_sent_valid_i, host_sent_ready_o, host_sent_copy_i,
                        clk_i, rst_ni)
  `MTN_ASSERT_NEVER(LostBeyondPending,
                    walk_pop && walk_lost && (lost_q[walk_lane] > 4'(pend_count[walk_lane])),
                    clk_i, rst_ni)
  for (genvar l = 0; l < NUM_LINE_LANES; l++) begin : g_lost_check
    `MTN_ASSERT_NEVER(LostBeyondDepth, tx_flush_i[l/2] && (lost_sum[l] > 5'(PENDING_DEPTH)),
                      clk_i, rst_ni)
    `MTN_COVER(LostAdded, tx_flush_i[l/2] && flush_q[l/2] && pend_valid[l] && (lost_q[l] != '0),
               clk_i, rst_ni)
  end
  `MTN_ASSERT_NEVER(EventWhileHeld, ev_valid && !sev_ready_i && !drop_valid_i, clk_i, rst_ni)
  `MTN_COVER(LostRecordSent, walk_pop && walk_sent, clk_i, rst_ni)
  `MTN_COVER(LostRecordNotSent, walk_pop && walk_lost && !walk_sent, clk_i, rst_ni)
  `MTN_COVER(WalkHeld, walk_valid && !sev_ready_i, clk_i, rst_ni)
  `MTN_COVER(RecordHeld, rec_any && !sev_ready_i, clk_i, rst_ni)
  `MTN_COVER(LateRecord, rec_known && rec_late, clk_i, rst_ni)

endmodule
