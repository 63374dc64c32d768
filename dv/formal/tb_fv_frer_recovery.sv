// Runs the sequence recovery proof harness under random frames, configuration writes and ticks.

`timescale 1ns / 1ps

module tb_fv_frer_recovery;

  import mtn_pkg::*;
  import mtn_store_pkg::*;

  localparam int unsigned CYCLES = 60000;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned OFFSET_W = 6;

  logic                               clk;
  logic                               rst_n;
  logic        [     DEPTH-1:0][15:0] base;
  logic                               frame_next;
  logic                               frame;
  logic        [   INDEX_W-1:0]       frame_index;
  logic                               frame_seq_valid;
  logic        [  OFFSET_W-1:0]       frame_offset;
  logic                               frame_enable;
  logic                               tick;
  logic                               tbl;
  logic                               tbl_write;
  logic                               tbl_counters;
  logic        [   INDEX_W-1:0]       tbl_index;
  logic        [TBL_DATA_W-1:0]       tbl_data;
  int unsigned                        passes;
  int unsigned                        discards;
  int unsigned                        history_passes;
  int unsigned                        match_discards;
  int unsigned                        config_writes;
  int unsigned                        restarts;
  int unsigned                        failures;
  int unsigned                        cycle;

  initial begin
    clk = 1'b0;
    forever #1.389ns clk = !clk;
  end

  fv_frer_recovery #(
      .DEPTH   (DEPTH),
      .OFFSET_W(OFFSET_W)
  ) u_harness (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .base_i           (base),
      .frame_next_i     (frame_next),
      .frame_i          (frame),
      .frame_index_i    (frame_index),
      .frame_seq_valid_i(frame_seq_valid),
      .frame_offset_i   (frame_offset),
      .frame_enable_i   (frame_enable),
      .tick_i           (tick),
      .tbl_i            (tbl),
      .tbl_write_i      (tbl_write),
      .tbl_counters_i   (tbl_counters),
      .tbl_index_i      (tbl_index),
      .tbl_data_i       (tbl_data)
  );

  // CHECKS
  // The harness asserts the property. It is counted here as well, with the
  // events that exercise it, so an idle run fails.
  always @(posedge clk) begin
    logic seen;
    logic known;
    if (rst_n) begin
      if (!u_harness.passed_once) begin
        failures++;
      end
      seen = u_harness.stage2_valid_q && u_harness.stage2_seq_valid_q;
      known = u_harness.passed_q[u_harness.function_index][u_harness.offset] &&
          u_harness.in_history;
      passes <= passes + 32'(u_harness.pass_seen);
      discards <= discards + 32'(seen && !u_harness.frame_pass);
      history_passes <= history_passes + 32'(u_harness.pass_seen && u_harness.in_history &&
                                             !u_harness.model_match_q[u_harness.function_index]);
      match_discards <= match_discards + 32'(seen && !u_harness.frame_pass && known &&
                                             u_harness.model_match_q[u_harness.function_index]);
      config_writes <= config_writes + 32'(u_harness.config_write);
      restarts <= restarts + 32'(u_harness.u_dut.inc[RCVY_RESETS] != '0);
    end
  end

  // STIMULUS
  // Offsets wander forward with repeats, small steps back and jumps, like two
  // paths with skew and loss. Each phase of 2000 cycles draws new rates and
  // may keep one function quiet so that its timeout fires. Functions are
  // reconfigured now and then with a random algorithm, history length and
  // timeout.
  function automatic logic [TBL_DATA_W-1:0] config_data(input logic match, input logic [5:0] length,
                                                        input logic [11:0] timeout);
    logic [TBL_DATA_W-1:0] data;
    data          = '0;
    data[0]       = match;
    data[13:8]    = length;
    data[16]      = $urandom_range(0, 1);
    data[17]      = $urandom_range(0, 1);
    data[23:20]   = 4'($urandom_range(0, 3));
    data[43:32]   = timeout;
    data[207:192] = 16'($urandom_range(0, 8));
    data[223:208] = 16'($urandom_range(0, 8));
    return data;
  endfunction

  initial begin
    int unsigned frame_percent;
    int unsigned tick_percent;
    int unsigned config_percent;
    int unsigned quiet;
    int          position       [DEPTH];
    passes = 0;
    discards = 0;
    history_passes = 0;
    match_discards = 0;
    config_writes = 0;
    restarts = 0;
    failures = 0;
    rst_n = 1'b0;
    for (int unsigned f = 0; f < DEPTH; f++) begin
      base[f] = 16'($urandom());
      position[f] = 0;
    end
    base[0] = 16'hffe0;  // the numbers wrap
    frame_next = 1'b0;
    frame = 1'b0;
    frame_index = '0;
    frame_seq_valid = 1'b0;
    frame_offset = '0;
    frame_enable = 1'b0;
    tick = 1'b0;
    tbl = 1'b0;
    tbl_write = 1'b0;
    tbl_counters = 1'b0;
    tbl_index = '0;
    tbl_data = '0;
    repeat (3) @(posedge clk);
    #0.2ns rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 2000 == 0) begin
        frame_percent  = $urandom_range(30, 100);
        tick_percent   = $urandom_range(0, 10);
        config_percent = $urandom_range(0, 2);
        quiet          = $urandom_range(0, DEPTH);
      end
      @(posedge clk);
      #0.2ns;
      frame_next = ($urandom_range(0, 99) < frame_percent);
      frame = 1'b1;
      frame_index = INDEX_W'($urandom_range(0, DEPTH - 1));
      if (frame_index == quiet) begin
        frame_index = frame_index + 1'b1;
      end
      frame_seq_valid = ($urandom_range(0, 19) != 0);
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2: ;
        3, 4, 5: position[frame_index] += 1;
        6: position[frame_index] -= $urandom_range(1, 4);
        7: position[frame_index] += $urandom_range(2, 6);
        8: position[frame_index] -= $urandom_range(5, 40);
        default: position[frame_index] += $urandom_range(5, 40);
      endcase
      if ((position[frame_index] < 0) || (position[frame_index] >= 2 ** OFFSET_W)) begin
        position[frame_index] = $urandom_range(0, 7);
      end
      frame_offset = OFFSET_W'(position[frame_index]);
      frame_enable = ($urandom_range(0, 19) != 0);
      tick = ($urandom_range(0, 99) < tick_percent);
      tbl = ($urandom_range(0, 99) < config_percent) || (cycle < 200);
      tbl_write = ($urandom_range(0, 3) != 0);
      tbl_counters = ($urandom_range(0, 3) == 0);
      tbl_index = INDEX_W'($urandom_range(0, DEPTH - 1));
      tbl_data = config_data(
          $urandom_range(
              0, 2
          ) == 0,
          6'($urandom_range(
              1, 40
          )),
          ($urandom_range(
              0, 2
          ) == 0) ? 12'd0 : 12'($urandom_range(
              2, 40))
      );
      if ($urandom_range(0, 19999) == 0) begin
        #0.3ns rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #0.2ns rst_n = 1'b1;
      end
    end

    $display("%0d passes, %0d discards, %0d vector passes inside the history,", passes, discards,
             history_passes, " %0d match discards, %0d configuration writes, %0d restarts",
             match_discards, config_writes, restarts);
    if ((passes < 3000) || (discards < 3000) || (history_passes < 300) || (match_discards < 100) ||
        (config_writes < 50) || (restarts < 50)) begin
      $error("the harness was barely exercised");
    end
    if (failures == 0) begin
      $display("PASS tb_fv_frer_recovery");
    end else begin
      $error("%0d cycles with the property false", failures);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(CYCLES * 2 * 2.778ns);
    $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

endmodule
