// Stream table load at the sizes of both variants.

`timescale 1ns / 1ps

module tb_fwd_stream_load;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic clk = 1'b0;
  logic start_cell = 1'b0;
  logic start_bridge = 1'b0;
  logic done_cell;
  logic done_bridge;
  int   errors_cell;
  int   errors_bridge;
  int   cycle = 0;

  always #1.389 clk = !clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test did not finish");
  end

  fwd_stream_load_bench #(
      .N_LINE_PORTS (mtn_pkg::CS_GMII + mtn_pkg::CS_XGMII),
      .N_STREAMS    (mtn_pkg::CS_STREAMS),
      .N_STREAM_SETS(mtn_pkg::CS_STREAM_SETS),
      .NAME         ("cell switch")
  ) u_cell (
      .clk     (clk),
      .start   (start_cell),
      .done    (done_cell),
      .errors_o(errors_cell)
  );

  fwd_stream_load_bench #(
      .N_LINE_PORTS (mtn_pkg::DB_GMII + mtn_pkg::DB_XGMII),
      .N_STREAMS    (mtn_pkg::DB_STREAMS),
      .N_STREAM_SETS(mtn_pkg::DB_STREAM_SETS),
      .NAME         ("drive bridge")
  ) u_bridge (
      .clk     (clk),
      .start   (start_bridge),
      .done    (done_bridge),
      .errors_o(errors_bridge)
  );

  initial begin
    start_cell   = 1'b1;
    start_bridge = 1'b1;
    wait (done_cell === 1'b1 && done_bridge === 1'b1);
    if (errors_cell == 0 && errors_bridge == 0) $display("PASS tb_fwd_stream_load");
    else $error("%0d errors", errors_cell + errors_bridge);
    $finish;
  end

endmodule
