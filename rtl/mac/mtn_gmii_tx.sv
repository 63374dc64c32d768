// GMII transmit framer: preamble, SFD, padding, FCS and gap, one byte a cycle.

`include "mtn_assert.svh"

module mtn_gmii_tx
  import mtn_pkg::*;
  import mtn_mac_pkg::*;
(
    input  logic            clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input  logic            rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  ptp_time_t       time_i,
    input  logic            flush_i,       // core side out of service
    input  logic            word_valid_i,
    input  tx_word_t        word_i,
    output logic            word_ready_o,
    output logic      [7:0] txd_o,
    output logic            tx_en_o,
    output logic            tx_er_o,
    output logic            done_valid_o,
    output tx_done_t        done_o
);

  localparam logic [7:0] PREAMBLE = 8'h55;
  localparam logic [7:0] SFD = 8'hD5;
  localparam int unsigned MIN_DATA_BYTES = MIN_WIRE_BYTES - 4;

  typedef enum logic [2:0] {
    IDLE,
    IN_PREAMBLE,
    SFD_BYTE,
    DATA,
    PAD,
    FCS,
    GAP
  } state_e;

  state_e               state_q;
  logic     [      3:0] count_q;  // preamble, FCS and gap bytes
  tx_word_t             word_q;
  logic                 word_valid_q;
  logic     [      3:0] byte_q;
  logic     [LEN_W-1:0] length_q;
  logic     [     31:0] crc_q;
  logic     [     31:0] crc_next;
  logic     [      7:0] data_byte;
  logic                 abort_q;  // underrun, frame ends with a bad FCS and tx_er
  logic                 drain_q;  // drop the rest of the aborted frame
  logic                 cut_q;  // frame on the wire when a flush came, no record
  logic                 stamp_q;
  ts_t                  ts_q;
  logic                 preempt_q;
  logic                 internal_q;
  logic     [      7:0] txd_q;
  logic                 tx_en_q;
  logic                 tx_er_q;

  // Next byte of the frame
  logic                 word_last_byte;
  logic                 consume;
  logic                 in_frame;

  assign word_last_byte = word_q.eof ? (byte_q == word_q.last_bytes) : (byte_q == 4'd15);
  assign data_byte = (state_q == PAD) ? 8'h00 : word_q.data[8*byte_q+:8];
  assign consume = (state_q == DATA) && word_valid_q && word_last_byte;
  assign in_frame = (state_q != IDLE) && (state_q != GAP);

  mtn_crc32_d8 u_crc (
      .crc_i (crc_q),
      .data_i(data_byte),
      .crc_o (crc_next)
  );

  // A word is taken whenever the holding register is free or being emptied
  // A flush empties the holding register, and the frame on the wire then
  // takes no word until it has ended as an underrun.
  assign word_ready_o = (!word_valid_q || consume || drain_q || (state_q == IDLE && !word_q.sof))
      && !flush_i && !cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= IDLE;
      count_q      <= '0;
      word_q       <= '0;
      word_valid_q <= 1'b0;
      byte_q       <= '0;
      length_q     <= '0;
      crc_q        <= '1;
      abort_q      <= 1'b0;
      drain_q      <= 1'b0;
      cut_q        <= 1'b0;
      stamp_q      <= 1'b0;
      ts_q         <= '0;
      preempt_q    <= 1'b0;
      internal_q   <= 1'b0;
      txd_q        <= '0;
      tx_en_q      <= 1'b0;
      tx_er_q      <= 1'b0;
      done_valid_o <= 1'b0;
      done_o       <= '0;
    end else begin
      done_valid_o <= 1'b0;
      stamp_q      <= 1'b0;
      if (stamp_q) begin
        ts_q <= ts_of(time_i);
      end

      // Holding register
      if (word_valid_i && word_ready_o) begin
        word_q       <= word_i;
        word_valid_q <= !drain_q;
        if (drain_q && word_i.eof) begin
          drain_q <= 1'b0;
        end
      end else if (consume) begin
        word_valid_q <= 1'b0;
      end

      txd_q   <= '0;
      tx_en_q <= 1'b0;
      tx_er_q <= 1'b0;

      unique case (state_q)
        IDLE: begin
          if (word_valid_q && word_q.sof && !drain_q && !flush_i) begin
            state_q    <= IN_PREAMBLE;
            count_q    <= '0;
            preempt_q  <= word_q.preempt;
            internal_q <= word_q.internal;
            txd_q      <= PREAMBLE;
            tx_en_q    <= 1'b1;
          end
        end

        IN_PREAMBLE: begin
          txd_q   <= PREAMBLE;
          tx_en_q <= 1'b1;
          count_q <= count_q + 1'b1;
          if (count_q == 4'(PREAMBLE_BYTES - 2)) begin
            state_q <= SFD_BYTE;
          end
        end

        SFD_BYTE: begin
          txd_q    <= SFD;
          tx_en_q  <= 1'b1;
          state_q  <= DATA;
          byte_q   <= '0;
          length_q <= '0;
          crc_q    <= '1;
          abort_q  <= 1'b0;
        end

        DATA: begin
          tx_en_q <= 1'b1;
          if (!word_valid_q) begin
            // Underrun: the FCS that follows is left uninverted, so it is wrong
            abort_q <= 1'b1;
            state_q <= FCS;
            count_q <= '0;
            tx_er_q <= 1'b1;
          end else begin
            txd_q    <= data_byte;
            crc_q    <= crc_next;
            length_q <= length_q + 1'b1;
            stamp_q  <= (length_q == '0);
            byte_q   <= word_last_byte ? 4'd0 : byte_q + 1'b1;
            if (word_last_byte && word_q.eof) begin
              state_q <= (length_q + 1'b1 < LEN_W'(MIN_DATA_BYTES)) ? PAD : FCS;
              count_q <= '0;
            end
          end
        end

        PAD: begin
          txd_q    <= data_byte;
          tx_en_q  <= 1'b1;
          crc_q    <= crc_next;
          length_q <= length_q + 1'b1;
          if (length_q + 1'b1 == LEN_W'(MIN_DATA_BYTES)) begin
            state_q <= FCS;
          end
        end

        FCS: begin
          txd_q   <= abort_q ? crc_q[8*count_q[1:0]+:8] : ~crc_q[8*count_q[1:0]+:8];
          tx_en_q <= 1'b1;
          tx_er_q <= abort_q;
          count_q <= count_q + 1'b1;
          if (count_q == 4'd3) begin
            state_q          <= GAP;
            count_q          <= '0;
            done_valid_o     <= 1'b1;
            done_o.sent      <= !abort_q;
            done_o.flushed   <= cut_q || flush_i;
            done_o.preempt   <= preempt_q;
            done_o.internal  <= internal_q;
            done_o.octets    <= length_q + LEN_W'(4);
            done_o.egress_ts <= ts_q;
          end
        end

        GAP: begin
          count_q <= count_q + 1'b1;
          if (count_q == 4'(MIN_GAP_BYTES - 1)) begin
            state_q <= IDLE;
          end
        end

        default: state_q <= IDLE;
      endcase

      // Words of an aborted frame that are still to come are dropped
      if (state_q == DATA && !word_valid_q) begin
        drain_q      <= !(word_valid_i && word_i.eof) && !flush_i && !cut_q;
        word_valid_q <= 1'b0;
      end

      // Core-side flush
      if (flush_i) begin
        word_valid_q <= 1'b0;
        drain_q      <= 1'b0;
      end
      if (flush_i && in_frame) begin
        cut_q <= 1'b1;
      end else if (!in_frame) begin
        cut_q <= 1'b0;
      end
    end
  end

  assign txd_o   = txd_q;
  assign tx_en_o = tx_en_q;
  assign tx_er_o = tx_er_q;

  `MTN_ASSERT_NEVER(StrayWord, state_q == IDLE && word_valid_q && !word_q.sof, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(WordDuringCut, cut_q && word_valid_q, clk_i, rst_ni)
  `MTN_ASSERT_KNOWN(TxEnableKnown, tx_en_o, clk_i, rst_ni)

endmodule
