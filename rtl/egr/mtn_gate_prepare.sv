// Preparation of a requested gate list change and the copy of its list.

`include "mtn_assert.svh"

module mtn_gate_prepare #(
    parameter  int unsigned N_GATES         = 8,
    parameter  int unsigned EXTRA_W         = 2,
    parameter  int unsigned DEPTH           = 256,
    parameter  bit          HOLD_OPS        = 1'b1,
    parameter  int unsigned MIN_INTERVAL_NS = 32,
    parameter  int unsigned ACCEPT_CYCLES   = 300,
    localparam int unsigned INDEX_W         = $clog2(DEPTH),
    localparam int unsigned LENGTH_W        = $clog2(DEPTH + 1),
    localparam int unsigned ADMIN_BITS      = N_GATES + EXTRA_W + 32,
    localparam int unsigned ENTRY_BITS      = N_GATES + EXTRA_W + 32 + 32 + 2,
    localparam int unsigned SLOT_BITS       = 2 * (mtn_pkg::SEC_W + mtn_pkg::NS_W) + 32 + 32 +
                                              33 + 2 * LENGTH_W + N_GATES + 1 + 32
) (
    input  logic                                      clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the pending step is used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtn_pkg::time_bcast_t                      time_bcast_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mtn_gate_pkg::gate_time_t                  now_margin_i,
    input  mtn_gate_pkg::gate_time_t                  now_accept_i,
    input  logic                                      enable_i,
    input  logic                                      init_done_i,
    input  mtn_gate_pkg::gate_time_t                  admin_base_i,
    input  logic                     [          31:0] admin_cycle_i,
    input  logic                     [          31:0] admin_extension_i,
    input  logic                     [  LENGTH_W-1:0] admin_length_i,
    input  logic                                      change_i,
    output logic                     [           1:0] change_errors_o,  // errors counted this cycle
    input  logic                                      pend_slot_i,
    input  logic                                      switched_i,
    input  logic                                      step_busy_i,
    input  logic                                      step_taken_i,
    // modulo unit
    input  logic                                      modulo_busy_i,
    input  logic                                      modulo_done_i,
    input  logic                     [          31:0] modulo_remainder_i,
    output logic                                      change_ok_o,
    output logic                                      prep_idle_o,
    output logic                                      prep_divide_o,
    output logic                                      prep_abort_o,
    output mtn_gate_pkg::gate_time_t                  prep_span_o,
    // copy into the free bank
    input  logic                     [ADMIN_BITS-1:0] admin_rdata_i,
    output logic                                      pass_active_o,
    output logic                     [  LENGTH_W-1:0] pass_index_o,
    output logic                     [  LENGTH_W-1:0] pass_length_o,
    output logic                                      pass_data_o,
    output logic                     [   INDEX_W-1:0] pass_entry_index_o,
    output logic                     [ENTRY_BITS-1:0] pass_entry_o,
    output logic                                      pass_inside_o,
    output logic                                      pass_end_o,
    // lists and the pending change
    output logic                     [           1:0][SLOT_BITS-1:0] slot_o,
    output logic                                      pending_o,
    output logic                                      known_o,
    output mtn_gate_pkg::gate_time_t                  change_time_o,
    output mtn_gate_pkg::gate_time_t                  accept_time_o,
    output mtn_gate_pkg::gate_time_t                  accept_floor_o,
    output logic                     [   N_GATES-1:0] first_gates_o,
    output logic                                      accept_o
);

  import mtn_gate_pkg::*;

  `include "mtn_gate_list_types.svh"

  slot_t      [1:0]          slot_q;
  logic                      pending_q;
  logic                      known_q;
  gate_time_t                change_time_q;
  gate_time_t                accept_time_q;
  gate_time_t                accept_floor_q;
  logic       [N_GATES-1:0]  first_gates_q;
  logic                      accept_q;
  logic                      pend_slot;
  logic                      switched;
  logic                      step_taken;
  logic                      modulo_busy;
  logic                      modulo_done;
  logic       [31:0]         modulo_remainder;
  admin_entry_t              admin_rdata;
  logic                      step_busy;

  assign pend_slot = pend_slot_i;
  assign switched = switched_i;
  assign step_taken = step_taken_i;
  assign step_busy = step_busy_i;
  assign modulo_busy = modulo_busy_i;
  assign modulo_done = modulo_done_i;
  assign modulo_remainder = modulo_remainder_i;
  assign admin_rdata = admin_rdata_i;

  // CHANGE PREPARATION
  // The pass copies the admin list into the free bank with each entry's
  // start offset, while the modulo unit finds the change time.
  typedef enum logic [3:0] {
    PREP_IDLE,
    PREP_FACTOR,
    PREP_SPAN,
    PREP_ORDER,
    PREP_BORROW,
    PREP_DIVIDE,
    PREP_TIME,
    PREP_ADD,
    PREP_CARRY,
    PREP_WAIT
  } prep_e;

  prep_e                     prep_q;
  logic                      pass_active_q;
  logic       [LENGTH_W-1:0] pass_index_q;
  logic                      pass_data_q;  // admin data of pass_entry_q arrives this cycle
  logic       [ INDEX_W-1:0] pass_entry_q;
  logic       [        32:0] pass_offset_q;
  logic       [        34:0] pass_room_q;  // cycle less offset, signed, held once not positive
  logic       [LENGTH_W-1:0] pass_length_q;
  logic       [ INDEX_W-1:0] pass_final_q;  // last entry of the list
  logic                      pass_error_q;
  logic                      pass_seen_q;
  logic                      pass_level_q;
  logic       [         8:0] prep_count_q;
  logic       [        32:0] prep_offset_q;  // from the change floor to the next cycle boundary
  time_sum_t                 prep_sum_q;
  logic                      prep_late_q;  // the base is at or after the change floor
  gate_time_t                prep_base_q;
  time_diff_t                prep_diff_q;
  gate_time_t                prep_span_q;  // from the base to the change floor
  logic                      change_ok;
  logic                      prep_abort;
  logic                      prep_error_q;  // the change in preparation failed or was cancelled
  logic                      refused_q;  // a request not taken

  assign change_ok = enable_i && init_done_i && !pending_q && (prep_q == PREP_IDLE) &&
      !step_busy && !modulo_busy && !time_bcast_i.step_pending && (admin_length_i != '0) &&
      (32'(admin_length_i) <= DEPTH) && (admin_cycle_i >= MIN_INTERVAL_NS) &&
      (admin_extension_i < admin_cycle_i);
  assign prep_abort = (prep_q != PREP_IDLE) &&
      (!enable_i || (time_bcast_i.step_pending && !step_busy));

  // pass entry processing
  entry_t        pass_entry;
  logic          pass_inside;
  logic          pass_last;
  logic   [32:0] pass_next_offset;
  logic   [34:0] pass_room_next;
  logic          pass_short;
  logic          pass_hold_op;
  logic          pass_release_op;

  always_comb begin
    logic [33:0] next;
    next = 34'(add_wide(ADD_W'(pass_offset_q), ADD_W'(admin_rdata.interval), 1'b0));
    pass_next_offset = next[33] ? '1 : next[32:0];
    // The room left in the cycle is kept beside the offset, so each check is
    // one subtraction and a sign.
    pass_room_next = 35'(sub_wide(ADD_W'($signed(pass_room_q)), ADD_W'(admin_rdata.interval)));
    pass_inside = !pass_room_q[34] && (pass_room_q != '0);
    pass_last = (pass_entry_q == pass_final_q) || pass_room_next[34] || (pass_room_next == '0);
    pass_short = pass_last ? (pass_room_q < 35'(MIN_INTERVAL_NS)) :
                             (admin_rdata.interval < MIN_INTERVAL_NS);
    pass_hold_op = HOLD_OPS && (admin_rdata.extra[1:0] == mtn_pkg::GATE_OP_HOLD);
    pass_release_op = HOLD_OPS && (admin_rdata.extra[1:0] == mtn_pkg::GATE_OP_RELEASE);
    pass_entry = '0;
    pass_entry.gates = admin_rdata.gates;
    pass_entry.extra = admin_rdata.extra;
    pass_entry.interval = admin_rdata.interval;
    pass_entry.offset = pass_offset_q[32] ? '1 : pass_offset_q[31:0];
    pass_entry.explicit_level = pass_hold_op || pass_release_op || pass_seen_q;
    pass_entry.level = pass_hold_op || (!pass_release_op && pass_level_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_q         <= PREP_IDLE;
      pass_active_q  <= 1'b0;
      pass_index_q   <= '0;
      pass_data_q    <= 1'b0;
      pass_entry_q   <= '0;
      pass_offset_q  <= '0;
      pass_room_q    <= '0;
      pass_length_q  <= '0;
      pass_final_q   <= '0;
      pass_error_q   <= 1'b0;
      pass_seen_q    <= 1'b0;
      pass_level_q   <= 1'b0;
      accept_floor_q <= '0;
      prep_count_q   <= '0;
      prep_offset_q  <= '0;
      prep_sum_q     <= '0;
      prep_late_q    <= 1'b0;
      prep_base_q    <= '0;
      prep_diff_q    <= '0;
      prep_span_q    <= '0;
      slot_q         <= '0;
      pending_q      <= 1'b0;
      known_q        <= 1'b0;
      change_time_q  <= '0;
      accept_time_q  <= '0;
      first_gates_q  <= '0;
      accept_q       <= 1'b0;
      prep_error_q   <= 1'b0;
      refused_q      <= 1'b0;
    end else begin
      accept_q       <= 1'b0;
      prep_error_q   <= 1'b0;
      refused_q      <= change_i && !change_ok;
      prep_count_q   <= prep_count_q + 1'b1;

      // pass
      pass_data_q    <= pass_active_q && (pass_index_q < pass_length_q);
      pass_entry_q   <= INDEX_W'(pass_index_q);
      if (pass_active_q) begin
        if (pass_index_q < pass_length_q) begin
          pass_index_q <= pass_index_q + 1'b1;
        end else if (!pass_data_q) begin
          pass_active_q <= 1'b0;
        end
      end
      if (pass_data_q) begin
        pass_offset_q <= pass_next_offset;
        if (pass_inside) pass_room_q <= pass_room_next;
        if (pass_entry_q == '0) first_gates_q <= admin_rdata.gates;
        if (pass_inside) begin
          slot_q[pend_slot].in_cycle <= LENGTH_W'(pass_entry_q) + 1'b1;
          slot_q[pend_slot].always_open <= slot_q[pend_slot].always_open & admin_rdata.gates;
          if (pass_short) pass_error_q <= 1'b1;
          if (pass_entry.explicit_level) begin
            slot_q[pend_slot].wrap <= pass_entry.level;
            pass_seen_q <= 1'b1;
            pass_level_q <= pass_entry.level;
          end
        end
      end

      unique case (prep_q)
        PREP_IDLE: begin
          if (change_i && change_ok) begin
            prep_q <= PREP_FACTOR;
            pending_q <= 1'b1;
            known_q <= 1'b0;
            accept_time_q <= now_accept_i;
            accept_floor_q <= now_margin_i;
            slot_q[pend_slot] <= '0;
            slot_q[pend_slot].base <= admin_base_i;
            prep_base_q <= admin_base_i;
            slot_q[pend_slot].cycle <= admin_cycle_i;
            slot_q[pend_slot].extension <= admin_extension_i;
            slot_q[pend_slot].span <= 33'(admin_cycle_i) + 33'(admin_extension_i);
            slot_q[pend_slot].length <= admin_length_i;
            slot_q[pend_slot].always_open <= '1;
            pass_active_q <= 1'b1;
            pass_index_q <= '0;
            pass_offset_q <= '0;
            pass_room_q <= 35'(admin_cycle_i);
            pass_length_q <= admin_length_i;
            pass_final_q <= INDEX_W'(admin_length_i - 1'b1);
            pass_error_q <= 1'b0;
            pass_seen_q <= 1'b0;
            pass_level_q <= 1'b0;
            prep_count_q <= 9'd1;
          end
        end
        PREP_FACTOR: begin
          if (modulo_done) begin
            slot_q[pend_slot].factor <= modulo_remainder;
            prep_q <= PREP_SPAN;
          end
        end
        PREP_SPAN: prep_q <= PREP_ORDER;
        PREP_ORDER: begin
          prep_late_q <= time_ge(prep_base_q, accept_floor_q);
          prep_diff_q <= time_diff(accept_floor_q, prep_base_q);
          prep_q      <= PREP_BORROW;
        end
        PREP_BORROW: begin
          prep_span_q <= time_borrow(prep_diff_q);
          if (prep_late_q) begin
            change_time_q <= prep_base_q;
            prep_q        <= PREP_WAIT;
          end else begin
            prep_q <= PREP_DIVIDE;
          end
        end
        PREP_DIVIDE: prep_q <= PREP_TIME;
        PREP_TIME: begin
          if (modulo_done) begin
            prep_offset_q <= (modulo_remainder == '0) ? 33'd0 :
                33'(sub_wide(ADD_W'(slot_q[pend_slot].cycle), ADD_W'(modulo_remainder)));
            prep_q <= PREP_ADD;
          end
        end
        PREP_ADD: begin
          prep_sum_q <= time_sum(accept_floor_q, prep_offset_q);
          prep_q <= PREP_CARRY;
        end
        PREP_CARRY: begin
          change_time_q <= time_carry(prep_sum_q);
          prep_q <= PREP_WAIT;
        end
        // The change is taken at a fixed count of cycles after the request,
        // whatever the list length and base time.
        PREP_WAIT: begin
          if (32'(prep_count_q) == ACCEPT_CYCLES - 2) begin
            prep_q <= PREP_IDLE;
            if (pass_error_q) begin
              pending_q    <= 1'b0;
              prep_error_q <= 1'b1;
            end else begin
              slot_q[pend_slot].origin <= change_time_q;
              known_q <= 1'b1;
              accept_q <= 1'b1;
            end
          end
        end
        default: prep_q <= PREP_IDLE;
      endcase

      if (prep_abort) begin
        prep_q         <= PREP_IDLE;
        pass_active_q  <= 1'b0;
        pass_data_q    <= 1'b0;
        pending_q      <= 1'b0;
        known_q        <= 1'b0;
        prep_error_q   <= enable_i;
      end
      if (!enable_i) begin
        pending_q <= 1'b0;
        known_q   <= 1'b0;
      end
      if (switched) begin
        pending_q <= 1'b0;
        known_q   <= 1'b0;
      end
      // After a step every cycle of the old list counts as started after
      // the acceptance, as the step position assumes.
      if (step_taken) accept_time_q <= '0;
    end
  end

  // A refused request can meet the preparation's own error in one cycle,
  // so both are counted.
  assign change_errors_o    = 2'(prep_error_q) + 2'(refused_q);
  assign change_ok_o        = change_ok;
  assign prep_idle_o        = (prep_q == PREP_IDLE);
  assign prep_divide_o      = (prep_q == PREP_DIVIDE);
  assign prep_abort_o       = prep_abort;
  assign prep_span_o        = prep_span_q;
  assign pass_active_o      = pass_active_q;
  assign pass_index_o       = pass_index_q;
  assign pass_length_o      = pass_length_q;
  assign pass_data_o        = pass_data_q;
  assign pass_entry_index_o = pass_entry_q;
  assign pass_entry_o       = pass_entry;
  assign pass_inside_o      = pass_inside;
  assign pass_end_o         = pass_data_q && !(pass_active_q && (pass_index_q < pass_length_q));
  assign slot_o             = slot_q;
  assign pending_o          = pending_q;
  assign known_o            = known_q;
  assign change_time_o      = change_time_q;
  assign accept_time_o      = accept_time_q;
  assign accept_floor_o     = accept_floor_q;
  assign first_gates_o      = first_gates_q;
  assign accept_o           = accept_q;

  // CHECKS
  if ($bits(slot_t) != SLOT_BITS) begin : g_slot_check
    $error("slot width");
  end
  `MTN_ASSERT(RequestTakenOrCounted, change_i |=> (prep_q != PREP_IDLE) || (change_errors_o != '0),
              clk_i, rst_ni)
  `MTN_ASSERT(
      PrepInTime,
      (prep_q != PREP_IDLE && 32'(prep_count_q) == ACCEPT_CYCLES - 2) |-> (prep_q == PREP_WAIT && !pass_active_q && !pass_data_q),
      clk_i, rst_ni)

endmodule
