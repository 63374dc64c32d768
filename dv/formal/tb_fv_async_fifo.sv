// Runs the clock-crossing FIFO proof harness with resets of either side in mid-traffic.

`timescale 1ns / 1ps

module tb_fv_async_fifo;

  localparam int unsigned NUM_FIFOS = 2;
  localparam int unsigned READS = 20000;  // per FIFO
  localparam int unsigned MIN_RESETS = 20;  // per FIFO

  // FIFO 0 crosses from a 125 MHz line clock into the core clock, FIFO 1 back
  localparam realtime WR_HALF[NUM_FIFOS] = '{4.0ns, 1.389ns};
  localparam realtime RD_HALF[NUM_FIFOS] = '{1.389ns, 4.0ns};

  logic [NUM_FIFOS-1:0] wr_clk;
  logic [NUM_FIFOS-1:0] rd_clk;
  logic [NUM_FIFOS-1:0] wr_rst_n;
  logic [NUM_FIFOS-1:0] rd_rst_n;
  logic [NUM_FIFOS-1:0] wr_valid;
  logic [NUM_FIFOS-1:0] rd_ready;
  logic [NUM_FIFOS-1:0] done;

  for (genvar f = 0; f < NUM_FIFOS; f++) begin : g_fifo

    int unsigned reads;
    int unsigned reads_after_flush;
    int unsigned resets;
    int unsigned close_resets;
    int unsigned failures;

    initial begin
      wr_clk[f] = 1'b0;
      #(WR_HALF[f] * 0.37);
      forever #(WR_HALF[f]) wr_clk[f] = !wr_clk[f];
    end

    initial begin
      rd_clk[f] = 1'b0;
      forever #(RD_HALF[f]) rd_clk[f] = !rd_clk[f];
    end

    fv_async_fifo #(
        .DEPTH(4)
    ) u_harness (
        .formal_clk_i(1'b0),
        .wr_clk_i    (wr_clk[f]),
        .wr_rst_ni   (wr_rst_n[f]),
        .wr_valid_i  (wr_valid[f]),
        .rd_clk_i    (rd_clk[f]),
        .rd_rst_ni   (rd_rst_n[f]),
        .rd_ready_i  (rd_ready[f])
    );

    // CHECKS
    always @(posedge rd_clk[f]) begin
      if (rd_rst_n[f]) begin
        if (!u_harness.read_word_right) begin
          failures++;
        end
        if (u_harness.rd_pop) begin
          reads++;
          if (u_harness.rd_data.epoch != '0) begin
            reads_after_flush++;
          end
        end
      end
    end

    // TRAFFIC
    always @(posedge wr_clk[f]) begin
      wr_valid[f] <= #0.1ns ($urandom_range(0, 99) < 70);
    end

    always @(posedge rd_clk[f]) begin
      rd_ready[f] <= #0.1ns ($urandom_range(0, 99) < 60);
    end

    // RESETS
    // A reset of one side hits while both sides are in service, lasts two
    // to five of its own clocks and is released just after an edge, as the
    // reset synchronizer does. Every other one is followed by a reset of
    // either side while the flush handshake is still running.
    task automatic reset_side(bit write_side);
      if (write_side) begin
        #($urandom_range(1, 7) * 0.1ns) wr_rst_n[f] = 1'b0;
        repeat ($urandom_range(2, 5)) @(posedge wr_clk[f]);
        #0.1ns wr_rst_n[f] = 1'b1;
      end else begin
        #($urandom_range(1, 7) * 0.1ns) rd_rst_n[f] = 1'b0;
        repeat ($urandom_range(2, 5)) @(posedge rd_clk[f]);
        #0.1ns rd_rst_n[f] = 1'b1;
      end
    endtask

    initial begin
      reads = 0;
      reads_after_flush = 0;
      resets = 0;
      close_resets = 0;
      failures = 0;
      done[f] = 1'b0;
      wr_rst_n[f] = 1'b0;
      rd_rst_n[f] = 1'b0;
      repeat (3) @(posedge wr_clk[f]);
      #0.1ns wr_rst_n[f] = 1'b1;
      repeat (3) @(posedge rd_clk[f]);
      #0.1ns rd_rst_n[f] = 1'b1;

      while (reads < READS) begin
        wait (u_harness.wr_active && u_harness.rd_active);
        repeat ($urandom_range(20, 400)) @(posedge rd_clk[f]);
        if (!(u_harness.wr_active && u_harness.rd_active)) begin
          continue;
        end
        resets++;
        reset_side($urandom_range(0, 1));
        if ($urandom_range(0, 1) == 0) begin
          repeat ($urandom_range(0, 12)) @(posedge rd_clk[f]);
          close_resets++;
          reset_side($urandom_range(0, 1));
        end
      end

      if (failures != 0) begin
        $error("FIFO %0d: %0d read-side cycles offered a wrong word", f, failures);
      end
      if ((resets < MIN_RESETS) || (close_resets < MIN_RESETS / 4) || (reads_after_flush == 0)) begin
        $error("FIFO %0d: only %0d resets, %0d close pairs and %0d reads after a flush", f, resets,
               close_resets, reads_after_flush);
      end
      $display("FIFO %0d: %0d reads, %0d after a flush, %0d resets, %0d close pairs", f, reads,
               reads_after_flush, resets, close_resets);
      done[f] = 1'b1;
    end

  end

  initial begin
    wait (&done);
    if ((g_fifo[0].failures == 0) && (g_fifo[1].failures == 0)) begin
      $display("PASS tb_fv_async_fifo");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(READS * 40 * 8ns);
    $fatal(1, "watchdog expired");
  end

endmodule
