// Position of two stream gates in their cycles at a time step, found in turn during the step lead.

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
    input logic             clk_i,
    input logic             rst_ni,
    input logic             start_i,  // the step point is valid from this cycle on
    input logic [N_OWN-1:0] enable_i,

    output logic                    req_valid_o,
    output engine_op_e              req_op_o,
    output logic       [GATE_W-1:0] req_gate_o,
    output logic                    req_bank_o,
    output logic       [      32:0] req_position_o,
    output logic                    req_first_new_o,
    output logic                    req_old_pending_o,
    input  logic                    grant_i,

    // span from the list's origin to the step point, from the engine
    input logic            span_valid_i,
    input gate_step_span_t span_i,

    output logic busy_o
);

  localparam int unsigned OWN_W = (N_OWN > 1) ? $clog2(N_OWN) : 1;

  typedef enum logic [2:0] {
    PLACE_IDLE,
    PLACE_CHOOSE,
    PLACE_LOAD,
    PLACE_SPAN,
    PLACE_MODULO,
    PLACE_REMAIN,
    PLACE_ENTRY,
    PLACE_NEXT
  } place_e;

  place_e             state_q;
  logic   [OWN_W-1:0] own_q;
  logic               behind_q;  // the step point lies before the origin
  logic               bank_q;
  logic               first_new_q;
  logic               old_pending_q;
  logic   [     31:0] cycle_q;
  logic   [     32:0] position_q;

  // REMAINDER UNIT
  logic               modulo_start;
  logic               modulo_busy;
  logic               modulo_done;
  logic   [     31:0] modulo_remainder;

  assign modulo_start = (state_q == PLACE_SPAN) && span_valid_i && span_i.needed;

  mtn_gate_modulo u_modulo (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (modulo_start),
      .factor_only_i(1'b0),
      .divisor_i    (span_i.cycle),
      .factor_i     (span_i.factor),
      .sec_i        (span_i.span.sec),
      .ns_i         (span_i.span.ns),
      .busy_o       (modulo_busy),
      .done_o       (modulo_done),
      .remainder_o  (modulo_remainder)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= PLACE_IDLE;
      own_q         <= '0;
      behind_q      <= 1'b0;
      bank_q        <= 1'b0;
      first_new_q   <= 1'b0;
      old_pending_q <= 1'b0;
      cycle_q       <= '0;
      position_q    <= '0;
    end else begin
      unique case (state_q)
        PLACE_IDLE: begin
          own_q <= '0;
          if (start_i) state_q <= PLACE_CHOOSE;
        end
        PLACE_CHOOSE: begin
          state_q <= enable_i[own_q] ? PLACE_LOAD : PLACE_NEXT;
        end
        PLACE_LOAD: begin
          if (grant_i) state_q <= PLACE_SPAN;
        end
        PLACE_SPAN: begin
          if (span_valid_i) begin
            behind_q      <= span_i.behind;
            bank_q        <= span_i.bank;
            first_new_q   <= span_i.first_new;
            old_pending_q <= span_i.old_pending;
            cycle_q       <= span_i.cycle;
            state_q       <= span_i.needed ? PLACE_MODULO : PLACE_NEXT;
          end
        end
        PLACE_MODULO: begin
          if (modulo_done) state_q <= PLACE_REMAIN;
        end
        PLACE_REMAIN: begin
          position_q <= (behind_q && (modulo_remainder != '0)) ? 33'(mtn_gate_pkg::sub_wide(
              mtn_gate_pkg::ADD_W'(cycle_q), mtn_gate_pkg::ADD_W'(modulo_remainder)
          )) : 33'(modulo_remainder);
          state_q <= PLACE_ENTRY;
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

  assign req_valid_o       = (state_q == PLACE_LOAD) || (state_q == PLACE_ENTRY);
  assign req_op_o          = (state_q == PLACE_LOAD) ? ENGINE_STEP_LOAD : ENGINE_PLACE;
  assign req_gate_o        = GATE_W'(FIRST_GATE + 32'(own_q));
  assign req_bank_o        = bank_q;
  assign req_position_o    = position_q;
  assign req_first_new_o   = first_new_q;
  assign req_old_pending_o = old_pending_q;
  assign busy_o            = (state_q != PLACE_IDLE) || start_i;

  `MTN_ASSERT(SpanWhenIdle, modulo_start |-> !modulo_busy, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(SpanUnasked, span_valid_i && (state_q != PLACE_SPAN), clk_i, rst_ni)

endmodule
