// Round-robin arbiter with strict priority between request tiers.

`include "mtn_assert.svh"

module mtn_egr_arbiter #(
    parameter  int unsigned WIDTH   = 4,
    parameter  int unsigned TIERS   = 1,
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1,
    localparam int unsigned TIER_W  = (TIERS > 1) ? $clog2(TIERS) : 1
) (
    input  logic                          clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [  TIERS-1:0][WIDTH-1:0] req_i,          // tier 0 is served first
    input  logic                          advance_i,      // the grant is taken
    output logic                          grant_valid_o,
    output logic [INDEX_W-1:0]            grant_index_o,
    output logic [ TIER_W-1:0]            grant_tier_o
);

  logic [TIERS-1:0][INDEX_W-1:0] last_q;
  logic [TIERS-1:0][INDEX_W-1:0] pick;
  logic [TIERS-1:0]              any;

  function automatic logic [INDEX_W-1:0] lowest(logic [WIDTH-1:0] bits);
    logic [INDEX_W-1:0] index = '0;
    for (int i = WIDTH - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = INDEX_W'(i);
      end
    end
    return index;
  endfunction

  // PICK PER TIER
  // The first request above the last grant wins, else the lowest request.
  always_comb begin
    for (int t = 0; t < TIERS; t++) begin
      logic [WIDTH-1:0] above;
      for (int i = 0; i < WIDTH; i++) begin
        above[i] = (INDEX_W'(i) > last_q[t]);
      end
      any[t] = |req_i[t];
      if (|(req_i[t] & above)) begin
        pick[t] = lowest(req_i[t] & above);
      end else begin
        pick[t] = lowest(req_i[t]);
      end
    end
  end

  // TIER PRIORITY
  always_comb begin
    grant_valid_o = 1'b0;
    grant_index_o = '0;
    grant_tier_o  = '0;
    for (int t = TIERS - 1; t >= 0; t--) begin
      if (any[t]) begin
        grant_valid_o = 1'b1;
        grant_index_o = pick[t];
        grant_tier_o  = TIER_W'(t);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (advance_i && grant_valid_o) begin
      last_q[grant_tier_o] <= grant_index_o;
    end
  end

  `MTN_ASSERT(GrantIsRequested, grant_valid_o |-> req_i[grant_tier_o][grant_index_o], clk_i, rst_ni)
  `MTN_ASSERT(GrantWhenRequested, (|req_i) |-> grant_valid_o, clk_i, rst_ni)

endmodule
