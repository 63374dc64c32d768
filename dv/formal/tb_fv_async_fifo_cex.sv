// Replays a counterexample of the clock-crossing FIFO flush handshake, then runs traffic.

`timescale 1ns / 1ps

module tb_fv_async_fifo_cex;

  // STIMULUS TRACE
  // One entry per proof step, as {wr_clk, rd_clk, wr_rst_n, rd_rst_n,
  // wr_valid, rd_ready}. The write side is reset just after raising its
  // first request, which the read side still acknowledges. A handshake that
  // took that late acknowledge as the answer to the next request let the
  // write side enter service early (step 38), write one word and be reset
  // again (step 40), and the read side then offered that word (step 43).
  localparam int unsigned STEPS = 44;
  localparam logic [5:0] TRACE[STEPS] = '{
      6'b110000,
      6'b000000,
      6'b000000,
      6'b100000,
      6'b110000,
      6'b010100,
      6'b111100,
      6'b000100,
      6'b100100,
      6'b011100,
      6'b101100,
      6'b011100,
      6'b111100,
      6'b001100,
      6'b101100,
      6'b111100,
      6'b100100,
      6'b011100,
      6'b101100,
      6'b011100,
      6'b101100,
      6'b011101,
      6'b001101,
      6'b111101,
      6'b001111,
      6'b111111,
      6'b101110,
      6'b011111,
      6'b101111,
      6'b011111,
      6'b111111,
      6'b011111,
      6'b101111,
      6'b011111,
      6'b111111,
      6'b011111,
      6'b101111,
      6'b011111,
      6'b101111,
      6'b001111,
      6'b100111,
      6'b011110,
      6'b100101,
      6'b010100
  };
  localparam int unsigned RUN_STEPS = 60;
  localparam int unsigned TRAFFIC_STEPS = 600;
  localparam int unsigned MIN_READS = 20;

  logic [5:0] stale_in;
  int unsigned stale_errors;
  int unsigned step;
  int unsigned read_flushes;
  int unsigned write_flushes;
  int unsigned reads;

  fv_async_fifo #(
      .DEPTH(4)
  ) u_stale (
      .formal_clk_i(1'b0),
      .wr_clk_i    (stale_in[5]),
      .rd_clk_i    (stale_in[4]),
      .wr_rst_ni   (stale_in[3]),
      .rd_rst_ni   (stale_in[2]),
      .wr_valid_i  (stale_in[1]),
      .rd_ready_i  (stale_in[0])
  );

  // Clocks and resets change on the step, the other inputs half a step
  // later, as the proof's flops sample the step before an edge.
  task automatic apply(input logic [5:0] step_in);
    stale_in[5:2] = step_in[5:2];
    #0.5ns;
    stale_in[1:0] = step_in[1:0];
    #0.5ns;
  endtask

  // The read side must never offer a word written before the last flush.
  always @(posedge stale_in[4]) begin
    if (!u_stale.read_word_right) begin
      stale_errors++;
      $error("stale word offered after the flush: %h, expected epoch %0d index %0d",
             u_stale.rd_data, u_stale.rd_epoch_q, u_stale.rd_index_q);
    end
  end

  // Both sides must come back once the write reset is released
  always @(posedge stale_in[4]) begin
    if (step >= RUN_STEPS) begin
      read_flushes += int'(u_stale.rd_flush);
      reads += int'(u_stale.rd_pop);
    end
  end

  always @(posedge stale_in[5]) begin
    if (step >= RUN_STEPS) begin
      write_flushes += int'(u_stale.wr_flush);
    end
  end

  // The FIFO pointers have no reset. Start them from the proof's values,
  // which the handshake is meant to make harmless.
  initial begin
    force u_stale.u_dut.wr_binary_q = 3'b010;
    force u_stale.u_dut.wr_gray_q = 3'b000;
    force u_stale.u_dut.rd_binary_q = 3'b000;
    force u_stale.u_dut.rd_gray_q = 3'b000;
    #0.1ns;
    release u_stale.u_dut.wr_binary_q;
    release u_stale.u_dut.wr_gray_q;
    release u_stale.u_dut.rd_binary_q;
    release u_stale.u_dut.rd_gray_q;
  end

  // After the trace the write side stays in reset and the read side is
  // clocked on with its ready low, so a stale word would stay in view. Then
  // the write reset is released and both sides run traffic, with the read
  // clock three times slower than the write clock.
  initial begin
    stale_in = '0;
    stale_errors = 0;
    read_flushes = 0;
    write_flushes = 0;
    reads = 0;
    for (step = 0; step < RUN_STEPS; step++) begin
      if (step < STEPS) begin
        apply(TRACE[step]);
      end else begin
        apply({1'b0, step[0], TRACE[STEPS-1][3:2], 2'b00});
      end
    end

    for (step = RUN_STEPS; step < RUN_STEPS + TRAFFIC_STEPS; step++) begin
      apply({step[0], ((step % 6) >= 3), 2'b11, 1'b1, (step % 5) != 0});
    end

    if ((read_flushes != 1) || (write_flushes != 1) || (reads < MIN_READS)) begin
      $error("no clean restart: %0d read flushes, %0d write flushes, %0d reads", read_flushes,
             write_flushes, reads);
    end else if (stale_errors == 0) begin
      $display("PASS tb_fv_async_fifo_cex");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #((RUN_STEPS + TRAFFIC_STEPS) * 2 * 1ns);
    $fatal(1, "watchdog expired");
  end

endmodule
