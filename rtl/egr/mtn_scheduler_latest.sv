// Latest start of each selected line copy, chained through the copies of its queue.

`include "mtn_assert.svh"

module mtn_scheduler_latest #(
    parameter  int unsigned N_LINE_PORTS    = 10,
    parameter  int unsigned N_GMII          = 8,
    localparam int unsigned NUM_CLASSES     = mtn_pkg::NUM_CLASSES,
    localparam int unsigned NUM_LINE_QUEUES = N_LINE_PORTS * NUM_CLASSES,
    localparam int unsigned QUEUE_W         = mtn_pkg::PORT_W + mtn_pkg::CLASS_W,
    localparam int unsigned REMAIN_W        = mtn_pkg::GATE_REMAIN_W,
    localparam int unsigned NS_W            = 20,
    localparam int unsigned OFFSET_W        = REMAIN_W + 1
) (
    input  logic                                         clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the epoch, the two low bits of the seconds and the ns are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtn_pkg::ptp_time_t                           now_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mtn_pkg::gate_status_t [   N_LINE_PORTS-1:0]  gate_status_i,
    input  logic                  [   N_LINE_PORTS-1:0]  gate_enable_i,
    input  mtn_pkg::gate_gen_t    [   N_LINE_PORTS-1:0]  gate_generation_i,
    // the line copy selected in the cycle before
    input  logic                                         sel_valid_i,
    input  logic                  [        QUEUE_W-1:0]  sel_queue_i,
    input  mtn_pkg::lane_t                               sel_lane_i,
    input  logic                  [           NS_W-1:0]  sel_need_ns_i,  // t(N) of the copy
    input  logic                                         sel_chain_i,  // an earlier copy is in flight
    input  logic                  [NUM_LINE_QUEUES-1:0]  inflight_i,  // copies of the queue in flight
    output logic                  [NUM_LINE_QUEUES-1:0]  passed_o,  // latest start in flight has passed
    output logic                  [   N_LINE_PORTS-1:0]  renew_o,  // a stale copy needs a new generation
    output logic                                         latest_valid_o,
    output mtn_pkg::lane_t                               latest_lane_o,
    output mtn_pkg::latest_start_t                       latest_o,
    output mtn_pkg::latest_start_t                       close_o
);

  localparam int unsigned LATEST_MARGIN_NS = 8;
  localparam int unsigned PASSED_MARGIN_NS = 16;  // a copy selected now is at least this late
  localparam int unsigned NS_PER_SEC = mtn_pkg::NS_PER_SEC;

  function automatic logic xgmii_port(int p);
    return (p >= int'(N_GMII));
  endfunction

  // Seconds compare modulo 4, as MAC tx does: true when a is after b.
  function automatic logic after(logic [1:0] a_sec, logic [mtn_pkg::NS_W-1:0] a_ns,
                                 logic [1:0] b_sec, logic [mtn_pkg::NS_W-1:0] b_ns);
    logic [1:0] seconds;
    seconds = a_sec - b_sec;
    if (seconds == 2'd0) begin
      return a_ns > b_ns;
    end
    return (seconds != 2'd3);
  endfunction

  // A time offset ns after now, as a latest_start_t. The sum and the sum
  // less a second are formed side by side, so the carry into the seconds
  // costs no second adder in series.
  function automatic mtn_pkg::latest_start_t time_after(
      mtn_pkg::gate_gen_t gen, logic bounded, logic [mtn_pkg::EPOCH_W-1:0] epoch,
      logic [1:0] sec, logic [mtn_pkg::NS_W-1:0] ns, logic [30:0] offset);
    mtn_pkg::latest_start_t result;
    logic [29:0] sum;  // below 2^30, since the offset is below 2^25
    logic [30:0] wrapped;
    sum = ns + 30'(offset);
    wrapped = 31'(ns) + offset - 31'(NS_PER_SEC);
    result.gen = gen;
    result.valid = bounded;
    result.epoch = epoch;
    if (!wrapped[30]) begin
      result.sec = sec + 1'b1;
      result.ns  = mtn_pkg::NS_W'(wrapped);
    end else begin
      result.sec = sec;
      result.ns  = mtn_pkg::NS_W'(sum);
    end
    return result;
  endfunction

  // STAGE 1
  // The selection of the cycle before, with the gate state and time of
  // this cycle. The copy itself is already counted in flight.
  logic                        lat1_valid_q;
  logic                        lat1_gated_q;  // the port's gates are enabled
  logic                        lat1_limited_q;  // a close is within the range of remain
  logic [QUEUE_W-1:0]          lat1_queue_q;
  mtn_pkg::lane_t              lat1_lane_q;
  logic [OFFSET_W-1:0]         lat1_offset_q;
  logic [REMAIN_W-1:0]         lat1_remain_q;
  logic                        lat1_chain_q;
  logic [mtn_pkg::NS_W-1:0]    lat1_now_ns_q;
  logic [1:0]                  lat1_now_sec_q;
  logic [mtn_pkg::EPOCH_W-1:0] lat1_now_epoch_q;
  mtn_pkg::gate_gen_t          lat1_gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lat1_valid_q     <= 1'b0;
      lat1_gated_q     <= 1'b0;
      lat1_limited_q   <= 1'b0;
      lat1_queue_q     <= '0;
      lat1_lane_q      <= '0;
      lat1_offset_q    <= '0;
      lat1_remain_q    <= '0;
      lat1_chain_q     <= 1'b0;
      lat1_now_ns_q    <= '0;
      lat1_now_sec_q   <= '0;
      lat1_now_epoch_q <= '0;
      lat1_gen_q       <= '0;
    end else begin
      lat1_valid_q <= sel_valid_i;
      if (sel_valid_i) begin
        int p;
        int c;
        logic [OFFSET_W:0] offset;
        logic [REMAIN_W-1:0] remain;
        p = int'(32'(sel_queue_i) >> mtn_pkg::CLASS_W);
        c = int'(sel_queue_i[mtn_pkg::CLASS_W-1:0]);
        remain = gate_status_i[p].remain[c];
        // The need less the IFG, rounded down, so that the latest start holds
        // for the start of the preamble, where MAC tx makes its check. All
        // ones is taken as the number, which bounds a copy whose close is
        // beyond the range of remain.
        offset = (OFFSET_W + 1)'(remain) + (OFFSET_W + 1)'(xgmii_port(p) ? 9 : 96) -
            (OFFSET_W + 1)'(sel_need_ns_i) - (OFFSET_W + 1)'(LATEST_MARGIN_NS);
        lat1_gated_q     <= gate_enable_i[p];
        lat1_limited_q   <= !(&remain);
        lat1_queue_q     <= sel_queue_i;
        lat1_lane_q      <= sel_lane_i;
        lat1_offset_q    <= offset[OFFSET_W] ? '0 : offset[OFFSET_W-1:0];
        lat1_remain_q    <= remain;
        lat1_chain_q     <= sel_chain_i;
        lat1_now_ns_q    <= now_i.ns;
        lat1_now_sec_q   <= now_i.sec[1:0];
        lat1_now_epoch_q <= now_i.epoch;
        lat1_gen_q       <= gate_generation_i[p];
      end
    end
  end

  // STAGE 2
  logic                   lat2_valid_q;
  logic [QUEUE_W-1:0]     lat2_queue_q;
  mtn_pkg::lane_t         lat2_lane_q;
  mtn_pkg::latest_start_t lat2_latest_q;
  mtn_pkg::latest_start_t lat2_close_q;
  logic                   lat2_chain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lat2_valid_q  <= 1'b0;
      lat2_queue_q  <= '0;
      lat2_lane_q   <= '0;
      lat2_latest_q <= '0;
      lat2_close_q  <= '0;
      lat2_chain_q  <= 1'b0;
    end else begin
      lat2_valid_q <= lat1_valid_q;
      if (lat1_valid_q) begin
        lat2_queue_q <= lat1_queue_q;
        lat2_lane_q <= lat1_lane_q;
        lat2_latest_q <= time_after(
            lat1_gen_q,
            lat1_gated_q,
            lat1_now_epoch_q,
            lat1_now_sec_q,
            lat1_now_ns_q,
            31'(lat1_offset_q)
        );
        lat2_close_q <= time_after(
            '0,
            lat1_limited_q,
            lat1_now_epoch_q,
            lat1_now_sec_q,
            lat1_now_ns_q,
            31'(lat1_remain_q)
        );
        lat2_chain_q <= lat1_chain_q;
      end
    end
  end

  // CHAIN
  // A copy behind another copy of its queue in flight takes that copy's
  // latest start when it is earlier, and always its gate generation, so that
  // a late copy is never passed.
  mtn_pkg::latest_start_t [NUM_LINE_QUEUES-1:0] last_latest_q;
  mtn_pkg::latest_start_t                       chained_latest;

  always_comb begin
    chained_latest = lat2_latest_q;
    if (lat2_chain_q && last_latest_q[lat2_queue_q].valid &&
        (!lat2_latest_q.valid || (last_latest_q[lat2_queue_q].epoch != lat2_latest_q.epoch) ||
         after(
            lat2_latest_q.sec,
            lat2_latest_q.ns,
            last_latest_q[lat2_queue_q].sec,
            last_latest_q[lat2_queue_q].ns
        ))) begin
      chained_latest = last_latest_q[lat2_queue_q];
    end
    if (lat2_chain_q) chained_latest.gen = last_latest_q[lat2_queue_q].gen;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latest_valid_o <= 1'b0;
      latest_lane_o  <= '0;
      latest_o       <= '0;
      close_o        <= '0;
      last_latest_q  <= '0;
    end else begin
      latest_valid_o <= lat2_valid_q;
      if (lat2_valid_q) begin
        latest_lane_o <= lat2_lane_q;
        latest_o <= chained_latest;
        close_o <= lat2_close_q;
        last_latest_q[lat2_queue_q] <= chained_latest;
      end
    end
  end

  // PASSED LATEST STARTS
  // A queue whose last copy in flight can no longer start in time, or
  // belongs to an earlier gate generation, waits for that copy's outcome, so
  // that no new copy inherits a latest start that has passed. The margin
  // covers the age of the flag and the selection.
  logic [mtn_pkg::NS_W-1:0] soon_ns;
  logic [1:0]               soon_sec;

  always_comb begin
    logic [mtn_pkg::NS_W:0] sum;
    sum = {1'b0, now_i.ns} + (mtn_pkg::NS_W + 1)'(PASSED_MARGIN_NS);
    if (sum >= (mtn_pkg::NS_W + 1)'(NS_PER_SEC)) begin
      soon_ns  = mtn_pkg::NS_W'(sum - (mtn_pkg::NS_W + 1)'(NS_PER_SEC));
      soon_sec = now_i.sec[1:0] + 1'b1;
    end else begin
      soon_ns  = mtn_pkg::NS_W'(sum);
      soon_sec = now_i.sec[1:0];
    end
  end

  // The flag holds until the queue has no copy in flight, because the
  // seconds compare modulo 4 would take a latest start more than 2 s past
  // for one ahead.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_o <= '0;
    end else begin
      for (int q = 0; q < NUM_LINE_QUEUES; q++) begin
        passed_o[q] <= inflight_i[q] && (passed_o[q] ||
            (last_latest_q[q].gen != gate_generation_i[q >> mtn_pkg::CLASS_W]) ||
            last_latest_q[q].valid &&
            ((last_latest_q[q].epoch != now_i.epoch) ||
             !after(last_latest_q[q].sec, last_latest_q[q].ns, soon_sec, soon_ns)));
      end
    end
  end

  // STALE COPIES
  // MAC tx compares the seconds of a latest start modulo 4 as well. A copy
  // held past its latest start across a second boundary, for instance by
  // PAUSE, gets a new gate generation, which MAC tx finds late at any age.
  logic [N_LINE_PORTS-1:0] stale;
  logic [N_LINE_PORTS-1:0] armed_q;
  logic                    second_q;

  always_comb begin
    stale = '0;
    for (int q = 0; q < NUM_LINE_QUEUES; q++) begin
      if (passed_o[q] && (last_latest_q[q].gen == gate_generation_i[q>>mtn_pkg::CLASS_W]))
        stale[q>>mtn_pkg::CLASS_W] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
      armed_q  <= '0;
    end else begin
      second_q <= now_i.sec[0];
      for (int p = 0; p < N_LINE_PORTS; p++) begin
        if (!stale[p]) armed_q[p] <= 1'b0;
        else if (now_i.sec[0] != second_q) armed_q[p] <= 1'b1;
      end
    end
  end

  assign renew_o = armed_q & stale;

  // CHECKS
  `MTN_ASSERT_NEVER(LatestOfHostLane, sel_valid_i && (32'(sel_lane_i) >= 2 * N_LINE_PORTS), clk_i,
                    rst_ni)
  `MTN_COVER(PassedLatestStart, |passed_o, clk_i, rst_ni)
  `MTN_COVER(SaturatedLatestStart, lat1_valid_q && lat1_gated_q && !lat1_limited_q, clk_i, rst_ni)

endmodule
