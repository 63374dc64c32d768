// Time left to each gate's next close and to the next hold, from the run table.

`include "mtn_assert.svh"

module mtn_gate_remain #(
    parameter  int unsigned N_GATES  = 8,
    parameter  int unsigned DEPTH    = 256,
    localparam int unsigned INDEX_W  = $clog2(DEPTH),
    localparam int unsigned RUN_W    = mtn_pkg::GATE_RUN_W,
    localparam int unsigned REMAIN_W = mtn_pkg::GATE_REMAIN_W
) (
    input  logic                                                   clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the step fields are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtn_pkg::time_bcast_t                                   time_bcast_i,
    input  mtn_gate_pkg::gate_clock_t                              clock_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                   enable_i,
    // position in the running list
    input  logic                                                   running_i,
    input  logic                                                   head_slot_i,
    input  logic                      [ INDEX_W-1:0]               head_index_i,
    input  mtn_gate_pkg::gate_time_t                               head_start_i,  // cycle start
    input  logic                                                   restart_i,  // new list or step now
    input  logic                      [ N_GATES-1:0]               open_next_i,
    input  logic                                                   hold_next_i,
    // lists in the two slots
    input  logic                      [         1:0][        31:0] slot_cycle_i,
    input  logic                      [         1:0][        32:0] slot_span_i,
    input  logic                      [         1:0][ N_GATES-1:0] slot_open_i,
    // run tables
    output logic                                                   row_slot_o,
    output logic                      [ INDEX_W-1:0]               row_index_o,
    input  logic                      [        31:0]               row_end_i,
    input  logic                      [ N_GATES-1:0][   RUN_W-1:0] row_after_i,
    input  logic                      [   RUN_W-1:0]               row_hold_after_i,
    input  logic                      [         1:0]               valid_i,
    input  logic                      [         1:0]               hold_none_i,
    input  logic                      [         1:0][ N_GATES-1:0][RUN_W-1:0] first_run_i,
    // pending change
    input  logic                                                   pending_i,
    input  logic                                                   change_known_i,
    input  mtn_gate_pkg::gate_time_t                               change_time_i,
    input  logic                      [ N_GATES-1:0]               change_gates_i,
    input  mtn_gate_pkg::gate_time_t                               change_floor_i,
    input  mtn_gate_pkg::gate_time_t                               accept_time_i,
    input  logic                      [        31:0]               hold_advance_i,
    // admin close, ns from the output cycle
    input  logic                      [ N_GATES-1:0]               admin_close_i,
    input  logic                      [REMAIN_W-1:0]               admin_left_i,
    output logic                      [ N_GATES-1:0][REMAIN_W-1:0] remain_o,
    output logic                      [REMAIN_W-1:0]               hold_remain_o,
    output logic                                                   hold_limited_o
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
    span = add_wide(ADD_W'(35'(diff.sec[3:0]) * 35'(NS_PER_SEC)), ADD_W'($signed(diff.ns)),
                    carry_in);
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

  // STAGE 1: close offsets from the row
  tag_t                         tag1_q;
  offset_t [N_GATES-1:0]        close1_q;
  offset_t                      hold1_q;
  offset_t                      change1_q;
  logic                         late1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag1_q    <= '0;
      close1_q  <= '0;
      hold1_q   <= '0;
      change1_q <= '0;
      late1_q   <= 1'b0;
    end else begin
      tag1_q <= tag0_q;
      for (int unsigned g = 0; g < N_GATES; g++) begin
        close1_q[g] <= offset_t'(row_end_i) + offset_t'(row_after_i[g]);
      end
      hold1_q   <= offset_t'(row_end_i) + offset_t'(row_hold_after_i);
      change1_q <= offset_of(change_later0_q, change_diff0_q, 1'b0);
      late1_q   <= late0_q;
    end
  end

  // STAGE 2: the change against each close, and the time of the output cycle
  flags_t                       tag2_q;
  offset_t [N_GATES-1:0]        close2_q;
  offset_t [N_GATES-1:0]        carry2_q;  // Tc plus the run from the new list's first entry
  logic    [N_GATES-1:0]        beyond2_q;  // the close is at or after Tc
  logic    [N_GATES-1:0]        wrap2_q;  // the close is at or after the cycle end
  logic                         extended2_q;  // this cycle ends at Tc, after its regular end
  offset_t                      hold2_q;
  offset_t                      change2_q;
  offset_t                      change_hold2_q;  // Tc less the hold advance
  logic                         now_later2_q;
  time_diff_t                   now_diff2_q;
  logic                         now_fraction2_q;
  logic    [             32:0]  advance_q;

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
      now_later2_q    <= 1'b0;
      now_diff2_q     <= '0;
      now_fraction2_q <= 1'b0;
      advance_q       <= '0;
    end else begin
      advance_q <= 33'(hold_advance_i) + 33'(HOLD_EARLY_NS);
      tag2_q    <= '{
          running: tag1_q.running,
          valid: tag1_q.valid,
          slot: tag1_q.slot,
          known: tag1_q.known
      };
      close2_q  <= close1_q;
      change2_q <= change1_q;
      for (int unsigned g = 0; g < N_GATES; g++) begin
        logic [OFFSET_W:0] carried;
        carried = {1'b0, change1_q} + (OFFSET_W + 1)'(first_run_i[!tag1_q.slot][g]);
        carry2_q[g] <= (carried > (OFFSET_W + 1)'(OFFSET_MAX)) ? OFFSET_MAX : offset_t'(carried);
        beyond2_q[g] <= (close1_q[g] >= change1_q);
        wrap2_q[g] <= (close1_q[g] >= offset_t'(slot_cycle_i[tag1_q.slot]));
      end
      extended2_q <= late1_q && (change1_q <= offset_t'(slot_span_i[tag1_q.slot]));
      hold2_q <= (hold1_q > offset_t'(advance_q)) ? hold1_q - offset_t'(advance_q) : '0;
      change_hold2_q <= (change1_q > offset_t'(advance_q)) ? change1_q - offset_t'(advance_q) : '0;
      now_later2_q <= time_ge(clock_i.later_time, tag1_q.start);
      now_diff2_q <= time_diff(clock_i.later_time, tag1_q.start);
      now_fraction2_q <= clock_i.later_fraction;
    end
  end

  // STAGE 3: the earliest close of each gate
  offset_t [N_GATES-1:0] bound3_q;
  logic    [N_GATES-1:0] none3_q;
  logic                  known3_q;  // Tc bounds the output cycle
  logic                  zero3_q;  // the running list has no valid table
  offset_t               hold3_q;
  logic                  hold_none3_q;
  offset_t               elapsed3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound3_q     <= '0;
      none3_q      <= '0;
      known3_q     <= 1'b0;
      zero3_q      <= 1'b0;
      hold3_q      <= '0;
      hold_none3_q <= 1'b1;
      elapsed3_q   <= '0;
    end else begin
      logic table_ok;
      table_ok = tag2_q.running && tag2_q.valid;
      for (int unsigned g = 0; g < N_GATES; g++) begin
        logic    close_valid;
        logic    cut;
        offset_t at_change;
        close_valid = table_ok && !slot_open_i[tag2_q.slot][g];
        at_change = (!change_gates_i[g] || !valid_i[!tag2_q.slot]) ? change2_q : carry2_q[g];
        cut = !close_valid || beyond2_q[g] || (wrap2_q[g] && extended2_q);
        if (tag2_q.known && cut) begin
          bound3_q[g] <= at_change;
          none3_q[g]  <= 1'b0;
        end else begin
          bound3_q[g] <= close2_q[g];
          none3_q[g]  <= !close_valid;
        end
      end
      known3_q <= tag2_q.known;
      zero3_q <= tag2_q.running && !tag2_q.valid;
      // The new list may set the hold in its first entry.
      if (tag2_q.known && (!table_ok || hold_none_i[tag2_q.slot] || (change_hold2_q < hold2_q)))
      begin
        hold3_q      <= change_hold2_q;
        hold_none3_q <= 1'b0;
      end else begin
        hold3_q      <= hold2_q;
        hold_none3_q <= !table_ok || hold_none_i[tag2_q.slot];
      end
      elapsed3_q <= offset_of(now_later2_q, now_diff2_q, now_fraction2_q);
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

  assign step_at = '{sec: time_bcast_i.step_at_sec, ns: time_bcast_i.step_at_ns};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_left_q       <= '1;
      floor_left_q      <= '1;
      floor_later_q     <= '1;
      floor_hold_left_q <= '1;
    end else begin
      step_left_q <= time_bcast_i.step_pending ?
          time_remain(step_at, clock_i.far_time, clock_i.far_sec_next, clock_i.far_fraction) : '1;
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
      logic [REMAIN_W-1:0] outside;
      logic                blank;
      logic [REMAIN_W-1:0] hold_left;
      blank = restart_i || (blank_q != '0);
      if (restart_i) blank_q <= 3'(BLANK_CYCLES);
      else if (blank_q != '0) blank_q <= blank_q - 1'b1;
      // The floor gives way to Tc in the cycle in which Tc reaches the
      // output, so the two bounds never overlap.
      outside = (known3_q || (step_left_q < floor_left_q)) ? step_left_q : floor_left_q;
      for (int unsigned g = 0; g < N_GATES; g++) begin
        logic [REMAIN_W-1:0] left;
        left = none3_q[g] ? '1 : clamp(bound3_q[g], elapsed3_q);
        if (admin_close_i[g] && (admin_left_i < left)) left = admin_left_i;
        if (!enable_i) begin
          remain_o[g] <= '1;
        end else if (!open_next_i[g] || blank || zero3_q) begin
          remain_o[g] <= '0;
        end else begin
          remain_o[g] <= (outside < left) ? outside : left;
        end
      end
      hold_left = hold_none3_q ? '1 : clamp(hold3_q, elapsed3_q);
      if (step_left_q < hold_left) hold_left = step_left_q;
      if (!known3_q && (floor_hold_left_q < hold_left)) hold_left = floor_hold_left_q;
      if (!enable_i) begin
        hold_remain_o  <= '1;
        hold_limited_o <= 1'b0;
      end else if (hold_next_i || blank || zero3_q) begin
        hold_remain_o  <= '0;
        hold_limited_o <= 1'b1;
      end else begin
        hold_remain_o  <= hold_left;
        hold_limited_o <= (hold_left != '1);
      end
    end
  end

  // CHECKS
  `MTN_ASSERT_KNOWN(RemainKnown, remain_o, clk_i, rst_ni)
  `MTN_COVER(ExtendedCycleClose, extended2_q && (|wrap2_q) && tag2_q.known, clk_i, rst_ni)
  `MTN_COVER(TableNotValid, zero3_q && enable_i, clk_i, rst_ni)

endmodule
