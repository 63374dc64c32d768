// Two-flop synchronizer: two cycles of delay and the reset value.

`timescale 1ns / 1ps

module tb_sync_2ff;

  logic clk;
  logic rst_n;
  logic [3:0] d;
  logic [3:0] q;
  logic [3:0] history[3];
  int unsigned errors;

  mtn_sync_2ff #(
      .WIDTH(4),
      .RESET_VALUE(4'hA)
  ) dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (d),
      .q_o   (q)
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
    errors = 0;
    rst_n = 1'b1;
    d = 4'h0;
    #0.1ns;
    rst_n = 1'b0;
    #1ns;
    if (q !== 4'hA) begin
      $error("reset value %h", q);
      errors++;
    end
    #10ns;
    rst_n = 1'b1;
    for (int cycle = 0; cycle < 500; cycle++) begin
      @(negedge clk);
      if (cycle >= 2 && q !== history[1]) begin
        $error("cycle %0d: output %h, input two cycles ago %h", cycle, q, history[1]);
        errors++;
      end
      if (cycle < 1 && q !== 4'hA) begin
        $error("output left the reset value too early");
        errors++;
      end
      history[1] = history[0];
      d = 4'($urandom());
      history[0] = d;
    end
    if (errors == 0) $display("PASS tb_sync_2ff");
    $finish;
  end

endmodule
