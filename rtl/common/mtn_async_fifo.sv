// Show-ahead clock-crossing FIFO with a flush handshake on either reset.

`include "mtn_assert.svh"

module mtn_async_fifo #(
    parameter  int unsigned WIDTH = 32,
    parameter  int unsigned DEPTH = 16,
    localparam int unsigned PTR_W = $clog2(DEPTH) + 1
) (
    input  logic             wr_clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input  logic             wr_rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic             wr_valid_i,
    input  logic [WIDTH-1:0] wr_data_i,
    output logic             wr_ready_o,
    output logic [PTR_W-1:0] wr_space_o,
    output logic             wr_active_o,
    output logic             wr_flush_o,
    input  logic             rd_clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic             rd_rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic             rd_valid_o,
    output logic [WIDTH-1:0] rd_data_o,
    input  logic             rd_ready_i,
    output logic             rd_active_o,
    output logic             rd_flush_o
);

  localparam int unsigned ADDR_W = PTR_W - 1;
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  // Pointers have no reset. They are cleared only inside the flush handshake,
  // while the other side is not using them, so that a reset of one side never
  // moves a Gray pointer that the other side is sampling. The write side
  // clears its pointer when the read side acknowledges its request, and the
  // read side clears its own only after it has seen the write pointer at zero
  // for SETTLE_CYCLES cycles.
  //
  // A reset of either side also resets the handshake state of the other
  // side, and each side keeps a fence flag that is set at once by the other
  // side's reset and cleared one cycle after it has dropped its own handshake
  // level. The reset side ignores the other side's level until that fence
  // reads clear, so no request or acknowledge from before a reset can answer
  // one raised after it, whatever the ratio of the clocks. A request phase
  // bit alone would not do, because a reset returns it to a value that an
  // old acknowledge may still carry.

  function automatic logic [PTR_W-1:0] to_gray(logic [PTR_W-1:0] binary);
    return binary ^ (binary >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] to_binary(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] binary;
    binary[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      binary[i] = gray[i] ^ binary[i+1];
    end
    return binary;
  endfunction

  typedef enum logic [2:0] {
    WR_START,    // wait for the read fence and no acknowledge
    WR_ISOLATE,  // request asserted, wait for the read side to stop
    WR_CLEAR,    // request released, wait for the read side to restart
    WR_SETTLE,
    WR_ACTIVE
  } wr_state_e;

  typedef enum logic [1:0] {
    RD_WAIT,      // after either reset, wait for a request
    RD_ISOLATED,  // acknowledge asserted, reads stopped
    RD_SETTLE,
    RD_ACTIVE
  } rd_state_e;

  // Write side state
  wr_state_e                wr_state_q;
  logic                     wr_request_q;
  logic      [SETTLE_W-1:0] wr_settle_q;
  logic      [   PTR_W-1:0] wr_binary_q;
  logic      [   PTR_W-1:0] wr_gray_q;
  logic      [   WIDTH-1:0] memory_q                                         [DEPTH];
  logic                     wr_acknowledge;
  logic      [   PTR_W-1:0] wr_peer_gray;
  logic      [   PTR_W-1:0] wr_used;
  logic                     wr_push;
  logic                     wr_clear;
  logic                     rd_reset_caught_n;
  logic                     wr_peer_alive;
  logic                     wr_peer_reset_q;
  logic                     wr_fence_q;  // read-side reset not yet taken in
  logic                     wr_peer_fence;
  logic                     wr_stopped;

  // Read side state
  rd_state_e                rd_state_q;
  logic                     rd_acknowledge_q;
  logic      [SETTLE_W-1:0] rd_settle_q;
  logic      [   PTR_W-1:0] rd_binary_q;
  logic      [   PTR_W-1:0] rd_gray_q;
  logic                     rd_request;
  logic      [   PTR_W-1:0] rd_peer_gray;
  logic                     rd_pop;
  logic                     rd_clear;
  logic                     wr_reset_caught_n;
  logic                     rd_peer_alive;
  logic                     rd_peer_reset_q;
  logic                     rd_fence_q;  // write-side reset not yet taken in
  logic                     rd_peer_fence;
  logic                     rd_stopped;

  // WRITE SIDE
  // A read-side reset of any length is stretched here to at least two write
  // clocks, so the write side always restarts the handshake after it.
  mtn_reset_sync u_read_reset_catch (
      .clk_i (wr_clk_i),
      .rst_ni(rd_rst_ni),
      .rst_no(rd_reset_caught_n)
  );

  mtn_sync_2ff #(
      .WIDTH(1)
  ) u_read_reset_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_reset_caught_n),
      .q_o   (wr_peer_alive)
  );

  mtn_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_read_fence_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_fence_q),
      .q_o   (wr_peer_fence)
  );

  mtn_sync_2ff #(
      .WIDTH(1)
  ) u_acknowledge_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_acknowledge_q),
      .q_o   (wr_acknowledge)
  );

  mtn_sync_2ff #(
      .WIDTH(PTR_W)
  ) u_read_pointer_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_gray_q),
      .q_o   (wr_peer_gray)
  );

  assign wr_used     = wr_binary_q - to_binary(wr_peer_gray);
  assign wr_active_o = (wr_state_q == WR_ACTIVE);
  assign wr_ready_o  = wr_active_o && (wr_used < PTR_W'(DEPTH));
  assign wr_space_o  = wr_active_o ? PTR_W'(DEPTH) - wr_used : '0;
  assign wr_push     = wr_valid_i && wr_ready_o;
  assign wr_clear    = wr_acknowledge && ((wr_state_q == WR_ISOLATE) || (wr_state_q == WR_CLEAR));
  assign wr_stopped  = !wr_peer_alive || wr_peer_fence;

  // Read fence
  // Cleared one cycle after the request was forced low, so the read side
  // never sees the fence clear while an old request is still in its
  // synchronizer.
  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_peer_reset_q <= 1'b1;
    end else begin
      wr_peer_reset_q <= !wr_peer_alive;
    end
  end

  always_ff @(posedge wr_clk_i or negedge rd_reset_caught_n) begin
    if (!rd_reset_caught_n) begin
      wr_fence_q <= 1'b1;
    end else if (wr_peer_reset_q) begin
      wr_fence_q <= 1'b0;
    end
  end

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_state_q   <= WR_START;
      wr_request_q <= 1'b0;
      wr_settle_q  <= '0;
      wr_flush_o   <= 1'b0;
    end else begin
      wr_flush_o <= 1'b0;
      if (wr_stopped) begin
        wr_state_q   <= WR_START;
        wr_request_q <= 1'b0;
      end else begin
        unique case (wr_state_q)
          WR_START: begin
            if (!wr_acknowledge) begin
              wr_state_q   <= WR_ISOLATE;
              wr_request_q <= 1'b1;
            end
          end
          WR_ISOLATE: begin
            if (wr_acknowledge) begin
              wr_state_q   <= WR_CLEAR;
              wr_request_q <= 1'b0;
            end
          end
          WR_CLEAR: begin
            if (!wr_acknowledge) begin
              wr_state_q  <= WR_SETTLE;
              wr_settle_q <= '0;
            end
          end
          WR_SETTLE: begin
            wr_settle_q <= wr_settle_q + 1'b1;
            if (wr_settle_q == SETTLE_W'(SETTLE_CYCLES - 1)) begin
              wr_state_q <= WR_ACTIVE;
              wr_flush_o <= 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (wr_clear) begin
      wr_binary_q <= '0;
      wr_gray_q   <= '0;
    end else if (wr_push) begin
      wr_binary_q <= wr_binary_q + 1'b1;
      wr_gray_q   <= to_gray(wr_binary_q + 1'b1);
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (wr_push) begin
      memory_q[wr_binary_q[ADDR_W-1:0]] <= wr_data_i;
    end
  end

  // READ SIDE
  mtn_reset_sync u_write_reset_catch (
      .clk_i (rd_clk_i),
      .rst_ni(wr_rst_ni),
      .rst_no(wr_reset_caught_n)
  );

  mtn_sync_2ff #(
      .WIDTH(1)
  ) u_write_reset_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_reset_caught_n),
      .q_o   (rd_peer_alive)
  );

  mtn_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_write_fence_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_fence_q),
      .q_o   (rd_peer_fence)
  );

  mtn_sync_2ff #(
      .WIDTH(1)
  ) u_request_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_request_q),
      .q_o   (rd_request)
  );

  mtn_sync_2ff #(
      .WIDTH(PTR_W)
  ) u_write_pointer_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_gray_q),
      .q_o   (rd_peer_gray)
  );

  assign rd_active_o = (rd_state_q == RD_ACTIVE);
  assign rd_valid_o = rd_active_o && (rd_gray_q != rd_peer_gray);
  assign rd_data_o = memory_q[rd_binary_q[ADDR_W-1:0]];
  assign rd_pop = rd_valid_o && rd_ready_i;
  assign rd_stopped = !rd_peer_alive || rd_peer_fence;
  assign rd_clear    = (rd_state_q == RD_SETTLE) && !rd_request && (rd_peer_gray == '0) &&
      (rd_settle_q == SETTLE_W'(SETTLE_CYCLES - 1));

  // Write fence
  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_peer_reset_q <= 1'b1;
    end else begin
      rd_peer_reset_q <= !rd_peer_alive;
    end
  end

  always_ff @(posedge rd_clk_i or negedge wr_reset_caught_n) begin
    if (!wr_reset_caught_n) begin
      rd_fence_q <= 1'b1;
    end else if (rd_peer_reset_q) begin
      rd_fence_q <= 1'b0;
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_state_q       <= RD_WAIT;
      rd_acknowledge_q <= 1'b0;
      rd_settle_q      <= '0;
      rd_flush_o       <= 1'b0;
    end else begin
      rd_flush_o <= 1'b0;
      if (rd_stopped) begin
        rd_state_q       <= RD_WAIT;
        rd_acknowledge_q <= 1'b0;
      end else begin
        unique case (rd_state_q)
          RD_WAIT, RD_ACTIVE: begin
            if (rd_request) begin
              rd_state_q       <= RD_ISOLATED;
              rd_acknowledge_q <= 1'b1;
            end
          end
          RD_ISOLATED: begin
            if (!rd_request) begin
              rd_state_q  <= RD_SETTLE;
              rd_settle_q <= '0;
            end
          end
          default: begin
            if (rd_request) begin
              rd_state_q <= RD_ISOLATED;
            end else if (rd_clear) begin
              rd_state_q       <= RD_ACTIVE;
              rd_acknowledge_q <= 1'b0;
              rd_flush_o       <= 1'b1;
            end else if (rd_peer_gray != '0) begin
              rd_settle_q <= '0;
            end else begin
              rd_settle_q <= rd_settle_q + 1'b1;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge rd_clk_i) begin
    if (rd_clear) begin
      rd_binary_q <= '0;
      rd_gray_q   <= '0;
    end else if (rd_pop) begin
      rd_binary_q <= rd_binary_q + 1'b1;
      rd_gray_q   <= to_gray(rd_binary_q + 1'b1);
    end
  end

  // ASSERTIONS
  `MTN_ASSERT(DepthPowerOfTwo, DEPTH == (1 << ADDR_W), wr_clk_i, wr_rst_ni)
  `MTN_ASSERT_NEVER(WriteOverflow, wr_active_o && (wr_used > PTR_W'(DEPTH)), wr_clk_i, wr_rst_ni)
  `MTN_ASSERT_NEVER(ReadOverrun, rd_active_o && (to_binary(rd_peer_gray
                    ) - rd_binary_q > PTR_W'(DEPTH)), rd_clk_i, rd_rst_ni)
  `MTN_ASSERT(ReadHeldUntilTaken, rd_valid_o && !rd_ready_i |=> (rd_valid_o && $stable(rd_data_o)
                                  ) || !rd_active_o, rd_clk_i, rd_rst_ni)
  `MTN_ASSERT_KNOWN(ReadValidKnown, rd_valid_o, rd_clk_i, rd_rst_ni)
  `MTN_ASSERT_KNOWN(WriteReadyKnown, wr_ready_o, wr_clk_i, wr_rst_ni)

endmodule
