// Position of a gate list at a stepped time, prepared during the step lead.

`include "mtn_assert.svh"

module mtn_gate_step #(
    parameter  int unsigned N_GATES  = 8,
    parameter  int unsigned EXTRA_W  = 2,
    parameter  int unsigned DEPTH    = 256,
    parameter  int unsigned LOOKAHEAD = 8,
    localparam int unsigned INDEX_W  = $clog2(DEPTH),
    localparam int unsigned LENGTH_W = $clog2(DEPTH + 1),
    localparam int unsigned PLACE_W  = $clog2(LOOKAHEAD)
) (
    input  logic                                                clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the pending step, its time, the epoch and the step point are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtn_pkg::time_bcast_t                                time_bcast_i,
    input  mtn_gate_pkg::gate_clock_t                           clock_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                enable_i,
    input  logic                                                init_done_i,
    input  logic                                                running_i,
    input  logic                                                oper_slot_i,
    input  logic                                                change_known_i,
    input  mtn_gate_pkg::gate_time_t                            change_time_i,
    // lists in the two slots
    input  mtn_gate_pkg::gate_time_t [         1:0]             slot_origin_i,
    input  logic                     [         1:0][      31:0] slot_cycle_i,
    input  logic                     [         1:0][      31:0] slot_extension_i,
    input  logic                     [         1:0][      32:0] slot_span_i,  // cycle plus extension
    input  logic                     [         1:0][LENGTH_W-1:0] slot_inside_i,
    input  logic                     [         1:0]             slot_wrap_i,
    // modulo unit
    output logic                                                divide_o,
    output mtn_gate_pkg::gate_time_t                            span_o,
    input  logic                                                modulo_busy_i,
    input  logic                                                modulo_done_i,
    input  logic                     [        31:0]             modulo_remainder_i,
    // bank reads of the search
    output logic                                                read_valid_o,
    output logic                                                read_slot_o,
    output logic                     [   INDEX_W-1:0]           read_index_o,
    input  logic                     [        31:0]             read_offset_i,
    input  logic                     [   N_GATES-1:0]           read_gates_i,
    input  logic                     [   EXTRA_W-1:0]           read_extra_i,
    input  logic                                                read_explicit_i,
    input  logic                                                read_level_i,
    // position for the timeline
    input  logic                                                step_taken_i,
    output logic                                                step_busy_o,
    output logic                                                step_armed_o,
    output logic                     [mtn_pkg::EPOCH_W-1:0]     step_epoch_o,
    output logic                                                step_slot_o,
    output mtn_gate_pkg::gate_time_t                            step_start_o,
    output logic                     [   INDEX_W-1:0]           step_index_o,
    output logic                     [   N_GATES-1:0]           step_gates_o,
    output logic                     [   EXTRA_W-1:0]           step_extra_o,
    output logic                                                step_level_o,
    // first entry after the one at the point that sets the hold level
    output logic                                                rise_valid_o,
    output mtn_gate_pkg::gate_time_t                            rise_start_o,
    output logic                     [        32:0]             rise_lead_o,  // ns after the point
    output logic                     [   PLACE_W-1:0]           rise_place_o  // after the step
);

  import mtn_gate_pkg::*;

  // STEP PREPARATION
  // While a step is pending the position at the stepped time is found from
  // the origin and cycle of the list in force then, and the first entry is
  // fetched, so the timeline can take it at the step edge.
  typedef enum logic [4:0] {
    STEP_IDLE,
    STEP_POINT,
    STEP_NORMAL,
    STEP_CHOOSE,
    STEP_ORDER,
    STEP_SPAN,
    STEP_BORROW,
    STEP_DIVIDE,
    STEP_WAIT,
    STEP_BACK,
    STEP_BACK_SECONDS,
    STEP_BACK_APPLY,
    STEP_REACH,
    STEP_REACH_CARRY,
    STEP_EXTEND,
    STEP_EXTEND_SECONDS,
    STEP_EXTEND_APPLY,
    STEP_SEARCH,
    STEP_COMPARE,
    STEP_FETCH,
    STEP_LOAD,
    STEP_ARMED
  } step_e;

  logic       [mtn_pkg::EPOCH_W-1:0] step_epoch_q;
  logic                              step_slot_q;
  gate_time_t                        step_start_q;
  logic       [         INDEX_W-1:0] step_low_q;
  logic       [         N_GATES-1:0] step_gates_q;
  logic       [         EXTRA_W-1:0] step_extra_q;
  logic                              step_level_q;


  step_e                    step_q;
  logic                     step_seen_q;
  gate_time_t               step_origin_q;
  logic                     step_negative_q;
  logic                     step_new_q;
  time_diff_t               step_diff_q;
  gate_time_t               step_span_q;
  time_sum_t                step_reach_sum_q;
  gate_time_t               step_reach_q;  // cycle start plus the old extension
  logic                     step_swallowed_q;  // the cycle at the start does not exist
  logic       [       35:0] step_back_diff_q;
  logic       [        3:0] step_back_seconds_q;
  logic       [  SEC_W-5:0] step_prev_q;  // upper seconds less one, for back_apply
  logic       [       31:0] step_phase_q;
  logic       [       32:0] step_key_q;
  logic       [INDEX_W-1:0] step_high_q;
  logic       [INDEX_W-1:0] step_mid_q;

  assign step_busy_o = (step_q != STEP_IDLE);
  assign step_armed_o = (step_q == STEP_ARMED);

  // RISE SCAN
  // While armed, the entries after the one at the point are read in the
  // order in which the timeline will walk them, until one sets the hold
  // level. In the old list of a pending change the old cycles run up to Tc
  // and the new list follows. The timeline uses the rise until its own
  // lookahead is walked again after the step.
  localparam int unsigned LEAD_W = 36;
  localparam logic signed [LEAD_W-1:0] LEAD_FAR = {1'b0, {(LEAD_W - 1) {1'b1}}};

  // Leads are added and compared through the parallel-prefix adder, which
  // a plain operator would not give.
  function automatic logic signed [LEAD_W-1:0] lead_add(logic signed [LEAD_W-1:0] a,
                                                        logic signed [LEAD_W-1:0] b);
    return LEAD_W'(add_wide(ADD_W'(a), ADD_W'(b), 1'b0));
  endfunction

  // at or past 2^33 ns, where the scan stops
  function automatic logic lead_past(logic signed [LEAD_W-1:0] lead);
    return !lead[LEAD_W-1] && (lead[LEAD_W-2:33] != '0);
  endfunction

  function automatic logic lead_ge(logic signed [LEAD_W-1:0] a, logic signed [LEAD_W-1:0] b);
    logic [ADD_W-1:0] difference;
    difference = sub_wide(ADD_W'(a), ADD_W'(b));
    return !difference[ADD_W-1];
  endfunction

  // nanoseconds of 0 to 31 seconds
  typedef logic [31:0][LEAD_W-1:0] second_table_t;
  function automatic second_table_t second_table();
    second_table_t table_ns;
    for (int unsigned seconds = 0; seconds < 32; seconds++) begin
      table_ns[seconds] = LEAD_W'(seconds) * LEAD_W'(NS_PER_SEC);
    end
    return table_ns;
  endfunction
  localparam second_table_t SECOND_NS = second_table();

  typedef enum logic [1:0] {
    SCAN_IDLE,
    SCAN_READ,
    SCAN_DATA,
    SCAN_JUDGE
  } scan_e;

  scan_e                      scan_q;
  logic                       scan_slot_q;
  logic                       scan_ends_q;  // the scanned list ends at Tc
  logic                       scan_wrapped_q;  // past the end of a cycle of this list
  logic                       scan_entry_q;  // an entry was read
  logic        [LENGTH_W-1:0] scan_index_q;
  logic        [ PLACE_W-1:0] scan_place_q;
  logic        [        31:0] scan_offset_q;
  logic                       scan_level_q;
  logic                       scan_read;

  // scanned cycle, its leads counted from the point
  gate_time_t                 cycle_start_q;
  logic signed [  LEAD_W-1:0] cycle_lead_q;
  logic signed [  LEAD_W-1:0] next_lead_q;
  time_sum_t                  next_sum_q;
  gate_time_t                 next_start_q;
  logic signed [  LEAD_W-1:0] reach_q;  // end of the cycle with its extension
  logic signed [  LEAD_W-1:0] room_q;  // Tc less the cycle start
  logic                       to_change_q;  // the cycle ends at Tc
  time_diff_t                 change_diff_q;
  logic                       change_far_q;  // 32 s or more
  logic        [  LEAD_W-1:0] change_sec_q;
  logic        [      NS_W:0] change_ns_q;
  logic signed [  LEAD_W-1:0] change_lead_q;  // Tc less the point, saturated

  logic                       rise_found_q;
  time_sum_t                  rise_sum_q;
  logic signed [  LEAD_W-1:0] rise_lead_sum_q;
  gate_time_t                 rise_start_q;
  logic        [        32:0] rise_lead_q;
  logic        [ PLACE_W-1:0] rise_place_q;
  logic                       rise_valid_q;
  logic                       read_slot;

  assign scan_read = (step_q == STEP_ARMED) && (scan_q == SCAN_READ) &&
      (scan_index_q < slot_inside_i[scan_slot_q]);
  assign read_slot = (step_q == STEP_ARMED) ? scan_slot_q : step_slot_q;

  // bank reads of the search and the scan
  assign read_valid_o = (step_q == STEP_SEARCH && step_low_q != step_high_q) ||
      (step_q == STEP_FETCH) || scan_read;
  assign read_index_o = scan_read ? INDEX_W'(scan_index_q) : (step_q == STEP_FETCH) ? step_low_q :
      INDEX_W'((32'(step_low_q) + 32'(step_high_q) + 1) >> 1);
  assign read_slot_o = read_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q              <= STEP_IDLE;
      step_seen_q         <= 1'b0;
      step_epoch_q        <= '0;
      step_origin_q       <= '0;
      step_negative_q     <= 1'b0;
      step_new_q          <= 1'b0;
      step_diff_q         <= '0;
      step_span_q         <= '0;
      step_reach_sum_q    <= '0;
      step_reach_q        <= '0;
      step_swallowed_q    <= 1'b0;
      step_back_diff_q    <= '0;
      step_back_seconds_q <= '0;
      step_prev_q         <= '0;
      step_phase_q        <= '0;
      step_key_q          <= '0;
      step_low_q          <= '0;
      step_high_q         <= '0;
      step_mid_q          <= '0;
      step_slot_q         <= 1'b0;
      step_start_q        <= '0;
      step_gates_q        <= '0;
      step_extra_q        <= '0;
      step_level_q        <= 1'b0;
    end else begin
      if (!time_bcast_i.step_pending) step_seen_q <= 1'b0;
      unique case (step_q)
        STEP_IDLE: begin
          if (enable_i && init_done_i && time_bcast_i.step_pending && !step_seen_q) begin
            step_seen_q  <= 1'b1;
            step_epoch_q <= time_bcast_i.now.epoch;
            step_q       <= STEP_POINT;
          end
        end

        // The shared step point is ready two cycles after the step is seen.
        STEP_POINT:  step_q <= STEP_NORMAL;
        STEP_NORMAL: step_q <= STEP_CHOOSE;

        // list in force and distance from its origin
        STEP_CHOOSE: begin
          logic use_new;
          // A change due before the step is in force by then.
          use_new = change_known_i &&
              (time_ge(clock_i.step_point, change_time_i) || time_ge(
               '{sec: time_bcast_i.step_at_sec, ns: time_bcast_i.step_at_ns}, change_time_i));
          step_origin_q <= use_new ? change_time_i : slot_origin_i[oper_slot_i];
          step_new_q <= use_new;
          step_prev_q <= (SEC_W - 4)'(add_wide(ADD_W'(clock_i.step_point.sec[SEC_W-1:4]), '1, 1'b0));
          step_slot_q <= use_new ? !oper_slot_i : oper_slot_i;
          step_q <= (use_new || running_i) ? STEP_ORDER : STEP_IDLE;
        end
        STEP_ORDER: begin
          step_negative_q <= !time_ge(clock_i.step_point, step_origin_q);
          step_q <= STEP_SPAN;
        end
        STEP_SPAN: begin
          step_diff_q <= step_negative_q ? time_diff(step_origin_q, clock_i.step_point) :
                                           time_diff(clock_i.step_point, step_origin_q);
          step_q <= STEP_BORROW;
        end
        STEP_BORROW: begin
          step_span_q <= time_borrow(step_diff_q);
          step_q <= STEP_DIVIDE;
        end
        STEP_DIVIDE: begin
          if (!modulo_busy_i) step_q <= STEP_WAIT;
        end
        STEP_WAIT: begin
          if (modulo_done_i) begin
            step_phase_q <= (!step_negative_q || modulo_remainder_i == '0) ? modulo_remainder_i :
                32'(sub_wide(ADD_W'(slot_cycle_i[step_slot_q]), ADD_W'(modulo_remainder_i)));
            step_q <= STEP_BACK;
          end
        end

        // cycle start at or before the point
        STEP_BACK: begin
          step_back_diff_q <= back_diff(clock_i.step_point.ns, {1'b0, step_phase_q});
          step_key_q       <= {1'b0, step_phase_q};
          step_q           <= STEP_BACK_SECONDS;
        end
        STEP_BACK_SECONDS: begin
          step_back_seconds_q <= back_seconds(step_back_diff_q);
          step_q              <= STEP_BACK_APPLY;
        end
        STEP_BACK_APPLY: begin
          step_start_q <= back_apply(clock_i.step_point.sec, step_back_diff_q, step_back_seconds_q,
                                     step_prev_q);
          step_q       <= STEP_REACH;
        end
        STEP_REACH: begin
          step_reach_sum_q <= time_sum(step_start_q, 33'(slot_extension_i[step_slot_q]));
          step_prev_q      <= (SEC_W - 4)'(add_wide(ADD_W'(step_start_q.sec[SEC_W-1:4]), '1, 1'b0));
          step_back_diff_q <= back_diff(step_start_q.ns, 33'(slot_cycle_i[step_slot_q]));
          step_q           <= STEP_REACH_CARRY;
        end
        STEP_REACH_CARRY: begin
          step_reach_q <= time_carry(step_reach_sum_q);
          step_q       <= STEP_EXTEND;
        end

        // A cycle swallowed by the extension of the one before it
        STEP_EXTEND: begin
          step_swallowed_q <= !step_new_q && change_known_i && time_ge(step_reach_q, change_time_i);
          step_back_seconds_q <= back_seconds(step_back_diff_q);
          step_q <= STEP_EXTEND_SECONDS;
        end
        STEP_EXTEND_SECONDS: begin
          if (step_swallowed_q) begin
            step_key_q <= 33'(add_wide(ADD_W'(step_key_q), ADD_W'(slot_cycle_i[step_slot_q]), 1'b0));
          end
          step_q <= STEP_EXTEND_APPLY;
        end
        STEP_EXTEND_APPLY: begin
          if (step_swallowed_q) begin
            step_start_q <= back_apply(step_start_q.sec, step_back_diff_q, step_back_seconds_q,
                                       step_prev_q);
          end
          step_low_q  <= '0;
          step_high_q <= INDEX_W'(slot_inside_i[step_slot_q] - 1'b1);
          step_q      <= STEP_SEARCH;
        end

        // entry at the point
        STEP_SEARCH: begin
          step_mid_q <= read_index_o;
          step_q <= (step_low_q == step_high_q) ? STEP_FETCH : STEP_COMPARE;
        end
        STEP_COMPARE: begin
          if (33'(read_offset_i) <= step_key_q) begin
            step_low_q <= step_mid_q;
          end else begin
            step_high_q <= step_mid_q - 1'b1;
          end
          step_q <= STEP_SEARCH;
        end
        STEP_FETCH: step_q <= STEP_LOAD;
        STEP_LOAD: begin
          step_gates_q <= read_gates_i;
          step_extra_q <= read_extra_i;
          step_level_q <= read_explicit_i ?
              read_level_i : slot_wrap_i[step_slot_q];
          step_q <= STEP_ARMED;
        end
        STEP_ARMED: begin
          if (step_taken_i) step_q <= STEP_IDLE;
        end
        default: step_q <= STEP_IDLE;
      endcase
      if (!enable_i) step_q <= STEP_IDLE;
    end
  end

  // CYCLE TERMS
  // Formed every cycle from the scanned cycle, which changes at most once
  // in three cycles, so each is settled when the scan next judges an entry.
  // The first cycle is loaded while the search runs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_lead_q   <= '0;
      next_sum_q    <= '0;
      next_start_q  <= '0;
      reach_q       <= '0;
      room_q        <= '0;
      to_change_q   <= 1'b0;
      change_diff_q <= '0;
      change_far_q  <= 1'b0;
      change_sec_q  <= '0;
      change_ns_q   <= '0;
      change_lead_q <= '0;
    end else begin
      next_lead_q <= lead_add(cycle_lead_q, LEAD_W'(slot_cycle_i[scan_slot_q]));
      next_sum_q <= time_sum(cycle_start_q, 33'(slot_cycle_i[scan_slot_q]));
      next_start_q <= time_carry(next_sum_q);
      reach_q <= lead_add(cycle_lead_q, LEAD_W'(slot_span_i[scan_slot_q]));
      room_q <= LEAD_W'(sub_wide(ADD_W'(change_lead_q), ADD_W'(cycle_lead_q)));
      to_change_q <= scan_ends_q && lead_ge(reach_q, change_lead_q);
      change_diff_q <= time_diff(change_time_i, clock_i.step_point);
      change_far_q <= (change_diff_q.sec[SEC_W-1:5] != '0);
      change_sec_q <= SECOND_NS[change_diff_q.sec[4:0]];
      change_ns_q <= change_diff_q.ns;
      change_lead_q <= change_far_q ? LEAD_FAR : LEAD_W'(add_wide(
          ADD_W'(change_sec_q), ADD_W'($signed(change_ns_q)), 1'b0
      ));
    end
  end

  // SCAN
  // An old entry at or after Tc is not walked, so it takes no place.
  logic scan_cut;
  logic scan_pushed;
  logic scan_cycle_end;
  assign scan_cut = scan_entry_q && scan_ends_q && lead_ge(LEAD_W'(scan_offset_q), room_q);
  assign scan_pushed = scan_entry_q && !scan_cut;
  assign scan_cycle_end = !scan_pushed || (scan_index_q + 1'b1 >= slot_inside_i[scan_slot_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q         <= SCAN_IDLE;
      scan_slot_q    <= 1'b0;
      scan_ends_q    <= 1'b0;
      scan_wrapped_q <= 1'b0;
      scan_entry_q   <= 1'b0;
      scan_index_q   <= '0;
      scan_place_q   <= '0;
      scan_offset_q  <= '0;
      scan_level_q   <= 1'b0;
      cycle_start_q  <= '0;
      cycle_lead_q   <= '0;
      rise_found_q   <= 1'b0;
      rise_place_q   <= '0;
    end else if (!enable_i || (step_q != STEP_ARMED)) begin
      scan_q       <= SCAN_IDLE;
      rise_found_q <= 1'b0;
      if (step_q == STEP_SEARCH || step_q == STEP_COMPARE || step_q == STEP_FETCH ||
          step_q == STEP_LOAD) begin
        scan_slot_q   <= step_slot_q;
        scan_ends_q   <= change_known_i && !step_new_q;
        cycle_start_q <= step_start_q;
        cycle_lead_q  <= LEAD_W'(sub_wide('0, ADD_W'(step_key_q)));
      end
      if (enable_i && (step_q == STEP_LOAD)) begin
        scan_q         <= SCAN_READ;
        scan_wrapped_q <= 1'b0;
        scan_index_q   <= LENGTH_W'(step_low_q) + 1'b1;
        scan_place_q   <= '0;
      end
    end else begin
      rise_found_q <= 1'b0;
      unique case (scan_q)
        SCAN_IDLE: ;
        SCAN_READ: begin
          scan_entry_q <= scan_read;
          scan_q       <= SCAN_DATA;
        end
        SCAN_DATA: begin
          scan_offset_q <= read_offset_i;
          scan_level_q  <= read_explicit_i ? read_level_i : slot_wrap_i[scan_slot_q];
          scan_q        <= SCAN_JUDGE;
        end
        SCAN_JUDGE: begin
          scan_q <= SCAN_READ;
          if (scan_pushed && scan_level_q) begin
            rise_found_q <= 1'b1;
            rise_place_q <= scan_place_q;
            scan_q       <= SCAN_IDLE;
          end else if (scan_pushed && (32'(scan_place_q) + 1 >= LOOKAHEAD)) begin
            scan_q <= SCAN_IDLE;
          end else if (!scan_cycle_end) begin
            scan_index_q <= scan_index_q + 1'b1;
            scan_place_q <= scan_place_q + 1'b1;
          end else begin
            scan_index_q   <= '0;
            scan_place_q   <= scan_place_q + PLACE_W'(scan_pushed);
            scan_wrapped_q <= 1'b1;
            if (to_change_q) begin
              scan_slot_q   <= !scan_slot_q;
              scan_ends_q   <= 1'b0;
              cycle_start_q <= change_time_i;
              cycle_lead_q  <= change_lead_q;
              if (lead_past(change_lead_q)) scan_q <= SCAN_IDLE;
            end else begin
              cycle_start_q <= next_start_q;
              cycle_lead_q  <= next_lead_q;
              if ((scan_wrapped_q && !scan_ends_q) || lead_past(next_lead_q)) begin
                scan_q <= SCAN_IDLE;
              end
            end
          end
        end
        default:   scan_q <= SCAN_IDLE;
      endcase
    end
  end

  // RISE
  // The sum and the lead follow the entry judged last, which stays put once
  // it is the rise. A rise more than 2^33 ns after the point is dropped,
  // since the refilled lookahead reaches it long before the advance.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rise_sum_q      <= '0;
      rise_lead_sum_q <= '0;
      rise_start_q    <= '0;
      rise_lead_q     <= '0;
      rise_valid_q    <= 1'b0;
    end else begin
      rise_sum_q      <= time_sum(cycle_start_q, 33'(scan_offset_q));
      rise_lead_sum_q <= lead_add(cycle_lead_q, LEAD_W'(scan_offset_q));
      if (!enable_i || (step_q != STEP_ARMED)) begin
        rise_valid_q <= 1'b0;
      end else if (rise_found_q) begin
        rise_start_q <= time_carry(rise_sum_q);
        rise_lead_q  <= 33'(rise_lead_sum_q);
        rise_valid_q <= !lead_past(rise_lead_sum_q);
      end
    end
  end

  assign divide_o     = (step_q == STEP_DIVIDE);
  assign span_o       = step_span_q;
  assign step_epoch_o = step_epoch_q;
  assign step_slot_o  = step_slot_q;
  assign step_start_o = step_start_q;
  assign step_index_o = step_low_q;
  assign step_gates_o = step_gates_q;
  assign step_extra_o = step_extra_q;
  assign step_level_o = step_level_q;
  assign rise_valid_o = rise_valid_q;
  assign rise_start_o = rise_start_q;
  assign rise_lead_o  = rise_lead_q;
  assign rise_place_o = rise_place_q;

  // CHECKS
  `MTN_ASSERT_NEVER(SearchPastList,
                    read_valid_o && (32'(read_index_o) >= 32'(slot_inside_i[read_slot])), clk_i,
                    rst_ni)
  `MTN_COVER(StepSwallowedCycle, (step_q == STEP_EXTEND_APPLY) && step_swallowed_q, clk_i, rst_ni)

  // rise scan
  logic judged;
  logic cycle_ended;
  assign judged = (step_q == STEP_ARMED) && (scan_q == SCAN_JUDGE);
  assign cycle_ended = judged && scan_cycle_end && !(scan_pushed && scan_level_q) &&
      !(scan_pushed && (32'(scan_place_q) + 1 >= LOOKAHEAD));
  `MTN_ASSERT_NEVER(CutOnlyAtChange, judged && scan_cut && !to_change_q, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(RiseBeforePoint, rise_found_q && (rise_lead_sum_q <= 0), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(OldRiseAfterChange, rise_valid_q && scan_ends_q && time_ge(
                    rise_start_q, change_time_i), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(ScanPastStep, step_taken_i && ((scan_q != SCAN_IDLE) || rise_found_q), clk_i,
                    rst_ni)
  `MTN_COVER(ScanNextOldCycle, cycle_ended && scan_ends_q && !to_change_q, clk_i, rst_ni)
  `MTN_COVER(ScanCutAtChange, judged && scan_cut, clk_i, rst_ni)
  `MTN_COVER(ScanIntoNewList, cycle_ended && to_change_q, clk_i, rst_ni)
  `MTN_COVER(RiseInNextOldCycle, rise_found_q && scan_ends_q && scan_wrapped_q, clk_i, rst_ni)
  `MTN_COVER(RiseInNewList, rise_found_q && !scan_ends_q && (scan_slot_q != step_slot_q), clk_i,
             rst_ni)

endmodule
