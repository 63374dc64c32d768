// Configuration changes of the stream gates, one at a time: list copy, change time and acceptance.

`include "mtn_assert.svh"

module mtn_psfp_gate_change
  import mtn_pkg::*;
  import mtn_psfp_pkg::*;
#(
    parameter  int unsigned N_STREAM_GATES = 32,
    localparam int unsigned GATE_W         = (N_STREAM_GATES > 1) ? $clog2(N_STREAM_GATES) : 1,
    localparam int unsigned ROW_W          = $clog2(N_STREAM_GATES * GATE_BANKS)
) (
    input logic clk_i,
    input logic rst_ni,

    // ConfigChange write and the admin values of its gate
    input logic                           request_i,
    input logic       [       GATE_W-1:0] request_gate_i,
    input logic       [             31:0] admin_cycle_i,
    input logic       [             31:0] admin_extension_i,
    input logic       [GATE_LENGTH_W-1:0] admin_length_i,
    input psfp_time_t                     admin_base_i,
    input psfp_time_t                     now_margin_i,
    input psfp_time_t                     now_accept_i,

    input logic [N_STREAM_GATES-1:0] enable_i,
    input logic [N_STREAM_GATES-1:0] pending_i,
    input logic [N_STREAM_GATES-1:0] bank_i,
    input logic                      step_busy_i,
    input logic                      init_done_i,

    // admin list read, served at once
    output logic                         admin_re_o,
    output logic            [GATE_W-1:0] admin_raddr_o,
    input  gate_admin_row_t              admin_rdata_i,

    output logic                        oper_we_o,
    output logic           [ ROW_W-1:0] oper_waddr_o,
    output gate_oper_row_t              oper_wdata_o,
    output logic                        slot_we_o,
    output logic           [ ROW_W-1:0] slot_waddr_o,
    output gate_slot_t                  slot_wdata_o,
    output logic                        pending_we_o,
    output logic           [GATE_W-1:0] pending_waddr_o,
    output gate_pending_t               pending_wdata_o,

    output logic                       accept_valid_o,
    output logic          [GATE_W-1:0] accept_gate_o,
    output gate_pending_t              accept_pending_o,
    input  logic                       accept_grant_i,

    output logic                    start_o,              // the change is pending
    output logic                    stop_o,               // the change ends without taking effect
    output logic       [GATE_W-1:0] gate_o,
    output logic                    change_time_valid_o,
    output psfp_time_t              change_time_o,
    output logic                    error_o
);

  typedef enum logic [3:0] {
    CHANGE_IDLE,
    CHANGE_READ,
    CHANGE_LATCH,
    CHANGE_COPY,
    CHANGE_WRITE,
    CHANGE_FACTOR,
    CHANGE_BASE,
    CHANGE_SPAN,
    CHANGE_REMAIN,
    CHANGE_SUM,
    CHANGE_EARLY,
    CHANGE_STORE,
    CHANGE_WAIT,
    CHANGE_ACCEPT,
    CHANGE_DRAIN
  } change_e;

  localparam int unsigned WAIT_W = $clog2(GATE_ACCEPT_CYCLES + 1);

  change_e                                      state_q;
  logic                     [       GATE_W-1:0] gate_q;
  logic                                         bank_q;  // the free oper bank
  logic                     [             31:0] cycle_q;
  logic                     [             31:0] extension_q;
  logic                     [GATE_LENGTH_W-1:0] length_q;
  psfp_time_t                                   base_q;
  psfp_time_t                                   margin_q;
  psfp_time_t                                   accept_q;
  logic                     [       WAIT_W-1:0] wait_q;
  gate_admin_row_t                              admin_q;
  gate_oper_row_t                               oper_q;
  logic                     [      ENTRY_W-1:0] copy_q;
  logic                     [             32:0] offset_q;  // saturates at 2^32
  logic                                         short_q;  // an entry inside the cycle is too short
  logic                     [             31:0] factor_q;
  mtn_gate_pkg::time_diff_t                     span_raw_q;
  mtn_gate_pkg::time_sum_t                      change_sum_q;
  psfp_time_t                                   change_q;
  logic                     [             35:0] early_diff_q;
  logic                                         early_stage_q;
  psfp_time_t                                   early_q;
  logic                     [             35:0] far_diff_q;
  psfp_time_t                                   far_q;
  logic                                         refuse_q;
  logic                                         start_q;

  // REQUEST CHECK
  logic                                         refuse;
  assign refuse = !enable_i[request_gate_i] || pending_i[request_gate_i] || step_busy_i ||
      !init_done_i || (state_q != CHANGE_IDLE) || (admin_length_i == '0) ||
      (32'(admin_length_i) > GATE_ENTRIES) || (admin_cycle_i < 32'(GATE_MIN_NS)) ||
      (admin_extension_i >= admin_cycle_i);

  // REMAINDER UNIT
  logic              modulo_start;
  logic              modulo_factor_only;
  logic              modulo_busy;
  logic              modulo_done;
  logic       [31:0] modulo_remainder;

  // The span goes to the remainder unit as it is formed.
  psfp_time_t        span;
  assign span = mtn_gate_pkg::time_borrow(span_raw_q);

  mtn_gate_modulo u_modulo (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (modulo_start),
      .factor_only_i(modulo_factor_only),
      .divisor_i    (cycle_q),
      .factor_i     (factor_q),
      .sec_i        (span.sec),
      .ns_i         (span.ns),
      .busy_o       (modulo_busy),
      .done_o       (modulo_done),
      .remainder_o  (modulo_remainder)
  );

  // LIST COPY
  // One entry a cycle: its offset, and whether it lasts the shortest entry,
  // the last entry inside the cycle counted to the cycle end.
  //
  // The time left in the cycle is formed from the offset alone, beside the
  // entry read. It tells whether the entry starts inside the cycle, and the
  // last entry is the one whose interval reaches it. The next offset stays
  // off the check, and every sum uses the parallel carry of the gate
  // package, because a plain sum is a ripple chain.
  gate_admin_entry_t                           copy_entry;
  logic              [mtn_gate_pkg::ADD_W-1:0] copy_sum;
  logic              [                   32:0] copy_next;
  logic                                        copy_inside;
  logic              [mtn_gate_pkg::ADD_W-1:0] copy_left;  // cycle end less the offset
  logic              [mtn_gate_pkg::ADD_W-1:0] copy_beyond;  // interval less copy_left
  logic                                        copy_last;
  logic                                        copy_short;

  assign copy_entry = admin_q[copy_q];
  assign copy_sum = mtn_gate_pkg::add_wide(
      mtn_gate_pkg::ADD_W'(offset_q), mtn_gate_pkg::ADD_W'(copy_entry.interval), 1'b0
  );
  assign copy_next = (copy_sum[mtn_gate_pkg::ADD_W-1:32] != '0) ? 33'h1_0000_0000 : 33'(copy_sum);
  assign copy_left = mtn_gate_pkg::sub_wide(
      mtn_gate_pkg::ADD_W'(cycle_q), mtn_gate_pkg::ADD_W'(offset_q)
  );
  assign copy_inside = (32'(copy_q) < 32'(length_q)) && !copy_left[mtn_gate_pkg::ADD_W-1] &&
      (copy_left != '0);
  assign copy_beyond = mtn_gate_pkg::sub_wide(mtn_gate_pkg::ADD_W'(copy_entry.interval), copy_left);
  assign copy_last   = copy_inside &&
      ((32'(copy_q) + 1 >= 32'(length_q)) || !copy_beyond[mtn_gate_pkg::ADD_W-1]);
  assign copy_short  = copy_inside && (copy_last ? (copy_left < mtn_gate_pkg::ADD_W'(GATE_MIN_NS)) :
      (copy_entry.interval < 32'(GATE_MIN_NS)));

  // ACCEPTANCE DATA
  gate_pending_t pending_data;
  assign pending_data = '{
          change: change_q,
          change_early: early_q,
          change_far: far_q,
          accept: accept_q,
          first: admin_q[0].state
      };

  logic abort;
  assign abort = (state_q != CHANGE_IDLE) && (state_q != CHANGE_DRAIN) &&
      (step_busy_i || !enable_i[gate_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= CHANGE_IDLE;
      gate_q        <= '0;
      bank_q        <= 1'b0;
      cycle_q       <= '0;
      extension_q   <= '0;
      length_q      <= '0;
      base_q        <= '0;
      margin_q      <= '0;
      accept_q      <= '0;
      wait_q        <= '0;
      admin_q       <= '0;
      oper_q        <= '0;
      copy_q        <= '0;
      offset_q      <= '0;
      short_q       <= 1'b0;
      factor_q      <= '0;
      span_raw_q    <= '0;
      change_sum_q  <= '0;
      change_q      <= '0;
      early_diff_q  <= '0;
      early_stage_q <= 1'b0;
      early_q       <= '0;
      far_diff_q    <= '0;
      far_q         <= '0;
      refuse_q      <= 1'b0;
      start_q       <= 1'b0;
    end else begin
      refuse_q <= request_i && refuse;
      start_q  <= request_i && !refuse;
      if (wait_q != '0) wait_q <= wait_q - 1'b1;

      unique case (state_q)
        CHANGE_IDLE: begin
          if (request_i && !refuse) begin
            gate_q      <= request_gate_i;
            bank_q      <= !bank_i[request_gate_i];
            cycle_q     <= admin_cycle_i;
            extension_q <= admin_extension_i;
            length_q    <= admin_length_i;
            base_q      <= admin_base_i;
            margin_q    <= now_margin_i;
            accept_q    <= now_accept_i;
            wait_q      <= WAIT_W'(GATE_ACCEPT_CYCLES - 1);
            state_q     <= CHANGE_READ;
          end
        end
        CHANGE_READ: begin
          state_q <= CHANGE_LATCH;
        end
        CHANGE_LATCH: begin
          admin_q  <= admin_rdata_i;
          copy_q   <= '0;
          offset_q <= '0;
          short_q  <= 1'b0;
          state_q  <= CHANGE_COPY;
        end
        CHANGE_COPY: begin
          oper_q[copy_q] <= '{
              state: copy_entry.state,
              interval: copy_entry.interval,
              offset: offset_q[32] ? '1 : offset_q[31:0]
          };
          offset_q <= copy_next;
          if (copy_short) short_q <= 1'b1;
          copy_q <= copy_q + 1'b1;
          if (copy_q == ENTRY_W'(GATE_ENTRIES - 1)) state_q <= CHANGE_WRITE;
        end
        CHANGE_WRITE: begin
          state_q <= CHANGE_FACTOR;
        end
        CHANGE_FACTOR: begin
          if (modulo_done) begin
            factor_q <= modulo_remainder;
            state_q  <= CHANGE_BASE;
          end
        end
        CHANGE_BASE: begin
          if (mtn_gate_pkg::time_ge(base_q, margin_q)) begin
            change_sum_q <= mtn_gate_pkg::time_sum(base_q, '0);
            state_q      <= CHANGE_SUM;
          end else begin
            span_raw_q <= mtn_gate_pkg::time_diff(margin_q, base_q);
            state_q    <= CHANGE_SPAN;
          end
        end
        CHANGE_SPAN: begin
          state_q <= CHANGE_REMAIN;
        end
        CHANGE_REMAIN: begin
          if (modulo_done) begin
            change_sum_q <= mtn_gate_pkg::time_sum(
                margin_q, (modulo_remainder == '0) ? '0 : 33'(cycle_q) - 33'(modulo_remainder)
            );
            state_q <= CHANGE_SUM;
          end
        end
        CHANGE_SUM: begin
          change_q      <= mtn_gate_pkg::time_carry(change_sum_q);
          early_stage_q <= 1'b0;
          state_q       <= CHANGE_EARLY;
        end
        CHANGE_EARLY: begin
          early_stage_q <= 1'b1;
          early_diff_q  <= mtn_gate_pkg::back_diff(change_q.ns, 33'(GATE_SKIP_NS));
          far_diff_q    <= mtn_gate_pkg::back_diff(change_q.ns, 33'(GATE_JUDGE_NS));
          if (early_stage_q) begin
            early_q <= mtn_gate_pkg::back_apply(
                change_q.sec,
                early_diff_q,
                mtn_gate_pkg::back_seconds(
                    early_diff_q
                ),
                (mtn_pkg::SEC_W - 4)'(mtn_gate_pkg::sub_wide(
                    mtn_gate_pkg::ADD_W'(change_q.sec[mtn_pkg::SEC_W-1:4]),
                    mtn_gate_pkg::ADD_W'(1)))
            );
            far_q <= mtn_gate_pkg::back_apply(
                change_q.sec,
                far_diff_q,
                mtn_gate_pkg::back_seconds(
                    far_diff_q
                ),
                (mtn_pkg::SEC_W - 4)'(mtn_gate_pkg::sub_wide(
                    mtn_gate_pkg::ADD_W'(change_q.sec[mtn_pkg::SEC_W-1:4]),
                    mtn_gate_pkg::ADD_W'(1)))
            );
            state_q <= CHANGE_STORE;
          end
        end
        CHANGE_STORE: begin
          state_q <= CHANGE_WAIT;
        end
        CHANGE_WAIT: begin
          if (wait_q == '0) state_q <= short_q ? CHANGE_DRAIN : CHANGE_ACCEPT;
        end
        CHANGE_ACCEPT: begin
          if (accept_grant_i) state_q <= CHANGE_IDLE;
        end
        CHANGE_DRAIN: begin
          if (!modulo_busy && !modulo_start) state_q <= CHANGE_IDLE;
        end
        default: state_q <= CHANGE_IDLE;
      endcase

      if (abort) state_q <= CHANGE_DRAIN;
    end
  end

  assign admin_re_o = (state_q == CHANGE_READ);
  assign admin_raddr_o = gate_q;

  assign modulo_start = ((state_q == CHANGE_WRITE) || (state_q == CHANGE_SPAN)) && !abort;
  assign modulo_factor_only = (state_q == CHANGE_WRITE);

  assign oper_we_o = (state_q == CHANGE_WRITE) && !abort;
  assign oper_waddr_o = {gate_q, bank_q};
  assign oper_wdata_o = oper_q;

  assign slot_we_o = (state_q == CHANGE_STORE) && !abort;
  assign slot_waddr_o = {gate_q, bank_q};
  assign slot_wdata_o = '{
          origin: change_q,
          cycle: cycle_q,
          extension: extension_q,
          length: length_q,
          factor: factor_q
      };
  assign pending_we_o = slot_we_o;
  assign pending_waddr_o = gate_q;
  assign pending_wdata_o = pending_data;

  assign accept_valid_o = (state_q == CHANGE_ACCEPT) && !abort;
  assign accept_gate_o = gate_q;
  assign accept_pending_o = pending_data;

  assign change_time_valid_o = slot_we_o;
  assign change_time_o = change_q;

  // A change that ends without effect clears ConfigPending: a short entry at
  // the acceptance, or a step or disable before it.
  assign start_o = start_q;
  assign stop_o = ((state_q == CHANGE_WAIT) && (wait_q == '0) && short_q) || abort;
  assign gate_o = gate_q;
  assign error_o = refuse_q || ((state_q == CHANGE_WAIT) && (wait_q == '0) && short_q) ||
      (abort && step_busy_i);

  `MTN_ASSERT(
      ChangeTimeBeforeAcceptance,
      (state_q inside {CHANGE_FACTOR, CHANGE_BASE, CHANGE_SPAN, CHANGE_REMAIN, CHANGE_SUM, CHANGE_EARLY, CHANGE_STORE}) |-> (wait_q != '0),
      clk_i, rst_ni)
  `MTN_ASSERT_NEVER(ModuloStartBusy, modulo_start && modulo_busy, clk_i, rst_ni)
  `MTN_ASSERT(ChangeAfterMargin, slot_we_o |-> mtn_gate_pkg::time_ge(change_q, margin_q), clk_i,
              rst_ni)

endmodule
