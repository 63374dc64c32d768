// Recovery functions of one kind: vector and match algorithms, reset timeout and latent error test.

`include "mtn_assert.svh"

module mtn_frer_recovery
  import mtn_pkg::*;
  import mtn_store_pkg::*;
#(
    parameter  int unsigned DEPTH   = 1024,
    localparam int unsigned INDEX_W = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // frames: the record is read in the cycle of frame_valid_i and updated two
    // cycles later, when frame_enable_i may still cancel the update
    input  logic               frame_valid_i,
    input  logic [INDEX_W-1:0] frame_index_i,
    input  logic               frame_seq_valid_i,
    input  logic [       15:0] frame_seq_i,
    input  logic               frame_enable_i,
    output logic               frame_pass_o,
    input  logic               frame_next_i,  // a frame may enter in the next cycle

    // time
    input logic              tick_i,
    input logic [TICK_W-1:0] now_tick_i,

    output logic               latent_error_o,
    output logic [INDEX_W-1:0] latent_index_o,

    // table: one command at a time, answered by tbl_done_o
    input  logic                  tbl_valid_i,
    input  logic                  tbl_write_i,
    input  logic                  tbl_counters_i,
    input  logic [   INDEX_W-1:0] tbl_index_i,
    input  logic [TBL_DATA_W-1:0] tbl_data_i,
    output logic                  tbl_done_o,
    output logic [TBL_DATA_W-1:0] tbl_data_o,

    output logic init_done_o
);

  // TABLE LAYOUT
  function automatic logic [TBL_DATA_W-1:0] pack_record(rcvy_rec_t r);
    logic [7:0][31:0] words;
    words    = '0;
    words[0] = {8'd0, r.latent_paths, 2'd0, r.latent_enable, r.take_no_seq, 2'd0, r.history_len,
                7'd0, r.match};
    words[1] = {r.latent_difference, 4'd0, r.reset_ticks};
    words[2] = {r.recov_seq, 15'd0, r.synced};
    words[3] = r.history;
    words[4] = 32'(r.pass_tick);
    words[5] = {r.latent_discarded, r.latent_passed};
    words[6] = {r.latent_reset_period, r.latent_test_period};
    words[7] = {16'(r.latent_reset_tick), 16'(r.latent_test_tick)};
    return words;
  endfunction

  // A configuration write restarts the function in TakeAny, and its latent
  // periods count from the tick of the write.
  function automatic rcvy_rec_t configure(logic [63:0] data, logic [31:0] periods,
                                          logic [TICK_W-1:0] now);
    logic [1:0][31:0] words;
    rcvy_rec_t r;
    words               = data;
    r                   = '0;
    r.match             = words[0][0];
    r.history_len       = words[0][13:8];
    r.take_no_seq       = words[0][16];
    r.latent_enable     = words[0][17];
    r.latent_paths      = words[0][23:20];
    r.reset_ticks       = words[1][11:0];
    r.latent_difference = words[1][31:16];
    r.latent_test_period  = periods[15:0];
    r.latent_reset_period = periods[31:16];
    r.latent_test_tick    = now;
    r.latent_reset_tick   = now;
    return r;
  endfunction

  // INITIALIZATION
  logic [INDEX_W:0] init_index_q;
  logic             init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_index_q <= '0;
      init_done_q  <= 1'b0;
    end else if (!init_done_q) begin
      init_index_q <= init_index_q + 1'b1;
      init_done_q  <= (init_index_q == (INDEX_W + 1)'(DEPTH - 1));
    end
  end

  assign init_done_o = init_done_q;

  // TICKS AND SWEEP
  // After every tick one sweep visits each record in a free slot, to fire
  // reset timeouts and run the latent error tests and resets that their
  // periods make due. Ticks that come while a sweep runs are merged into the
  // next one.
  logic               sweep_pending_q;
  logic               sweep_active_q;
  logic [INDEX_W-1:0] sweep_index_q;

  // TABLE COMMAND
  // The command stays in these flops until it is answered, and the stages of
  // the loops read its data from here.
  logic               tbl_pending_q;
  logic               tbl_write_q;
  logic               tbl_counters_q;
  logic [INDEX_W-1:0] tbl_index_q;
  logic [TBL_DATA_W-1:0] tbl_data_q;

  // SLOT CHOICE
  // Operations enter at least two cycles apart: frames come that way, and a
  // command or sweep visit takes a cycle with no operation just before it and
  // no frame possible just after it. So no update ever needs the result of
  // the update in the cycle before, and every forwarded value is a flop one
  // cycle ahead of the update.
  rcvy_op_e           entry_op;
  rcvy_op_e           entry_op_q;
  logic [INDEX_W-1:0] entry_index;
  logic               take_table;
  logic               take_sweep;
  logic               background;

  assign background = init_done_q && !frame_valid_i && !frame_next_i &&
      (entry_op_q == RCVY_OP_NONE);

  always_comb begin
    take_table  = 1'b0;
    take_sweep  = 1'b0;
    entry_op    = RCVY_OP_NONE;
    entry_index = frame_index_i;
    if (frame_valid_i) begin
      entry_op = RCVY_OP_FRAME;
    end else if (tbl_pending_q && background) begin
      take_table  = 1'b1;
      entry_op    = RCVY_OP_TABLE;
      entry_index = tbl_index_q;
    end else if (sweep_active_q && background) begin
      take_sweep  = 1'b1;
      entry_op    = RCVY_OP_SWEEP;
      entry_index = sweep_index_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_op_q <= RCVY_OP_NONE;
    end else begin
      entry_op_q <= entry_op;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_pending_q       <= 1'b0;
      sweep_active_q        <= 1'b0;
      sweep_index_q         <= '0;
      tbl_pending_q         <= 1'b0;
      tbl_write_q           <= 1'b0;
      tbl_counters_q        <= 1'b0;
      tbl_index_q           <= '0;
      tbl_data_q            <= '0;
    end else begin
      // ticks
      if (tick_i) begin
        sweep_pending_q <= 1'b1;
      end
      if (!sweep_active_q && sweep_pending_q && !tick_i) begin
        sweep_active_q  <= 1'b1;
        sweep_index_q   <= '0;
        sweep_pending_q <= 1'b0;
      end else if (take_sweep) begin
        sweep_index_q <= sweep_index_q + 1'b1;
        if (sweep_index_q == INDEX_W'(DEPTH - 1)) begin
          sweep_active_q <= 1'b0;
        end
      end

      // table
      if (tbl_valid_i) begin
        tbl_pending_q  <= 1'b1;
        tbl_write_q    <= tbl_write_i;
        tbl_counters_q <= tbl_counters_i;
        tbl_index_q    <= tbl_index_i;
        tbl_data_q     <= tbl_data_i;
      end else if (take_table) begin
        tbl_pending_q <= 1'b0;
      end
    end
  end

  // STATE LOOP
  // Read in the entry cycle, registered in the next, updated in the third and
  // written in the fourth. The records of the two operations before, not yet
  // visible to the read, are forwarded from the write registers. The read
  // data is registered because the row mux of a deep RAM and the sequence
  // number compare do not fit one cycle together, and the differences that
  // the update needs are taken one cycle early from each candidate.
  logic                  state_we;
  logic [   INDEX_W-1:0] state_waddr;
  rcvy_rec_t             state_wdata;
  rcvy_rec_t             state_rdata;

  rcvy_op_e              r_op_q;
  logic [   INDEX_W-1:0] r_index_q;
  logic                  r_seq_valid_q;
  logic [          15:0] r_seq_q;
  logic                  r_write_q;
  logic                  r_counters_q;
  rcvy_rec_t             read_q;

  rcvy_op_e              s1_op_q;
  logic [   INDEX_W-1:0] s1_index_q;
  logic                  s1_seq_valid_q;
  logic [          15:0] s1_seq_q;
  logic                  s1_write_q;
  logic                  s1_counters_q;

  logic                  w_valid_q;
  logic [   INDEX_W-1:0] w_index_q;
  rcvy_rec_t             w_rec_q;
  logic [   INDEX_W-1:0] w2_index_q;
  rcvy_rec_t             w2_rec_q;
  rcvy_rec_t             w3_rec_q;

  // Every operation leaves its record in the write registers, changed or
  // not, so the forwarding choice is made from the indexes one cycle ahead
  // and the update starts from flops.
  logic                  w_held_q;
  logic                  w2_held_q;
  logic                  fwd_w2_q;
  logic                  fwd_w3_q;
  logic [          15:0] delta_w2_q;
  logic [          15:0] delta_w3_q;
  logic [          15:0] delta_read_q;
  logic [    TICK_W-1:0] elapsed_w2_q;
  logic [    TICK_W-1:0] elapsed_w3_q;
  logic [    TICK_W-1:0] elapsed_read_q;
  logic [    TICK_W-1:0] test_elapsed_w2_q;
  logic [    TICK_W-1:0] test_elapsed_w3_q;
  logic [    TICK_W-1:0] test_elapsed_read_q;
  logic [    TICK_W-1:0] reset_elapsed_w2_q;
  logic [    TICK_W-1:0] reset_elapsed_w3_q;
  logic [    TICK_W-1:0] reset_elapsed_read_q;
  logic [    TICK_W-1:0] now_q;

  mtn_ram_1r1w #(
      .WIDTH($bits(rcvy_rec_t)),
      .DEPTH(DEPTH)
  ) u_state (
      .clk_i  (clk_i),
      .re_i   (entry_op != RCVY_OP_NONE),
      .raddr_i(entry_index),
      .rdata_o(state_rdata),
      .we_i   (state_we),
      .waddr_i(state_waddr),
      .wdata_i(state_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_op_q         <= RCVY_OP_NONE;
      r_index_q      <= '0;
      r_seq_valid_q  <= 1'b0;
      r_seq_q        <= '0;
      r_write_q      <= 1'b0;
      r_counters_q   <= 1'b0;
      read_q         <= '0;
      s1_op_q        <= RCVY_OP_NONE;
      s1_index_q     <= '0;
      s1_seq_valid_q <= 1'b0;
      s1_seq_q       <= '0;
      s1_write_q     <= 1'b0;
      s1_counters_q  <= 1'b0;
      w_held_q       <= 1'b0;
      w2_held_q      <= 1'b0;
      fwd_w2_q       <= 1'b0;
      fwd_w3_q       <= 1'b0;
      delta_w2_q     <= '0;
      delta_w3_q     <= '0;
      delta_read_q   <= '0;
      elapsed_w2_q   <= '0;
      elapsed_w3_q   <= '0;
      elapsed_read_q <= '0;
      test_elapsed_w2_q    <= '0;
      test_elapsed_w3_q    <= '0;
      test_elapsed_read_q  <= '0;
      reset_elapsed_w2_q   <= '0;
      reset_elapsed_w3_q   <= '0;
      reset_elapsed_read_q <= '0;
      now_q          <= '0;
    end else begin
      r_op_q         <= entry_op;
      r_index_q      <= entry_index;
      r_seq_valid_q  <= frame_seq_valid_i;
      r_seq_q        <= frame_seq_i;
      r_write_q      <= tbl_write_q;
      r_counters_q   <= tbl_counters_q;
      read_q         <= state_rdata;
      w_held_q       <= (s1_op_q != RCVY_OP_NONE);
      w2_held_q      <= w_held_q;
      fwd_w2_q       <= w_held_q && (r_index_q == w_index_q);
      fwd_w3_q       <= w2_held_q && (r_index_q == w2_index_q);
      delta_w2_q     <= r_seq_q - w_rec_q.recov_seq;
      delta_w3_q     <= r_seq_q - w2_rec_q.recov_seq;
      delta_read_q   <= r_seq_q - state_rdata.recov_seq;
      elapsed_w2_q   <= now_tick_i - w_rec_q.pass_tick;
      elapsed_w3_q   <= now_tick_i - w2_rec_q.pass_tick;
      elapsed_read_q <= now_tick_i - state_rdata.pass_tick;
      test_elapsed_w2_q    <= now_tick_i - w_rec_q.latent_test_tick;
      test_elapsed_w3_q    <= now_tick_i - w2_rec_q.latent_test_tick;
      test_elapsed_read_q  <= now_tick_i - state_rdata.latent_test_tick;
      reset_elapsed_w2_q   <= now_tick_i - w_rec_q.latent_reset_tick;
      reset_elapsed_w3_q   <= now_tick_i - w2_rec_q.latent_reset_tick;
      reset_elapsed_read_q <= now_tick_i - state_rdata.latent_reset_tick;
      now_q          <= now_tick_i;
      s1_op_q        <= r_op_q;
      s1_index_q     <= r_index_q;
      s1_seq_valid_q <= r_seq_valid_q;
      s1_seq_q       <= r_seq_q;
      s1_write_q     <= r_write_q;
      s1_counters_q  <= r_counters_q;
    end
  end

  // UPDATE
  rcvy_rec_t           current;
  rcvy_rec_t           next;
  logic                changed;
  logic                pass;
  rcvy_increments_t    inc;
  logic                shifted;
  logic [31:0]         history_before;
  logic [ 4:0]         shift;
  logic                latent_test;
  logic                test_due;
  logic                reset_due;

  logic [      15:0] current_delta;
  logic [TICK_W-1:0] current_elapsed;
  logic [TICK_W-1:0] current_test_elapsed;
  logic [TICK_W-1:0] current_reset_elapsed;

  always_comb begin
    if (fwd_w2_q) begin
      current_delta         = delta_w2_q;
      current_elapsed       = elapsed_w2_q;
      current_test_elapsed  = test_elapsed_w2_q;
      current_reset_elapsed = reset_elapsed_w2_q;
    end else if (fwd_w3_q) begin
      current_delta         = delta_w3_q;
      current_elapsed       = elapsed_w3_q;
      current_test_elapsed  = test_elapsed_w3_q;
      current_reset_elapsed = reset_elapsed_w3_q;
    end else begin
      current_delta         = delta_read_q;
      current_elapsed       = elapsed_read_q;
      current_test_elapsed  = test_elapsed_read_q;
      current_reset_elapsed = reset_elapsed_read_q;
    end
  end

  always_comb begin
    logic [15:0]       delta;
    logic              negative;
    logic [15:0]       distance;
    logic [ 5:0]       len;
    logic [31:0]       len_mask;
    logic              rogue;
    logic [TICK_W-1:0] elapsed;
    logic              expired;
    logic              frame;

    if (fwd_w2_q) begin
      current = w2_rec_q;
    end else if (fwd_w3_q) begin
      current = w3_rec_q;
    end else begin
      current = read_q;
    end

    next           = current;
    changed        = 1'b0;
    pass           = 1'b0;
    inc            = '0;
    shifted        = 1'b0;
    history_before = current.history;
    shift          = '0;
    latent_test    = 1'b0;

    len      = (current.history_len > 6'd32) ? 6'd32 : current.history_len;
    len_mask = (len == 6'd32) ? '1 : ((32'd1 << len) - 32'd1);
    delta    = current_delta;
    negative = delta[15];
    distance = negative ? (16'd0 - delta) : delta;
    rogue    = (distance >= 16'(len));
    elapsed  = current_elapsed;
    expired  = current.synced && (current.reset_ticks != '0) &&
        (elapsed >= TICK_W'(current.reset_ticks));
    frame    = (s1_op_q == RCVY_OP_FRAME) && frame_enable_i;

    // reset timeout, checked again by every frame so that it never waits for the sweep
    if ((frame || (s1_op_q == RCVY_OP_SWEEP)) && expired) begin
      next.synced  = 1'b0;
      next.history = '0;
      changed      = 1'b1;
      inc[RCVY_RESETS] = 6'd1;
    end

    if (frame) begin
      changed = 1'b1;
      if (!s1_seq_valid_q) begin
        inc[RCVY_TAGLESS] = 6'd1;
        pass = current.take_no_seq;
      end else if (!next.synced) begin
        next.synced    = 1'b1;
        next.recov_seq = s1_seq_q;
        next.history   = 32'd1;
        pass           = 1'b1;
      end else if (current.match) begin
        if (delta == '0) begin
          inc[RCVY_DISCARDED] = 6'd1;
        end else begin
          inc[RCVY_OUT_OF_ORDER] = 6'(delta != 16'd1);
          next.recov_seq = s1_seq_q;
          pass = 1'b1;
        end
      end else if (rogue) begin
        inc[RCVY_ROGUE] = 6'd1;
      end else if (negative || (delta == '0)) begin
        if (current.history[distance[4:0]]) begin
          inc[RCVY_DISCARDED] = 6'd1;
        end else begin
          next.history[distance[4:0]] = 1'b1;
          inc[RCVY_OUT_OF_ORDER] = 6'd1;
          pass = 1'b1;
        end
      end else begin
        inc[RCVY_OUT_OF_ORDER] = 6'(delta != 16'd1);
        shifted        = 1'b1;
        shift          = delta[4:0];
        next.history   = ((current.history << delta[4:0]) & len_mask) | 32'd1;
        next.recov_seq = s1_seq_q;
        pass           = 1'b1;
      end

      if (pass && s1_seq_valid_q) begin
        next.pass_tick = now_q;
      end
      if (pass) begin
        inc[RCVY_PASSED] = 6'd1;
        if (next.latent_passed != '1) next.latent_passed = next.latent_passed + 16'd1;
      end
      if (inc[RCVY_DISCARDED] != '0 && next.latent_discarded != '1) begin
        next.latent_discarded = next.latent_discarded + 16'd1;
      end
    end

    // latent error test, finished one stage later, and reset, each when its
    // own period has passed since the last one
    test_due  = (current.latent_test_period != '0) &&
        (current_test_elapsed >= TICK_W'(current.latent_test_period));
    reset_due = (current.latent_reset_period != '0) &&
        (current_reset_elapsed >= TICK_W'(current.latent_reset_period));
    latent_test = (s1_op_q == RCVY_OP_SWEEP) && current.latent_enable && test_due;
    if ((s1_op_q == RCVY_OP_SWEEP) && current.latent_enable) begin
      if (test_due) begin
        next.latent_test_tick = now_q;
        changed = 1'b1;
      end
      if (reset_due) begin
        next.latent_passed     = '0;
        next.latent_discarded  = '0;
        next.latent_reset_tick = now_q;
        changed = 1'b1;
        inc[RCVY_LATENT_RESETS] = 6'd1;
      end
    end

    if ((s1_op_q == RCVY_OP_TABLE) && s1_write_q && !s1_counters_q) begin
      next    = configure(tbl_data_q[63:0], tbl_data_q[223:192], now_q);
      changed = 1'b1;
    end
  end

  assign frame_pass_o = pass;

  // LATENT ERROR TEST
  // The test changes no state, so it runs one stage after the loop.
  logic               test_q;
  logic [INDEX_W-1:0] test_index_q;
  logic [3:0]         test_paths_q;
  logic [15:0]        test_passed_q;
  logic [15:0]        test_discarded_q;
  logic [15:0]        test_difference_q;
  logic               latent_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_q            <= 1'b0;
      test_index_q      <= '0;
      test_paths_q      <= '0;
      test_passed_q     <= '0;
      test_discarded_q  <= '0;
      test_difference_q <= '0;
    end else begin
      test_q            <= latent_test;
      test_index_q      <= s1_index_q;
      test_paths_q      <= current.latent_paths;
      test_passed_q     <= current.latent_passed;
      test_discarded_q  <= current.latent_discarded;
      test_difference_q <= current.latent_difference;
    end
  end

  always_comb begin
    logic [19:0] expected;
    logic [20:0] difference;
    expected     = (test_paths_q > 4'd1) ? 20'(test_paths_q - 4'd1) * 20'(test_passed_q) : '0;
    difference   = 21'(expected) - 21'(test_discarded_q);
    latent_error = test_q && !difference[20] && (difference > 21'(test_difference_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q      <= 1'b0;
      w_index_q      <= '0;
      w_rec_q        <= '0;
      w2_index_q     <= '0;
      w2_rec_q       <= '0;
      w3_rec_q       <= '0;
      latent_error_o <= 1'b0;
      latent_index_o <= '0;
    end else begin
      w_valid_q      <= changed;
      w_index_q      <= s1_index_q;
      w_rec_q        <= next;
      w2_index_q     <= w_index_q;
      w2_rec_q       <= w_rec_q;
      w3_rec_q       <= w2_rec_q;
      latent_error_o <= latent_error;
      if (latent_error) begin
        latent_index_o <= test_index_q;
      end
    end
  end

  assign state_we    = !init_done_q || w_valid_q;
  assign state_waddr = init_done_q ? w_index_q : init_index_q[INDEX_W-1:0];
  assign state_wdata = init_done_q ? w_rec_q : '0;

  // COUNTER LOOP
  logic [TBL_DATA_W-1:0] record_table;

  assign record_table = pack_record(current);

  mtn_frer_counters #(
      .DEPTH(DEPTH)
  ) u_counters (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_q),
      .init_index_i    (init_index_q[INDEX_W-1:0]),
      .op_i            (s1_op_q),
      .index_i         (s1_index_q),
      .inc_i           (inc),
      .shifted_i       (shifted),
      .history_before_i(history_before),
      .history_after_i (next.history),
      .shift_i         (shift),
      .write_i         (s1_write_q),
      .counters_i      (s1_counters_q),
      .record_i        (record_table),
      .tbl_data_i      (tbl_data_q),
      .tbl_done_o      (tbl_done_o),
      .tbl_data_o      (tbl_data_o)
  );

  // ASSERTIONS
  `MTN_ASSERT_NEVER(FrameBeforeInit, frame_valid_i && !init_done_q, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(OperationsTooClose,
                    (entry_op != RCVY_OP_NONE) && (entry_op_q != RCVY_OP_NONE), clk_i, rst_ni)
  `MTN_ASSERT(FrameAnnounced, frame_valid_i |-> $past(frame_next_i), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(TableWhileBusy, tbl_valid_i && tbl_pending_q, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(StateWriteDuringInit, w_valid_q && !init_done_q, clk_i, rst_ni)
  `MTN_COVER(BackToBackFrames, frame_valid_i ##2 frame_valid_i && (frame_index_i == $past(
             frame_index_i, 2)), clk_i, rst_ni)

endmodule
