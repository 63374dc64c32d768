// PAUSE timers of one port: honour received quanta, request XOFF and XON.

`include "mtn_assert.svh"

module mtn_pause #(
    parameter int unsigned CYCLES_PER_QUANTUM = 64  // 512 bit times
) (
    input  logic        clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input  logic        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic        enable_i,           // send PAUSE frames
    input  logic [15:0] xoff_quanta_i,
    input  logic        received_valid_i,   // PAUSE frame received and honoured
    input  logic [15:0] received_quanta_i,
    input  logic        congested_i,        // synchronized buffer level
    output logic        hold_o,             // no data frame may start
    output logic        request_o,
    output logic [15:0] request_quanta_o,
    input  logic        request_taken_i,    // first word taken by the express MAC
    input  logic        request_started_i,  // a PAUSE frame starts on the wire
    input  logic        flush_i             // PAUSE frames not yet started are dropped
);

  localparam int unsigned SUB_W = $clog2(CYCLES_PER_QUANTUM);

  // HONOURED PAUSE
  logic [     15:0] hold_quanta_q;
  logic [SUB_W-1:0] hold_sub_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_quanta_q <= '0;
      hold_sub_q    <= '0;
    end else if (received_valid_i) begin
      hold_quanta_q <= received_quanta_i;
      hold_sub_q    <= '0;
    end else if (hold_quanta_q != '0) begin
      hold_sub_q <= hold_sub_q + 1'b1;
      if (hold_sub_q == SUB_W'(CYCLES_PER_QUANTUM - 1)) begin
        hold_quanta_q <= hold_quanta_q - 1'b1;
      end
    end
  end

  assign hold_o = (hold_quanta_q != '0);

  // GENERATED PAUSE
  // While the level stays high, XOFF is sent again after half its quanta
  // have run out at the link partner.
  logic             congested_q;
  logic             xoff_sent_q;
  logic [     15:0] refresh_quanta_q;
  logic [SUB_W-1:0] refresh_sub_q;
  logic             refresh_due;
  logic             request_q;
  logic [     15:0] request_quanta_q;
  logic [     15:0] refresh_start;
  logic             taken;

  // FRAMES IN FLIGHT
  // A PAUSE frame can wait behind a preemptable fragment between the take and
  // its start, so the refresh counts from the start of the last XOFF. Two
  // PAUSE frames can be taken before the first one starts.
  logic [      1:0] waiting_q;  // taken, not yet started
  logic             xoff_waiting_q;  // the last XOFF taken has not started
  logic [      1:0] xoff_ahead_q;  // starts to come up to that XOFF
  logic             xoff_started;
  logic             frame_lost;

  assign taken         = request_o && request_taken_i;
  assign xoff_started  = request_started_i && xoff_waiting_q && (xoff_ahead_q == 2'd1);
  assign frame_lost    = flush_i && (waiting_q != 2'(request_started_i));
  assign refresh_start = (xoff_quanta_i > 16'd1) ? (xoff_quanta_i >> 1) : 16'd1;
  assign refresh_due   = xoff_sent_q && !xoff_waiting_q && (refresh_quanta_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else if (flush_i) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= waiting_q + 2'(taken) - 2'(request_started_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      congested_q      <= 1'b0;
      xoff_sent_q      <= 1'b0;
      xoff_waiting_q   <= 1'b0;
      xoff_ahead_q     <= '0;
      refresh_quanta_q <= '0;
      refresh_sub_q    <= '0;
      request_q        <= 1'b0;
      request_quanta_q <= '0;
    end else begin
      congested_q <= congested_i && enable_i;

      if (refresh_quanta_q != '0) begin
        refresh_sub_q <= refresh_sub_q + 1'b1;
        if (refresh_sub_q == SUB_W'(CYCLES_PER_QUANTUM - 1)) begin
          refresh_quanta_q <= refresh_quanta_q - 1'b1;
        end
      end

      // Refresh timer
      if (xoff_started) begin
        xoff_waiting_q   <= 1'b0;
        refresh_quanta_q <= refresh_start;
        refresh_sub_q    <= '0;
      end else if (request_started_i && xoff_waiting_q) begin
        xoff_ahead_q <= xoff_ahead_q - 1'b1;
      end

      // Requests
      if (frame_lost) begin
        // A dropped PAUSE frame is asked for again unless a newer request waits
        xoff_sent_q    <= 1'b0;
        xoff_waiting_q <= 1'b0;
        if (enable_i && !request_q) begin
          request_q        <= 1'b1;
          request_quanta_q <= xoff_sent_q ? xoff_quanta_i : '0;
        end
      end else if (taken) begin
        request_q <= 1'b0;
        if (request_quanta_q != '0) begin
          xoff_sent_q      <= 1'b1;
          xoff_waiting_q   <= 1'b1;
          xoff_ahead_q     <= waiting_q + 2'd1 - 2'(request_started_i);
          refresh_quanta_q <= '0;
        end else begin
          xoff_sent_q      <= 1'b0;
          xoff_waiting_q   <= 1'b0;
          refresh_quanta_q <= '0;
        end
      end else if (congested_i && enable_i && (!congested_q || (refresh_due && !request_q))) begin
        request_q        <= 1'b1;
        request_quanta_q <= xoff_quanta_i;
      end else if (!(congested_i && enable_i) && congested_q && enable_i) begin
        request_q        <= 1'b1;
        request_quanta_q <= '0;
      end else if (!enable_i) begin
        request_q      <= 1'b0;
        xoff_sent_q    <= 1'b0;
        xoff_waiting_q <= 1'b0;
      end
    end
  end

  assign request_o        = request_q;
  assign request_quanta_o = request_quanta_q;

  `MTN_ASSERT_NEVER(TakenWithoutRequest, request_taken_i && !request_o, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(StartWithoutFrame, request_started_i && (waiting_q == '0), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(TooManyWaiting, taken && (waiting_q == 2'd3), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(RefreshBeforeStart, xoff_waiting_q && (refresh_quanta_q != '0), clk_i, rst_ni)
  `MTN_ASSERT(RefreshFromStart,
              xoff_started && !taken |=> refresh_quanta_q == $past(refresh_start), clk_i, rst_ni)
  `MTN_ASSERT(HoldCountsDown, !received_valid_i |=> hold_quanta_q <= $past(hold_quanta_q), clk_i,
              rst_ni)

endmodule
