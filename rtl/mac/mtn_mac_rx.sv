// MAC receive: FCS check, PAUSE decode, MAC merge and packing into rx lane words.

`include "mtn_assert.svh"

module mtn_mac_rx
  import mtn_pkg::*;
  import mtn_mac_pkg::*;
#(
    parameter int unsigned BYTES = 1,  // bytes per beat, 1 or 8
    parameter int unsigned FIFO_DEPTH = 16,
    localparam int unsigned SPACE_W = $clog2(FIFO_DEPTH) + 1
) (
    input  logic                          clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input  logic                          rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  rx_config_t                    config_i,
    input  logic                          core_ready_i,      // synchronized
    // decoder
    input  logic                          start_i,
    input  smd_t                          start_smd_i,
    input  ts_t                           start_ts_i,
    input  logic                          beat_valid_i,
    input  logic          [  8*BYTES-1:0] beat_data_i,
    input  logic          [          3:0] beat_bytes_i,
    input  logic                          end_i,
    input  logic                          end_error_i,
    input  logic                          smd_error_i,       // unknown delimiter
    // express rx lane FIFO
    output logic                          lane_valid_o,
    output lane_word_t                    lane_word_o,
    input  logic                          lane_ready_i,
    input  logic          [  SPACE_W-1:0] lane_space_i,
    input  logic                          lane_active_i,
    // preemptable rx lane FIFO
    output logic                          preempt_valid_o,
    output lane_word_t                    preempt_word_o,
    input  logic                          preempt_ready_i,
    input  logic          [  SPACE_W-1:0] preempt_space_i,
    input  logic                          preempt_active_i,
    // frames ended per lane (express, preemptable), for the lanes' counts
    output logic          [          1:0] lane_ended_o,
    output logic          [          1:0] lane_unended_o,    // ended, then dropped
    // verify and respond mPackets received, one-cycle pulses
    output mm_rx_verify_t                 verify_o,
    // PAUSE received and honoured
    output logic                          pause_valid_o,
    output logic          [         15:0] pause_quanta_o,
    // counter events
    output logic          [RX_EVENTS-1:0] events_o,
    output logic          [         15:0] octets_o
);

  localparam logic [31:0] CRC_RESIDUE = 32'hDEBB_20E3;
  localparam int unsigned HOLD_DEPTH = 8;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned STREAM_BYTES = 65;  // first length that cannot be a runt
  localparam int unsigned MAX_STORED = MAX_LENGTH_LIMIT;  // with FCS

  // FRAME END RECORD
  typedef struct packed {
    logic               drop;        // never written (core not ready)
    logic               deliver;     // good and not consumed
    logic               error;
    logic [COUNT_W-1:0] words;       // words held for the frame, FCS word included
    logic [COUNT_W-1:0] last_index;
    logic [3:0]         last_bytes;
    logic [LEN_W-1:0]   length;      // without FCS
    ts_t                ts;
    logic               eof_due;     // counted as ended, last word still held
  } frame_end_t;

  // FRAME STATE
  logic [COUNT_W-1:0] received_q;  // bytes with FCS, saturating
  logic [COUNT_W-1:0] received_d;
  logic [COUNT_W-1:0] words_q;
  logic [       31:0] crc_q;
  logic [       31:0] crc_next;
  logic [      127:0] word_q;
  logic [      127:0] word_d;
  logic [        3:0] offset_q;
  logic               in_frame_q;
  logic               drop_q;  // frame started while the core was not ready
  logic               pause_q;  // PAUSE header seen in word 0
  logic [       15:0] quanta_q;
  ts_t                ts_q;
  logic               word_done;
  logic               hold_push;
  logic [      127:0] hold_push_data;
  logic               flush;  // lane FIFO out of service

  assign flush = !lane_active_i;

  // EXPRESS PACKETS
  // Only packets with an SFD (SMD-E) take the express path below. The MAC
  // merge receive sees every packet and takes the others.
  logic express_q;
  logic express_now;
  logic express_start;
  logic express_beat;
  logic express_end;

  assign express_now   = start_i ? (start_smd_i.kind == MPACKET_EXPRESS) : express_q;
  assign express_start = start_i && express_now;
  assign express_beat  = beat_valid_i && express_now;
  assign express_end   = end_i && express_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      express_q <= 1'b0;
    end else if (start_i) begin
      express_q <= express_now;
    end
  end

  // CRC over every byte, FCS included
  if (BYTES == 1) begin : g_crc8
    mtn_crc32_d8 u_crc (
        .crc_i (crc_q),
        .data_i(beat_data_i),
        .crc_o (crc_next)
    );
  end else begin : g_crc64
    mtn_crc32_d64 u_crc (
        .crc_i  (crc_q),
        .data_i (beat_data_i),
        .bytes_i(beat_bytes_i),
        .crc_o  (crc_next)
    );
  end

  // Packing: beats are full and aligned except the last one
  always_comb begin
    word_d = word_q;
    word_d[8*offset_q+:8*BYTES] = beat_data_i;
    received_d = received_q;
    if (express_beat) begin
      received_d = (received_q > COUNT_W'('1) - COUNT_W'(beat_bytes_i)) ? '1
                 : received_q + COUNT_W'(beat_bytes_i);
    end
  end

  assign word_done = express_beat && (offset_q + beat_bytes_i == 5'd16);

  logic pause_header;

  assign pause_header = (word_d[47:0] == wire_order48(
      PAUSE_ADDRESS
  )) && (word_d[111:96] == wire_order16(
      MAC_CONTROL_TYPE
  )) && (word_d[127:112] == wire_order16(
      PAUSE_OPCODE
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      received_q <= '0;
      words_q    <= '0;
      crc_q      <= '1;
      word_q     <= '0;
      offset_q   <= '0;
      in_frame_q <= 1'b0;
      drop_q     <= 1'b0;
      pause_q    <= 1'b0;
      quanta_q   <= '0;
      ts_q       <= '0;
    end else begin
      if (express_start) begin
        in_frame_q <= 1'b1;
        drop_q     <= !core_ready_i || !lane_active_i;
        pause_q    <= 1'b0;
        ts_q       <= start_ts_i;
      end else if (flush) begin
        // A flush in mid-frame takes the held words, so the rest is dropped
        drop_q <= 1'b1;
      end
      if (express_beat) begin
        received_q <= received_d;
        crc_q      <= crc_next;
        word_q     <= word_d;
        offset_q   <= word_done ? 4'd0 : offset_q + beat_bytes_i;
        if (word_done) begin
          words_q <= words_q + 1'b1;
          if (words_q == '0) begin
            pause_q <= pause_header;
          end
          if (words_q == COUNT_W'(1)) begin
            quanta_q <= {word_d[7:0], word_d[15:8]};
          end
        end
      end
      if (express_end) begin
        in_frame_q <= 1'b0;
        received_q <= '0;
        words_q    <= '0;
        crc_q      <= '1;
        offset_q   <= '0;
      end
    end
  end

  logic [COUNT_W-1:0] frame_bytes;
  logic               partial_word;

  assign frame_bytes = received_d;
  assign partial_word = !word_done && (express_beat ? (offset_q + beat_bytes_i != 5'd0)
                                                    : (offset_q != 4'd0));

  assign hold_push = !drop_q && in_frame_q && (word_done || (express_end && partial_word));
  assign hold_push_data = word_d;

  // END CLASSIFICATION
  logic       crc_good;
  logic       runt;
  logic       oversize;
  logic       symbol;
  logic       good;
  frame_end_t frame_end;
  logic       frame_end_push;

  assign crc_good = ((express_beat ? crc_next : crc_q) == CRC_RESIDUE);
  assign runt = (frame_bytes < COUNT_W'(MIN_WIRE_BYTES));
  assign oversize = (frame_bytes > COUNT_W'(config_i.max_length))
      || (frame_bytes > COUNT_W'(MAX_STORED));
  assign symbol = end_error_i;
  assign good = !symbol && !runt && !oversize && crc_good;

  // An oversize frame that ends before the live cut stops at the last word
  // that starts inside the maximum length, so it never passes 128 words.
  logic [COUNT_W-1:0] last_index;
  logic [COUNT_W-1:0] limit_index;

  assign last_index  = (frame_bytes - COUNT_W'(5)) >> 4;
  assign limit_index = (COUNT_W'(config_i.max_length) - COUNT_W'(1)) >> 4;

  always_comb begin
    frame_end            = '0;
    frame_end.drop       = drop_q;
    frame_end.deliver    = good && !drop_q && !pause_q;
    frame_end.error      = !good;
    frame_end.words      = drop_q ? '0 : words_q + COUNT_W'(word_done || partial_word);
    frame_end.last_index = last_index;
    frame_end.last_bytes = 4'(frame_bytes - COUNT_W'(5));
    frame_end.length     = LEN_W'(frame_bytes - COUNT_W'(4));
    frame_end.ts         = ts_q;
    if (oversize && (last_index > limit_index)) begin
      frame_end.last_index = limit_index;
      frame_end.length     = LEN_W'((limit_index + 1'b1) << 4);
    end
  end

  assign frame_end_push = express_end && in_frame_q;

  frame_end_t end_record;
  logic       end_eof_due;

  always_comb begin
    end_record         = frame_end;
    end_record.eof_due = end_eof_due;
  end

  // Frame counters
  logic                 overflow_event;
  logic [RX_EVENTS-1:0] express_events;
  logic [         15:0] express_octets;

  always_comb begin
    express_events = '0;
    if (frame_end_push) begin
      if (drop_q) begin
        express_events[RX_EV_NOT_READY] = 1'b1;
      end else if (symbol) begin
        express_events[RX_EV_SYMBOL] = 1'b1;
      end else if (runt) begin
        express_events[RX_EV_RUNT] = 1'b1;
      end else if (oversize) begin
        express_events[RX_EV_OVERSIZE] = 1'b1;
      end else if (!crc_good) begin
        express_events[RX_EV_FCS] = 1'b1;
      end else begin
        express_events[RX_EV_GOOD]  = 1'b1;
        express_events[RX_EV_PAUSE] = pause_q;
      end
    end
    express_events[RX_EV_OVERFLOW] = overflow_event;
  end

  assign express_octets = express_events[RX_EV_GOOD] ? frame_bytes : '0;

  assign pause_valid_o  = frame_end_push && good && !drop_q && pause_q && config_i.pause_enable;
  assign pause_quanta_o = quanta_q;

  // MAC MERGE RECEIVE
  logic [RX_EVENTS-1:0] merge_events;
  logic [         15:0] merge_octets;
  logic                 overflow_late_q;  // lane 1 overflow that met a lane 0 one

  mtn_mm_rx #(
      .BYTES     (BYTES),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_merge (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .max_length_i (config_i.max_length),
      .core_ready_i (core_ready_i),
      .start_i      (start_i),
      .start_smd_i  (start_smd_i),
      .start_ts_i   (start_ts_i),
      .beat_valid_i (beat_valid_i),
      .beat_data_i  (beat_data_i),
      .beat_bytes_i (beat_bytes_i),
      .end_i        (end_i),
      .end_error_i  (end_error_i),
      .lane_valid_o (preempt_valid_o),
      .lane_word_o  (preempt_word_o),
      .lane_ready_i (preempt_ready_i),
      .lane_space_i (preempt_space_i),
      .lane_active_i(preempt_active_i),
      .verify_o     (verify_o),
      .lane_ended_o (lane_ended_o[1]),
      .events_o     (merge_events),
      .octets_o     (merge_octets)
  );

  // Frame ends of the two paths never meet, since packets arrive one after
  // the other. Only the lane writers can overflow in one cycle, and then the
  // lane 1 count goes a cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_late_q <= 1'b0;
    end else begin
      overflow_late_q <= express_events[RX_EV_OVERFLOW] && merge_events[RX_EV_OVERFLOW];
    end
  end

  always_comb begin
    events_o = express_events | merge_events;
    events_o[RX_EV_OVERFLOW] = express_events[RX_EV_OVERFLOW] || merge_events[RX_EV_OVERFLOW]
        || overflow_late_q;
    events_o[RX_EV_SMD_ERROR] = merge_events[RX_EV_SMD_ERROR] || smd_error_i;
  end

  assign octets_o = express_octets | merge_octets;

  `MTN_ASSERT_NEVER(EndsMeet,
                    (express_events & merge_events & ~(RX_EVENTS'(1) << RX_EV_OVERFLOW)) != '0,
                    clk_i, rst_ni)
  `MTN_ASSERT_NEVER(SmdErrorsMeet, merge_events[RX_EV_SMD_ERROR] && smd_error_i, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(
      OverflowTwice,
      overflow_late_q && express_events[RX_EV_OVERFLOW] && merge_events[RX_EV_OVERFLOW], clk_i,
      rst_ni)

  // HOLD BUFFERS
  // Words wait here until the frame can no longer be a runt, and each word
  // until the bytes after it show that it is neither the last data word nor
  // holds an FCS byte (16n + 21 bytes received for word n). The last word
  // goes out only with the end record, which carries its eof status.
  logic                              hold_valid;
  logic                              hold_pop;
  logic       [               127:0] hold_word;
  logic                              hold_ready;
  logic                              end_valid;
  logic                              end_pop;
  frame_end_t                        end_head;
  logic                              end_ready;
  logic       [$clog2(HOLD_DEPTH):0] hold_count;
  logic       [                 2:0] end_count;

  mtn_sync_fifo #(
      .WIDTH(128),
      .DEPTH(HOLD_DEPTH)
  ) u_hold (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush),
      .wr_valid_i(hold_push && !flush),
      .wr_data_i (hold_push_data),
      .wr_ready_o(hold_ready),
      .rd_valid_o(hold_valid),
      .rd_data_o (hold_word),
      .rd_ready_i(hold_pop),
      .count_o   (hold_count)
  );

  mtn_sync_fifo #(
      .WIDTH($bits(frame_end_t)),
      .DEPTH(4)
  ) u_ends (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush),
      .wr_valid_i(frame_end_push && !flush),
      .wr_data_i (end_record),
      .wr_ready_o(end_ready),
      .rd_valid_o(end_valid),
      .rd_data_o (end_head),
      .rd_ready_i(end_pop),
      .count_o   (end_count)
  );

  // WRITE ENGINE
  // The engine works on the oldest frame with words held: an ended frame
  // from the end FIFO, or else the frame still being received.
  typedef enum logic [1:0] {
    WAIT,
    STREAM,
    DISCARD
  } write_mode_e;

  write_mode_e               mode_q;
  write_mode_e               mode_d;
  logic        [COUNT_W-1:0] index_q;
  logic        [COUNT_W-1:0] index_d;
  logic                      room_for_word;
  logic                      live_ready;  // live frame word may be written
  logic                      live_cut;

  assign room_for_word = lane_ready_i && (lane_space_i >= SPACE_W'(2));
  assign live_ready = (received_q >= (index_q << 4) + COUNT_W'(21));
  assign live_cut = (received_q > COUNT_W'(config_i.max_length))
      || (received_q > COUNT_W'(MAX_STORED));

  always_comb begin
    mode_d           = mode_q;
    index_d          = index_q;
    hold_pop         = 1'b0;
    end_pop          = 1'b0;
    lane_valid_o     = 1'b0;
    lane_word_o      = '0;
    overflow_event   = 1'b0;

    lane_word_o.data = hold_word;
    lane_word_o.sof  = (index_q == '0);
    lane_word_o.side = 64'(end_valid ? end_head.ts : ts_q);

    if (end_valid) begin
      if (index_q == end_head.words) begin
        end_pop = 1'b1;
        mode_d  = WAIT;
        index_d = '0;
      end else if (hold_valid) begin
        hold_pop = 1'b1;
        index_d  = index_q + 1'b1;
        if (index_q > end_head.last_index || end_head.drop) begin
          mode_d = DISCARD;
        end else begin
          unique case (mode_q)
            WAIT: begin
              if (!end_head.deliver) begin
                mode_d = DISCARD;
              end else if (room_for_word) begin
                lane_valid_o = 1'b1;
                mode_d       = STREAM;
              end else begin
                mode_d         = DISCARD;
                overflow_event = 1'b1;
              end
            end
            STREAM: begin
              lane_valid_o = 1'b1;
              if (index_q == end_head.last_index) begin
                lane_word_o.eof        = 1'b1;
                lane_word_o.last_bytes = end_head.last_bytes;
                lane_word_o.side       = 64'({end_head.error, end_head.length});
                mode_d                 = DISCARD;
              end else if (!room_for_word) begin
                lane_word_o.eof  = 1'b1;
                lane_word_o.side = 64'({1'b1, LEN_W'(index_d << 4)});
                mode_d           = DISCARD;
                overflow_event   = 1'b1;
              end
            end
            default: ;
          endcase
        end
      end
    end else if (hold_valid) begin
      unique case (mode_q)
        WAIT: begin
          if (drop_q || pause_q) begin
            hold_pop = 1'b1;
            index_d  = index_q + 1'b1;
            mode_d   = DISCARD;
          end else if (received_q >= COUNT_W'(STREAM_BYTES)) begin
            hold_pop = 1'b1;
            index_d  = index_q + 1'b1;
            if (room_for_word) begin
              lane_valid_o = 1'b1;
              mode_d       = STREAM;
            end else begin
              mode_d         = DISCARD;
              overflow_event = 1'b1;
            end
          end
        end
        STREAM: begin
          if (live_cut || (live_ready && !room_for_word)) begin
            hold_pop         = 1'b1;
            index_d          = index_q + 1'b1;
            lane_valid_o     = 1'b1;
            lane_word_o.eof  = 1'b1;
            lane_word_o.side = 64'({1'b1, LEN_W'(index_d << 4)});
            mode_d           = DISCARD;
            overflow_event   = !live_cut;
          end else if (live_ready) begin
            hold_pop     = 1'b1;
            index_d      = index_q + 1'b1;
            lane_valid_o = 1'b1;
          end
        end
        default: begin
          hold_pop = 1'b1;
          index_d  = index_q + 1'b1;
        end
      endcase
    end

    if (flush) begin
      lane_valid_o   = 1'b0;
      overflow_event = 1'b0;
      mode_d         = WAIT;
      index_d        = '0;
    end
  end

  // A frame is open in the lane FIFO from its sof word to its eof word
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q  <= WAIT;
      index_q <= '0;
      open_q  <= 1'b0;
    end else begin
      mode_q  <= mode_d;
      index_q <= index_d;
      if (flush) begin
        open_q <= 1'b0;
      end else if (lane_valid_o) begin
        open_q <= !lane_word_o.eof;
      end
    end
  end

  // ENDED FRAMES
  // The lane counts a frame as ended in the cycle that it is counted here,
  // even while its last word is still held, so that an rx reset never loses
  // a counted frame without the lane giving it as lost. A frame that then
  // finds no room for its first word takes that back. A flush does not: it
  // comes with a core reset, which clears the lane's count, and a frame
  // counted after that clear was lost in the flush.
  write_mode_e live_mode;  // mode that the live frame's end record will find
  logic        head_open;
  logic        head_settles;
  logic        head_settled_q;
  logic        head_eof;

  assign live_mode = end_valid ? WAIT : mode_d;
  assign end_eof_due = frame_end_push && !flush && !drop_q
      && ((live_mode == STREAM) || ((live_mode == WAIT) && frame_end.deliver));

  assign head_open = end_valid && end_head.eof_due && !head_settled_q;
  assign head_settles = head_open && (flush || end_pop || (mode_d == DISCARD));
  assign head_eof = end_valid && lane_valid_o && lane_word_o.eof;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_settled_q <= 1'b0;
    end else if (flush || end_pop) begin
      head_settled_q <= 1'b0;
    end else if (head_settles) begin
      head_settled_q <= 1'b1;
    end
  end

  assign lane_ended_o[0]   = end_eof_due || (lane_valid_o && lane_word_o.eof && !end_valid);
  assign lane_unended_o[0] = head_settles && !head_eof && !flush;
  assign lane_unended_o[1] = 1'b0;

  `MTN_ASSERT_NEVER(EofNotDue, head_eof && !end_head.eof_due, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(EndedTwice, end_eof_due && lane_valid_o && lane_word_o.eof && !end_valid,
                    clk_i, rst_ni)
  `MTN_ASSERT_NEVER(EndedMeetsUnended, lane_ended_o[0] && lane_unended_o[0], clk_i, rst_ni)
  `MTN_ASSERT_NEVER(HoldOverflow, hold_push && !flush && !hold_ready, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(EndOverflow, frame_end_push && !flush && !end_ready, clk_i, rst_ni)
  `MTN_ASSERT(HoldCountRange, hold_count <= ($clog2(HOLD_DEPTH) + 1)'(HOLD_DEPTH), clk_i, rst_ni)
  `MTN_ASSERT(EndsOnlyWithWordsOrEmpty, end_count != '0 || !end_pop, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(FrameLeftOpen, end_pop && open_q && !flush, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(SofInsideFrame, lane_valid_o && lane_word_o.sof && open_q, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(LaneWriteRefused, lane_valid_o && !lane_ready_i, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(WordPastLimit, lane_valid_o && (index_q >= COUNT_W'(MAX_STORED / 16)), clk_i,
                    rst_ni)
  `MTN_ASSERT_NEVER(BeatPastWord, express_beat && (offset_q + beat_bytes_i > 5'd16), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(BeatOutsideFrame, express_beat && !in_frame_q && !express_start, clk_i, rst_ni)

endmodule
