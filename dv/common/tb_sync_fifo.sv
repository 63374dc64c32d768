// Single-clock FIFO in flops and in RAM with prefetch.

`timescale 1ns / 1ps

module tb_sync_fifo;

  logic clk;
  logic [2:0] done;
  int unsigned errors[3];

  initial begin
    clk = 1'b0;
    forever #1.389ns clk = !clk;
  end

  sync_fifo_checker #(
      .WIDTH(16),
      .DEPTH(5)
  ) u_flops (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  sync_fifo_checker #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_ram (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  sync_fifo_checker #(
      .WIDTH(40),
      .DEPTH(200)
  ) u_ram_odd (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  initial begin
    fork
      wait (&done);
      begin
        #1ms;
        $fatal(1, "watchdog: checkers did not finish");
      end
    join_any
    if (errors[0] + errors[1] + errors[2] == 0) $display("PASS tb_sync_fifo");
    $finish;
  end

endmodule
