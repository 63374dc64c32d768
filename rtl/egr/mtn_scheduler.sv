// Per-lane selection with gates, length-aware admission and a shaper per class.

`include "mtn_assert.svh"

module mtn_scheduler #(
    parameter int unsigned N_LINE_PORTS = 10,
    parameter int unsigned N_QENTRIES = 4096,
    parameter int unsigned N_GMII = 8,
    localparam int unsigned NUM_PORTS = N_LINE_PORTS + 1,
    localparam int unsigned NUM_CLASSES = mtn_pkg::NUM_CLASSES,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned NUM_LINE_QUEUES = N_LINE_PORTS * NUM_CLASSES,
    localparam int unsigned NUM_TX_LANES = 2 * N_LINE_PORTS + 1,
    localparam int unsigned NUM_LINE_LANES = 2 * N_LINE_PORTS,
    localparam int unsigned QUEUE_W = mtn_pkg::PORT_W + mtn_pkg::CLASS_W,
    localparam int unsigned LENGTH_W = $clog2(N_QENTRIES + 1),
    localparam int unsigned CREDIT_W = 40,
    localparam int unsigned BOUND_W = 23,
    localparam int unsigned WIRE_W = 12,
    localparam int unsigned PROJ_W = 17
) (
    input logic clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the epoch, the two low bits of the seconds and the ns are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input mtn_pkg::ptp_time_t now_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // queues
    input logic [NUM_QUEUES-1:0][LENGTH_W-1:0] queue_length_i,
    input logic [NUM_QUEUES-1:0] head_known_i,
    input mtn_pkg::len_t [NUM_QUEUES-1:0] head_length_i,
    // copies returned late, front of each class of each line lane
    input logic [NUM_LINE_LANES-1:0][NUM_CLASSES-1:0] ret_valid_i,
    input mtn_pkg::len_t [NUM_LINE_LANES-1:0][NUM_CLASSES-1:0] ret_length_i,
    input logic [NUM_LINE_LANES-1:0][NUM_CLASSES-1:0] ret_classes_i,  // classes held anywhere
    input logic [NUM_LINE_LANES-1:0] lane_full_i,  // pending and returned copies reach the limit
    // gates and ports
    input mtn_pkg::gate_status_t [N_LINE_PORTS-1:0] gate_status_i,
    input mtn_pkg::gate_runs_t [N_LINE_PORTS-1:0] gate_runs_i,
    input logic [N_LINE_PORTS-1:0] gate_enable_i,
    input mtn_pkg::gate_gen_t [N_LINE_PORTS-1:0] gate_generation_i,
    input logic [N_LINE_PORTS-1:0] preempt_active_i,
    input logic [NUM_PORTS-1:0] port_blocked_i,
    input logic [NUM_LINE_LANES-1:0][PROJ_W-1:0] projection_i,  // wire bytes per line lane
    // configuration
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] preempt_map_i,  // 1: preemptable lane
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cbs_enable_i,
    input logic [NUM_QUEUES-1:0][31:0] idle_slope_i,
    input logic [NUM_QUEUES-1:0][BOUND_W-1:0] hi_credit_i,
    input logic [NUM_QUEUES-1:0][BOUND_W-1:0] lo_credit_i,
    output logic [NUM_QUEUES-1:0][CREDIT_W-1:0] credit_o,
    input logic [N_LINE_PORTS-1:0][15:0] path_express_i,  // ns
    input logic [N_LINE_PORTS-1:0][15:0] path_preempt_i,
    input logic [N_LINE_PORTS-1:0][1:0] add_frag_size_i,
    input mtn_pkg::len_t [NUM_LINE_QUEUES-1:0] max_sdu_i,  // 0: no limit
    input logic [NUM_TX_LANES-1:0] lane_idle_i,  // lane takes a copy
    // copies that left the lanes or came back, for the shapers and order
    input logic refund_valid_i,
    input logic [QUEUE_W-1:0] refund_queue_i,
    input logic [WIRE_W-1:0] refund_bytes_i,
    input logic done_valid_i,  // a line copy got its record or was dropped
    input logic [QUEUE_W-1:0] done_queue_i,
    input logic discard_room_i,
    // dequeue
    output logic deq_valid_o,  // from the queue RAM
    output logic deq_return_o,  // from the lane's returned copies instead
    output logic deq_discard_o,  // head copy dropped as too long
    output logic [QUEUE_W-1:0] deq_queue_o,
    output mtn_pkg::lane_t deq_lane_o,
    input logic deq_copy_valid_i,
    input mtn_pkg::len_t deq_wire_length_i,
    // selected wire bytes, for the projection
    output logic sel_valid_o,
    output mtn_pkg::lane_t sel_lane_o,
    output logic [WIRE_W-1:0] sel_bytes_o,
    // latest start of the copy selected four cycles before
    output logic latest_valid_o,
    output mtn_pkg::lane_t latest_lane_o,
    output mtn_pkg::latest_start_t latest_o,
    output mtn_pkg::latest_start_t close_o,  // close of the copy's gate, for the overrun count
    output logic [N_LINE_PORTS-1:0] renew_o  // a copy in flight is past its latest start
);

  localparam int unsigned HOST_LANE = 2 * N_LINE_PORTS;
  localparam int unsigned MIN_WIRE_BYTES = mtn_pkg::MIN_FRAME_BYTES;
  localparam int unsigned WIRE_OVERHEAD = 24;  // preamble and SFD, FCS, IFG
  localparam int unsigned LANE_INDEX_W = $clog2(NUM_TX_LANES);
  localparam int unsigned NS_W = 20;  // admission sums, ns
  localparam int unsigned STALE_NS = 8;  // fits flags lag the gate state by up to two cycles
  localparam int unsigned WINDOW_MARGIN_NS = 12;  // STALE_NS and the first cycle of a window
  localparam int unsigned HOLDOFF = 5;  // cycles a port waits after a selection
  localparam int unsigned AGE_READY = 3;  // cycles from a new head to its fits flag
  localparam int unsigned INFLIGHT_W = 4;

  typedef logic [NS_W-1:0] ns_t;

  // Wire time of a byte count: 8 ns per byte at 1 Gb/s, and 205/256 ns per
  // byte at 10 Gb/s (0.1% long, so the estimate never falls short).
  function automatic ns_t ns_of(logic [PROJ_W-1:0] bytes, logic xgmii);
    logic [PROJ_W+8:0] scaled;
    scaled = ({9'd0, bytes} << 7) + ({9'd0, bytes} << 6) + ({9'd0, bytes} << 3) +
        ({9'd0, bytes} << 2) + {9'd0, bytes} + (PROJ_W + 9)'(255);
    return xgmii ? ns_t'(scaled >> 8) : ns_t'({bytes, 3'b000});
  endfunction

  function automatic logic [WIRE_W-1:0] wire_bytes_of(mtn_pkg::len_t length);
    mtn_pkg::len_t bytes;
    bytes = length;
    if (bytes < mtn_pkg::len_t'(MIN_WIRE_BYTES)) begin
      bytes = mtn_pkg::len_t'(MIN_WIRE_BYTES);
    end
    return WIRE_W'(bytes + mtn_pkg::len_t'(WIRE_OVERHEAD));
  endfunction

  // Byte times for which a preemptable frame can hold the wire against an
  // express frame: its minimum fragment, a final fragment of 63 bytes and
  // the preamble and IFG (147 at addFragSize 0).
  function automatic logic [PROJ_W-1:0] hold_bytes_of(logic [1:0] add_frag_size);
    return PROJ_W'(64 * (32'(add_frag_size) + 1) + 63 + 20);
  endfunction

  function automatic logic xgmii_port(int p);
    return (p >= int'(N_GMII));
  endfunction

  // QUEUE HEADS
  // A lane's returned copies go ahead of their class queues, in order. A
  // class with a returned copy behind another class's is held until that
  // one has been selected.
  logic [NUM_QUEUES-1:0] head_valid;
  logic [NUM_QUEUES-1:0] backlog;
  logic [NUM_QUEUES-1:0] head_return;
  mtn_pkg::len_t [NUM_QUEUES-1:0] head_length;
  logic [NUM_QUEUES-1:0] head_valid_q;
  logic [NUM_QUEUES-1:0] head_return_q;
  mtn_pkg::len_t [NUM_QUEUES-1:0] head_length_q;
  logic [NUM_QUEUES-1:0][1:0] age_q;
  logic [NUM_LINE_QUEUES-1:0][INFLIGHT_W-1:0] inflight_q;
  logic [NUM_LINE_QUEUES-1:0] inflight_any;
  logic [NUM_LINE_QUEUES-1:0] passed;  // latest start of a copy in flight has passed

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int p;
      mtn_pkg::class_t c;
      int l;
      p = q / NUM_CLASSES;
      c = mtn_pkg::class_t'(q % NUM_CLASSES);
      l = 0;
      head_valid[q] = head_known_i[q] && (queue_length_i[q] != '0);
      backlog[q] = (queue_length_i[q] != '0);
      head_return[q] = 1'b0;
      head_length[q] = head_length_i[q];
      if (p < int'(N_LINE_PORTS)) begin
        l = 2 * p + int'(preempt_map_i[p][c]);
        if (ret_classes_i[l][c]) begin
          head_return[q] = ret_valid_i[l][c];
          head_valid[q] = head_return[q] && (inflight_q[q] == '0);
          backlog[q] = 1'b1;
          head_length[q] = ret_length_i[l][c];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= '0;
      head_return_q <= '0;
      head_length_q <= '0;
      age_q         <= '0;
    end else begin
      head_valid_q  <= head_valid;
      head_return_q <= head_return;
      head_length_q <= head_length;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (!head_valid[q] || (head_return[q] != head_return_q[q]) ||
            (head_length[q] != head_length_q[q]) || !head_valid_q[q]) begin
          age_q[q] <= '0;
        end else if (age_q[q] != 2'(AGE_READY)) begin
          age_q[q] <= age_q[q] + 1'b1;
        end
      end
    end
  end

  // ADMISSION PIPELINE
  // Per port, the projected start of a new copy on each lane: the bytes
  // selected and not yet sent, in time, plus the path bound of the lane.
  // Per queue, the time its head copy needs. The fits flag compares their
  // sum with the time left before the class closes.
  logic [N_LINE_PORTS-1:0][PROJ_W-1:0] express_bytes_q;
  logic [N_LINE_PORTS-1:0][PROJ_W-1:0] preempt_bytes_q;
  ns_t [N_LINE_PORTS-1:0] express_base_q;
  ns_t [N_LINE_PORTS-1:0] preempt_base_q;
  logic [NUM_LINE_QUEUES-1:0][WIRE_W-1:0] need_bytes_q;
  ns_t [NUM_LINE_QUEUES-1:0] need_ns_q;
  logic [NUM_LINE_QUEUES-1:0] fits_q;
  logic [NUM_LINE_QUEUES-1:0] no_window_q;
  logic [NUM_LINE_QUEUES-1:0] sdu_over_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      express_bytes_q <= '0;
      preempt_bytes_q <= '0;
      express_base_q  <= '0;
      preempt_base_q  <= '0;
    end else begin
      for (int p = 0; p < N_LINE_PORTS; p++) begin
        logic [PROJ_W-1:0] preempt_hold;
        preempt_hold = projection_i[2*p+1];
        if (preempt_active_i[p] && (preempt_hold > hold_bytes_of(add_frag_size_i[p]))) begin
          preempt_hold = hold_bytes_of(add_frag_size_i[p]);
        end
        express_bytes_q[p] <= projection_i[2*p] + preempt_hold;
        preempt_bytes_q[p] <= projection_i[2*p] + projection_i[2*p+1];
        express_base_q[p] <= ns_of(
            express_bytes_q[p], xgmii_port(p)
        ) + ns_t'(path_express_i[p]) + ns_t'(STALE_NS);
        preempt_base_q[p] <= ns_of(
            preempt_bytes_q[p], xgmii_port(p)
        ) + ns_t'(path_preempt_i[p]) + ns_t'(STALE_NS);
      end
    end
  end

  // A preemptable copy with preemption active needs its first fragment only,
  // when the frame is long enough to be split after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_bytes_q <= '0;
      need_ns_q    <= '0;
      fits_q       <= '0;
      no_window_q  <= '0;
      sdu_over_q   <= '0;
    end else begin
      for (int q = 0; q < NUM_LINE_QUEUES; q++) begin
        int p;
        int c;
        logic preempt;
        logic [WIRE_W-1:0] fragment;
        ns_t base;
        ns_t path;
        logic [NS_W:0] total;
        logic [mtn_pkg::GATE_RUN_W-1:0] window;
        p = q / NUM_CLASSES;
        c = q % NUM_CLASSES;
        preempt = preempt_map_i[p][c];
        fragment = WIRE_W'(64 * (32'(add_frag_size_i[p]) + 1));
        if (preempt && preempt_active_i[p] &&
            (WIRE_W'(head_length_q[q]) >= fragment + WIRE_W'(MIN_WIRE_BYTES))) begin
          need_bytes_q[q] <= fragment + WIRE_W'(20);
        end else begin
          need_bytes_q[q] <= wire_bytes_of(head_length_q[q]);
        end
        need_ns_q[q] <= ns_of(PROJ_W'(need_bytes_q[q]), xgmii_port(p));
        base = preempt ? preempt_base_q[p] : express_base_q[p];
        path = preempt ? ns_t'(path_preempt_i[p]) : ns_t'(path_express_i[p]);
        total = {1'b0, base} + {1'b0, need_ns_q[q]};
        fits_q[q] <= ((&gate_status_i[p].remain[c]) ||
                      (total <= (NS_W + 1)'(gate_status_i[p].remain[c]))) &&
            (!(preempt && preempt_active_i[p] && gate_runs_i[p].hold_limited) ||
             (total <= (NS_W + 1)'(gate_runs_i[p].hold_remain)));
        // The longest usable window of the class, from the run tables
        window = (preempt && preempt_active_i[p]) ? gate_runs_i[p].free_window[c] :
            gate_runs_i[p].window[c];
        no_window_q[q] <= gate_runs_i[p].windows_known &&
            ((NS_W + 2)'(need_ns_q[q]) + (NS_W + 2)'(path) + (NS_W + 2)'(WINDOW_MARGIN_NS) >
             (NS_W + 2)'(window));
        sdu_over_q[q] <= (max_sdu_i[q] != '0) && (head_length_q[q] > max_sdu_i[q]);
      end
    end
  end

  // HOLD
  // MAC tx starts no preemptable frame while the port's hold is in effect,
  // so the preemptable lane selects nothing then. A copy selected under hold
  // would only wait in the transmit FIFO and come back late.
  logic [NUM_LINE_QUEUES-1:0] held;

  always_comb begin
    for (int q = 0; q < NUM_LINE_QUEUES; q++) begin
      held[q] = preempt_map_i[q/NUM_CLASSES][q%NUM_CLASSES] && preempt_active_i[q/NUM_CLASSES] &&
          gate_status_i[q/NUM_CLASSES].hold;
    end
  end

  // TOO LONG FOR ANY WINDOW
  // A head copy that fits no usable window of the running or the pending
  // list, or is above its maximum SDU, is dropped.
  logic [NUM_QUEUES-1:0] doomed;

  always_comb begin
    doomed = '0;
    for (int q = 0; q < NUM_LINE_QUEUES; q++) begin
      doomed[q] = head_valid_q[q] && head_valid[q] && (age_q[q] == 2'(AGE_READY)) &&
          (sdu_over_q[q] || no_window_q[q]);
    end
  end

  // ELIGIBILITY
  // A class is eligible on its lane when it has a head copy whose fits flag
  // is current, its gate is open, the copy passes admission and its credit
  // is not negative. The highest class wins.
  logic [NUM_QUEUES-1:0] cbs_eligible;
  logic [NUM_QUEUES-1:0] charge;
  logic [NUM_QUEUES-1:0] refund;
  logic [NUM_TX_LANES-1:0][NUM_CLASSES-1:0] lane_eligible;
  logic [NUM_TX_LANES-1:0][mtn_pkg::CLASS_W-1:0] lane_class;
  localparam int unsigned TIER_FAST_EXPRESS = 0;
  localparam int unsigned TIER_SLOW_EXPRESS = 1;
  localparam int unsigned TIER_PREEMPT = 2;
  localparam int unsigned TIER_HOST = 3;
  localparam int unsigned NUM_TIERS = 4;

  logic [NUM_TIERS-1:0][NUM_TX_LANES-1:0] lane_request;
  logic grant_valid;
  logic [LANE_INDEX_W-1:0] grant_lane;
  logic [1:0] grant_tier;
  logic grant_return;
  logic last_valid_q;
  logic last_discard_q;
  logic [QUEUE_W-1:0] last_queue_q;
  logic [NUM_PORTS-1:0][2:0] holdoff_q;

  always_comb begin
    lane_eligible = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int   q;
        logic ready;
        q = p * NUM_CLASSES + c;
        ready = head_valid[q] && cbs_eligible[q] && !port_blocked_i[p] &&
            (holdoff_q[p] == '0) && !(last_valid_q && (32'(last_queue_q) == q));
        if (p == N_LINE_PORTS) begin
          lane_eligible[HOST_LANE][c] = ready;
        end else begin
          // A full lane takes only its returned copies, which do not add to
          // its count, so that a copy from a queue never waits on them.
          ready = ready && (age_q[q] == 2'(AGE_READY)) && gate_status_i[p].open[c] &&
              fits_q[q] && !doomed[q] && !held[q] && !passed[q] &&
              (head_return[q] || !lane_full_i[2*p+int'(preempt_map_i[p][c])]);
          lane_eligible[2*p+int'(preempt_map_i[p][c])][c] = ready;
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_TX_LANES; l++) begin
      lane_class[l] = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (lane_eligible[l][c]) begin
          lane_class[l] = mtn_pkg::CLASS_W'(c);
        end
      end
    end
  end

  // DEQUEUE ARBITER
  // One dequeue per cycle: express lanes of 10G ports, express lanes of 1G
  // ports, preemptable lanes, then the host lane.
  always_comb begin
    lane_request = '0;
    for (int l = 0; l < NUM_TX_LANES; l++) begin
      logic wants;
      wants = lane_idle_i[l] && (|lane_eligible[l]);
      if (l == HOST_LANE) begin
        lane_request[TIER_HOST][l] = wants;
      end else if (l % 2 == 1) begin
        lane_request[TIER_PREEMPT][l] = wants;
      end else if (xgmii_port(l / 2)) begin
        lane_request[TIER_FAST_EXPRESS][l] = wants;
      end else begin
        lane_request[TIER_SLOW_EXPRESS][l] = wants;
      end
    end
  end

  // Round robin per tier, with the first request above the last grant
  // found by a tree rather than a chain, because the pick feeds the queue
  // RAM address in the same cycle.
  // Each lane's class and returned flag travel with its index, so that no
  // select by the granted lane follows the tree.
  localparam int unsigned TREE_SPAN = 2 ** LANE_INDEX_W;
  localparam int unsigned PICK_W = 1 + LANE_INDEX_W + 1 + mtn_pkg::CLASS_W;

  function automatic logic [PICK_W-1:0] first_request(
      logic [NUM_TX_LANES-1:0] bits, logic [NUM_TX_LANES-1:0][PICK_W-2-LANE_INDEX_W:0] payload);
    logic [TREE_SPAN-1:0] found;
    logic [TREE_SPAN-1:0][PICK_W-2:0] item;
    for (int i = 0; i < TREE_SPAN; i++) begin
      found[i] = (i < int'(NUM_TX_LANES)) ? bits[i%NUM_TX_LANES] : 1'b0;
      item[i]  = {LANE_INDEX_W'(i), payload[i%NUM_TX_LANES]};
    end
    for (int span = 1; span < int'(TREE_SPAN); span *= 2) begin
      for (int i = 0; i < int'(TREE_SPAN); i += 2 * span) begin
        if (!found[i]) begin
          found[i] = found[i+span];
          item[i]  = item[i+span];
        end
      end
    end
    return {found[0], item[0]};
  endfunction

  logic [NUM_TX_LANES-1:0] lane_return;
  logic [NUM_TX_LANES-1:0][PICK_W-2-LANE_INDEX_W:0] lane_payload;
  logic [NUM_TIERS-1:0][LANE_INDEX_W-1:0] rr_last_q;
  logic [NUM_TIERS-1:0][PICK_W-2:0] tier_pick;
  logic [NUM_TIERS-1:0] tier_any;
  logic [PICK_W-2:0] grant_pick;
  mtn_pkg::class_t grant_class;

  always_comb begin
    lane_return = '0;
    for (int l = 0; l < NUM_LINE_LANES; l++) begin
      lane_return[l] = ret_valid_i[l][lane_class[l]];
    end
    for (int l = 0; l < NUM_TX_LANES; l++) begin
      lane_payload[l] = {lane_return[l], lane_class[l]};
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TIERS; t++) begin
      logic [NUM_TX_LANES-1:0] above;
      logic [PICK_W-1:0] upper;
      logic [PICK_W-1:0] lower;
      for (int l = 0; l < NUM_TX_LANES; l++) begin
        above[l] = (LANE_INDEX_W'(l) > rr_last_q[t]);
      end
      upper = first_request(lane_request[t] & above, lane_payload);
      lower = first_request(lane_request[t], lane_payload);
      tier_any[t]  = lower[PICK_W-1];
      tier_pick[t] = upper[PICK_W-1] ? upper[PICK_W-2:0] : lower[PICK_W-2:0];
    end
    grant_valid = |tier_any;
    grant_tier = 2'(TIER_HOST);
    for (int t = NUM_TIERS - 1; t >= 0; t--) begin
      if (tier_any[t]) begin
        grant_tier = 2'(t);
      end
    end
    grant_pick  = tier_pick[grant_tier];
    {grant_lane, grant_return, grant_class} = grant_pick;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_last_q <= '0;
    end else if (grant_valid) begin
      rr_last_q[grant_tier] <= grant_lane;
    end
  end

  // Discards take the cycles that no lane wants. A returned head is
  // dropped from the front of its class's returned copies.
  logic discard_valid;
  logic [QUEUE_W-1:0] discard_queue;
  logic discard_return;
  mtn_pkg::lane_t discard_lane;
  logic [QUEUE_W-1:0] grant_queue;

  always_comb begin
    discard_valid  = 1'b0;
    discard_queue  = '0;
    discard_return = 1'b0;
    discard_lane   = '0;
    for (int q = NUM_LINE_QUEUES - 1; q >= 0; q--) begin
      if (doomed[q] && !(last_valid_q && (32'(last_queue_q) == q))) begin
        discard_valid = 1'b1;
        discard_queue = QUEUE_W'(q);
        discard_return = head_return[q];
        discard_lane   = mtn_pkg::lane_t'(2 * (q / NUM_CLASSES) +
                                          int'(preempt_map_i[q/NUM_CLASSES][q%NUM_CLASSES]));
      end
    end
    discard_valid = discard_valid && discard_room_i && !grant_valid;
  end

  always_comb begin
    mtn_pkg::port_t port;
    port = (32'(grant_lane) == HOST_LANE) ? mtn_pkg::port_t'(N_LINE_PORTS)
                                           : mtn_pkg::port_t'(grant_lane >> 1);
    grant_queue = {port, grant_class};
  end

  assign deq_valid_o   = (grant_valid && !grant_return) || (discard_valid && !discard_return);
  assign deq_return_o  = (grant_valid && grant_return) || (discard_valid && discard_return);
  assign deq_discard_o = discard_valid;
  assign deq_queue_o   = grant_valid ? grant_queue : discard_queue;
  assign deq_lane_o    = grant_valid ? mtn_pkg::lane_t'(grant_lane) : discard_lane;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q   <= 1'b0;
      last_discard_q <= 1'b0;
      last_queue_q   <= '0;
      holdoff_q      <= '0;
    end else begin
      last_valid_q   <= grant_valid || discard_valid;
      last_discard_q <= discard_valid;
      if (grant_valid || discard_valid) begin
        last_queue_q <= deq_queue_o;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (grant_valid && (32'(grant_queue >> mtn_pkg::CLASS_W) == p) && (p < N_LINE_PORTS)) begin
          holdoff_q[p] <= 3'(HOLDOFF);
        end else if (holdoff_q[p] != '0) begin
          holdoff_q[p] <= holdoff_q[p] - 1'b1;
        end
      end
    end
  end

  // SELECTED BYTES
  // The projection and the shaper take the copy's wire bytes in the cycle
  // after the selection, from the copy itself, which keeps the selection
  // path free of the length.
  logic [WIRE_W-1:0] charge_bytes;
  mtn_pkg::lane_t last_lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_lane_q <= '0;
    end else if (grant_valid) begin
      last_lane_q <= mtn_pkg::lane_t'(grant_lane);
    end
  end

  assign charge_bytes = wire_bytes_of(deq_wire_length_i);
  assign sel_valid_o  = deq_copy_valid_i && !last_discard_q;
  assign sel_lane_o   = last_lane_q;
  assign sel_bytes_o  = charge_bytes;

  always_comb begin
    charge = '0;
    refund = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      charge[q] = deq_copy_valid_i && !last_discard_q && (32'(last_queue_q) == q);
      refund[q] = refund_valid_i && (32'(refund_queue_i) == q);
    end
  end

  // LATEST START
  logic sel_line;

  assign sel_line = last_valid_q && !last_discard_q && (32'(last_lane_q) != HOST_LANE);

  always_comb begin
    for (int q = 0; q < NUM_LINE_QUEUES; q++) begin
      inflight_any[q] = (inflight_q[q] != '0);
    end
  end

  mtn_scheduler_latest #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_GMII      (N_GMII)
  ) u_latest (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .now_i         (now_i),
      .gate_status_i (gate_status_i),
      .gate_enable_i (gate_enable_i),
      .gate_generation_i(gate_generation_i),
      .sel_valid_i   (sel_line),
      .sel_queue_i   (last_queue_q),
      .sel_lane_i    (last_lane_q),
      .sel_need_ns_i (need_ns_q[last_queue_q]),
      .sel_chain_i   (inflight_q[last_queue_q] > INFLIGHT_W'(1)),
      .inflight_i    (inflight_any),
      .passed_o      (passed),
      .renew_o       (renew_o),
      .latest_valid_o(latest_valid_o),
      .latest_lane_o (latest_lane_o),
      .latest_o      (latest_o),
      .close_o       (close_o)
  );
  // COPIES IN FLIGHT PER QUEUE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      for (int q = 0; q < NUM_LINE_QUEUES; q++) begin
        logic add;
        logic remove;
        add = grant_valid && (32'(grant_queue) == q);
        remove = done_valid_i && (32'(done_queue_i) == q);
        inflight_q[q] <= inflight_q[q] + INFLIGHT_W'(add) - INFLIGHT_W'(remove);
      end
    end
  end

  // SHAPERS
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_cbs
    mtn_cbs #(
        .CREDIT_W(CREDIT_W),
        .BOUND_W (BOUND_W),
        .CHARGE_W(WIRE_W)
    ) u_cbs (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .enable_i      (cbs_enable_i[q/NUM_CLASSES][q%NUM_CLASSES]),
        .idle_slope_i  (idle_slope_i[q]),
        .hi_credit_i   (hi_credit_i[q]),
        .lo_credit_i   (lo_credit_i[q]),
        .backlog_i     (backlog[q]),
        .charge_valid_i(charge[q]),
        .charge_bytes_i(charge_bytes),
        .refund_valid_i(refund[q]),
        .refund_bytes_i(refund_bytes_i),
        .eligible_o    (cbs_eligible[q]),
        .credit_o      (credit_o[q])
    );
  end

  // CHECKS
  `MTN_ASSERT(CopyFollowsDequeue, deq_copy_valid_i == $past(deq_valid_o || deq_return_o), clk_i,
              rst_ni)
  `MTN_ASSERT_NEVER(DequeueIdleLane, grant_valid && !lane_idle_i[grant_lane], clk_i, rst_ni)
  `MTN_ASSERT_NEVER(WireTooLong,
                    deq_copy_valid_i && (32'(deq_wire_length_i) > mtn_pkg::MAX_STORED_BYTES + 8),
                    clk_i, rst_ni)
  `MTN_ASSERT(GrantIsRequested, grant_valid |-> lane_request[grant_tier][grant_lane], clk_i,
              rst_ni)
  `MTN_ASSERT(HostTierHostLane,
              grant_valid && (grant_tier == 2'(TIER_HOST)) |-> (32'(grant_lane) == HOST_LANE), clk_i,
              rst_ni)
  logic grant_closed;
  logic inflight_wraps;

  assign grant_closed = grant_valid && (32'(grant_lane) != HOST_LANE) &&
      !gate_status_i[grant_lane>>1].open[lane_class[grant_lane]];
  assign inflight_wraps = done_valid_i && (inflight_q[done_queue_i] == '0) &&
      !(grant_valid && (grant_queue == done_queue_i));

  `MTN_ASSERT_NEVER(ClosedClassSelected, grant_closed, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(InflightWraps, inflight_wraps, clk_i, rst_ni)
  `MTN_COVER(CopyDiscarded, discard_valid, clk_i, rst_ni)
  `MTN_COVER(ReturnedCopySelected, grant_valid && grant_return, clk_i, rst_ni)

endmodule
