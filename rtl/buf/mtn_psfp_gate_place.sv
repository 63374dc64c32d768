// Position of two stream gates at a time step, found in turn during the step lead.

`include "mtn_assert.svh"

module mtn_psfp_gate_place
  import mtn_pkg::*;
  import mtn_psfp_pkg::*;
#(
    parameter int unsigned N_STREAM_GATES = 32,
    parameter int unsigned FIRST_GATE = 0,
    parameter int unsigned N_OWN = 2,  // gates served, from FIRST_GATE on
    localparam int unsigned GATE_W = (N_STREAM_GATES > 1) ? $clog2(N_STREAM_GATES) : 1
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    // Only the step time and the step point are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input mtn_gate_pkg::gate_clock_t clock_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      start_i,  // the step point is valid from this cycle on

    input logic       [N_OWN-1:0] enable_i,
    input logic       [N_OWN-1:0] running_i,
    input logic       [N_OWN-1:0] accepted_i,
    input logic       [N_OWN-1:0] bank_i,
    input psfp_time_t [N_OWN-1:0] change_i,

    output logic                           req_valid_o,
    output engine_op_e                     req_op_o,
    output logic       [       GATE_W-1:0] req_gate_o,
    output logic                           req_bank_o,
    output logic       [             32:0] req_position_o,
    output logic       [GATE_LENGTH_W-1:0] req_length_o,
    output logic       [             31:0] req_cycle_o,
    output psfp_time_t                     req_start_o,
    output logic                           req_first_new_o,
    input  logic                           grant_i,
    input  logic                           slot_valid_i,
    input  gate_slot_t                     slot_i,

    output logic busy_o
);

  import mtn_gate_pkg::*;

  localparam int unsigned OWN_W = (N_OWN > 1) ? $clog2(N_OWN) : 1;

  typedef enum logic [3:0] {
    PLACE_IDLE,
    PLACE_CHOOSE,
    PLACE_LOAD,
    PLACE_SLOT,
    PLACE_SPAN,
    PLACE_MODULO,
    PLACE_REMAIN,
    PLACE_BACK,
    PLACE_APPLY,
    PLACE_EXTEND,
    PLACE_EXTENDED,
    PLACE_ENTRY,
    PLACE_NEXT
  } place_e;

  place_e                                state_q;
  logic                     [ OWN_W-1:0] own_q;
  logic                                  new_q;  // the pending list takes effect at the step
  logic                                  old_pending_q;  // the old list runs with a change pending
  gate_slot_t                            slot_q;
  logic                                  behind_q;  // the step point lies before the origin
  mtn_gate_pkg::time_diff_t              span_raw_q;
  psfp_time_t                            span_q;
  logic                     [      32:0] position_q;
  logic                     [      35:0] back_diff_q;
  logic                                  back_second_q;  // second pass of the back subtraction
  psfp_time_t                            start_q;
  mtn_gate_pkg::time_sum_t               extended_sum_q;
  logic                                  extended_stage_q;
  logic                                  started_q;  // the remainder unit runs for this gate

  psfp_time_t                            point;
  psfp_time_t                            at;
  logic                     [GATE_W-1:0] gate;
  assign point = clock_i.step_point;
  assign at    = clock_i.step_at;
  assign gate  = GATE_W'(FIRST_GATE + 32'(own_q));

  // LIST CHOICE
  logic choose_new;
  logic choose_any;
  assign choose_new = accepted_i[own_q] && (time_ge(
      point, change_i[own_q]
  ) || time_ge(
      at, change_i[own_q]
  ));
  assign choose_any = enable_i[own_q] && (running_i[own_q] || choose_new);

  // REMAINDER UNIT
  logic        modulo_busy;
  logic        modulo_done;
  logic [31:0] modulo_remainder;

  mtn_gate_modulo u_modulo (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      ((state_q == PLACE_MODULO) && !started_q),
      .factor_only_i(1'b0),
      .divisor_i    (slot_q.cycle),
      .factor_i     (slot_q.factor),
      .sec_i        (span_q.sec),
      .ns_i         (span_q.ns),
      .busy_o       (modulo_busy),
      .done_o       (modulo_done),
      .remainder_o  (modulo_remainder)
  );

  // The position back from the step point, or back by one more cycle for
  // the extended cycle of an old list, in two passes of back_diff.
  psfp_time_t back_from;
  logic [32:0] back_by;
  assign back_from = (state_q == PLACE_BACK) ? point : start_q;
  assign back_by   = (state_q == PLACE_BACK) ? position_q : 33'(slot_q.cycle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= PLACE_IDLE;
      own_q            <= '0;
      new_q            <= 1'b0;
      old_pending_q    <= 1'b0;
      slot_q           <= '0;
      behind_q         <= 1'b0;
      span_raw_q       <= '0;
      span_q           <= '0;
      position_q       <= '0;
      back_diff_q      <= '0;
      back_second_q    <= 1'b0;
      start_q          <= '0;
      extended_sum_q   <= '0;
      extended_stage_q <= 1'b0;
      started_q        <= 1'b0;
    end else begin
      unique case (state_q)
        PLACE_IDLE: begin
          own_q <= '0;
          if (start_i) state_q <= PLACE_CHOOSE;
        end
        PLACE_CHOOSE: begin
          new_q         <= choose_new;
          old_pending_q <= accepted_i[own_q] && !choose_new;
          state_q       <= choose_any ? PLACE_LOAD : PLACE_NEXT;
        end
        PLACE_LOAD: begin
          if (grant_i) state_q <= PLACE_SLOT;
        end
        PLACE_SLOT: begin
          if (slot_valid_i) begin
            slot_q <= slot_i;
            behind_q <= !time_ge(point, slot_i.origin);
            span_raw_q <= time_ge(
                point, slot_i.origin
            ) ? time_diff(
                point, slot_i.origin
            ) : time_diff(
                slot_i.origin, point
            );
            state_q <= PLACE_SPAN;
          end
        end
        PLACE_SPAN: begin
          span_q        <= time_borrow(span_raw_q);
          back_second_q <= 1'b0;
          started_q     <= 1'b0;
          state_q       <= PLACE_MODULO;
        end
        PLACE_MODULO: begin
          started_q <= 1'b1;
          if (modulo_done) state_q <= PLACE_REMAIN;
        end
        PLACE_REMAIN: begin
          position_q <= (behind_q && (modulo_remainder != '0)) ?
              33'(slot_q.cycle) - 33'(modulo_remainder) : 33'(modulo_remainder);
          state_q <= PLACE_BACK;
        end
        PLACE_BACK, PLACE_EXTENDED: begin
          back_diff_q   <= back_diff(back_from.ns, back_by);
          start_q       <= back_from;
          state_q       <= PLACE_APPLY;
          back_second_q <= (state_q == PLACE_EXTENDED);
        end
        PLACE_APPLY: begin
          start_q <= back_apply(
              start_q.sec,
              back_diff_q,
              back_seconds(
                  back_diff_q
              ),
              (mtn_pkg::SEC_W - 4)'(sub_wide(
                  ADD_W'(start_q.sec[mtn_pkg::SEC_W-1:4]), ADD_W'(1)))
          );
          extended_stage_q <= 1'b0;
          state_q <= (old_pending_q && !back_second_q) ? PLACE_EXTEND : PLACE_ENTRY;
        end
        PLACE_EXTEND: begin
          // The cycle at the position does not exist when the change time
          // falls within its extension, and the old list is then in the
          // extended cycle before it.
          extended_stage_q <= 1'b1;
          extended_sum_q   <= time_sum(start_q, 33'(slot_q.extension));
          if (extended_stage_q) begin
            if (time_ge(time_carry(extended_sum_q), change_i[own_q])) begin
              position_q <= position_q + 33'(slot_q.cycle);
              state_q    <= PLACE_EXTENDED;
            end else begin
              state_q <= PLACE_ENTRY;
            end
          end
        end
        PLACE_ENTRY: begin
          if (grant_i) state_q <= PLACE_NEXT;
        end
        PLACE_NEXT: begin
          own_q   <= own_q + 1'b1;
          state_q <= (32'(own_q) + 1 < N_OWN) ? PLACE_CHOOSE : PLACE_IDLE;
        end
        default: state_q <= PLACE_IDLE;
      endcase
    end
  end

  assign req_valid_o     = (state_q == PLACE_LOAD) || (state_q == PLACE_ENTRY);
  assign req_op_o        = (state_q == PLACE_LOAD) ? ENGINE_STEP_LOAD : ENGINE_PLACE;
  assign req_gate_o      = gate;
  assign req_bank_o      = new_q ? !bank_i[own_q] : bank_i[own_q];
  assign req_position_o  = position_q;
  assign req_length_o    = slot_q.length;
  assign req_cycle_o     = slot_q.cycle;
  assign req_start_o     = start_q;
  assign req_first_new_o = new_q;
  assign busy_o          = (state_q != PLACE_IDLE) || start_i;

  logic unused_origin;
  assign unused_origin = ^slot_q.origin;

  `MTN_ASSERT(SlotForUs, (state_q == PLACE_SLOT) |-> !modulo_busy, clk_i, rst_ni)

endmodule
