// Bundled-data crossing with random traffic and resets of each side alone.

`timescale 1ns / 1ps

module tb_bundle_sync;

  localparam int unsigned WIDTH = 24;

  logic             src_clk;
  logic             src_rst_n;
  logic             src_valid;
  logic [WIDTH-1:0] src_data;
  logic             src_ready;
  logic             dst_clk;
  logic             dst_rst_n;
  logic             dst_valid;
  logic [WIDTH-1:0] dst_data;

  mtn_bundle_sync #(
      .WIDTH(WIDTH)
  ) dut (
      .src_clk_i  (src_clk),
      .src_rst_ni (src_rst_n),
      .src_valid_i(src_valid),
      .src_data_i (src_data),
      .src_ready_o(src_ready),
      .dst_clk_i  (dst_clk),
      .dst_rst_ni (dst_rst_n),
      .dst_valid_o(dst_valid),
      .dst_data_o (dst_data)
  );

  initial begin
    src_clk = 1'b0;
    forever #1.389ns src_clk = !src_clk;
  end

  initial begin
    dst_clk = 1'b0;
    #1.1ns;
    forever #4.0004ns dst_clk = !dst_clk;
  end

  // SCOREBOARD
  // Values are sent in increasing order from 1. Deliveries must increase, may
  // skip only values started delivered_before the latest reset, and carry sent values.
  int unsigned sent;
  int unsigned boundary;
  int unsigned last_delivered;
  int unsigned deliveries;
  int unsigned errors;
  int unsigned send_percent;
  int unsigned duplicates;
  realtime     source_reset_time;
  realtime     window_end;

  always @(posedge src_clk) begin
    if (src_rst_n && src_valid && src_ready) sent <= src_data;
    if (!src_rst_n && src_ready && $realtime > 10ns) begin
      $error("source ready during reset");
      errors++;
    end
  end

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_valid <= 1'b0;
      src_data  <= '0;
    end else if (!src_valid || src_ready) begin
      src_valid <= ($urandom_range(99) < send_percent);
      src_data  <= WIDTH'(sent + ((src_valid && src_ready) ? 2 : 1));
    end
  end

  always @(posedge dst_clk) begin
    if (dst_rst_n && dst_valid) begin
      if (dst_data == 0 || dst_data > sent) begin
        $error("delivered %0d, which was never sent (last sent %0d)", dst_data, sent);
        errors++;
      end
      // A source reset alone may deliver the value in flight twice.
      if (dst_data == last_delivered && $realtime - source_reset_time < 100ns) begin
        duplicates++;
      end else if (dst_data <= last_delivered) begin
        $error("delivered %0d after %0d", dst_data, last_delivered);
        errors++;
      end
      else if (dst_data != last_delivered + 1 && dst_data > boundary + 1 &&
               $realtime > window_end) begin
        $error("values %0d to %0d lost without a reset", last_delivered + 1, dst_data - 1);
        errors++;
      end
      last_delivered = dst_data;
      deliveries++;
    end
  end

  task automatic reset_side(bit source);
    @(posedge (source ? src_clk : dst_clk));
    #($urandom_range(0, 900) * 0.01ns);
    if (source) src_rst_n = 1'b0;
    else dst_rst_n = 1'b0;
    window_end = 1s;
    #($urandom_range(1, 30) * 0.5ns);
    if (source) src_rst_n = 1'b1;
    else dst_rst_n = 1'b1;
    if (source) source_reset_time = $realtime;
    // Values sent until the handshake has settled again may be lost.
    window_end = $realtime + 100ns;
    #100ns;
    boundary = sent;
  endtask

  initial begin
    #2ms;
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    int unsigned delivered_before;
    errors = 0;
    sent = 0;
    boundary = 0;
    last_delivered = 0;
    deliveries = 0;
    duplicates = 0;
    source_reset_time = -1us;
    window_end = 0;
    send_percent = 100;
    src_rst_n = 1'b1;
    dst_rst_n = 1'b1;
    #0.1ns;
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    #20ns;
    src_rst_n = 1'b1;
    dst_rst_n = 1'b1;
    for (int i = 0; i < 60; i++) begin
      send_percent = $urandom_range(5, 100);
      #($urandom_range(200, 3000) * 1ns);
      reset_side($urandom_range(1));
      // The access right after the reset must get through.
      delivered_before = deliveries;
      #400ns;
      if (deliveries == delivered_before && send_percent > 50) begin
        $error("no delivery after reset %0d", i);
        errors++;
      end
    end
    send_percent = 0;
    #200ns;
    if (last_delivered != sent) begin
      $error("last value %0d not delivered (got %0d)", sent, last_delivered);
      errors++;
    end
    $display("sent %0d values, %0d delivered, %0d duplicates after a source reset", sent,
             deliveries, duplicates);
    if (errors == 0 && deliveries > 1000) $display("PASS tb_bundle_sync");
    $finish;
  end

endmodule
