// XGMII transmit framer with MAC merge: 64-bit columns, starts on lane 0 or 4, deficit idle count.

`include "mtn_assert.svh"

module mtn_xgmii_tx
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
    input  logic                      local_fault_i,      // received, answered with remote fault
    input  logic                      remote_fault_i,     // received, frames held back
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
    output logic          [     63:0] txd_o,
    output logic          [      7:0] txc_o,
    output logic                      done_valid_o,
    output tx_done_t                  done_o,
    output logic                      done_late_o,
    output logic                      fragment_o,         // continuation mPacket started
    output logic                      internal_start_o    // internal frame starts on the wire
);

  localparam logic [7:0] IDLE_CHAR = 8'h07;
  localparam logic [7:0] START_CHAR = 8'hFB;
  localparam logic [7:0] TERMINATE_CHAR = 8'hFD;
  localparam logic [7:0] ERROR_CHAR = 8'hFE;
  localparam logic [7:0] SEQUENCE_CHAR = 8'h9C;
  localparam logic [31:0] REMOTE_FAULT_SET = {8'h02, 8'h00, 8'h00, SEQUENCE_CHAR};
  localparam logic [39:0] PREAMBLE_FIVE = {5{8'h55}};
  localparam int unsigned MIN_DATA_BYTES = MIN_WIRE_BYTES - 4;

  typedef enum logic [1:0] {
    IDLE,
    DATA,
    SPILL  // FCS bytes and terminate that did not fit after the last beat
  } state_e;

  // STREAM STATE
  tx_word_t [1:0] word_q;
  logic [1:0] word_valid_q;
  logic [1:0] half_q;  // next beat is the high half of the word
  logic [1:0] padding_q;  // eof word sent, zero beats up to 60 bytes
  logic [1:0][LEN_W-1:0] length_q;
  logic [LEN_W-1:0] total_q;  // edited length of the preemptable frame
  logic [1:0][31:0] crc_q;
  logic [1:0] drain_q;
  latest_start_t [1:0] latest_q;
  ts_t [1:0] ts_q;

  // WIRE STATE
  state_e state_q;
  logic stream_q;
  kind_e kind_q;
  logic mcrc_q;  // the mPacket on the wire ends with an mCRC
  logic [31:0] fcs_q;
  logic [3:0] spill_q;  // bytes of the last beat, when the FCS spilled
  logic shift_q;  // mPacket placed four lanes later
  logic next_shift_q;
  logic [1:0] deficit_q;
  logic [1:0] gap_q;  // idle columns still owed
  logic [31:0] upper_data_q;  // lanes 4..7 of the previous aligned column
  logic [3:0] upper_control_q;
  logic cut_q;  // frame on the wire when a flush came, no record
  logic stamp_q;
  logic internal_q;
  logic open_q;  // preemptable frame sent as mPackets, not yet ended
  logic [1:0] frame_count_q;
  logic [1:0] fragment_count_q;
  logic [LEN_W-1:0] fragment_bytes_q;
  logic [63:0] txd_q;
  logic [7:0] txc_q;

  // BEAT SOURCE
  // A beat is eight bytes except the last one of the frame. Padding fills
  // the rest of a short final data beat, so padding never misaligns a beat.
  // The lane and origin bits of a word are known from the stream.
  // verilator lint_off UNUSEDSIGNAL
  tx_word_t word;
  // verilator lint_on UNUSEDSIGNAL
  logic half;
  logic padding;
  logic [LEN_W-1:0] length;
  logic [4:0] word_bytes;
  logic [3:0] data_count;
  logic beat_available;
  logic [63:0] beat_data;
  logic [3:0] beat_count;
  logic beat_last;
  logic beat_ends_word;
  logic [LEN_W-1:0] pad_room;

  assign word       = word_q[stream_q];
  assign half       = half_q[stream_q];
  assign padding    = padding_q[stream_q];
  assign length     = length_q[stream_q];
  assign word_bytes = word.eof ? 5'(word.last_bytes) + 5'd1 : 5'd16;
  assign pad_room   = (length < LEN_W'(MIN_DATA_BYTES)) ? LEN_W'(MIN_DATA_BYTES) - length : '0;

  always_comb begin
    beat_data      = '0;
    beat_ends_word = 1'b0;
    data_count     = 4'd0;
    if (padding) begin
      beat_available = 1'b1;
    end else begin
      beat_available = word_valid_q[stream_q];
      if (!half) begin
        data_count     = (word_bytes > 5'd8) ? 4'd8 : 4'(word_bytes);
        beat_ends_word = (word_bytes <= 5'd8);
        beat_data      = word.data[63:0];
      end else begin
        data_count     = 4'(word_bytes - 5'd8);
        beat_ends_word = 1'b1;
        beat_data      = word.data[127:64];
      end
      for (int lane = 0; lane < 8; lane++) begin
        if (4'(lane) >= data_count) begin
          beat_data[8*lane+:8] = 8'h00;
        end
      end
    end

    if (pad_room > LEN_W'(data_count)) begin
      beat_count = (pad_room > LEN_W'(8)) ? 4'd8 : 4'(pad_room);
    end else begin
      beat_count = data_count;
    end
    beat_last = (padding || (beat_ends_word && word.eof))
        && (length + LEN_W'(beat_count) >= LEN_W'(MIN_DATA_BYTES));
  end

  logic [31:0] crc_next;

  mtn_crc32_d64 u_crc (
      .crc_i  (crc_q[stream_q]),
      .data_i (beat_data),
      .bytes_i(beat_count),
      .crc_o  (crc_next)
  );

  // NEXT MPACKET
  // Express frames go first, then the rest of a suspended preemptable frame,
  // then respond and verify, then a new preemptable frame. A hold keeps the
  // preemptable MAC from starting or resuming.
  logic line_free;
  logic express_waiting;
  logic starting;
  logic launch;
  kind_e start_kind;
  logic start_stream;
  logic start_late;
  logic [1:0] late;

  // Both streams are checked at once, so the stream choice only selects
  assign late[0] = is_late(latest_q[0], time_i, generation_i);
  assign late[1] = is_late(latest_q[1], time_i, generation_i);

  assign line_free = (state_q == IDLE) && (gap_q == '0) && !local_fault_i && !remote_fault_i
      && !flush_i && !cut_q;
  assign express_waiting = word_valid_q[0] && word_q[0].sof && !drain_q[0]
      && (word_q[0].internal || start_allowed_i);

  always_comb begin
    starting     = 1'b0;
    start_kind   = KIND_EXPRESS;
    start_stream = 1'b0;
    if (line_free) begin
      if (express_waiting) begin
        starting = 1'b1;
      end else if (respond_request_i) begin
        starting   = 1'b1;
        start_kind = KIND_RESPOND;
      end else if (verify_request_i && !open_q) begin
        starting   = 1'b1;
        start_kind = KIND_VERIFY;
      end else if (open_q && !hold_i && word_valid_q[1]) begin
        starting     = 1'b1;
        start_kind   = KIND_CONTINUE;
        start_stream = 1'b1;
      end else if (!open_q && word_valid_q[1] && word_q[1].sof && !drain_q[1] && start_allowed_i
                   && !hold_i) begin
        starting     = 1'b1;
        start_kind   = active_i ? KIND_START : KIND_EXPRESS;
        start_stream = 1'b1;
      end
    end
    start_late = starting && (start_kind == KIND_EXPRESS || start_kind == KIND_START)
        && (start_stream ? late[1] : late[0]);
  end

  assign launch          = starting && !start_late;
  assign verify_taken_o  = starting && (start_kind == KIND_VERIFY);
  assign respond_taken_o = starting && (start_kind == KIND_RESPOND);

  // PAUSE frames are the only internal express frames
  logic internal_starting;

  assign internal_starting = launch && !start_stream && (start_kind == KIND_EXPRESS)
      && word_q[0].internal;

  // A fragment may end after a full beat when it holds the minimum and what
  // is left still makes a final fragment of 64 bytes with its FCS.
  logic cut_now;
  logic [LEN_W-1:0] min_data;

  assign min_data = LEN_W'(min_fragment_data(add_frag_size_i));
  assign cut_now = (state_q == DATA) && open_q && stream_q && active_i
      && (express_waiting || hold_i) && word_valid_q[1] && !padding && !beat_last
      && (beat_count == 4'd8)
      && (fragment_bytes_q + LEN_W'(8) >= min_data)
      && (total_q - length_q[1] >= LEN_W'(MIN_DATA_BYTES + 8));

  // START COLUMN
  logic [63:0] start_column;

  always_comb begin
    unique case (start_kind)
      KIND_START: start_column = {SMD_START[frame_count_q], 8'h55, PREAMBLE_FIVE, START_CHAR};
      KIND_CONTINUE:
      start_column = {
        FRAG_COUNT[fragment_count_q], SMD_CONTINUE[frame_count_q-2'd1], PREAMBLE_FIVE, START_CHAR
      };
      KIND_VERIFY: start_column = {SMD_VERIFY, 8'h55, PREAMBLE_FIVE, START_CHAR};
      KIND_RESPOND: start_column = {SMD_RESPOND, 8'h55, PREAMBLE_FIVE, START_CHAR};
      default: start_column = {SMD_EXPRESS, 8'h55, PREAMBLE_FIVE, START_CHAR};
    endcase
  end

  // COLUMN
  function automatic logic [7:0] fcs_byte(logic [31:0] fcs, logic [1:0] index);
    return fcs[8*index+:8];
  endfunction

  logic [63:0] column_data;
  logic [ 7:0] column_control;
  logic        underrun;
  logic [ 1:0] consume_word;
  logic        terminate;  // the terminate character is in this column
  logic [ 2:0] terminate_lane;
  logic [31:0] fcs_now;

  assign underrun = (state_q == DATA) && !beat_available;
  assign fcs_now  = (mcrc_q || cut_now) ? (~crc_next ^ MCRC_MASK) : ~crc_next;

  always_comb begin
    consume_word = '0;
    consume_word[stream_q] = (state_q == DATA) && !padding && word_valid_q[stream_q]
        && beat_ends_word;
  end

  always_comb begin
    column_data    = {8{IDLE_CHAR}};
    column_control = 8'hFF;
    terminate      = 1'b0;
    terminate_lane = '0;

    unique case (state_q)
      IDLE: begin
        if (launch) begin
          column_data    = start_column;
          column_control = 8'h01;
        end else if (local_fault_i) begin
          column_data = {REMOTE_FAULT_SET, REMOTE_FAULT_SET};
          column_control = 8'h11;
        end
      end

      DATA: begin
        if (underrun) begin
          column_data[7:0]  = ERROR_CHAR;
          column_data[15:8] = TERMINATE_CHAR;
          terminate         = 1'b1;
          terminate_lane    = 3'd1;
        end else begin
          for (int lane = 0; lane < 8; lane++) begin
            if (4'(lane) < beat_count) begin
              column_data[8*lane+:8] = beat_data[8*lane+:8];
              column_control[lane]   = 1'b0;
            end else if (beat_last && 4'(lane) < beat_count + 4'd4) begin
              column_data[8*lane+:8] = fcs_byte(fcs_now, 2'(4'(lane) - beat_count));
              column_control[lane]   = 1'b0;
            end else if (beat_last && 4'(lane) == beat_count + 4'd4) begin
              column_data[8*lane+:8] = TERMINATE_CHAR;
            end
          end
          if (beat_last && beat_count < 4'd4) begin
            terminate      = 1'b1;
            terminate_lane = 3'(beat_count + 4'd4);
          end
        end
      end

      SPILL: begin
        for (int lane = 0; lane < 8; lane++) begin
          if (4'(lane) + 4'd4 < spill_q) begin
            column_data[8*lane+:8] = fcs_byte(fcs_q, 2'(4'(lane) + 4'd8 - spill_q));
            column_control[lane]   = 1'b0;
          end else if (4'(lane) + 4'd4 == spill_q) begin
            column_data[8*lane+:8] = TERMINATE_CHAR;
          end
        end
        terminate      = 1'b1;
        terminate_lane = 3'(spill_q - 4'd4);
      end

      default: ;
    endcase
  end

  // DEFICIT IDLE COUNT
  // The gap after a terminate is 12 bytes, shortened by up to three to reach
  // lane 0 or 4 while the deficit allows, and lengthened otherwise.
  logic [4:0] gap_end;  // next start, in bytes from lane 0 of the terminate column
  logic [1:0] deficit_next;
  logic [1:0] misalign;

  always_comb begin
    logic [4:0] nominal;
    nominal  = 5'(terminate_lane) + (shift_q ? 5'd4 : 5'd0) + 5'(MIN_GAP_BYTES);
    misalign = nominal[1:0];
    if (misalign == 2'd0) begin
      gap_end      = nominal;
      deficit_next = deficit_q;
    end else if (3'(deficit_q) + 3'(misalign) <= 3'd3) begin
      gap_end      = nominal - 5'(misalign);
      deficit_next = deficit_q + misalign;
    end else begin
      // The two-bit sum wraps to deficit + misalign - 4
      gap_end      = nominal + 5'd4 - 5'(misalign);
      deficit_next = deficit_q + misalign;
    end
  end

  // OUTPUT
  logic        shift_now;
  logic [63:0] out_data;
  logic [ 7:0] out_control;
  logic [ 1:0] underrun_stream;

  assign shift_now = launch ? next_shift_q : shift_q;
  assign out_data = shift_now ? {column_data[31:0], upper_data_q} : column_data;
  assign out_control = shift_now ? {column_control[3:0], upper_control_q} : column_control;

  always_comb begin
    underrun_stream = '0;
    underrun_stream[stream_q] = underrun;
  end

  // A flush empties the holding registers, and the frame on the wire then
  // takes no word until it has ended as an underrun.
  for (genvar stream = 0; stream < 2; stream++) begin : g_ready
    assign word_ready_o[stream] = (!word_valid_q[stream] || consume_word[stream]
        || drain_q[stream] || underrun_stream[stream]) && !flush_i && !cut_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q           <= '0;
      word_valid_q     <= '0;
      half_q           <= '0;
      padding_q        <= '0;
      length_q         <= '0;
      total_q          <= '0;
      crc_q            <= '1;
      drain_q          <= '0;
      latest_q         <= '0;
      ts_q             <= '0;
      state_q          <= IDLE;
      stream_q         <= 1'b0;
      kind_q           <= KIND_EXPRESS;
      mcrc_q           <= 1'b0;
      fcs_q            <= '0;
      spill_q          <= '0;
      shift_q          <= 1'b0;
      next_shift_q     <= 1'b0;
      deficit_q        <= '0;
      gap_q            <= '0;
      upper_data_q     <= {4{IDLE_CHAR}};
      upper_control_q  <= 4'hF;
      cut_q            <= 1'b0;
      stamp_q          <= 1'b0;
      internal_q       <= 1'b0;
      open_q           <= 1'b0;
      frame_count_q    <= '0;
      fragment_count_q <= '0;
      fragment_bytes_q <= '0;
      txd_q            <= {8{IDLE_CHAR}};
      txc_q            <= 8'hFF;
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
      txd_q            <= out_data;
      txc_q            <= out_control;
      upper_data_q     <= column_data[63:32];
      upper_control_q  <= column_control[7:4];
      if (stamp_q) begin
        ts_q[stream_q] <= ts_of(time_i);
      end

      // Holding registers
      for (int stream = 0; stream < 2; stream++) begin
        if (word_valid_i[stream] && word_ready_o[stream]) begin
          word_q[stream] <= word_i[stream];
          word_valid_q[stream] <= !drain_q[stream]
              && !(underrun_stream[stream] && !word_i[stream].sof);
          if (word_i[stream].sof && !drain_q[stream]) begin
            latest_q[stream] <= latest_i[stream];
            if (stream == 1) begin
              total_q <= preempt_length_i;
            end
          end
          if ((drain_q[stream] || underrun_stream[stream]) && word_i[stream].eof) begin
            drain_q[stream] <= 1'b0;
          end
        end else if (consume_word[stream]) begin
          word_valid_q[stream] <= 1'b0;
        end
        if (underrun_stream[stream] && !(word_valid_i[stream] && word_i[stream].eof) && !flush_i
            && !cut_q) begin
          drain_q[stream] <= 1'b1;
        end
      end

      // Core-side flush: a suspended preemptable frame is given up
      if (flush_i) begin
        word_valid_q <= '0;
        drain_q      <= '0;
        if (!(state_q != IDLE && stream_q)) begin
          open_q <= 1'b0;
        end
      end
      if (flush_i && (state_q != IDLE)) begin
        cut_q <= 1'b1;
      end else if (state_q == IDLE) begin
        cut_q <= 1'b0;
      end

      unique case (state_q)
        IDLE: begin
          if (gap_q != '0) begin
            gap_q <= gap_q - 1'b1;
          end
          if (starting && start_late) begin
            // Late copy: its words are dropped and it returns a record
            word_valid_q[start_stream] <= 1'b0;
            drain_q[start_stream]      <= 1'b1;
            done_valid_o               <= 1'b1;
            done_late_o                <= 1'b1;
            done_o                     <= '0;
            done_o.preempt             <= start_stream;
          end else if (starting) begin
            state_q          <= DATA;
            shift_q          <= next_shift_q;
            stream_q         <= start_stream;
            kind_q           <= start_kind;
            mcrc_q           <= (start_kind == KIND_VERIFY) || (start_kind == KIND_RESPOND);
            fragment_bytes_q <= '0;
            internal_q       <= !start_stream && word_q[0].internal && (start_kind == KIND_EXPRESS);
            if (start_kind != KIND_CONTINUE) begin
              half_q[start_stream] <= 1'b0;
              padding_q[start_stream] <= (start_kind == KIND_VERIFY)
                  || (start_kind == KIND_RESPOND);
              length_q[start_stream] <= '0;
              crc_q[start_stream] <= '1;
            end
            if (start_kind == KIND_START) begin
              open_q           <= 1'b1;
              frame_count_q    <= frame_count_q + 1'b1;
              fragment_count_q <= '0;
            end
            if (start_kind == KIND_CONTINUE) begin
              fragment_o       <= 1'b1;
              fragment_count_q <= fragment_count_q + 1'b1;
            end
          end
        end

        DATA: begin
          if (!underrun) begin
            crc_q[stream_q]    <= crc_next;
            length_q[stream_q] <= length + LEN_W'(beat_count);
            fragment_bytes_q   <= fragment_bytes_q + LEN_W'(beat_count);
            stamp_q            <= (length == '0);
            half_q[stream_q]   <= !half && !beat_ends_word;
            if (consume_word[stream_q] && word.eof) begin
              padding_q[stream_q] <= 1'b1;
            end
            if ((beat_last && beat_count >= 4'd4) || cut_now) begin
              state_q <= SPILL;
              spill_q <= beat_count;
              fcs_q   <= fcs_now;
            end
            if (cut_now) begin
              mcrc_q <= 1'b1;
            end
          end
        end

        SPILL: ;

        default: state_q <= IDLE;
      endcase

      if (terminate) begin
        state_q      <= IDLE;
        gap_q        <= 2'((gap_end >> 3) - 5'd1);
        next_shift_q <= gap_end[2];
        deficit_q    <= deficit_next;
        if (underrun || !mcrc_q) begin
          done_valid_o <= 1'b1;
          done_o.sent <= !underrun;
          done_o.flushed <= cut_q || flush_i;
          done_o.preempt <= stream_q;
          done_o.internal <= internal_q;
          done_o.octets    <= length + LEN_W'(4)
              + ((state_q == DATA && !underrun) ? LEN_W'(beat_count) : '0);
          done_o.egress_ts <= ts_q[stream_q];
          done_o.frag_end <= (!underrun && kind_q == KIND_CONTINUE) ? frag_end_of(time_i) : '0;
          if (stream_q) begin
            open_q <= 1'b0;
          end
        end
      end
    end
  end

  assign txd_o = txd_q;
  assign txc_o = txc_q;

  // Final fragment below 64 bytes with its FCS
  logic short_final;

  assign short_final = terminate && !underrun && !mcrc_q && stream_q && kind_q == KIND_CONTINUE
      && fragment_bytes_q + ((state_q == DATA) ? LEN_W'(beat_count) : '0)
      < LEN_W'(MIN_DATA_BYTES);

  `MTN_ASSERT_NEVER(StrayExpressWord,
                    state_q == IDLE && word_valid_q[0] && !word_q[0].sof && !drain_q[0], clk_i,
                    rst_ni)
  `MTN_ASSERT_NEVER(ShortBeatInside,
                    state_q == DATA && !underrun && !beat_last && beat_count != 4'd8, clk_i, rst_ni)
  `MTN_ASSERT(GapAtLeastNine,
              !terminate || gap_end >= 5'(terminate_lane) + (shift_q ? 5'd4 : 5'd0) + 5'd9, clk_i,
              rst_ni)
  `MTN_ASSERT_KNOWN(ControlKnown, txc_o, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(WordDuringCut, cut_q && (|word_valid_q), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(ShortFinalFragment, short_final, clk_i, rst_ni)
  `MTN_COVER(FragmentCut, cut_now, clk_i, rst_ni)

endmodule
