// Clock gate: edges pass only in enabled cycles, with no glitch.

`timescale 1ns / 1ps

module tb_clock_gate;

  logic clk;
  logic enable;
  logic test_enable;
  logic gated;
  int unsigned errors;
  int unsigned expected_edges;
  int unsigned gated_edges;

  mtn_clock_gate dut (
      .clk_i    (clk),
      .en_i     (enable),
      .test_en_i(test_enable),
      .clk_o    (gated)
  );

  initial begin
    clk = 1'b0;
    forever #2ns clk = !clk;
  end

  always @(posedge gated) gated_edges++;

  // High phases of the gated clock must be whole clock high phases.
  always @(gated) begin
    if (gated !== clk && gated !== 1'b0) begin
      $error("gated clock %b while clock %b", gated, clk);
      errors++;
    end
  end

  initial begin
    #50us;
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    errors = 0;
    expected_edges = 0;
    gated_edges = 0;
    enable = 1'b0;
    test_enable = 1'b0;
    @(negedge clk);
    for (int cycle = 0; cycle < 2000; cycle++) begin
      enable = ($urandom_range(1) == 1);
      test_enable = ($urandom_range(7) == 0);
      if (enable || test_enable) expected_edges++;
      // Changes while the clock is high must not reach the output.
      @(posedge clk);
      #0.5ns;
      enable = !enable;
      test_enable = 1'b0;
      @(negedge clk);
    end
    if (gated_edges != expected_edges) begin
      $error("%0d gated edges, %0d enabled cycles", gated_edges, expected_edges);
      errors++;
    end
    if (errors == 0) $display("PASS tb_clock_gate");
    $finish;
  end

endmodule
