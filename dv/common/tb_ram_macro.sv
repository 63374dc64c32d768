// RAM wrappers mapped onto the platform macro models.

`timescale 1ns / 1ps

module tb_ram_macro;

  localparam int unsigned NUM = 5;

  logic clk;
  logic [NUM-1:0] done;
  int unsigned errors[NUM];

  initial begin
    clk = 1'b0;
    forever #1.389ns clk = !clk;
  end

  // Depth tiling, width tiling, and a depth that leaves the last row partly used
  ram_sp_checker #(
      .WIDTH(128),
      .DEPTH(1024),
      .OPERATIONS(6000)
  ) u_sp_wide (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  ram_sp_checker #(
      .WIDTH(12),
      .DEPTH(4096),
      .OPERATIONS(12000)
  ) u_sp_deep (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  ram_sp_checker #(
      .WIDTH(70),
      .DEPTH(300),
      .OPERATIONS(4000)
  ) u_sp_odd (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  ram_1r1w_checker #(
      .WIDTH(100),
      .DEPTH(200),
      .OPERATIONS(4000)
  ) u_rf_odd (
      .clk_i   (clk),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  ram_1r1w_checker #(
      .WIDTH(12),
      .DEPTH(4096),
      .OPERATIONS(12000)
  ) u_rf_deep (
      .clk_i   (clk),
      .done_o  (done[4]),
      .errors_o(errors[4])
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
    total = 0;
    for (int i = 0; i < NUM; i++) total += errors[i];
    if (total == 0) $display("PASS tb_ram_macro");
    $finish;
  end

endmodule
