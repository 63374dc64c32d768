// Transmit tag edits: VLAN strip, insert and rewrite, R-tag insert and strip.

`include "mtn_assert.svh"

module mtn_tag_editor
  import mtn_pkg::*;
  import mtn_mac_pkg::*;
(
    input  logic                      clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input  logic                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                      flush_i,        // drop every word held, take none
    input  logic                      in_valid_i,
    input  tx_lane_word_t             in_word_i,
    input  tx_side_t                  in_side_i,      // read with the second word
    input  logic                      in_preempt_i,
    input  logic                      in_internal_i,
    output logic                      in_ready_o,
    output logic                      out_valid_o,
    output tx_word_t                  out_word_o,
    output logic          [LEN_W-1:0] out_length_o,   // edited length of the frame being sent
    output latest_start_t             out_latest_o,
    input  logic                      out_ready_i
);

  localparam int unsigned HEADER_BYTES = 32;  // edits never reach past byte 22
  localparam int unsigned MAX_TAG_BYTES = 14;
  localparam int unsigned OUT_HEADER_BYTES = 12 + MAX_TAG_BYTES;
  localparam logic [15:0] CTAG_TYPE = 16'h8100;
  localparam logic [15:0] STAG_TYPE = 16'h88A8;
  localparam logic [15:0] RTAG_TYPE = 16'hF1C1;

  // EDIT PLAN
  // Output byte k is header byte k below header_length, and input byte
  // k + in_position - header_length above it, so the tail of the frame is a
  // fixed byte shift of the input words.
  typedef struct packed {
    logic [OUT_HEADER_BYTES-1:0][7:0] header;
    logic [4:0]                       header_length;
    logic [3:0]                       shift;          // (in_position - header_length) mod 16
    logic                             shift_back;     // in_position < header_length
    logic [LEN_W-1:0]                 out_words;
    logic [LEN_W-1:0]                 out_length;
    logic [3:0]                       last_bytes;
  } plan_t;

  function automatic plan_t make_plan(logic [HEADER_BYTES-1:0][7:0] in_bytes, tx_edit_t edit);
    plan_t             plan;
    logic              has_vlan;
    logic              has_rtag;
    logic  [      4:0] rtag_position;
    logic  [      4:0] in_position;
    logic  [      4:0] place;
    logic  [     15:0] tci;
    logic  [      4:0] delta;
    logic  [LEN_W-1:0] out_length;

    has_vlan = ({in_bytes[12], in_bytes[13]} == CTAG_TYPE)
        || ({in_bytes[12], in_bytes[13]} == STAG_TYPE);
    rtag_position = has_vlan ? 5'd16 : 5'd12;
    has_rtag = ({in_bytes[rtag_position], in_bytes[rtag_position+5'd1]} == RTAG_TYPE);
    in_position = 5'd12 + (has_vlan ? 5'd4 : 5'd0) + (has_rtag ? 5'd6 : 5'd0);
    tci = {edit.pcp, edit.dei, edit.vid};

    plan.header = '0;
    for (int index = 0; index < 12; index++) begin
      plan.header[index] = in_bytes[index];
    end
    place = 5'd12;

    if (edit.vlan_op == VLAN_INSERT) begin
      plan.header[place]      = CTAG_TYPE[15:8];
      plan.header[place+5'd1] = CTAG_TYPE[7:0];
      plan.header[place+5'd2] = tci[15:8];
      plan.header[place+5'd3] = tci[7:0];
      place                   = place + 5'd4;
    end

    if (has_vlan && edit.vlan_op != VLAN_STRIP) begin
      plan.header[place]      = in_bytes[12];
      plan.header[place+5'd1] = in_bytes[13];
      if (edit.vlan_op == VLAN_REWRITE) begin
        plan.header[place+5'd2] = tci[15:8];
        plan.header[place+5'd3] = tci[7:0];
      end else begin
        plan.header[place+5'd2] = in_bytes[14];
        plan.header[place+5'd3] = in_bytes[15];
      end
      place = place + 5'd4;
    end

    if (edit.rtag_op == RTAG_INSERT) begin
      plan.header[place]      = RTAG_TYPE[15:8];
      plan.header[place+5'd1] = RTAG_TYPE[7:0];
      plan.header[place+5'd2] = 8'h00;
      plan.header[place+5'd3] = 8'h00;
      plan.header[place+5'd4] = edit.rtag_seq[15:8];
      plan.header[place+5'd5] = edit.rtag_seq[7:0];
      place                   = place + 5'd6;
    end else if (has_rtag && edit.rtag_op != RTAG_STRIP) begin
      for (int index = 0; index < 6; index++) begin
        plan.header[place+5'(index)] = in_bytes[rtag_position+5'(index)];
      end
      place = place + 5'd6;
    end

    plan.header_length = place;
    delta              = in_position - place;
    plan.shift         = delta[3:0];
    plan.shift_back    = delta[4];
    out_length         = edit.length - LEN_W'(in_position) + LEN_W'(place);
    plan.out_words     = (out_length + LEN_W'(15)) >> 4;
    plan.out_length    = out_length;
    plan.last_bytes    = 4'(out_length - LEN_W'(1));
    return plan;
  endfunction

  // HEADER STAGE
  // The first two words of the next frame are taken as soon as the last
  // input word of the current one is in, so that its plan is ready when the
  // current frame's last output word leaves. XGMII needs this to keep the
  // 12-byte gap.
  typedef enum logic [1:0] {
    HEADER_EMPTY,
    HEADER_FIRST,
    HEADER_READY
  } header_state_e;

  header_state_e             header_q;
  logic          [    127:0] first_q;
  logic          [    127:0] second_q;
  logic          [LEN_W-1:0] edit_length_q;
  latest_start_t             next_latest_q;
  logic                      next_preempt_q;
  logic                      next_internal_q;
  plan_t                     next_plan_q;

  // OUTPUT STAGE
  logic                      active_q;
  plan_t                     plan_q;
  latest_start_t             latest_q;
  logic                      preempt_q;
  logic                      internal_q;
  logic          [    127:0] low_q;
  logic          [    127:0] high_q;
  logic                      high_valid_q;
  logic          [    127:0] pending_q;
  logic                      pending_valid_q;
  logic                      input_done_q;  // eof word taken
  logic          [LEN_W-1:0] index_q;

  // OUTPUT WORD
  logic          [    255:0] window;
  logic          [    127:0] shifted;
  logic                      last_word;
  logic                      out_fire;
  logic                      need_high;
  logic                      output_owns_input;
  logic                      start_next;
  logic                      in_fire;
  logic                      header_take;

  assign window = {high_q, low_q};
  assign shifted = window[8*plan_q.shift+:128];
  assign last_word = (index_q == plan_q.out_words - 1'b1);
  assign out_fire = out_valid_o && out_ready_i;

  always_comb begin
    out_word_o            = '0;
    out_word_o.sof        = (index_q == '0);
    out_word_o.eof        = last_word;
    out_word_o.last_bytes = plan_q.last_bytes;
    out_word_o.preempt    = preempt_q;
    out_word_o.internal   = internal_q;
    // The header covers at most the first two output words
    for (int index = 0; index < 16; index++) begin
      out_word_o.data[8*index+:8] = shifted[8*index+:8];
      if (index_q == '0 && 5'(index) < plan_q.header_length) begin
        out_word_o.data[8*index+:8] = plan_q.header[index];
      end
      if (index < OUT_HEADER_BYTES - 16 && index_q == LEN_W'(1)
          && 5'(16 + index) < plan_q.header_length) begin
        out_word_o.data[8*index+:8] = plan_q.header[16+index];
      end
    end
  end

  assign out_length_o = plan_q.out_length;
  assign out_latest_o = latest_q;
  assign out_valid_o = active_q && (high_valid_q || input_done_q) && !flush_i;
  assign need_high = active_q && !high_valid_q && !input_done_q && !pending_valid_q;
  assign output_owns_input = active_q && !input_done_q;
  assign start_next = (header_q == HEADER_READY) && (!active_q || (out_fire && last_word));
  assign header_take = !output_owns_input && (header_q != HEADER_READY);

  assign in_ready_o = !flush_i && (output_owns_input
      ? (need_high || (out_fire && !last_word && !pending_valid_q))
      : header_take);
  assign in_fire = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_q        <= HEADER_EMPTY;
      first_q         <= '0;
      second_q        <= '0;
      edit_length_q   <= '0;
      next_latest_q   <= '0;
      next_preempt_q  <= 1'b0;
      next_internal_q <= 1'b0;
      next_plan_q     <= '0;
    end else if (flush_i) begin
      header_q <= HEADER_EMPTY;
    end else begin
      if (start_next) begin
        header_q <= HEADER_EMPTY;
      end else if (header_take && in_fire) begin
        unique case (header_q)
          HEADER_EMPTY: begin
            if (in_word_i.sof) begin
              first_q         <= in_word_i.data;
              next_preempt_q  <= in_preempt_i;
              next_internal_q <= in_internal_i;
              header_q        <= HEADER_FIRST;
            end
          end
          HEADER_FIRST: begin
            second_q      <= in_word_i.data;
            edit_length_q <= in_side_i.edit.length;
            next_latest_q <= in_side_i.latest;
            next_plan_q   <= make_plan({in_word_i.data, first_q}, in_side_i.edit);
            header_q      <= HEADER_READY;
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q        <= 1'b0;
      plan_q          <= '0;
      latest_q        <= '0;
      preempt_q       <= 1'b0;
      internal_q      <= 1'b0;
      low_q           <= '0;
      high_q          <= '0;
      high_valid_q    <= 1'b0;
      pending_q       <= '0;
      pending_valid_q <= 1'b0;
      input_done_q    <= 1'b0;
      index_q         <= '0;
    end else if (flush_i) begin
      active_q        <= 1'b0;
      high_valid_q    <= 1'b0;
      pending_valid_q <= 1'b0;
      input_done_q    <= 1'b0;
    end else if (start_next) begin
      active_q     <= 1'b1;
      plan_q       <= next_plan_q;
      latest_q     <= next_latest_q;
      preempt_q    <= next_preempt_q;
      internal_q   <= next_internal_q;
      index_q      <= '0;
      input_done_q <= 1'b0;
      high_valid_q <= 1'b1;
      if (next_plan_q.shift_back) begin
        low_q           <= '0;
        high_q          <= first_q;
        pending_q       <= second_q;
        pending_valid_q <= 1'b1;
      end else begin
        low_q           <= first_q;
        high_q          <= second_q;
        pending_valid_q <= 1'b0;
      end
    end else if (active_q) begin
      if (out_fire) begin
        index_q <= index_q + 1'b1;
        if (last_word) begin
          active_q <= 1'b0;
        end else begin
          low_q <= high_q;
          if (pending_valid_q) begin
            high_q          <= pending_q;
            pending_valid_q <= 1'b0;
          end else if (input_done_q) begin
            high_q <= '0;
          end else if (in_fire) begin
            high_q       <= in_word_i.data;
            input_done_q <= in_word_i.eof;
          end else begin
            high_valid_q <= 1'b0;
          end
        end
      end else if (need_high && in_fire) begin
        high_q       <= in_word_i.data;
        high_valid_q <= 1'b1;
        input_done_q <= in_word_i.eof;
      end
    end
  end

  `MTN_ASSERT_NEVER(SecondWordEnds,
                    header_take && header_q == HEADER_FIRST && in_fire && in_word_i.eof, clk_i,
                    rst_ni)
  `MTN_ASSERT_NEVER(HeadlessWord,
                    header_take && header_q == HEADER_EMPTY && in_fire && !in_word_i.sof, clk_i,
                    rst_ni)
  `MTN_ASSERT_NEVER(WordsLeftOver, out_fire && last_word && !input_done_q, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(
      LastBytesMismatch,
      output_owns_input && in_fire && in_word_i.eof && in_word_i.last_bytes != 4'(edit_length_q - 1'b1),
      clk_i, rst_ni)
  `MTN_ASSERT(ShiftBackOnlyWhenLonger, !plan_q.shift_back || plan_q.header_length > 5'd12, clk_i,
              rst_ni)
  `MTN_ASSERT_HANDSHAKE(OutputHeld, out_valid_o, out_ready_i, out_word_o, clk_i, rst_ni && !flush_i)

endmodule
