// Latch-based clock gate, replaced by the library cell in synthesis.

`include "mtn_assert.svh"

module mtn_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  // Instantiated by neither variant, and counted in its own unit bench alone
  // verilator coverage_off
  logic enable_latched;

  always_latch begin
    if (!clk_i) begin
      enable_latched = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && enable_latched;

  `MTN_ASSERT_KNOWN(EnableKnown, en_i || test_en_i, clk_i, 1'b1)
  // verilator coverage_on

endmodule
