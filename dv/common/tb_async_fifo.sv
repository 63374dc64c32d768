// Random traffic through the crossing FIFO with resets of each side alone.

`timescale 1ns / 1ps

module tb_async_fifo;

  localparam int unsigned WIDTH = 32;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned RESETS = 40;

  logic                   wr_clk;
  logic                   wr_rst_n;
  logic                   wr_valid;
  logic [      WIDTH-1:0] wr_data;
  logic                   wr_ready;
  logic [$clog2(DEPTH):0] wr_space;
  logic                   wr_active;
  logic                   wr_flush;
  logic                   rd_clk;
  logic                   rd_rst_n;
  logic                   rd_valid;
  logic [      WIDTH-1:0] rd_data;
  logic                   rd_ready;
  logic                   rd_active;
  logic                   rd_flush;

  mtn_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .wr_clk_i   (wr_clk),
      .wr_rst_ni  (wr_rst_n),
      .wr_valid_i (wr_valid),
      .wr_data_i  (wr_data),
      .wr_ready_o (wr_ready),
      .wr_space_o (wr_space),
      .wr_active_o(wr_active),
      .wr_flush_o (wr_flush),
      .rd_clk_i   (rd_clk),
      .rd_rst_ni  (rd_rst_n),
      .rd_valid_o (rd_valid),
      .rd_data_o  (rd_data),
      .rd_ready_i (rd_ready),
      .rd_active_o(rd_active),
      .rd_flush_o (rd_flush)
  );

  // CLOCKS
  // Unrelated periods, changed at every reset so that phases keep moving.
  realtime wr_half = 1.389ns;
  realtime rd_half = 4.003ns;

  initial begin
    wr_clk = 1'b0;
    forever #(wr_half) wr_clk = !wr_clk;
  end

  initial begin
    rd_clk = 1'b0;
    #0.77ns;
    forever #(rd_half) rd_clk = !rd_clk;
  end

  // SCOREBOARD
  // Words carry a running sequence number. The reader must see a strictly
  // increasing subsequence, may skip only words written before the latest
  // reset, and after a read flush may not see any word written before the
  // reset that caused it.
  int unsigned written;
  int unsigned reset_boundary;
  int unsigned oldest_allowed;
  int unsigned last_read;
  bit          any_read;
  int unsigned reads;
  int unsigned reads_since_flush;
  int unsigned wr_flushes;
  int unsigned rd_flushes;
  int unsigned errors;
  int unsigned write_percent;
  int unsigned read_percent;
  realtime     slowest_recovery = 0;

  always @(posedge wr_clk) begin
    if (wr_rst_n && wr_valid && wr_ready) begin
      if (wr_data != written) begin
        $error("write data %0d out of step with count %0d", wr_data, written);
        errors++;
      end
      written <= written + 1;
    end
    if (wr_ready && !wr_active) begin
      $error("write ready while out of service");
      errors++;
    end
    if (wr_flush) begin
      wr_flushes++;
    end
    // Words written before the writer goes out of service may be flushed.
    if (!wr_active) begin
      reset_boundary = written;
    end
  end

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_valid <= 1'b0;
      wr_data  <= '0;
    end else begin
      if (!wr_valid || wr_ready) begin
        wr_valid <= ($urandom_range(99) < write_percent);
        wr_data  <= (wr_valid && wr_ready) ? written + 1 : written;
      end
    end
  end

  always @(posedge rd_clk) begin
    if (rd_rst_n) begin
      rd_ready <= ($urandom_range(99) < read_percent);
      if (rd_flush) begin
        oldest_allowed    = reset_boundary;
        reads_since_flush = 0;
        rd_flushes++;
      end
      if (rd_valid && rd_ready) begin
        if (any_read && rd_data <= last_read) begin
          $error("word %0d read after %0d (duplicate or out of order)", rd_data, last_read);
          errors++;
        end
        if (rd_data < oldest_allowed) begin
          $error("stale word %0d read after the flush (oldest allowed %0d)", rd_data,
                 oldest_allowed);
          errors++;
        end
        if (rd_data >= written) begin
          $error("word %0d read before it was written", rd_data);
          errors++;
        end
        if (any_read && rd_data != last_read + 1 && rd_data > reset_boundary) begin
          $error("words %0d to %0d lost without a reset", last_read + 1, rd_data - 1);
          errors++;
        end
        if (!any_read && rd_data != 0 && rd_data > reset_boundary) begin
          $error("first words lost without a reset");
          errors++;
        end
        last_read = rd_data;
        any_read  = 1'b1;
        reads++;
        reads_since_flush++;
      end
    end else begin
      rd_ready <= 1'b0;
    end
    if (rd_valid && !rd_active) begin
      $error("read valid while out of service");
      errors++;
    end
  end

  // STIMULUS
  task automatic run_cycles(int unsigned cycles);
    repeat (cycles) @(posedge rd_clk);
  endtask

  task automatic reset_side(bit write_side);
    realtime length;
    // Short resets (under one clock) are included on purpose.
    length = $urandom_range(1, 40) * 0.5ns;
    @(posedge (write_side ? wr_clk : rd_clk));
    #($urandom_range(0, 900) * 0.01ns);
    if (write_side) wr_rst_n = 1'b0;
    else rd_rst_n = 1'b0;
    #(length);
    if (write_side) wr_rst_n = 1'b1;
    else rd_rst_n = 1'b1;
  endtask

  int unsigned watchdog;
  always @(posedge rd_clk) begin
    watchdog++;
    if (watchdog > 400000) $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    int unsigned resumed;
    errors = 0;
    written = 0;
    reset_boundary = 0;
    oldest_allowed = 0;
    any_read = 1'b0;
    write_percent = 70;
    read_percent = 70;
    // A falling reset edge, as at power-up, so every flop sees its reset
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    #0.1ns;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    #20ns;
    wr_rst_n = 1'b1;
    #7ns;
    rd_rst_n = 1'b1;

    resumed  = 0;
    for (int unsigned i = 0; i < RESETS; i++) begin
      write_percent = $urandom_range(20, 100);
      read_percent  = $urandom_range(20, 100);
      run_cycles($urandom_range(30, 300));
      wr_half = $urandom_range(1300, 1500) * 1.0ps;
      rd_half = $urandom_range(1000, 5000) * 1.0ps;
      reset_side($urandom_range(1));
      // Every reset must end with traffic flowing again.
      fork
        begin
          realtime start;
          start = $realtime;
          wait (wr_active && rd_active);
          if ($realtime - start > slowest_recovery) slowest_recovery = $realtime - start;
          resumed++;
        end
        begin
          run_cycles(2000);
        end
      join_any
      disable fork;
      if (!(wr_active && rd_active)) begin
        $error("FIFO not back in service after reset %0d", i);
        errors++;
      end
    end

    // Drain with the writer stopped: everything written since the last flush arrives.
    write_percent = 0;
    read_percent  = 100;
    run_cycles(200);
    if (!any_read || last_read != written - 1) begin
      $error("drain ended at word %0d, %0d written", last_read, written);
      errors++;
    end
    if (reads < 1000) begin
      $error("only %0d words read", reads);
      errors++;
    end
    if (wr_flushes < RESETS || rd_flushes < RESETS) begin
      $error("flush pulses: write %0d, read %0d for %0d resets", wr_flushes, rd_flushes, RESETS);
      errors++;
    end
    $display("words written %0d, read %0d, flushes %0d/%0d, recoveries %0d, slowest %0t", written,
             reads, wr_flushes, rd_flushes, resumed, slowest_recovery);
    if (errors == 0) $display("PASS tb_async_fifo");
    $finish;
  end

endmodule
