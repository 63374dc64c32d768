// Reset synchronizer: immediate assertion, release after two clock edges.

`timescale 1ns / 1ps

module tb_reset_sync;

  logic clk;
  logic rst_n;
  logic rst_out_n;
  int unsigned errors;

  mtn_reset_sync dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_out_n)
  );

  initial begin
    clk = 1'b0;
    forever #2ns clk = !clk;
  end

  initial begin
    #50us;
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    int edges;
    errors = 0;
    rst_n  = 1'b0;
    #10ns;
    for (int trial = 0; trial < 100; trial++) begin
      // Release at a random point of the low phase, clear of the edges
      @(negedge clk);
      #($urandom_range(1, 199) * 0.01ns);
      rst_n = 1'b1;
      edges = 0;
      while (!rst_out_n && edges < 5) begin
        @(posedge clk);
        edges++;
        #0.01ns;
      end
      if (edges != 2) begin
        $error("released after %0d edges", edges);
        errors++;
      end
      #($urandom_range(1, 2000) * 0.01ns);
      // Assertion must not wait for a clock edge.
      rst_n = 1'b0;
      #0.01ns;
      if (rst_out_n !== 1'b0) begin
        $error("output did not follow the reset at once");
        errors++;
      end
      #($urandom_range(1, 1000) * 0.01ns);
    end
    if (errors == 0) $display("PASS tb_reset_sync");
    $finish;
  end

endmodule
