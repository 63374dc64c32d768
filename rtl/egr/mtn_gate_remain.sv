// Time left to each gate's next close and to the next hold, from the run table.

`include "mtn_assert.svh"

module mtn_gate_remain #(
    parameter  int unsigned N_GATES  = 8,
    parameter  int unsigned DEPTH    = 256,
    localparam int unsigned INDEX_W  = $clog2(DEPTH),
    localparam int unsigned RUN_W    = mtn_pkg::GATE_RUN_W,
    localparam int unsigned REMAIN_W = mtn_pkg::GATE_REMAIN_W
) (
    input logic clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the step fields are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input mtn_pkg::time_bcast_t time_bcast_i,
    input mtn_gate_pkg::gate_clock_t clock_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic enable_i,
    // position in the running list
    input logic running_i,
    input logic head_slot_i,
    input logic [INDEX_W-1:0] head_index_i,
    input mtn_gate_pkg::gate_time_t head_start_i,  // cycle start
    input logic restart_i,  // new list or step now
    input logic [N_GATES-1:0] open_next_i,
    input logic hold_next_i,
    // lists in the two slots
    input logic [1:0][31:0] slot_cycle_i,
    input logic [1:0][32:0] slot_span_i,
    input logic [1:0][N_GATES-1:0] slot_open_i,
    // run tables
    output logic row_slot_o,
    output logic [INDEX_W-1:0] row_index_o,
    input logic [31:0] row_end_i,
    input logic [N_GATES-1:0][RUN_W-1:0] row_after_i,
    input logic [RUN_W-1:0] row_hold_after_i,
    input logic [1:0] valid_i,
    input logic [1:0] hold_none_i,
    input logic [1:0][N_GATES-1:0][RUN_W-1:0] first_run_i,
    // pending change
    input logic pending_i,
    input logic change_known_i,
    input mtn_gate_pkg::gate_time_t change_time_i,
    input logic [N_GATES-1:0] change_gates_i,
    input mtn_gate_pkg::gate_time_t change_floor_i,
    input mtn_gate_pkg::gate_time_t accept_time_i,
    input logic [31:0] hold_advance_i,
    // admin close, ns from the output cycle
    input logic [N_GATES-1:0] admin_close_i,
    input logic [REMAIN_W-1:0] admin_left_i,
    output logic [N_GATES-1:0][REMAIN_W-1:0] remain_o,
    output logic [REMAIN_W-1:0] hold_remain_o,
    output logic hold_limited_o
);

  import mtn_gate_pkg::*;

  localparam int unsigned OFFSET_W = 34;
  localparam logic [OFFSET_W-1:0] OFFSET_MAX = {2'b00, {(OFFSET_W - 2) {1'b1}}};
  localparam int unsigned HOLD_EARLY_NS = 6;
  localparam int unsigned BLANK_CYCLES = 5;  // stages between the head and the output

  typedef logic [OFFSET_W-1:0] offset_t;

  // Time from the cycle start to a later time, saturated, and 0 for an
  // earlier one. The difference is taken in one stage and spanned in the next.
  function automatic offset_t offset_of(logic later, time_diff_t diff, logic carry_in);
    logic [ADD_W-1:0] span;
    if (!later) return '0;
    if (diff.sec[SEC_W-1:4] != '0) return OFFSET_MAX;
    span =
        add_wide(ADD_W'(35'(diff.sec[3:0]) * 35'(NS_PER_SEC)), ADD_W'($signed(diff.ns)), carry_in);
    if (span[ADD_W-1:OFFSET_W-2] != '0) return OFFSET_MAX;
    return offset_t'(span);
  endfunction

  function automatic logic [REMAIN_W-1:0] clamp(offset_t bound, offset_t elapsed);
    logic [OFFSET_W:0] left;
    left = {1'b0, bound} - {1'b0, elapsed};
    if (left[OFFSET_W]) return '0;
    if (left >= (OFFSET_W + 1)'(2 ** REMAIN_W - 1)) return '1;
    return REMAIN_W'(left);
  endfunction

  // STAGE 0: row read and distances from the cycle start
  typedef struct packed {
    logic       running;
    logic       valid;
    logic       slot;
    logic       known;
    gate_time_t start;
  } tag_t;

  typedef struct packed {
    logic running;
    logic valid;
    logic slot;
    logic known;
  } flags_t;

  tag_t       tag0_q;
  logic       change_later0_q;
  time_diff_t change_diff0_q;
  logic       late0_q;  // the cycle started at or after the acceptance time

  assign row_slot_o  = head_slot_i;
  assign row_index_o = head_index_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag0_q          <= '0;
      change_later0_q <= 1'b0;
      change_diff0_q  <= '0;
      late0_q         <= 1'b0;
    end else begin
      gate_time_t start;
      start = running_i ? head_start_i : clock_i.pred;
      tag0_q <= '{
          running: running_i,
          valid: valid_i[head_slot_i],
          slot: head_slot_i,
          known: change_known_i,
          start: start
      };
      change_later0_q <= time_ge(change_time_i, start);
      change_diff0_q <= time_diff(change_time_i, start);
      late0_q <= time_ge(start, accept_time_i);
    end
  end

  // STAGE 1: close offsets from the row, and the time of the output cycle
  // The output cycle is four cycles ahead here, so its time is taken from
  // ahead_time. The elapsed time is then ready a stage before the bounds.
  tag_t                     tag1_q;
  offset_t    [N_GATES-1:0] close1_q;
  offset_t                  hold1_q;
  offset_t                  change1_q;
  logic                     late1_q;
  logic                     now_later1_q;
  time_diff_t               now_diff1_q;
  logic                     now_fraction1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag1_q          <= '0;
      close1_q        <= '0;
      hold1_q         <= '0;
      change1_q       <= '0;
      late1_q         <= 1'b0;
      now_later1_q    <= 1'b0;
      now_diff1_q     <= '0;
      now_fraction1_q <= 1'b0;
    end else begin
      tag1_q <= tag0_q;
      for (int unsigned g = 0; g < N_GATES; g++) begin
        close1_q[g] <= offset_t'(row_end_i) + offset_t'(row_after_i[g]);
      end
      hold1_q         <= offset_t'(row_end_i) + offset_t'(row_hold_after_i);
      change1_q       <= offset_of(change_later0_q, change_diff0_q, 1'b0);
      late1_q         <= late0_q;
      now_later1_q    <= time_ge(clock_i.ahead_time, tag0_q.start);
      now_diff1_q     <= time_diff(clock_i.ahead_time, tag0_q.start);
      now_fraction1_q <= clock_i.ahead_fraction;
    end
  end

  // STAGE 2: the change against each close, and the time elapsed
  flags_t                tag2_q;
  offset_t [N_GATES-1:0] close2_q;
  offset_t [N_GATES-1:0] carry2_q;  // Tc plus the run from the new list's first entry
  logic    [N_GATES-1:0] beyond2_q;  // the close is at or after Tc
  logic    [N_GATES-1:0] wrap2_q;  // the close is at or after the cycle end
  logic                  extended2_q;  // this cycle ends at Tc, after its regular end
  offset_t               hold2_q;
  offset_t               change2_q;
  offset_t               change_hold2_q;  // Tc less the hold advance
  logic                  change_first2_q;  // change_hold2_q below hold2_q
  offset_t               elapsed2_q;  // from the cycle start to the output cycle
  logic    [       32:0] advance_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag2_q          <= '0;
      close2_q        <= '0;
      carry2_q        <= '0;
      beyond2_q       <= '0;
      wrap2_q         <= '0;
      extended2_q     <= 1'b0;
      hold2_q         <= '0;
      change2_q       <= '0;
      change_hold2_q  <= '0;
      change_first2_q <= 1'b0;
      elapsed2_q      <= '0;
      advance_q       <= '0;
    end else begin
      advance_q <= 33'(hold_advance_i) + 33'(HOLD_EARLY_NS);
      tag2_q <= '{
          running: tag1_q.running,
          valid: tag1_q.valid,
          slot: tag1_q.slot,
          known: tag1_q.known
      };
      close2_q <= close1_q;
      change2_q <= change1_q;
      for (int unsigned g = 0; g < N_GATES; g++) begin
        logic [OFFSET_W:0] carried;
        carried = {1'b0, change1_q} + (OFFSET_W + 1)'(first_run_i[!tag1_q.slot][g]);
        carry2_q[g]  <= (carried > (OFFSET_W + 1)'(OFFSET_MAX)) ? OFFSET_MAX : offset_t'(carried);
        beyond2_q[g] <= (close1_q[g] >= change1_q);
        wrap2_q[g]   <= (close1_q[g] >= offset_t'(slot_cycle_i[tag1_q.slot]));
      end
      extended2_q <= late1_q && (change1_q <= offset_t'(slot_span_i[tag1_q.slot]));
      hold2_q <= (hold1_q > offset_t'(advance_q)) ? hold1_q - offset_t'(advance_q) : '0;
      change_hold2_q <= (change1_q > offset_t'(advance_q)) ? change1_q - offset_t'(advance_q) : '0;
      // Both lose the same advance and stop at 0, so the order of the
      // offsets decides whenever hold2_q is above 0.
      change_first2_q <= (hold1_q > offset_t'(advance_q)) && (change1_q < hold1_q);
      elapsed2_q <= offset_of(now_later1_q, now_diff1_q, now_fraction1_q);
    end
  end

  // STAGE 3: the time left to the earliest close of each gate
  logic [ N_GATES-1:0][REMAIN_W-1:0] left3_q;
  logic                              known3_q;  // Tc bounds the output cycle
  logic                              zero3_q;  // the running list has no valid table
  logic [REMAIN_W-1:0]               hold_left3_q;
  logic                              hold_bound3_q;  // a hold rise or Tc bounds hold_remain

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left3_q       <= '1;
      known3_q      <= 1'b0;
      zero3_q       <= 1'b0;
      hold_left3_q  <= '1;
      hold_bound3_q <= 1'b0;
    end else begin
      logic                table_ok;
      logic                hold_none;
      logic [REMAIN_W-1:0] change_left;
      logic [REMAIN_W-1:0] table_left;
      table_ok = tag2_q.running && tag2_q.valid;
      for (int unsigned g = 0; g < N_GATES; g++) begin
        logic    close_valid;
        logic    at_change;
        offset_t bound;
        close_valid = table_ok && !slot_open_i[tag2_q.slot][g];
        at_change   = tag2_q.known && (!close_valid || beyond2_q[g] || (wrap2_q[g] && extended2_q));
        if (!at_change) bound = close2_q[g];
        else if (!change_gates_i[g] || !valid_i[!tag2_q.slot]) bound = change2_q;
        else bound = carry2_q[g];
        left3_q[g] <= (!at_change && !close_valid) ? '1 : clamp(bound, elapsed2_q);
      end
      known3_q <= tag2_q.known;
      zero3_q  <= tag2_q.running && !tag2_q.valid;
      // Both hold bounds are clamped side by side, and the flag of stage 2
      // picks one, to keep the compare out of the subtraction.
      hold_none   = !table_ok || hold_none_i[tag2_q.slot];
      change_left = clamp(change_hold2_q, elapsed2_q);
      table_left  = clamp(hold2_q, elapsed2_q);
      // The new list may set the hold in its first entry.
      if (tag2_q.known && (hold_none || change_first2_q)) hold_left3_q <= change_left;
      else if (hold_none) hold_left3_q <= '1;
      else hold_left3_q <= table_left;
      hold_bound3_q <= tag2_q.known || !hold_none;
    end
  end

  // STEP AND CHANGE FLOOR
  // These bounds are taken from the master time directly, so they act
  // within two cycles. The floor of hold_remain is taken against the time
  // one cycle further ahead, because the hold advance costs it a stage.
  gate_time_t                step_at;
  logic       [REMAIN_W-1:0] step_left_q;
  logic       [REMAIN_W-1:0] floor_left_q;
  logic       [REMAIN_W-1:0] floor_later_q;  // the floor against later_time
  logic       [REMAIN_W-1:0] floor_hold_left_q;  // the floor less the hold advance
  logic                      step_on_q;
  logic                      floor_later_on_q;
  logic                      floor_hold_on_q;

  assign step_at = '{sec: time_bcast_i.step_at_sec, ns: time_bcast_i.step_at_ns};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_left_q       <= '1;
      floor_left_q      <= '1;
      floor_later_q     <= '1;
      floor_hold_left_q <= '1;
      step_on_q         <= 1'b0;
      floor_later_on_q  <= 1'b0;
      floor_hold_on_q   <= 1'b0;
    end else begin
      step_on_q <= time_bcast_i.step_pending;
      floor_later_on_q <= pending_i;
      floor_hold_on_q <= floor_later_on_q;
      step_left_q <= time_bcast_i.step_pending ? time_remain(
          step_at, clock_i.far_time, clock_i.far_sec_next, clock_i.far_fraction
      ) : '1;
      floor_left_q <= pending_i ? time_remain(
          change_floor_i, clock_i.far_time, clock_i.far_sec_next, clock_i.far_fraction
      ) : '1;
      floor_later_q <= pending_i ? time_remain(
          change_floor_i, clock_i.later_time, clock_i.later_sec_next, clock_i.later_fraction
      ) : '1;
      if (floor_later_q == '1) begin
        floor_hold_left_q <= '1;
      end else if (33'(floor_later_q) > advance_q) begin
        floor_hold_left_q <= REMAIN_W'(33'(floor_later_q) - advance_q);
      end else begin
        floor_hold_left_q <= '0;
      end
    end
  end

  // OUTPUTS
  logic [2:0] blank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blank_q        <= '0;
      remain_o       <= '1;
      hold_remain_o  <= '1;
      hold_limited_o <= 1'b0;
    end else begin
      logic                blank;
      logic [REMAIN_W-1:0] outside;
      logic                admin_first;
      logic [REMAIN_W-1:0] hold_outside;
      blank = restart_i || (blank_q != '0);
      if (restart_i) blank_q <= 3'(BLANK_CYCLES);
      else if (blank_q != '0) blank_q <= blank_q - 1'b1;
      // The bounds that do not depend on the row are combined first, so
      // that left3_q meets one compare only. The floor gives way to Tc in
      // the cycle in which Tc reaches the output, so the two never overlap.
      outside = (known3_q || (step_left_q < floor_left_q)) ? step_left_q : floor_left_q;
      admin_first = admin_left_i < outside;
      for (int unsigned g = 0; g < N_GATES; g++) begin
        logic [REMAIN_W-1:0] bound;
        bound = (admin_close_i[g] && admin_first) ? admin_left_i : outside;
        if (!enable_i) begin
          remain_o[g] <= '1;
        end else if (!open_next_i[g] || blank || zero3_q) begin
          remain_o[g] <= '0;
        end else begin
          remain_o[g] <= (bound < left3_q[g]) ? bound : left3_q[g];
        end
      end
      hold_outside = (!known3_q && (floor_hold_left_q < step_left_q)) ? floor_hold_left_q :
          step_left_q;
      if (!enable_i) begin
        hold_remain_o  <= '1;
        hold_limited_o <= 1'b0;
      end else if (hold_next_i || blank || zero3_q) begin
        hold_remain_o  <= '0;
        hold_limited_o <= 1'b1;
      end else begin
        hold_remain_o  <= (hold_outside < hold_left3_q) ? hold_outside : hold_left3_q;
        // Set for every bound that exists, also one too far for 24 bits
        hold_limited_o <= hold_bound3_q || step_on_q || (!known3_q && floor_hold_on_q);
      end
    end
  end

  // CHECKS
  `MTN_ASSERT_KNOWN(RemainKnown, remain_o, clk_i, rst_ni)
  `MTN_COVER(ExtendedCycleClose, extended2_q && (|wrap2_q) && tag2_q.known, clk_i, rst_ni)
  `MTN_COVER(TableNotValid, zero3_q && enable_i, clk_i, rst_ni)
  `MTN_ASSERT(ChangeFirstOrder, change_first2_q == (change_hold2_q < hold2_q), clk_i, rst_ni)

`ifndef SYNTHESIS
  // The elapsed time must reach stage 3 with the bounds of its own row.
  // Stage 1 takes it from ahead_time, which predicts the same output cycle
  // as later_time a cycle on. The two agree exactly when the time advanced
  // by the nominal increment in between, and only then is it checked.
  localparam logic [61:0] EDGE_FINE = 62'(FIVE_EDGES - FOUR_EDGES);
  localparam logic [61:0] SECOND_FINE = {30'(NS_PER_SEC), 32'd0};

  mtn_pkg::ptp_time_t        now;
  mtn_pkg::ptp_time_t        now_q;
  logic               [ 2:0] out_of_reset_q;
  logic               [61:0] advance;  // ns and fraction since the last cycle
  logic                      nominal;
  logic                      later_after;
  time_diff_t                later_diff;
  offset_t                   elapsed_later;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q          <= '0;
      out_of_reset_q <= '0;
    end else begin
      now_q          <= now;
      out_of_reset_q <= {out_of_reset_q[1:0], 1'b1};
    end
  end

  assign now = time_bcast_i.now;
  assign advance = {now.ns, now.frac} - {now_q.ns, now_q.frac};
  assign nominal = out_of_reset_q[2] && (now.epoch == now_q.epoch) &&
      (((advance == EDGE_FINE) && (now.sec == now_q.sec)) ||
       ((advance + SECOND_FINE == EDGE_FINE) && (now.sec == now_q.sec + 1'b1)));
  assign later_after = time_ge(clock_i.later_time, tag1_q.start);
  assign later_diff = time_diff(clock_i.later_time, tag1_q.start);
  assign elapsed_later = offset_of(later_after, later_diff, clock_i.later_fraction);

  `MTN_ASSERT(ElapsedOnTime, $past(nominal, 2) |-> elapsed2_q == $past(elapsed_later), clk_i,
              rst_ni)
`endif

endmodule
