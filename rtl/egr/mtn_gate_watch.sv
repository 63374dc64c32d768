// Window figures measured from a gate status that a testbench drives.

`include "mtn_assert.svh"

module mtn_gate_watch #(
    parameter  int unsigned N_LINE_PORTS = 10,
    localparam int unsigned NUM_CLASSES  = mtn_pkg::NUM_CLASSES,
    localparam int unsigned RUN_W        = mtn_pkg::GATE_RUN_W
) (
    input  logic                                     clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the epoch and the low ns bits are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtn_pkg::ptp_time_t                       now_i,
    input  mtn_pkg::gate_status_t [N_LINE_PORTS-1:0] gate_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output mtn_pkg::gate_runs_t   [N_LINE_PORTS-1:0] gate_runs_o
);

  localparam int unsigned TICK_W = 4;
  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  // Built with external gates alone, which neither variant has, and counted
  // in the egress unit benches
  // verilator coverage_off

  // 10^9 is a multiple of 16, so the low ns bits step by the same amount
  // across a second boundary.
  logic [mtn_pkg::EPOCH_W-1:0] epoch_q;
  logic [TICK_W-1:0]           tick_ns_q;
  logic [TICK_W-1:0]           tick;
  logic                        stepped;

  assign tick    = now_i.ns[TICK_W-1:0] - tick_ns_q;
  assign stepped = (now_i.epoch != epoch_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q   <= '0;
      tick_ns_q <= '0;
    end else begin
      epoch_q   <= now_i.epoch;
      tick_ns_q <= now_i.ns[TICK_W-1:0];
    end
  end

  // WINDOW LENGTHS
  // Each window is measured from its first open cycle to its last one. The
  // longer of the last two whole windows is kept, since a testbench may
  // change its gate pattern. A window that a step crosses is not counted.
  logic [N_LINE_PORTS-1:0][NUM_CLASSES-1:0]            open_q;
  logic [N_LINE_PORTS-1:0][NUM_CLASSES-1:0]            whole_q;
  logic [N_LINE_PORTS-1:0][NUM_CLASSES-1:0][1:0]       seen_q;  // whole windows, saturating
  logic [N_LINE_PORTS-1:0][NUM_CLASSES-1:0][RUN_W-1:0] elapsed_q;
  logic [N_LINE_PORTS-1:0][NUM_CLASSES-1:0][RUN_W-1:0] last_q;
  logic [N_LINE_PORTS-1:0][NUM_CLASSES-1:0][RUN_W-1:0] before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= '0;
      whole_q   <= '0;
      seen_q    <= '0;
      elapsed_q <= '0;
      last_q    <= '0;
      before_q  <= '0;
    end else begin
      for (int p = 0; p < int'(N_LINE_PORTS); p++) begin
        for (int c = 0; c < int'(NUM_CLASSES); c++) begin
          logic open;
          logic [RUN_W:0] sum;
          open = gate_status_i[p].open[c];
          open_q[p][c] <= open;
          sum = {1'b0, elapsed_q[p][c]} + (RUN_W + 1)'(tick);
          if (open && !open_q[p][c]) begin
            elapsed_q[p][c] <= '0;
            whole_q[p][c]   <= !stepped;
          end else if (open) begin
            elapsed_q[p][c] <= sum[RUN_W] ? RUN_MAX : sum[RUN_W-1:0];
            if (stepped) whole_q[p][c] <= 1'b0;
          end else if (open_q[p][c] && whole_q[p][c]) begin
            if (seen_q[p][c] != 2'd2) seen_q[p][c] <= seen_q[p][c] + 1'b1;
            last_q[p][c]   <= elapsed_q[p][c];
            before_q[p][c] <= last_q[p][c];
          end
        end
      end
    end
  end

  // FIGURES
  // A class with fewer than two whole windows seen never drops a copy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_runs_o <= '0;
    end else begin
      for (int p = 0; p < int'(N_LINE_PORTS); p++) begin
        gate_runs_o[p].windows_known <= 1'b1;
        gate_runs_o[p].hold_limited  <= 1'b0;
        gate_runs_o[p].hold_remain   <= '1;
        for (int c = 0; c < int'(NUM_CLASSES); c++) begin
          logic [RUN_W-1:0] window;
          window = (last_q[p][c] > before_q[p][c]) ? last_q[p][c] : before_q[p][c];
          if (open_q[p][c] && whole_q[p][c] && (elapsed_q[p][c] > window)) window = elapsed_q[p][c];
          if (seen_q[p][c] != 2'd2) window = RUN_MAX;
          gate_runs_o[p].window[c]      <= window;
          gate_runs_o[p].free_window[c] <= window;
        end
      end
    end
  end

  // CHECKS
  `MTN_ASSERT_KNOWN(FiguresKnown, gate_runs_o, clk_i, rst_ni)
  `MTN_COVER(WindowSeen, seen_q[0][0] == 2'd2, clk_i, rst_ni)
  // verilator coverage_on

endmodule
