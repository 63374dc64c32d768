// Run tables of the two oper banks, built by a backward walk of each new list.

`include "mtn_assert.svh"

module mtn_gate_runs #(
    parameter  int unsigned N_GATES  = 8,
    parameter  int unsigned DEPTH    = 256,
    localparam int unsigned INDEX_W  = $clog2(DEPTH),
    localparam int unsigned LENGTH_W = $clog2(DEPTH + 1),
    localparam int unsigned RUN_W    = mtn_pkg::GATE_RUN_W,
    localparam int unsigned ROW_W    = 32 + (N_GATES + 1) * RUN_W
) (
    input  logic                                             clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                             enable_i,
    // first pass, the copy of the admin list into the pending bank
    input  logic                                             start_i,
    input  logic                                             slot_i,
    input  logic                                             pass_valid_i,  // an entry inside the cycle
    input  logic                   [   31:0]                 pass_offset_i,
    input  logic                   [N_GATES-1:0]             pass_gates_i,
    input  logic                                             pass_explicit_i,
    input  logic                                             pass_level_i,
    input  logic                                             pass_end_i,
    input  logic                                             abort_i,
    input  logic                   [   31:0]                 cycle_i,  // cycle time of the list
    input  logic                   [LENGTH_W-1:0]            inside_i,  // entries inside the cycle
    input  logic                                             wrap_i,  // hold level at the cycle end
    input  logic                   [   31:0]                 hold_advance_i,
    // second pass, backward reads of the same bank
    output logic                                             read_valid_o,
    output logic                   [INDEX_W-1:0]             read_index_o,
    input  logic                                             read_grant_i,
    input  logic                   [   31:0]                 read_offset_i,
    input  logic                   [N_GATES-1:0]             read_gates_i,
    input  logic                                             read_level_i,
    // table rows for the time left, one cycle after the request
    input  logic                                             row_slot_i,
    input  logic                   [INDEX_W-1:0]             row_index_i,
    output logic                   [   31:0]                 row_end_o,
    output logic                   [N_GATES-1:0][ RUN_W-1:0] row_after_o,
    output logic                   [  RUN_W-1:0]             row_hold_after_o,
    // state of the tables
    output logic                   [        1:0]             valid_o,
    output logic                   [        1:0]             hold_none_o,  // no entry sets the hold
    output logic                   [        1:0][N_GATES-1:0][RUN_W-1:0] first_run_o,  // from entry 0
    // window figures of the running and the pending list
    input  logic                                             running_i,
    input  logic                                             oper_slot_i,
    input  logic                                             pending_i,
    output logic                                             windows_known_o,
    output logic                   [N_GATES-1:0][ RUN_W-1:0] window_o,
    output logic                   [N_GATES-1:0][ RUN_W-1:0] free_window_o
);

  localparam logic [RUN_W-1:0] RUN_MAX = '1;
  localparam int unsigned HOLD_EARLY_NS = 6;  // hold may rise this much ahead of its advance

  typedef logic [RUN_W-1:0] run_t;

  typedef struct packed {
    logic [31:0]                  finish;
    logic [N_GATES-1:0][RUN_W-1:0] after;
    logic [RUN_W-1:0]             hold_after;
  } row_t;

  function automatic run_t run_add(logic [32:0] length, run_t run);
    logic [RUN_W:0] sum;
    sum = {1'b0, run} + (RUN_W + 1)'(length);
    if (length >= 33'(RUN_MAX) || sum[RUN_W] || (sum[RUN_W-1:0] == RUN_MAX)) return RUN_MAX;
    return sum[RUN_W-1:0];
  endfunction

  function automatic run_t run_of(logic [31:0] offset);
    return (offset >= 32'(RUN_MAX)) ? RUN_MAX : RUN_W'(offset);
  endfunction

  // FIRST PASS
  // The first close of each gate and the first hold in the cycle give the
  // runs at the wrap across the cycle end.
  logic [N_GATES-1:0]            close_found_q;
  logic [N_GATES-1:0][RUN_W-1:0] first_close_q;
  logic                          hold_found_q;
  run_t                          first_hold_q;
  logic                          first_explicit_q;  // entry 0 sets or clears the hold
  logic                          first_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_found_q    <= '0;
      first_close_q    <= '0;
      hold_found_q     <= 1'b0;
      first_hold_q     <= '0;
      first_explicit_q <= 1'b0;
      first_entry_q    <= 1'b0;
    end else if (start_i) begin
      close_found_q <= '0;
      first_close_q <= '0;
      hold_found_q  <= 1'b0;
      first_hold_q  <= '0;
      first_entry_q <= 1'b1;
    end else if (pass_valid_i) begin
      first_entry_q <= 1'b0;
      if (first_entry_q) first_explicit_q <= pass_explicit_i;
      for (int unsigned g = 0; g < N_GATES; g++) begin
        if (!close_found_q[g] && !pass_gates_i[g]) begin
          close_found_q[g] <= 1'b1;
          first_close_q[g] <= run_of(pass_offset_i);
        end
      end
      if (!hold_found_q && pass_explicit_i && pass_level_i) begin
        hold_found_q <= 1'b1;
        first_hold_q <= run_of(pass_offset_i);
      end
    end
  end

  // WALK
  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_LOAD,
    WALK_READ,
    WALK_DRAIN
  } walk_e;

  walk_e                               walk_q;
  logic                                walk_slot_q;
  logic        [INDEX_W-1:0]           walk_index_q;
  logic        [        4:0]           drain_q;
  logic        [       32:0]           advance_q;  // hold advance and early rise
  logic                                read_back_q;
  logic        [INDEX_W-1:0]           read_index_q;

  // stage A: entry read, length from the next entry's offset
  logic                                a_valid_q;
  logic        [INDEX_W-1:0]           a_index_q;
  logic        [       31:0]           a_finish_q;
  logic        [       32:0]           a_length_q;
  logic        [N_GATES-1:0]           a_gates_q;
  logic                                a_level_q;
  logic        [       31:0]           next_offset_q;

  // stage B: runs from the entry's start
  run_t        [N_GATES-1:0]           run_q;
  run_t                                hold_run_q;
  logic                                b_valid_q;
  logic        [N_GATES-1:0]           b_gates_q;
  logic                                b_level_q;

  // stage C: window candidates
  run_t        [N_GATES-1:0]           c_window_q;
  run_t        [N_GATES-1:0]           c_free_q;
  logic                                c_valid_q;

  logic        [        1:0]           valid_q;
  logic        [        1:0]           hold_none_q;
  run_t        [        1:0][N_GATES-1:0] first_run_q;
  run_t        [        1:0][N_GATES-1:0] window_q;
  run_t        [        1:0][N_GATES-1:0] free_q;

  logic                                issue;
  logic                                row_write;
  row_t                                row_wdata;
  logic        [INDEX_W-1:0]           row_windex;

  assign read_valid_o = (walk_q == WALK_READ);
  assign read_index_o = walk_index_q;
  assign issue = read_valid_o && read_grant_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q        <= WALK_IDLE;
      walk_slot_q   <= 1'b0;
      walk_index_q  <= '0;
      drain_q       <= '0;
      advance_q     <= '0;
      read_back_q   <= 1'b0;
      read_index_q  <= '0;
      a_valid_q     <= 1'b0;
      a_index_q     <= '0;
      a_finish_q    <= '0;
      a_length_q    <= '0;
      a_gates_q     <= '0;
      a_level_q     <= 1'b0;
      next_offset_q <= '0;
      run_q         <= '0;
      hold_run_q    <= '0;
      b_valid_q     <= 1'b0;
      b_gates_q     <= '0;
      b_level_q     <= 1'b0;
      c_window_q    <= '0;
      c_free_q      <= '0;
      c_valid_q     <= 1'b0;
      valid_q       <= '0;
      hold_none_q   <= '0;
      first_run_q   <= '0;
      window_q      <= '0;
      free_q        <= '0;
    end else begin
      read_back_q <= issue;
      if (issue) read_index_q <= walk_index_q;
      a_valid_q <= read_back_q;
      b_valid_q <= a_valid_q;
      c_valid_q <= b_valid_q;

      unique case (walk_q)
        WALK_IDLE: ;
        // The pass has ended, so the length and the wrap of the list are final.
        WALK_LOAD: begin
          for (int unsigned g = 0; g < N_GATES; g++) begin
            run_q[g] <= close_found_q[g] ? first_close_q[g] : RUN_MAX;
          end
          hold_run_q <= (wrap_i && !first_explicit_q) ? '0 : hold_found_q ? first_hold_q : RUN_MAX;
          hold_none_q[walk_slot_q] <= !hold_found_q;
          next_offset_q <= cycle_i;
          walk_index_q <= INDEX_W'(inside_i - 1'b1);
          advance_q <= 33'(hold_advance_i) + 33'(HOLD_EARLY_NS);
          window_q[walk_slot_q] <= '0;
          free_q[walk_slot_q] <= '0;
          walk_q <= WALK_READ;
        end
        WALK_READ: begin
          if (issue) begin
            walk_index_q <= walk_index_q - 1'b1;
            if (walk_index_q == '0) begin
              drain_q <= 5'd4;
              walk_q  <= WALK_DRAIN;
            end
          end
        end
        WALK_DRAIN: begin
          drain_q <= drain_q - 1'b1;
          if (drain_q == '0) begin
            valid_q[walk_slot_q] <= 1'b1;
            first_run_q[walk_slot_q] <= run_q;
            walk_q <= WALK_IDLE;
          end
        end
        default: walk_q <= WALK_IDLE;
      endcase

      // stage A: the entry read in the cycle before. Its end is the offset
      // of the entry read before it, or the cycle time for the last one.
      if (read_back_q) begin
        a_index_q     <= read_index_q;
        a_finish_q    <= next_offset_q;
        a_length_q    <= 33'(next_offset_q) - 33'(read_offset_i);
        a_gates_q     <= read_gates_i;
        a_level_q     <= read_level_i;
        next_offset_q <= read_offset_i;
      end

      // stage B: the row takes the runs from the next entry's start, and
      // the runs move to this entry's start.
      if (a_valid_q) begin
        for (int unsigned g = 0; g < N_GATES; g++) begin
          run_q[g] <= a_gates_q[g] ? run_add(a_length_q, run_q[g]) : '0;
        end
        hold_run_q <= a_level_q ? '0 : run_add(a_length_q, hold_run_q);
        b_gates_q  <= a_gates_q;
        b_level_q  <= a_level_q;
      end

      // stage C: an entry with its gate open starts a window. A free window
      // also needs the hold clear, and ends at the next hold less its advance.
      if (b_valid_q) begin
        for (int unsigned g = 0; g < N_GATES; g++) begin
          run_t limit;
          if (hold_run_q == RUN_MAX) begin
            limit = RUN_MAX;
          end else if (33'(hold_run_q) > advance_q) begin
            limit = RUN_W'(33'(hold_run_q) - advance_q);
          end else begin
            limit = '0;
          end
          c_window_q[g] <= b_gates_q[g] ? run_q[g] : '0;
          c_free_q[g] <= (!b_gates_q[g] || b_level_q) ? '0 : (run_q[g] < limit) ? run_q[g] : limit;
        end
      end

      // stage D: the longest windows
      if (c_valid_q) begin
        for (int unsigned g = 0; g < N_GATES; g++) begin
          if (c_window_q[g] > window_q[walk_slot_q][g]) window_q[walk_slot_q][g] <= c_window_q[g];
          if (c_free_q[g] > free_q[walk_slot_q][g]) free_q[walk_slot_q][g] <= c_free_q[g];
        end
      end

      if (start_i) begin
        walk_q <= WALK_IDLE;
        walk_slot_q <= slot_i;
        valid_q[slot_i] <= 1'b0;
      end else if (pass_end_i && !abort_i) begin
        walk_q <= WALK_LOAD;
      end
      if (abort_i || start_i) begin
        read_back_q <= 1'b0;
        a_valid_q   <= 1'b0;
        b_valid_q   <= 1'b0;
        c_valid_q   <= 1'b0;
      end
      if (abort_i) begin
        walk_q <= WALK_IDLE;
        valid_q[walk_slot_q] <= 1'b0;
      end
      if (!enable_i) valid_q <= '0;
    end
  end

  // ROW WRITE
  // The row of an entry is written in its stage B, with the runs of the
  // entry after it.
  assign row_write = a_valid_q;
  assign row_windex = a_index_q;
  always_comb begin
    row_wdata.finish = a_finish_q;
    row_wdata.after = run_q;
    row_wdata.hold_after = hold_run_q;
  end

  // RUN TABLE RAMS
  logic [1:0]              bank_en;
  logic [1:0]              bank_we;
  logic [1:0][INDEX_W-1:0] bank_addr;
  row_t [1:0]              bank_rdata;
  logic                    row_slot_q;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_comb begin
      bank_en[b]   = 1'b1;
      bank_we[b]   = row_write && (walk_slot_q == 1'(b));
      bank_addr[b] = bank_we[b] ? row_windex : row_index_i;
    end

    mtn_ram_sp #(
        .WIDTH(ROW_W),
        .DEPTH(DEPTH)
    ) u_table (
        .clk_i  (clk_i),
        .en_i   (bank_en[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(row_wdata),
        .rdata_o(bank_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) row_slot_q <= 1'b0;
    else row_slot_q <= row_slot_i;
  end

  assign row_end_o        = bank_rdata[row_slot_q].finish;
  assign row_after_o      = bank_rdata[row_slot_q].after;
  assign row_hold_after_o = bank_rdata[row_slot_q].hold_after;

  assign valid_o     = valid_q;
  assign hold_none_o = hold_none_q;
  assign first_run_o = first_run_q;

  // WINDOW FIGURES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      windows_known_o <= 1'b0;
      window_o        <= '0;
      free_window_o   <= '0;
    end else begin
      logic use_oper;
      logic use_pending;
      // Without a running list the gates follow the admin states until Tc,
      // so a pending list alone does not judge a copy.
      use_oper = enable_i && running_i && valid_q[oper_slot_i];
      use_pending = use_oper && pending_i && valid_q[!oper_slot_i];
      // A pending table still being built could only widen the figures,
      // so no copy is judged until it is valid.
      windows_known_o <= use_oper && (!pending_i || valid_q[!oper_slot_i]);
      for (int unsigned g = 0; g < N_GATES; g++) begin
        run_t window;
        run_t free;
        window = use_oper ? window_q[oper_slot_i][g] : '0;
        free = use_oper ? free_q[oper_slot_i][g] : '0;
        if (use_pending && window_q[!oper_slot_i][g] > window) window = window_q[!oper_slot_i][g];
        if (use_pending && free_q[!oper_slot_i][g] > free) free = free_q[!oper_slot_i][g];
        window_o[g] <= window;
        free_window_o[g] <= free;
      end
    end
  end

  // CHECKS
  `MTN_ASSERT_NEVER(WalkOfEmptyList, (walk_q == WALK_LOAD) && (inside_i == '0), clk_i, rst_ni)
  `MTN_COVER(WalkEnded, (walk_q == WALK_DRAIN) && (drain_q == '0), clk_i, rst_ni)
  `MTN_COVER(WindowsHeldForWalk,
             enable_i && running_i && valid_q[oper_slot_i] && pending_i && !valid_q[!oper_slot_i],
             clk_i, rst_ni)

endmodule
