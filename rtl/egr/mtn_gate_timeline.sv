// Upcoming entries of one gate list and the gate state they give.

`include "mtn_assert.svh"

module mtn_gate_timeline #(
    parameter  int unsigned N_GATES   = 8,
    parameter  int unsigned EXTRA_W   = 2,
    parameter  int unsigned DEPTH     = 256,
    parameter  bit          HOLD_OPS  = 1'b1,
    parameter  int unsigned LOOKAHEAD = 8,
    localparam int unsigned INDEX_W   = $clog2(DEPTH),
    localparam int unsigned LENGTH_W  = $clog2(DEPTH + 1),
    localparam int unsigned ENTRY_W   = N_GATES + EXTRA_W + 32 + 32 + 2
) (
    input logic clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // The step offset is the list engine's business, not the timeline's.
    /* verilator lint_off UNUSEDSIGNAL */
    input mtn_pkg::time_bcast_t time_bcast_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the predicted time and the step terms are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input mtn_gate_pkg::gate_clock_t clock_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic enable_i,
    input logic [N_GATES-1:0] admin_gates_i,
    input logic [EXTRA_W-1:0] admin_extra_i,
    input logic [31:0] hold_advance_i,
    // lists in the two slots
    input logic [1:0][31:0] slot_cycle_i,
    input logic [1:0][32:0] slot_span_i,  // cycle plus extension
    input logic [1:0][LENGTH_W-1:0] slot_length_i,  // entries inside the cycle
    input logic [1:0] slot_wrap_i,  // hold level at the cycle end
    // pending change
    input logic change_known_i,
    input mtn_gate_pkg::gate_time_t change_time_i,
    input mtn_gate_pkg::gate_time_t accept_time_i,  // cycles from here may extend
    input logic accept_i,
    // position after a pending step
    input logic step_armed_i,
    input logic [mtn_pkg::EPOCH_W-1:0] step_epoch_i,  // epoch before the step
    input logic step_slot_i,
    input mtn_gate_pkg::gate_time_t step_cycle_start_i,
    input logic [INDEX_W-1:0] step_index_i,
    input logic [N_GATES-1:0] step_gates_i,
    input logic [EXTRA_W-1:0] step_extra_i,
    input logic step_level_i,
    input logic step_rise_valid_i,
    input mtn_gate_pkg::gate_time_t step_rise_start_i,
    input logic [32:0] step_rise_lead_i,  // ns from the point to the rise
    input logic [$clog2(LOOKAHEAD)-1:0] step_rise_place_i,
    output logic step_taken_o,
    // read port of the oper banks
    output logic read_valid_o,
    output logic read_slot_o,
    output logic [INDEX_W-1:0] read_index_o,
    input logic read_grant_i,
    input logic [ENTRY_W-1:0] read_entry_i,
    // state
    output logic running_o,
    output logic oper_slot_o,
    output logic switched_o,
    output logic [INDEX_W-1:0] entry_o,
    output logic [N_GATES-1:0] open_o,
    output logic hold_o,
    // for the time left, ahead of the registered state
    output mtn_gate_pkg::gate_time_t head_start_o,  // start of the current entry's cycle
    output logic restart_o,  // a new list or a step takes the head
    output logic [N_GATES-1:0] open_next_o,
    output logic hold_next_o,
    output logic [EXTRA_W-1:0] extra_o
);

  import mtn_gate_pkg::*;

  localparam int unsigned COUNT_W = $clog2(LOOKAHEAD + 1);
  localparam int unsigned PLACE_W = $clog2(LOOKAHEAD);

  if (LOOKAHEAD != 2 ** PLACE_W) begin : g_lookahead_check
    $error("LOOKAHEAD must be a power of two");
  end

  typedef struct packed {
    logic               explicit_level;
    logic               level;
    logic [31:0]        offset;
    logic [31:0]        interval;
    logic [EXTRA_W-1:0] extra;
    logic [N_GATES-1:0] gates;
  } entry_t;

  typedef struct packed {
    gate_time_t         start;
    logic [N_GATES-1:0] gates;
    logic [EXTRA_W-1:0] extra;
    logic               level;
    logic [INDEX_W-1:0] index;
    logic               cycle_start;
    logic               slot;
  } item_t;

  typedef struct packed {
    logic               valid;
    logic [1:0]         restart;
    logic [1:0]         cycle;
    logic               slot;
    logic [INDEX_W-1:0] index;
    gate_time_t         cycle_start;
    logic [32:0]        length;
  } issue_t;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_SPAN,
    WALK_CARRY,
    WALK_END,
    WALK_ISSUE
  } walk_e;

  // PREDICTED TIME
  // clock_i.pred is the time of the next cycle, so a decision taken now is
  // seen in the cycle whose time it was taken for. Its fraction only matters
  // to the time left, which uses clock_i.far_time.
  gate_time_t        advanced_q;
  time_sum_t         advanced_sum_q;
  logic       [32:0] advance_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advanced_q     <= '0;
      advanced_sum_q <= '0;
      advance_q      <= '0;
    end else if (HOLD_OPS) begin
      // The advanced time takes two stages and lags the predicted time by
      // two edges, which the six extra nanoseconds cover.
      advance_q      <= 33'(hold_advance_i) + 33'd6;
      advanced_sum_q <= time_sum(clock_i.pred, advance_q);
      advanced_q     <= time_carry(advanced_sum_q);
    end
  end


  // STATE
  item_t      [LOOKAHEAD-1:0] items_q;
  logic       [  COUNT_W-1:0] count_q;
  logic       [  COUNT_W-1:0] passed_q;  // items already reached by the advanced time
  logic       [LOOKAHEAD-1:0] carry_q;  // levels of passed items the refill has not reached
  logic                       rise_valid_q;  // a rise the refill has not reached
  gate_time_t                 rise_start_q;
  logic       [  COUNT_W-1:0] rise_place_q;
  logic       [          2:0] rise_age_q;  // cycles since the step load, up to 4
  logic       [         34:0] rise_slack_q;  // lead of the rise less the advance, signed
  logic       [          3:0] rise_near_q;  // slack at most 3, 6, 9 and 12 ns
  item_t                      head_q;
  logic                       head_valid_q;
  gate_time_t                 head_start_q;  // start of the head's cycle
  logic                       freeze_q;  // time of the cycle after a step load is not predicted
  logic                       accept_wait_q;

  walk_e                      walk_q;
  logic                       walk_slot_q;
  gate_time_t                 walk_start_q;
  gate_time_t                 walk_end_q;
  gate_time_t                 span_end_q;
  gate_time_t                 span_limit_q;
  time_sum_t                  span_end_sum_q;
  time_sum_t                  span_limit_sum_q;
  logic       [         32:0] walk_length_q;
  logic                       walk_late_q;  // the cycle starts at or after the acceptance time
  time_diff_t                 walk_change_diff_q;
  logic       [         32:0] walk_change_span_q;  // from the cycle start to the change time
  logic                       walk_to_change_q;  // the cycle ends at the change time
  logic       [ LENGTH_W-1:0] walk_index_q;
  logic       [          1:0] restart_q;
  logic       [          1:0] cycle_q;
  logic                       issue_aged_q;  // a cycle in WALK_ISSUE has passed

  typedef struct packed {
    logic               valid;
    logic [1:0]         restart;
    logic               slot;
    logic [INDEX_W-1:0] index;
    time_sum_t          start;
    logic               explicit_level;
    logic               level;
    logic [EXTRA_W-1:0] extra;
    logic [N_GATES-1:0] gates;
  } place_t;

  issue_t fetch_q;
  place_t place_q;

  logic   pend_slot;
  assign pend_slot = !head_q.slot;

  // HEAD
  logic               pop;
  logic               step_load;
  logic               accept_now;
  logic               keep_first;
  logic [COUNT_W-1:0] inflight;
  logic [LOOKAHEAD-1:0] before_change;

  assign pop = enable_i && !freeze_q && (count_q != '0) && time_ge(clock_i.pred, items_q[0].start);

  // An old entry cut short by a change can end within the same cycle, so
  // the item after it is taken at once too.
  logic pop_two;
  assign pop_two = pop && (count_q > COUNT_W'(1)) && time_ge(clock_i.pred, items_q[1].start);
  assign step_load = enable_i && step_armed_i &&
      ((time_bcast_i.step_pending && clock_i.step_due) || (time_bcast_i.now.epoch != step_epoch_i));
  assign accept_now = accept_wait_q && !pop && !step_load;
  assign step_taken_o = step_load;

  // A change accepted while a list runs keeps the next item if it is still
  // before the change time. The cycle in progress is only cut at the change
  // time, and the cycles that start later may be extended to it.
  for (genvar i = 0; i < LOOKAHEAD; i++) begin : g_before_change
    assign before_change[i] = !time_ge(items_q[i].start, change_time_i);
  end
  assign keep_first = head_valid_q && (count_q != '0) && before_change[0];

  // REMOVED OLD CYCLES
  // An accepted change removes the old cycles that would start after the
  // one it extends to Tc and before Tc. These are the cycle starts at or
  // after X0 = max(A + C, Tc - E), with C and E of the running list. The
  // inputs hold from the end of the preparation, at least 180 cycles before
  // the acceptance, so X0 is formed in five stages that take the seconds
  // of A and Tc from the inputs. The cycles of the head and of the first
  // item start before A + C, so only the items behind the first can be
  // removed.
  logic       [         34:0] reach_ns_q;  // A.ns + C, not yet below 10^9
  gate_time_t                 reach_q;  // A + C
  logic       [         32:0] extension_q;  // E
  logic       [         35:0] cut_diff_q;  // Tc.ns - E, signed
  logic       [          3:0] cut_seconds_q;
  gate_time_t                 cut_q;  // Tc - E
  gate_time_t                 removal_q;  // X0
  logic       [LOOKAHEAD-1:0] removed;
  logic       [LOOKAHEAD-1:0] survives;  // the item still runs under the change

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reach_ns_q    <= '0;
      reach_q       <= '0;
      extension_q   <= '0;
      cut_diff_q    <= '0;
      cut_seconds_q <= '0;
      cut_q         <= '0;
      removal_q     <= '0;
    end else if (HOLD_OPS) begin
      time_sum_t              reach_sum;
      logic       [SEC_W-5:0] upper_prev;
      extension_q   <= 33'(sub_wide(ADD_W'(slot_span_i[head_q.slot]),
                                    ADD_W'(slot_cycle_i[head_q.slot])));

      reach_sum = time_sum(accept_time_i, 33'(slot_cycle_i[head_q.slot]));
      reach_ns_q    <= reach_sum.ns;
      cut_diff_q    <= back_diff(change_time_i.ns, extension_q);

      reach_sum.ns = reach_ns_q;
      reach_q       <= time_carry(reach_sum);
      cut_seconds_q <= back_seconds(cut_diff_q);

      upper_prev = (SEC_W - 4)'(sub_wide(ADD_W'(change_time_i.sec[SEC_W-1:4]), ADD_W'(1)));
      cut_q     <= back_apply(change_time_i.sec, cut_diff_q, cut_seconds_q, upper_prev);

      removal_q <= time_ge(reach_q, cut_q) ? reach_q : cut_q;
    end
  end

  always_comb begin
    logic behind;
    behind = 1'b0;
    removed[0]  = 1'b0;
    survives[0] = before_change[0];
    for (int unsigned i = 1; i < LOOKAHEAD; i++) begin
      behind |= items_q[i].cycle_start && time_ge(items_q[i].start, removal_q);
      removed[i]  = behind;
      survives[i] = before_change[i] && !behind;
    end
  end

  // WALKER
  logic       [LENGTH_W-1:0] walk_length;
  logic                      space;
  logic                      issue;
  logic                      fetch_cut;
  logic                      fetch_live;
  logic                      place_live;
  // The interval is kept in the bank for table reads only.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                    fetch_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  gate_time_t                place_start;

  assign walk_length = slot_length_i[walk_slot_q];
  assign inflight = COUNT_W'(fetch_q.valid) + COUNT_W'(place_q.valid);
  assign space = (32'(count_q) + 32'(inflight)) < LOOKAHEAD;
  assign read_valid_o = (walk_q == WALK_ISSUE) && (walk_index_q < walk_length) && space;
  assign read_slot_o = walk_slot_q;
  assign read_index_o = INDEX_W'(walk_index_q);
  assign issue = read_valid_o && read_grant_i;

  assign fetch_entry = entry_t'(read_entry_i);
  assign fetch_live = fetch_q.valid && (fetch_q.restart == restart_q);
  logic [ADD_W-1:0] fetch_beyond;
  assign fetch_beyond = sub_wide(ADD_W'(fetch_entry.offset), ADD_W'(fetch_q.length));
  assign fetch_cut = !fetch_beyond[ADD_W-1];
  assign place_live = place_q.valid && (place_q.restart == restart_q);
  assign place_start = time_carry(place_q.start);

  // The walk moves on with the read of the last entry of the cycle, so no
  // cycle is spent finding the end.
  logic next_cycle;
  logic next_slot;
  assign next_cycle = (walk_q == WALK_ISSUE) &&
      ((walk_index_q >= walk_length) || (issue && (walk_index_q + 1'b1 >= walk_length)) ||
       (fetch_live && fetch_cut && (fetch_q.cycle == cycle_q)));
  assign next_slot = walk_to_change_q ? pend_slot : walk_slot_q;

  logic  push;
  item_t pushed;
  always_comb begin
    pushed = '0;
    pushed.start = place_start;
    pushed.gates = place_q.gates;
    pushed.extra = place_q.extra;
    pushed.level = HOLD_OPS && (place_q.explicit_level ? place_q.level : slot_wrap_i[place_q.slot]);
    pushed.index = place_q.index;
    pushed.cycle_start = (place_q.index == '0);
    pushed.slot = place_q.slot;
  end
  assign push = place_live && enable_i && !step_load && !accept_now;

  // NEXT STATE OF THE QUEUE
  item_t [LOOKAHEAD-1:0] items_d;
  logic  [  COUNT_W-1:0] count_d;
  logic  [  COUNT_W-1:0] passed_d;
  logic  [  COUNT_W-1:0] hold_passed_d;
  logic  [LOOKAHEAD-1:0] carry_d;
  logic                  rise_valid_d;
  logic  [  COUNT_W-1:0] rise_place_d;
  item_t                 head_d;
  logic                  head_valid_d;
  logic                  advance_step;

  assign advance_step = HOLD_OPS && enable_i && !freeze_q && (passed_q < count_q) && time_ge(
      advanced_q, items_q[PLACE_W'(passed_q)].start
  );

  // At an acceptance the first item behind the kept one that sets the hold
  // level, is not yet passed and still runs under the change becomes the
  // rise, so hold rises on time while the walk refills the queue up to it.
  logic               accept_rise;
  logic [PLACE_W-1:0] accept_rise_place;
  always_comb begin
    accept_rise = 1'b0;
    accept_rise_place = '0;
    for (int i = LOOKAHEAD - 1; i > 0; i--) begin
      if ((i >= int'(passed_q)) && (i < int'(count_q)) && items_q[i].level && survives[i]) begin
        accept_rise = 1'b1;
        accept_rise_place = PLACE_W'(i);
      end
    end
  end

  always_comb begin
    items_d = items_q;
    count_d = count_q;
    passed_d = passed_q;
    carry_d = carry_q;
    rise_valid_d = rise_valid_q;
    rise_place_d = rise_place_q;
    head_d = head_q;
    head_valid_d = head_valid_q;

    if (!enable_i) begin
      count_d = '0;
      passed_d = '0;
      carry_d = '0;
      rise_valid_d = 1'b0;
      head_valid_d = 1'b0;
    end else if (step_load) begin
      count_d = '0;
      passed_d = '0;
      carry_d = '0;
      rise_valid_d = HOLD_OPS && step_rise_valid_i;
      rise_place_d = COUNT_W'(step_rise_place_i);
      head_valid_d = 1'b1;
      head_d = '0;
      head_d.start = step_cycle_start_i;
      head_d.gates = step_gates_i;
      head_d.extra = step_extra_i;
      head_d.level = HOLD_OPS && step_level_i;
      head_d.index = step_index_i;
      head_d.slot = step_slot_i;
    end else if (accept_now) begin
      // The walk refills the items behind the first one, so the levels of
      // those already passed are carried until it has passed them again.
      // Items that the change removes never run and are not carried, and
      // those at or after the change time are walked anew.
      count_d  = keep_first ? COUNT_W'(1) : '0;
      passed_d = (keep_first && (passed_q != '0)) ? COUNT_W'(1) : '0;
      for (int unsigned i = 1; i < LOOKAHEAD; i++) begin
        carry_d[i] = keep_first && survives[i] &&
            (carry_q[i] || ((i < 32'(passed_q)) && items_q[i].level));
      end
      carry_d[0] = 1'b0;
      if (keep_first && accept_rise) begin
        rise_valid_d = 1'b1;
        rise_place_d = COUNT_W'(accept_rise_place);
      end else begin
        rise_valid_d = rise_valid_q && keep_first && !time_ge(rise_start_q, change_time_i);
      end
    end else begin
      if (advance_step) passed_d = passed_q + 1'b1;
      if (pop_two) begin
        head_d = items_q[1];
        head_valid_d = 1'b1;
        for (int unsigned i = 0; i + 2 < LOOKAHEAD; i++) items_d[i] = items_q[i+2];
        count_d  = count_q - COUNT_W'(2);
        passed_d = (passed_d > COUNT_W'(2)) ? passed_d - COUNT_W'(2) : '0;
        carry_d  = carry_q >> 2;
        if (rise_place_q < COUNT_W'(2)) rise_valid_d = 1'b0;
        else rise_place_d = rise_place_q - COUNT_W'(2);
      end else if (pop) begin
        head_d = items_q[0];
        head_valid_d = 1'b1;
        for (int unsigned i = 0; i + 1 < LOOKAHEAD; i++) items_d[i] = items_q[i+1];
        count_d = count_q - 1'b1;
        if (passed_d != '0) passed_d = passed_d - 1'b1;
        carry_d = carry_q >> 1;
        if (rise_place_q == '0) rise_valid_d = 1'b0;
        else rise_place_d = rise_place_q - 1'b1;
      end
      if (push) begin
        items_d[PLACE_W'(count_d)] = pushed;
        count_d = count_d + 1'b1;
      end
      for (int unsigned i = 0; i < LOOKAHEAD; i++) begin
        if (i < 32'(passed_d)) carry_d[i] = 1'b0;
      end
      if (rise_place_d < passed_d) rise_valid_d = 1'b0;
    end

    // In the cycle of an acceptance hold still looks at the items passed
    // before it and in it that start before the change time, and from the
    // next cycle at the carried levels and the rise.
    hold_passed_d = accept_now ? passed_q + COUNT_W'(advance_step) : passed_d;
  end

  // QUEUE AND HEAD REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      items_q       <= '0;
      count_q       <= '0;
      passed_q      <= '0;
      carry_q       <= '0;
      rise_valid_q  <= 1'b0;
      rise_start_q  <= '0;
      rise_place_q  <= '0;
      rise_age_q    <= '0;
      rise_slack_q  <= '0;
      rise_near_q   <= '0;
      head_q        <= '0;
      head_valid_q  <= 1'b0;
      head_start_q  <= '0;
      freeze_q      <= 1'b0;
      accept_wait_q <= 1'b0;
      switched_o    <= 1'b0;
    end else begin
      items_q      <= items_d;
      count_q      <= count_d;
      passed_q     <= passed_d;
      carry_q      <= HOLD_OPS ? carry_d : '0;
      rise_valid_q <= rise_valid_d;
      rise_place_q <= rise_place_d;
      if (step_load) rise_start_q <= step_rise_start_i;
      else if (accept_now && keep_first && accept_rise)
        rise_start_q <= items_q[accept_rise_place].start;
      if (step_load) rise_age_q <= 3'd1;
      else if (rise_age_q != 3'd4) rise_age_q <= rise_age_q + 1'b1;
      rise_slack_q <= 35'(step_rise_lead_i) - 35'(hold_advance_i);
      rise_near_q  <= {$signed(rise_slack_q) <= 35'sd12, $signed(rise_slack_q) <= 35'sd9,
                       $signed(rise_slack_q) <= 35'sd6, $signed(rise_slack_q) <= 35'sd3};
      head_q       <= head_d;
      head_valid_q <= head_valid_d;
      freeze_q     <= step_load;
      switched_o   <= enable_i && head_valid_d && (!head_valid_q || (head_d.slot != head_q.slot));
      if (!enable_i) begin
        accept_wait_q <= 1'b0;
      end else if (accept_i) begin
        accept_wait_q <= 1'b1;
      end else if (accept_now) begin
        accept_wait_q <= 1'b0;
      end
      if (step_load) begin
        head_start_q <= step_cycle_start_i;
      end else if (pop_two && items_q[1].cycle_start) begin
        head_start_q <= items_q[1].start;
      end else if (pop && items_q[0].cycle_start) begin
        head_start_q <= items_q[0].start;
      end
    end
  end

  // WALKER REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q           <= WALK_IDLE;
      walk_slot_q      <= 1'b0;
      walk_start_q     <= '0;
      walk_end_q       <= '0;
      span_end_q       <= '0;
      span_limit_q     <= '0;
      span_end_sum_q   <= '0;
      span_limit_sum_q <= '0;
      walk_length_q    <= '0;
      walk_late_q      <= 1'b0;
      walk_change_diff_q <= '0;
      walk_change_span_q <= '0;
      walk_to_change_q <= 1'b0;
      walk_index_q     <= '0;
      restart_q        <= '0;
      cycle_q          <= '0;
      issue_aged_q     <= 1'b0;
      fetch_q          <= '0;
      place_q          <= '0;
    end else begin
      // fetch and place stages
      fetch_q.valid <= issue;
      if (issue) begin
        fetch_q.restart     <= restart_q;
        fetch_q.cycle       <= cycle_q;
        fetch_q.slot        <= walk_slot_q;
        fetch_q.index       <= INDEX_W'(walk_index_q);
        fetch_q.cycle_start <= walk_start_q;
        fetch_q.length      <= walk_length_q;
      end
      place_q.valid <= fetch_live && !fetch_cut;
      if (fetch_live && !fetch_cut) begin
        place_q.restart        <= fetch_q.restart;
        place_q.slot           <= fetch_q.slot;
        place_q.index          <= fetch_q.index;
        place_q.start          <= time_sum(fetch_q.cycle_start, {1'b0, fetch_entry.offset});
        place_q.explicit_level <= fetch_entry.explicit_level;
        place_q.level          <= fetch_entry.level;
        place_q.extra          <= fetch_entry.extra;
        place_q.gates          <= fetch_entry.gates;
      end

      if (!enable_i) begin
        walk_q    <= WALK_IDLE;
        restart_q <= restart_q + 1'b1;
      end else if (step_load) begin
        walk_q       <= WALK_SPAN;
        walk_slot_q  <= step_slot_i;
        walk_start_q <= step_cycle_start_i;
        walk_index_q <= LENGTH_W'(step_index_i) + 1'b1;
        restart_q    <= restart_q + 1'b1;
        cycle_q      <= cycle_q + 1'b1;
      end else if (accept_now) begin
        restart_q <= restart_q + 1'b1;
        cycle_q   <= cycle_q + 1'b1;
        walk_q    <= WALK_SPAN;
        if (!head_valid_q) begin
          walk_slot_q  <= pend_slot;
          walk_start_q <= change_time_i;
          walk_index_q <= '0;
        end else if (keep_first) begin
          walk_slot_q  <= items_q[0].slot;
          walk_start_q <= items_q[0].cycle_start ? items_q[0].start : head_start_q;
          walk_index_q <= LENGTH_W'(items_q[0].index) + 1'b1;
        end else begin
          walk_slot_q  <= head_q.slot;
          walk_start_q <= head_start_q;
          walk_index_q <= LENGTH_W'(head_q.index) + 1'b1;
        end
      end else begin
        unique case (walk_q)
          WALK_IDLE: ;
          WALK_SPAN: begin
            span_end_sum_q   <= time_sum(walk_start_q, 33'(slot_cycle_i[walk_slot_q]));
            span_limit_sum_q <= time_sum(walk_start_q, slot_span_i[walk_slot_q]);
            walk_late_q        <= time_ge(walk_start_q, accept_time_i);
            walk_change_diff_q <= time_diff(change_time_i, walk_start_q);
            walk_q           <= WALK_CARRY;
          end
          WALK_CARRY: begin
            span_end_q   <= time_carry(span_end_sum_q);
            span_limit_q <= time_carry(span_limit_sum_q);
            walk_change_span_q <= time_span(walk_change_diff_q);
            walk_q       <= WALK_END;
          end
          WALK_END: begin
            // An old cycle that starts at or after the acceptance time ends
            // at the change time when the change falls within its cycle
            // and extension. An earlier cycle is only cut. In the cycle of
            // the switch the change still shows as known while the head is
            // already in the new slot, so that cycle is left out.
            logic to_change;
            to_change = change_known_i && !switched_o && (walk_slot_q != pend_slot) &&
                (walk_late_q ? time_ge(span_limit_q, change_time_i) :
                               time_ge(span_end_q, change_time_i));
            walk_to_change_q <= to_change;
            walk_end_q <= to_change ? change_time_i : span_end_q;
            walk_length_q <= to_change ? walk_change_span_q : 33'(slot_cycle_i[walk_slot_q]);
            issue_aged_q <= 1'b0;
            walk_q <= WALK_ISSUE;
          end
          // The span and carry stages of the next cycle run while this
          // cycle's entries are read, so the walk resumes at WALK_END, or at
          // WALK_CARRY after a single read.
          WALK_ISSUE: begin
            span_end_sum_q     <= time_sum(walk_end_q, 33'(slot_cycle_i[next_slot]));
            span_limit_sum_q   <= time_sum(walk_end_q, slot_span_i[next_slot]);
            walk_late_q        <= time_ge(walk_end_q, accept_time_i);
            walk_change_diff_q <= time_diff(change_time_i, walk_end_q);
            span_end_q         <= time_carry(span_end_sum_q);
            span_limit_q       <= time_carry(span_limit_sum_q);
            walk_change_span_q <= time_span(walk_change_diff_q);
            issue_aged_q       <= 1'b1;
            if (next_cycle) begin
              walk_start_q <= walk_end_q;
              walk_index_q <= '0;
              cycle_q      <= cycle_q + 1'b1;
              walk_q       <= issue_aged_q ? WALK_END : WALK_CARRY;
              walk_slot_q  <= next_slot;
            end else if (issue) begin
              walk_index_q <= walk_index_q + 1'b1;
            end
          end
          default:   walk_q <= WALK_IDLE;
        endcase
      end
    end
  end

  // OUTPUTS
  logic [N_GATES-1:0] open_next;
  logic               hold_next;

  // The advanced time follows a step only from the fourth cycle after the
  // load, so until then the rise is judged by its lead from the point. Each
  // of those cycles adds one cycle and rounds up to whole nanoseconds, so
  // hold never rises late and at most 4 ns early.
  logic rise_level;
  always_comb begin
    unique case (rise_age_q)
      3'd1:    rise_level = rise_near_q[1];
      3'd2:    rise_level = rise_near_q[2];
      3'd3:    rise_level = rise_near_q[3];
      default: rise_level = time_ge(advanced_q, rise_start_q);
    endcase
    rise_level = step_load ? (HOLD_OPS && step_rise_valid_i && rise_near_q[0]) :
                             (rise_valid_q && rise_level);
  end

  always_comb begin
    logic ahead_level;
    open_next = !enable_i ? '1 : head_valid_d ? head_d.gates : admin_gates_i;
    // Hold covers every entry that starts before the advanced time, so a
    // short hold entry is not skipped. The carried levels are read from the
    // register to keep them off the queue's timing path. A level leaves the
    // carry one cycle late, when its item is already passed again or is the
    // head, so the lag does not show.
    ahead_level = 1'b0;
    for (int unsigned i = 0; i < LOOKAHEAD; i++) begin
      if ((i < 32'(hold_passed_d)) && (before_change[i] || !accept_now)) begin
        ahead_level |= items_d[i].level;
      end
    end
    hold_next = enable_i && ((head_valid_d && head_d.level) || ahead_level || rise_level ||
        ((carry_q != '0) && !step_load));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_o  <= '1;
      hold_o  <= 1'b0;
      extra_o <= '0;
    end else begin
      open_o  <= open_next;
      extra_o <= (enable_i && head_valid_d) ? head_d.extra : admin_extra_i;
      hold_o  <= hold_next;
    end
  end

  assign open_next_o = open_next;
  assign hold_next_o = hold_next;
  assign head_start_o = head_start_q;
  assign restart_o = enable_i && (step_load ||
      (head_valid_d && (!head_valid_q || (head_d.slot != head_q.slot))));

  assign running_o = head_valid_q;
  assign oper_slot_o = head_q.slot;
  assign entry_o = head_q.index;

  // CHECKS
  `MTN_ASSERT(QueueBounded, 32'(count_q) <= LOOKAHEAD, clk_i, rst_ni)
  `MTN_ASSERT(PassedBounded, passed_q <= count_q, clk_i, rst_ni)

  // carried levels
  `MTN_ASSERT_NEVER(CarryBelowPassed,
                    (carry_q & ((LOOKAHEAD'(1) << passed_q) - 1'b1)) != '0, clk_i, rst_ni)
  `MTN_ASSERT(HoldKeptOverAccept,
              accept_now && hold_next && (rise_valid_d || !rise_valid_q) |=>
                  hold_next || pop || step_load || !enable_i, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(RiseBelowPassed, rise_valid_q && (rise_place_q < passed_q), clk_i, rst_ni)
  `MTN_ASSERT(RiseAgedAtAccept, accept_now && keep_first |-> rise_age_q == 3'd4, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(PushWhenFull, push && !pop && (32'(count_q) == LOOKAHEAD), clk_i, rst_ni)
  `MTN_ASSERT_KNOWN(OpenKnown, open_o, clk_i, rst_ni)
  `MTN_COVER(PopAndPush, pop && push, clk_i, rst_ni)
  `MTN_COVER(PopTwo, pop_two, clk_i, rst_ni)
  `MTN_COVER(AcceptKeepsFirst, accept_now && keep_first, clk_i, rst_ni)
  `MTN_COVER(AcceptCarriesHold, accept_now && (carry_d != '0), clk_i, rst_ni)
  `MTN_COVER(AcceptKeepsRise, accept_now && rise_valid_d, clk_i, rst_ni)
  `MTN_COVER(AcceptTakesRise, accept_now && keep_first && accept_rise, clk_i, rst_ni)
  `MTN_COVER(StepRiseHolds, rise_valid_q && rise_level && !(head_valid_d && head_d.level), clk_i,
             rst_ni)

`ifndef SYNTHESIS
  // removed old cycles
  logic [LOOKAHEAD-1:0] item_levels;
  logic [LOOKAHEAD-1:0] filled;
  logic [LOOKAHEAD-1:0] passed;
  logic [LOOKAHEAD-1:0] carry_popped;
  logic [  COUNT_W-1:0] push_place;

  for (genvar i = 0; i < LOOKAHEAD; i++) begin : g_item_levels
    assign item_levels[i] = items_q[i].level;
  end
  assign filled       = (LOOKAHEAD'(1) << count_q) - 1'b1;
  assign passed       = (LOOKAHEAD'(1) << passed_q) - 1'b1;
  assign carry_popped = pop_two ? carry_q >> 2 : pop ? carry_q >> 1 : carry_q;
  assign push_place   = count_q - (pop_two ? COUNT_W'(2) : COUNT_W'(pop));

  function automatic logic [79:0] ns_of(gate_time_t t);
    return 80'(t.sec) * 80'(NS_PER_SEC) + 80'(t.ns);
  endfunction

  function automatic logic [79:0] removal_of(gate_time_t accept_time, gate_time_t change_time,
                                             logic [31:0] cycle, logic [32:0] span);
    logic [79:0] reach;
    logic [79:0] cut;
    reach = ns_of(accept_time) + 80'(cycle);
    cut   = ns_of(change_time) - 80'(span) + 80'(cycle);
    return (reach > cut) ? reach : cut;
  endfunction

  logic [79:0] removal_now;
  assign removal_now = removal_of(accept_time_i, change_time_i, slot_cycle_i[head_q.slot],
                                  slot_span_i[head_q.slot]);

  // Below E of the running list, Tc - E wraps, which leaves nothing removed.
  logic cut_wraps;
  assign cut_wraps = ns_of(change_time_i) + 80'(slot_cycle_i[head_q.slot]) <
      80'(slot_span_i[head_q.slot]);

  `MTN_ASSERT(RemovalSettled,
              HOLD_OPS && (accept_i || accept_now) && !cut_wraps |->
                  ns_of(removal_q) == removal_now, clk_i, rst_ni)
  `MTN_ASSERT(RemovalPastChange,
              HOLD_OPS && (accept_i || accept_now) && cut_wraps |->
                  time_ge(removal_q, change_time_i), clk_i, rst_ni)
  `MTN_ASSERT(KeptRuns,
              HOLD_OPS && accept_now && keep_first |-> !time_ge(head_start_q, removal_q) &&
                  !(items_q[0].cycle_start && time_ge(items_q[0].start, removal_q)), clk_i, rst_ni)
  `MTN_ASSERT(RiseFilledAtAccept,
              accept_now && keep_first && rise_valid_q |-> rise_place_q < count_q, clk_i, rst_ni)
  // A rise kept from a step lies within a cycle after the step point, which
  // comes before the request, so no removed cycle can hold it.
  `MTN_ASSERT(RetainedRiseRuns,
              accept_now && keep_first && rise_valid_q && !accept_rise |->
                  !removed[PLACE_W'(rise_place_q)], clk_i, rst_ni)
  // Removed items are passed only behind the entry of the extended cycle
  // with the same offset, so the acceptance cycle needs no removal mask.
  `MTN_ASSERT(RemovedPassedCovered,
              accept_now && keep_first && ((item_levels & removed & passed) != '0) |->
                  ((item_levels & survives & passed) != '0), clk_i, rst_ni)
  // The refill walks the change in, so an item that it puts where a rise or
  // a carried level waits must be the same entry. A rise or level taken from
  // a removed item would meet an entry of the new list there.
  `MTN_ASSERT(RiseMatchesRefill,
              push && rise_valid_d && (rise_place_d == push_place) |-> pushed.start == rise_start_q,
              clk_i, rst_ni)
  `MTN_ASSERT(CarryMatchesRefill, push && carry_popped[PLACE_W'(push_place)] |-> pushed.level,
              clk_i, rst_ni)
  `MTN_COVER(AcceptSkipsRemovedRise,
             accept_now && keep_first &&
                 ((item_levels & before_change & removed & filled & ~passed) != '0),
             clk_i, rst_ni)
  `MTN_COVER(AcceptDropsRemovedCarry,
             accept_now && keep_first && ((item_levels & before_change & removed & passed) != '0),
             clk_i, rst_ni)
`endif

endmodule
