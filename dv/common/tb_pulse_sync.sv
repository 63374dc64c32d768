// Pulse synchronizer from a fast to a slow clock at the minimum spacing.

`timescale 1ns / 1ps

module tb_pulse_sync;

  logic src_clk;
  logic src_rst_n;
  logic src_pulse;
  logic dst_clk;
  logic dst_rst_n;
  logic dst_pulse;
  int unsigned sent;
  int unsigned received;
  int unsigned errors;

  mtn_pulse_sync dut (
      .src_clk_i  (src_clk),
      .src_rst_ni (src_rst_n),
      .src_pulse_i(src_pulse),
      .dst_clk_i  (dst_clk),
      .dst_rst_ni (dst_rst_n),
      .dst_pulse_o(dst_pulse)
  );

  localparam realtime SRC_PERIOD = 2.7778ns;
  localparam realtime DST_PERIOD = 8.0008ns;

  initial begin
    src_clk = 1'b0;
    forever #(SRC_PERIOD / 2) src_clk = !src_clk;
  end

  initial begin
    dst_clk = 1'b0;
    #1.3ns;
    forever #(DST_PERIOD / 2) dst_clk = !dst_clk;
  end

  always @(posedge dst_clk) begin
    if (dst_rst_n && dst_pulse) received++;
  end

  initial begin
    #200us;
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    int unsigned gap;
    errors = 0;
    sent = 0;
    received = 0;
    src_pulse = 1'b0;
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    #20ns;
    src_rst_n = 1'b1;
    dst_rst_n = 1'b1;
    repeat (3) @(posedge src_clk);
    for (int i = 0; i < 2000; i++) begin
      // Minimum spacing: two destination periods plus one source period
      gap = $ceil((2 * DST_PERIOD + SRC_PERIOD) / SRC_PERIOD) + $urandom_range(0, 3);
      src_pulse <= 1'b1;
      @(posedge src_clk);
      src_pulse <= 1'b0;
      sent++;
      repeat (gap - 1) @(posedge src_clk);
    end
    repeat (10) @(posedge dst_clk);
    if (received != sent) begin
      $error("%0d pulses sent, %0d received", sent, received);
      errors++;
    end
    if (errors == 0) $display("PASS tb_pulse_sync");
    $finish;
  end

endmodule
