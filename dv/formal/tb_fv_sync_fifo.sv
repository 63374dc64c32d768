// Runs the single-clock FIFO proof harness under random traffic, flushes and resets.

`timescale 1ns / 1ps

module tb_fv_sync_fifo;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned NUM_FIFOS = 3;
  localparam int unsigned INDEX_W = 5;
  localparam int unsigned WIDE = 1025;  // puts the FIFO behind the RAM wrapper

  logic                                     clk;
  logic                                     rst_n;
  logic                                     flush;
  logic        [NUM_FIFOS-1:0]              wr_valid;
  logic        [NUM_FIFOS-1:0]              rd_ready;
  logic        [NUM_FIFOS-1:0][INDEX_W-1:0] track_index;
  logic        [     WIDE-1:0]              data;
  int unsigned                              tracked_reads[NUM_FIFOS];
  int unsigned                              cycle;

  initial begin
    clk = 1'b0;
    forever #1.389ns clk = !clk;
  end

  fv_sync_fifo #(
      .WIDTH  (4),
      .DEPTH  (3),
      .INDEX_W(INDEX_W)
  ) u_three (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .flush_i      (flush),
      .wr_valid_i   (wr_valid[0]),
      .wr_data_i    (data[3:0]),
      .rd_ready_i   (rd_ready[0]),
      .track_index_i(track_index[0])
  );

  fv_sync_fifo #(
      .WIDTH  (4),
      .DEPTH  (4),
      .INDEX_W(INDEX_W)
  ) u_four (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .flush_i      (flush),
      .wr_valid_i   (wr_valid[1]),
      .wr_data_i    (data[3:0]),
      .rd_ready_i   (rd_ready[1]),
      .track_index_i(track_index[1])
  );

  fv_sync_fifo #(
      .WIDTH  (WIDE),
      .DEPTH  (4),
      .INDEX_W(INDEX_W)
  ) u_ram (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .flush_i      (flush),
      .wr_valid_i   (wr_valid[2]),
      .wr_data_i    (data),
      .rd_ready_i   (rd_ready[2]),
      .track_index_i(track_index[2])
  );

  // Tracked words seen leaving, so a run that never checks one fails
  always @(posedge clk) begin
    if (rst_n) begin
      tracked_reads[0] <= tracked_reads[0] + 32'(u_three.tracked_out);
      tracked_reads[1] <= tracked_reads[1] + 32'(u_four.tracked_out);
      tracked_reads[2] <= tracked_reads[2] + 32'(u_ram.tracked_out);
    end
  end

  // The harness asserts its properties itself. They are also counted here,
  // so that a failing run never prints its pass line.
  int unsigned failures;

  function automatic logic all_right(input logic [5:0] properties);
    return &properties;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (!all_right(
              {u_three.tracked_word_right, u_three.count_right, u_three.valid_right,
                      u_three.ready_right, u_three.tracked_held, u_three.storage_right}
          ) || !all_right(
              {u_four.tracked_word_right, u_four.count_right, u_four.valid_right,
                      u_four.ready_right, u_four.tracked_held, u_four.storage_right}
          ) || !all_right(
              {u_ram.tracked_word_right, u_ram.count_right, u_ram.valid_right,
                      u_ram.ready_right, u_ram.tracked_held, u_ram.storage_right}
          ) || !u_three.progress_right || !u_four.progress_right || !u_ram.progress_right) begin
        failures++;
      end
    end
  end

  // STIMULUS
  // The write and read rates change every 500 cycles, from a trickle to
  // every cycle, so that the FIFOs run both empty and full.
  initial begin
    int unsigned write_percent;
    int unsigned read_percent;
    tracked_reads = '{default: 0};
    failures = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    wr_valid = '0;
    rd_ready = '0;
    data = '0;
    for (int unsigned f = 0; f < NUM_FIFOS; f++) begin
      track_index[f] = INDEX_W'($urandom);
    end
    repeat (3) @(posedge clk);
    #0.2ns rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 500 == 0) begin
        write_percent = 10 + $urandom_range(0, 90);
        read_percent  = 10 + $urandom_range(0, 90);
      end
      @(posedge clk);
      #0.2ns;
      for (int unsigned f = 0; f < NUM_FIFOS; f++) begin
        wr_valid[f] = ($urandom_range(0, 99) < write_percent);
        rd_ready[f] = ($urandom_range(0, 99) < read_percent);
      end
      for (int unsigned w = 0; w < WIDE; w += 32) begin
        data[w+:32] = $urandom;
      end
      flush = ($urandom_range(0, 999) == 0);

      // Asynchronous reset in mid-traffic, with a new tracked number
      if ($urandom_range(0, 2999) == 0) begin
        #0.3ns rst_n = 1'b0;
        for (int unsigned f = 0; f < NUM_FIFOS; f++) begin
          track_index[f] = INDEX_W'($urandom);
        end
        repeat (2) @(posedge clk);
        #0.2ns rst_n = 1'b1;
      end
    end

    for (int unsigned f = 0; f < NUM_FIFOS; f++) begin
      if (tracked_reads[f] < 10) begin
        $error("FIFO %0d: only %0d tracked words checked", f, tracked_reads[f]);
      end
    end
    $display("tracked words checked: %0d %0d %0d", tracked_reads[0], tracked_reads[1],
             tracked_reads[2]);
    if (failures == 0) begin
      $display("PASS tb_fv_sync_fifo");
    end else begin
      $error("%0d cycles with a property false", failures);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(CYCLES * 4 * 2.778ns);
    $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

endmodule
