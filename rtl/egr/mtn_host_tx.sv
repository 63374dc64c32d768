// Host out lane: frames read for the host port, sent on AXI4-Stream with a header.

`include "mtn_assert.svh"

module mtn_host_tx #(
    parameter  int unsigned DEPTH   = 32,  // words
    parameter  int unsigned COPIES  = 8,
    localparam int unsigned SPACE_W = 6
) (
    input  logic                              clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  mtn_pkg::ptp_time_t                now_i,
    // from the read engine
    input  logic                              push_valid_i,
    input  mtn_pkg::lane_word_t               push_word_i,
    input  logic                              pend_valid_i,
    input  mtn_pkg::copy_t                    pend_copy_i,
    output logic                [SPACE_W-1:0] space_o,
    output logic                              pending_full_o,
    // AXI4-Stream toward the host
    output logic                [       63:0] m_axis_tdata_o,
    output logic                [        7:0] m_axis_tkeep_o,
    output logic                              m_axis_tvalid_o,
    output logic                              m_axis_tlast_o,
    input  logic                              m_axis_tready_i,
    // sent copies
    output logic                              sent_valid_o,
    output mtn_pkg::copy_t                    sent_copy_o,
    output mtn_pkg::ts_t                      sent_ts_o,
    input  logic                              sent_ready_i,
    output logic                [       31:0] frame_count_o
);

  localparam int unsigned WORD_COUNT_W = $clog2(DEPTH) + 1;
  localparam int unsigned COPY_COUNT_W = $clog2(COPIES) + 1;

  typedef enum logic [2:0] {
    TX_IDLE,
    TX_HEAD0,
    TX_HEAD1,
    TX_LOW,
    TX_HIGH
  } tx_state_e;

  tx_state_e state_q;
  logic first_q;
  mtn_pkg::ts_t egress_ts_q;

  logic word_ready;
  logic copy_ready;
  logic word_valid;
  mtn_pkg::lane_word_t word;
  logic word_pop;
  logic [WORD_COUNT_W-1:0] word_count;
  logic copy_valid;
  mtn_pkg::copy_t copy;
  logic copy_pop;
  logic [COPY_COUNT_W-1:0] copy_count;
  logic beat_done;
  logic frame_done;
  logic [3:0] high_bytes;

  // FIFOS
  mtn_sync_fifo #(
      .WIDTH($bits(mtn_pkg::lane_word_t)),
      .DEPTH(DEPTH)
  ) u_words (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(push_valid_i),
      .wr_data_i (push_word_i),
      .wr_ready_o(word_ready),
      .rd_valid_o(word_valid),
      .rd_data_o (word),
      .rd_ready_i(word_pop),
      .count_o   (word_count)
  );

  mtn_sync_fifo #(
      .WIDTH($bits(mtn_pkg::copy_t)),
      .DEPTH(COPIES)
  ) u_copies (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(pend_valid_i),
      .wr_data_i (pend_copy_i),
      .wr_ready_o(copy_ready),
      .rd_valid_o(copy_valid),
      .rd_data_o (copy),
      .rd_ready_i(copy_pop),
      .count_o   (copy_count)
  );

  assign space_o = SPACE_W'(DEPTH) - SPACE_W'(word_count);
  assign pending_full_o = (copy_count == COPY_COUNT_W'(COPIES));

  // OUTPUT BEATS
  // The header is two beats: copy fields, then the ingress timestamp.
  assign high_bytes = word.last_bytes - 4'd7;

  always_comb begin
    m_axis_tvalid_o = 1'b0;
    m_axis_tdata_o  = '0;
    m_axis_tkeep_o  = 8'hff;
    m_axis_tlast_o  = 1'b0;
    unique case (state_q)
      TX_HEAD0: begin
        m_axis_tvalid_o = 1'b1;
        m_axis_tdata_o[3:0] = copy.src_port;
        m_axis_tdata_o[7:4] = copy.host_reason;
        m_axis_tdata_o[8] = copy.stream_valid;
        m_axis_tdata_o[25:16] = copy.stream;
        m_axis_tdata_o[45:32] = copy.edit.length;
      end
      TX_HEAD1: begin
        m_axis_tvalid_o = 1'b1;
        m_axis_tdata_o[29:0] = copy.ingress_ts.ns;
        m_axis_tdata_o[47:32] = copy.ingress_ts.sec;
        m_axis_tdata_o[63:48] = copy.ingress_ts.epoch;
      end
      TX_LOW: begin
        m_axis_tvalid_o = word_valid;
        m_axis_tdata_o  = word.data[63:0];
        if (word.eof && (word.last_bytes < 4'd8)) begin
          m_axis_tlast_o = 1'b1;
          m_axis_tkeep_o = 8'hff >> (4'd7 - word.last_bytes);
        end
      end
      TX_HIGH: begin
        m_axis_tvalid_o = word_valid;
        m_axis_tdata_o  = word.data[127:64];
        if (word.eof) begin
          m_axis_tlast_o = 1'b1;
          m_axis_tkeep_o = 8'hff >> (4'd8 - high_bytes);
        end
      end
      default: ;
    endcase
  end

  assign beat_done  = m_axis_tvalid_o && m_axis_tready_i;
  assign frame_done = beat_done && m_axis_tlast_o;
  assign word_pop   = beat_done && ((state_q == TX_HIGH) || m_axis_tlast_o);
  assign copy_pop   = frame_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= TX_IDLE;
      first_q       <= 1'b0;
      egress_ts_q   <= '0;
      sent_valid_o  <= 1'b0;
      sent_copy_o   <= '0;
      sent_ts_o     <= '0;
      frame_count_o <= '0;
    end else begin
      if (sent_valid_o && sent_ready_i) begin
        sent_valid_o <= 1'b0;
      end
      unique case (state_q)
        TX_IDLE: begin
          if (copy_valid && !sent_valid_o) begin
            state_q <= TX_HEAD0;
          end
        end
        TX_HEAD0: begin
          if (beat_done) begin
            state_q <= TX_HEAD1;
          end
        end
        TX_HEAD1: begin
          if (beat_done) begin
            state_q <= TX_LOW;
            first_q <= 1'b1;
          end
        end
        TX_LOW, TX_HIGH: begin
          if (beat_done) begin
            first_q <= 1'b0;
            if (first_q) begin
              egress_ts_q <= mtn_pkg::ts_of(now_i);
            end
            if (m_axis_tlast_o) begin
              state_q       <= TX_IDLE;
              sent_valid_o  <= 1'b1;
              sent_copy_o   <= copy;
              sent_ts_o     <= first_q ? mtn_pkg::ts_of(now_i) : egress_ts_q;
              frame_count_o <= frame_count_o + 1'b1;
            end else begin
              state_q <= (state_q == TX_LOW) ? TX_HIGH : TX_LOW;
            end
          end
        end
        default: state_q <= TX_IDLE;
      endcase
    end
  end

  // CHECKS
  `MTN_ASSERT_HANDSHAKE(AxisHeld, m_axis_tvalid_o, m_axis_tready_i, {
                        m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o}, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(WordOverflow, push_valid_i && !word_ready, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(CopyOverflow, pend_valid_i && !copy_ready, clk_i, rst_ni)
  `MTN_ASSERT(FirstWordStarts, (state_q == TX_LOW) && first_q && word_valid |-> word.sof, clk_i,
              rst_ni)
  `MTN_ASSERT(SideOnlyAtStart, word_valid && !word.sof |-> (word.side == '0), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(LateStart,
                    (state_q != TX_LOW) && (state_q != TX_HIGH) && word_valid && !word.sof, clk_i,
                    rst_ni)

endmodule
