// Reset synchronizer: asserts at once, releases after two clock edges.

`include "mtn_assert.svh"

module mtn_reset_sync (
    input  logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic rst_no
);

  logic [1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= 2'b00;
    end else begin
      stage_q <= {stage_q[0], 1'b1};
    end
  end

  assign rst_no = stage_q[1];

  `MTN_ASSERT(ReleaseAfterTwoEdges, $rose(rst_no) |-> $past(stage_q[0]), clk_i, rst_ni)
  `MTN_ASSERT(OutputLowUnderReset, !rst_ni |=> !rst_no || rst_ni, clk_i, 1'b1)

endmodule
