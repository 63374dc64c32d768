// Timestamps rising edges of one asynchronous capture input.

`include "mtn_assert.svh"

module mtn_time_capture
  import mtn_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input  logic                        clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                        enable_i,
    input  logic                        capture_i,
    input  ptp_time_t                   now_i,
    input  logic      [NS_W+FRAC_W-1:0] latency_i,         // ns and fraction
    input  logic                        pop_i,
    output logic                        valid_o,
    output ptp_time_t                   head_o,
    output logic      [$clog2(DEPTH):0] level_o,
    input  logic                        clear_overflow_i,
    output logic      [            7:0] overflow_o
);

  localparam logic signed [NS_W+1:0] BILLION = (NS_W + 2)'(NS_PER_SEC);

  // EDGE DETECT
  logic synced;
  logic synced_q;
  logic edge_seen;

  mtn_sync_2ff #(
      .WIDTH(1)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (capture_i),
      .q_o   (synced)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synced_q <= 1'b0;
    end else begin
      synced_q <= synced;
    end
  end

  assign edge_seen = enable_i && synced && !synced_q;

  // LATENCY REMOVAL
  // The edge is seen 1.5 increments after the input rose, on average over
  // the unknown phase, so that much is taken off the time of the edge.
  logic                      taken_q;
  ptp_time_t                 taken_time_q;
  logic                      corrected_q;
  logic signed [   NS_W+1:0] corrected_ns_raw_q;
  logic        [ FRAC_W-1:0] corrected_frac_q;
  logic        [EPOCH_W-1:0] corrected_epoch_q;
  logic        [  SEC_W-1:0] corrected_sec_q;
  logic        [  SEC_W-1:0] corrected_sec_less_q;  // one second earlier
  ptp_time_t                 stamp;
  logic                      push_q;
  ptp_time_t                 stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q              <= 1'b0;
      taken_time_q         <= '0;
      corrected_q          <= 1'b0;
      corrected_ns_raw_q   <= '0;
      corrected_frac_q     <= '0;
      corrected_epoch_q    <= '0;
      corrected_sec_q      <= '0;
      corrected_sec_less_q <= '0;
      push_q               <= 1'b0;
      stamp_q              <= '0;
    end else begin
      taken_q <= edge_seen;
      if (edge_seen) begin
        taken_time_q <= now_i;
      end

      corrected_q <= taken_q;
      if (taken_q) begin
        {corrected_ns_raw_q, corrected_frac_q} <= {2'b00, taken_time_q.ns, taken_time_q.frac} -
            {2'b00, latency_i};
        corrected_epoch_q <= taken_time_q.epoch;
        corrected_sec_q <= taken_time_q.sec;
        corrected_sec_less_q <= taken_time_q.sec - 1'b1;
      end

      push_q <= corrected_q;
      if (corrected_q) begin
        stamp_q <= stamp;
      end
    end
  end

  always_comb begin
    stamp.epoch = corrected_epoch_q;
    stamp.frac  = corrected_frac_q;
    if (corrected_ns_raw_q < 0) begin
      stamp.ns  = NS_W'(corrected_ns_raw_q + BILLION);
      stamp.sec = corrected_sec_less_q;
    end else begin
      stamp.ns  = NS_W'(corrected_ns_raw_q);
      stamp.sec = corrected_sec_q;
    end
  end

  // FIFO AND OVERFLOW COUNT
  logic ready;

  mtn_sync_fifo #(
      .WIDTH($bits(ptp_time_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(push_q),
      .wr_data_i (stamp_q),
      .wr_ready_o(ready),
      .rd_valid_o(valid_o),
      .rd_data_o (head_o),
      .rd_ready_i(pop_i),
      .count_o   (level_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_o <= '0;
    end else if (clear_overflow_i) begin
      overflow_o <= '0;
    end else if (push_q && !ready && overflow_o != '1) begin
      overflow_o <= overflow_o + 1'b1;
    end
  end

  `MTN_ASSERT_KNOWN(EdgeKnown, edge_seen, clk_i, rst_ni)
  `MTN_ASSERT(StampInRange, push_q |-> 32'(stamp_q.ns) < 32'(NS_PER_SEC), clk_i, rst_ni)

endmodule
