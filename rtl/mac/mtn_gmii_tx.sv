// GMII transmit framer with MAC merge: express and preemptable streams, mPackets, one byte a cycle.

`include "mtn_assert.svh"

module mtn_gmii_tx
  import mtn_pkg::*;
  import mtn_mac_pkg::*;
  import mtn_mm_tx_pkg::*;
(
    input  logic                      clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input  logic                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  ptp_time_t                 time_i,
    input  logic                      flush_i,            // core side out of service
    input  logic                      start_allowed_i,    // a client frame may start
    input  logic                      active_i,           // preemption active
    input  logic                      hold_i,             // preemptable MAC held
    input  logic          [      1:0] add_frag_size_i,
    input  logic                      verify_request_i,
    output logic                      verify_taken_o,
    input  logic                      respond_request_i,
    output logic                      respond_taken_o,
    // streams, index 0 express
    input  logic          [      1:0] word_valid_i,
    input  tx_word_t      [      1:0] word_i,
    input  logic          [LEN_W-1:0] preempt_length_i,   // with the preemptable sof word
    input  latest_start_t [      1:0] latest_i,
    input  gate_gen_t                 generation_i,       // gate generation of the port
    output logic          [      1:0] word_ready_o,
    output logic          [      7:0] txd_o,
    output logic                      tx_en_o,
    output logic                      tx_er_o,
    output logic                      done_valid_o,
    output tx_done_t                  done_o,
    output logic                      done_late_o,
    output logic                      fragment_o,         // continuation mPacket started
    output logic                      internal_start_o    // internal frame starts on the wire
);

  localparam logic [7:0] PREAMBLE = 8'h55;
  localparam int unsigned MIN_DATA_BYTES = MIN_WIRE_BYTES - 4;

  typedef enum logic [2:0] {
    IDLE,
    IN_PREAMBLE,
    DELIMITER,
    FRAGMENT_COUNT,
    DATA,
    PAD,
    FCS,
    GAP
  } state_e;

  // STREAM STATE
  tx_word_t [1:0] word_q;
  logic [1:0] word_valid_q;
  logic [1:0][3:0] byte_q;
  logic [1:0] drain_q;  // drop the rest of an aborted or late copy
  logic [1:0][LEN_W-1:0] length_q;  // bytes sent, padding included
  logic [LEN_W-1:0] total_q;  // edited length of the preemptable frame
  logic [1:0][31:0] crc_q;
  latest_start_t [1:0] latest_q;
  ts_t [1:0] ts_q;

  // WIRE STATE
  state_e state_q;
  logic [3:0] count_q;  // preamble, FCS and gap bytes
  logic stream_q;  // stream of the mPacket on the wire
  kind_e kind_q;
  logic mcrc_q;  // the mPacket ends with an mCRC
  logic abort_q;  // underrun, frame ends with a bad FCS and tx_er
  logic cut_q;  // frame on the wire when a flush came, no record
  logic stamp_q;
  logic internal_q;
  logic open_q;  // preemptable frame sent as mPackets, not yet ended
  logic [1:0] frame_count_q;
  logic [1:0] fragment_count_q;
  logic [LEN_W-1:0] fragment_bytes_q;
  logic [7:0] txd_q;
  logic tx_en_q;
  logic tx_er_q;

  // CURRENT BYTE
  // verilator lint_off UNUSEDSIGNAL
  // The lane and origin bits of a word are known from the stream.
  tx_word_t word;
  // verilator lint_on UNUSEDSIGNAL
  logic [3:0] byte_index;
  logic word_last_byte;
  logic [7:0] data_byte;
  logic [31:0] crc_next;
  logic [31:0] fcs_value;
  logic [1:0] consume;
  logic in_frame;

  assign word = word_q[stream_q];
  assign byte_index = byte_q[stream_q];
  assign word_last_byte = word.eof ? (byte_index == word.last_bytes) : (byte_index == 4'd15);
  assign data_byte = (state_q == PAD) ? 8'h00 : word.data[8*byte_index+:8];
  assign in_frame = (state_q != IDLE) && (state_q != GAP);
  assign fcs_value = mcrc_q ? (~crc_q[stream_q] ^ MCRC_MASK) : ~crc_q[stream_q];

  always_comb begin
    consume = '0;
    consume[stream_q] = (state_q == DATA) && word_valid_q[stream_q] && word_last_byte;
  end

  mtn_crc32_d8 u_crc (
      .crc_i (crc_q[stream_q]),
      .data_i(data_byte),
      .crc_o (crc_next)
  );

  // NEXT MPACKET
  // Express frames go first, then respond and verify, then the rest of a
  // suspended preemptable frame or a new one. A respond also goes between
  // fragments, because a hold can keep a frame open for a whole gate window
  // and the partner's verification would time out. A hold keeps the
  // preemptable MAC from starting or resuming.
  logic express_waiting;
  logic express_ready;
  logic resume_ready;
  logic preempt_ready;
  logic starting;
  kind_e start_kind;
  logic start_stream;
  logic start_late;
  logic [1:0] late;
  logic cut_request;
  logic cut_allowed;
  logic [LEN_W-1:0] min_data;

  // Both streams are checked at once, so the stream choice only selects
  assign late[0] = is_late(latest_q[0], time_i, generation_i);
  assign late[1] = is_late(latest_q[1], time_i, generation_i);

  assign express_waiting = word_valid_q[0] && word_q[0].sof && !drain_q[0]
      && (word_q[0].internal || start_allowed_i);
  assign express_ready = express_waiting && !flush_i;
  assign resume_ready = open_q && !hold_i && word_valid_q[1] && !flush_i;
  assign preempt_ready = !open_q && word_valid_q[1] && word_q[1].sof && !drain_q[1]
      && start_allowed_i && !hold_i && !flush_i;

  always_comb begin
    starting     = 1'b0;
    start_kind   = KIND_EXPRESS;
    start_stream = 1'b0;
    if (state_q == IDLE && !cut_q) begin
      if (express_ready) begin
        starting = 1'b1;
      end else if (respond_request_i && !flush_i) begin
        starting   = 1'b1;
        start_kind = KIND_RESPOND;
      end else if (verify_request_i && !open_q && !flush_i) begin
        starting   = 1'b1;
        start_kind = KIND_VERIFY;
      end else if (resume_ready) begin
        starting     = 1'b1;
        start_kind   = KIND_CONTINUE;
        start_stream = 1'b1;
      end else if (preempt_ready) begin
        starting     = 1'b1;
        start_kind   = active_i ? KIND_START : KIND_EXPRESS;
        start_stream = 1'b1;
      end
    end
    start_late = starting && (start_kind == KIND_EXPRESS || start_kind == KIND_START)
        && (start_stream ? late[1] : late[0]);
  end

  assign verify_taken_o  = starting && (start_kind == KIND_VERIFY);
  assign respond_taken_o = starting && (start_kind == KIND_RESPOND);

  // PAUSE frames are the only internal express frames
  logic internal_starting;

  assign internal_starting = starting && !start_late && !start_stream
      && (start_kind == KIND_EXPRESS) && word_q[0].internal;

  // A fragment may end after this byte when it holds the minimum and what is
  // left still makes a final fragment of 64 bytes with its FCS.
  assign cut_request = express_waiting || hold_i;
  assign min_data = LEN_W'(min_fragment_data(add_frag_size_i));
  assign cut_allowed = open_q && stream_q && active_i && cut_request
      && (fragment_bytes_q + 1'b1 >= min_data)
      && (total_q - length_q[1] >= LEN_W'(MIN_DATA_BYTES + 1));

  // Holding registers take a word whenever they are free or being emptied.
  // A flush empties them, and the frame on the wire then takes no word until
  // it has ended as an underrun.
  for (genvar stream = 0; stream < 2; stream++) begin : g_ready
    assign word_ready_o[stream] = (!word_valid_q[stream] || consume[stream] || drain_q[stream])
        && !flush_i && !cut_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q           <= '0;
      word_valid_q     <= '0;
      byte_q           <= '0;
      drain_q          <= '0;
      length_q         <= '0;
      total_q          <= '0;
      crc_q            <= '1;
      latest_q         <= '0;
      ts_q             <= '0;
      state_q          <= IDLE;
      count_q          <= '0;
      stream_q         <= 1'b0;
      kind_q           <= KIND_EXPRESS;
      mcrc_q           <= 1'b0;
      abort_q          <= 1'b0;
      cut_q            <= 1'b0;
      stamp_q          <= 1'b0;
      internal_q       <= 1'b0;
      open_q           <= 1'b0;
      frame_count_q    <= '0;
      fragment_count_q <= '0;
      fragment_bytes_q <= '0;
      txd_q            <= '0;
      tx_en_q          <= 1'b0;
      tx_er_q          <= 1'b0;
      done_valid_o     <= 1'b0;
      done_o           <= '0;
      done_late_o      <= 1'b0;
      fragment_o       <= 1'b0;
      internal_start_o <= 1'b0;
    end else begin
      done_valid_o     <= 1'b0;
      done_late_o      <= 1'b0;
      fragment_o       <= 1'b0;
      internal_start_o <= internal_starting;
      stamp_q          <= 1'b0;
      if (stamp_q) begin
        ts_q[stream_q] <= ts_of(time_i);
      end

      // Holding registers
      for (int stream = 0; stream < 2; stream++) begin
        if (word_valid_i[stream] && word_ready_o[stream]) begin
          word_q[stream]       <= word_i[stream];
          word_valid_q[stream] <= !drain_q[stream];
          if (word_i[stream].sof && !drain_q[stream]) begin
            latest_q[stream] <= latest_i[stream];
            if (stream == 1) begin
              total_q <= preempt_length_i;
            end
            byte_q[stream] <= '0;
          end
          if (drain_q[stream] && word_i[stream].eof) begin
            drain_q[stream] <= 1'b0;
          end
        end else if (consume[stream]) begin
          word_valid_q[stream] <= 1'b0;
        end
      end

      txd_q   <= '0;
      tx_en_q <= 1'b0;
      tx_er_q <= 1'b0;

      unique case (state_q)
        IDLE: begin
          if (starting && start_late) begin
            // Late copy: its words are dropped and it returns a record
            word_valid_q[start_stream] <= 1'b0;
            drain_q[start_stream]      <= 1'b1;
            done_valid_o               <= 1'b1;
            done_late_o                <= 1'b1;
            done_o                     <= '0;
            done_o.preempt             <= start_stream;
          end else if (starting) begin
            state_q    <= IN_PREAMBLE;
            count_q    <= '0;
            stream_q   <= start_stream;
            kind_q     <= start_kind;
            internal_q <= !start_stream && word_q[0].internal && (start_kind == KIND_EXPRESS);
            txd_q      <= PREAMBLE;
            tx_en_q    <= 1'b1;
            if (start_kind == KIND_START) begin
              open_q           <= 1'b1;
              fragment_count_q <= '0;
            end
            if (start_kind == KIND_CONTINUE) begin
              fragment_o <= 1'b1;
            end
          end
        end

        IN_PREAMBLE: begin
          txd_q   <= PREAMBLE;
          tx_en_q <= 1'b1;
          count_q <= count_q + 1'b1;
          if (count_q == 4'(PREAMBLE_BYTES - ((kind_q == KIND_CONTINUE) ? 3 : 2))) begin
            state_q <= DELIMITER;
          end
        end

        DELIMITER: begin
          tx_en_q          <= 1'b1;
          abort_q          <= 1'b0;
          mcrc_q           <= 1'b0;
          fragment_bytes_q <= '0;
          state_q          <= DATA;
          unique case (kind_q)
            KIND_START:    txd_q <= SMD_START[frame_count_q];
            KIND_CONTINUE: txd_q <= SMD_CONTINUE[frame_count_q-2'd1];
            KIND_VERIFY:   txd_q <= SMD_VERIFY;
            KIND_RESPOND:  txd_q <= SMD_RESPOND;
            default:       txd_q <= SMD_EXPRESS;
          endcase
          if (kind_q == KIND_START) begin
            frame_count_q <= frame_count_q + 1'b1;
          end
          if (kind_q == KIND_CONTINUE) begin
            state_q <= FRAGMENT_COUNT;
          end else begin
            length_q[stream_q] <= '0;
            crc_q[stream_q]    <= '1;
          end
          if (kind_q == KIND_VERIFY || kind_q == KIND_RESPOND) begin
            state_q <= PAD;
            mcrc_q  <= 1'b1;
          end
        end

        FRAGMENT_COUNT: begin
          txd_q            <= FRAG_COUNT[fragment_count_q];
          tx_en_q          <= 1'b1;
          fragment_count_q <= fragment_count_q + 1'b1;
          state_q          <= DATA;
        end

        DATA: begin
          tx_en_q <= 1'b1;
          if (!word_valid_q[stream_q]) begin
            // Underrun: the FCS that follows is left uninverted, so it is wrong
            abort_q <= 1'b1;
            state_q <= FCS;
            count_q <= '0;
            tx_er_q <= 1'b1;
          end else begin
            txd_q              <= data_byte;
            crc_q[stream_q]    <= crc_next;
            length_q[stream_q] <= length_q[stream_q] + 1'b1;
            fragment_bytes_q   <= fragment_bytes_q + 1'b1;
            stamp_q            <= (length_q[stream_q] == '0);
            byte_q[stream_q]   <= word_last_byte ? 4'd0 : byte_index + 1'b1;
            if (word_last_byte && word.eof) begin
              state_q <= (length_q[stream_q] + 1'b1 < LEN_W'(MIN_DATA_BYTES)) ? PAD : FCS;
              count_q <= '0;
            end else if (cut_allowed) begin
              state_q <= FCS;
              count_q <= '0;
              mcrc_q  <= 1'b1;
            end
          end
        end

        PAD: begin
          txd_q              <= data_byte;
          tx_en_q            <= 1'b1;
          crc_q[stream_q]    <= crc_next;
          length_q[stream_q] <= length_q[stream_q] + 1'b1;
          if (length_q[stream_q] + 1'b1 == LEN_W'(MIN_DATA_BYTES)) begin
            state_q <= FCS;
            count_q <= '0;
          end
        end

        FCS: begin
          txd_q   <= abort_q ? crc_q[stream_q][8*count_q[1:0]+:8] : fcs_value[8*count_q[1:0]+:8];
          tx_en_q <= 1'b1;
          tx_er_q <= abort_q;
          count_q <= count_q + 1'b1;
          if (count_q == 4'd3) begin
            state_q <= GAP;
            count_q <= '0;
            // A frame ends here unless this was a non-final fragment or a
            // verify or respond mPacket
            if (abort_q || (!mcrc_q && kind_q != KIND_VERIFY && kind_q != KIND_RESPOND)) begin
              done_valid_o     <= 1'b1;
              done_o.sent      <= !abort_q;
              done_o.flushed   <= cut_q || flush_i;
              done_o.preempt   <= stream_q;
              done_o.internal  <= internal_q;
              done_o.octets    <= length_q[stream_q] + LEN_W'(4);
              done_o.egress_ts <= ts_q[stream_q];
              done_o.frag_end  <= (!abort_q && kind_q == KIND_CONTINUE) ? frag_end_of(time_i) :
                  '0;
              if (stream_q) begin
                open_q <= 1'b0;
              end
            end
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
      if (state_q == DATA && !word_valid_q[stream_q]) begin
        drain_q[stream_q] <= !(word_valid_i[stream_q] && word_i[stream_q].eof)
            && !flush_i && !cut_q;
        word_valid_q[stream_q] <= 1'b0;
      end

      // Core-side flush: a suspended preemptable frame is given up
      if (flush_i) begin
        word_valid_q <= '0;
        drain_q      <= '0;
        if (!(in_frame && stream_q)) begin
          open_q <= 1'b0;
        end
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

  // Final fragment below 64 bytes with its FCS
  logic short_final;

  assign short_final = state_q == DATA && stream_q && kind_q == KIND_CONTINUE && word_valid_q[1]
      && word_last_byte && word.eof && fragment_bytes_q + 1'b1 < LEN_W'(MIN_DATA_BYTES);

  `MTN_ASSERT_NEVER(StrayExpressWord, state_q == IDLE && word_valid_q[0] && !word_q[0].sof, clk_i,
                    rst_ni)
  `MTN_ASSERT_NEVER(StrayPreemptWord,
                    state_q == IDLE && !open_q && word_valid_q[1] && !word_q[1].sof, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(WordDuringCut, cut_q && (|word_valid_q), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(ExpressCut, state_q == DATA && mcrc_q && !stream_q, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(ShortFinalFragment, short_final, clk_i, rst_ni)
  `MTN_ASSERT_KNOWN(TxEnableKnown, tx_en_o, clk_i, rst_ni)
  `MTN_COVER(FragmentCut, state_q == DATA && cut_allowed && word_valid_q[1], clk_i, rst_ni)

endmodule
