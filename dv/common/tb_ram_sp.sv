// RAM wrapper (sp) at flop and large sizes against an array model.

`timescale 1ns / 1ps

module tb_ram_sp;

  localparam int unsigned NUM = 3;

  logic clk;
  logic [NUM-1:0] done;
  int unsigned errors[NUM];

  initial begin
    clk = 1'b0;
    forever #1.389ns clk = !clk;
  end

  ram_sp_checker #(
      .WIDTH(8),
      .DEPTH(16)
  ) u_small (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  ram_sp_checker #(
      .WIDTH(37),
      .DEPTH(200)
  ) u_odd (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  ram_sp_checker #(
      .WIDTH(128),
      .DEPTH(512)
  ) u_large (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  initial begin
    int unsigned total;
    fork
      wait (&done);
      begin
        #1ms;
        $fatal(1, "watchdog: checkers did not finish");
      end
    join_any
    total = errors[0] + errors[1] + errors[2];
    if (total == 0) $display("PASS tb_ram_sp");
    $finish;
  end

endmodule
