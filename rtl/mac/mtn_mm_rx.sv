// MAC merge receive: reassembly of preemptable fragments into rx lane 1.

`include "mtn_assert.svh"

module mtn_mm_rx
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
    input  logic          [    LEN_W-1:0] max_length_i,   // with FCS
    input  logic                          core_ready_i,
    // decoder
    input  logic                          start_i,
    input  smd_t                          start_smd_i,
    input  ts_t                           start_ts_i,
    input  logic                          beat_valid_i,
    input  logic          [  8*BYTES-1:0] beat_data_i,
    input  logic          [          3:0] beat_bytes_i,
    input  logic                          end_i,
    input  logic                          end_error_i,
    // preemptable rx lane FIFO
    output logic                          lane_valid_o,
    output lane_word_t                    lane_word_o,
    input  logic                          lane_ready_i,
    input  logic          [  SPACE_W-1:0] lane_space_i,
    input  logic                          lane_active_i,
    // verify and respond mPackets, one-cycle pulses
    output mm_rx_verify_t                 verify_o,
    // frames ended toward the lane
    output logic                          lane_ended_o,
    // counter events (assembly, SMD, fragments, and frame classes of lane 1)
    output logic          [RX_EVENTS-1:0] events_o,
    output logic          [         15:0] octets_o
);

  localparam int unsigned HOLD_BYTES = 4;  // the trailing mCRC or FCS
  localparam int unsigned CAT_BYTES = HOLD_BYTES + BYTES;
  localparam int unsigned ACC_BYTES = 2 * WORD_BYTES;
  localparam int unsigned FILL_W = $clog2(ACC_BYTES + 1);
  localparam int unsigned COUNT_W = 12;  // bytes of one mPacket, saturating
  localparam int unsigned MIN_MPACKET_BYTES = 64;  // with mCRC or FCS
  localparam int unsigned VERIFY_BYTES = 64;

  typedef enum logic [1:0] {
    PACKET_NONE,      // express, or nothing received
    PACKET_FRAGMENT,  // part of the assembly in progress
    PACKET_VERIFY,
    PACKET_IGNORE     // discarded up to its end
  } packet_e;

  logic flush;

  assign flush = !lane_active_i;

  // PACKET STATE
  packet_e               packet_q;
  logic                  respond_q;  // verify packet carries SMD-R
  logic    [COUNT_W-1:0] packet_bytes_q;
  logic    [COUNT_W-1:0] packet_bytes_d;
  logic    [       31:0] crc_q;
  logic    [       31:0] crc_start;
  logic    [       31:0] crc_next;
  packet_e               packet_now;

  // ASSEMBLY STATE
  logic                  assembling_q;
  logic    [        1:0] frame_q;
  logic    [        1:0] next_count_q;
  logic    [       31:0] resume_crc_q;  // CRC register after the last good mCRC
  logic                  drop_q;  // assembly is counted but never written
  logic    [  LEN_W-1:0] length_q;  // data bytes released, FCS excluded
  logic    [  LEN_W-1:0] length_d;
  ts_t                   ts_q;

  // PACKET START
  logic                  start_fragment;
  logic                  start_continue_ok;
  logic                  smd_error_event;
  logic                  start_abort;  // new SMD-S or a wrong SMD-C ends the assembly

  always_comb begin
    start_fragment    = 1'b0;
    start_continue_ok = 1'b0;
    smd_error_event   = 1'b0;
    start_abort       = 1'b0;
    packet_now        = packet_q;
    crc_start         = crc_q;
    if (start_i) begin
      unique case (start_smd_i.kind)
        MPACKET_START: begin
          start_fragment = 1'b1;
          start_abort    = assembling_q;
          packet_now     = PACKET_FRAGMENT;
          crc_start      = '1;
        end
        MPACKET_CONTINUE: begin
          if (!assembling_q) begin
            smd_error_event = 1'b1;
            packet_now      = PACKET_IGNORE;
          end else if (start_smd_i.frame != frame_q || !start_smd_i.count_valid
                       || start_smd_i.count != next_count_q) begin
            start_abort = 1'b1;
            packet_now  = PACKET_IGNORE;
          end else begin
            start_continue_ok = 1'b1;
            packet_now        = PACKET_FRAGMENT;
            crc_start         = resume_crc_q;
          end
        end
        MPACKET_VERIFY, MPACKET_RESPOND: begin
          packet_now = PACKET_VERIFY;
          crc_start  = '1;
        end
        default: packet_now = PACKET_NONE;
      endcase
    end
  end

  // CRC over every byte of the packet, mCRC or FCS included
  if (BYTES == 1) begin : g_crc8
    mtn_crc32_d8 u_crc (
        .crc_i (crc_start),
        .data_i(beat_data_i),
        .crc_o (crc_next)
    );
  end else begin : g_crc64
    mtn_crc32_d64 u_crc (
        .crc_i  (crc_start),
        .data_i (beat_data_i),
        .bytes_i(beat_bytes_i),
        .crc_o  (crc_next)
    );
  end

  logic [COUNT_W-1:0] packet_base;
  logic [       31:0] crc_end;

  assign packet_base = start_i ? '0 : packet_bytes_q;
  assign crc_end = beat_valid_i ? crc_next : crc_start;

  always_comb begin
    packet_bytes_d = packet_base;
    if (beat_valid_i) begin
      packet_bytes_d = (packet_base > COUNT_W'('1) - COUNT_W'(beat_bytes_i)) ? '1
                     : packet_base + COUNT_W'(beat_bytes_i);
    end
  end

  // TRAILING BYTES
  // The last four bytes of a fragment are its mCRC or FCS, so each byte is
  // released to the packer only once four more have arrived behind it.
  logic [8*HOLD_BYTES-1:0] hold_q;
  logic [             2:0] hold_count_q;
  logic [             2:0] hold_base;
  logic [ 8*CAT_BYTES-1:0] joined;
  logic [             4:0] joined_count;
  logic [             3:0] release_count;
  logic [     8*BYTES-1:0] release_data;
  logic [8*HOLD_BYTES-1:0] hold_d;
  logic [             2:0] hold_count_d;
  logic                    fragment_beat;

  assign fragment_beat = beat_valid_i && (packet_now == PACKET_FRAGMENT);
  assign hold_base = start_i ? 3'd0 : hold_count_q;

  always_comb begin
    joined = '0;
    for (int index = 0; index < HOLD_BYTES; index++) begin
      if (index < int'(hold_base)) begin
        joined[8*index+:8] = hold_q[8*index+:8];
      end
    end
    for (int index = 0; index < BYTES; index++) begin
      if (index < int'(beat_bytes_i)) begin
        joined[8*(int'(hold_base)+index)+:8] = beat_data_i[8*index+:8];
      end
    end
    joined_count  = 5'(hold_base) + 5'(beat_bytes_i);
    release_count = (joined_count > 5'(HOLD_BYTES)) ? 4'(joined_count - 5'(HOLD_BYTES)) : 4'd0;
    release_data  = '0;
    for (int index = 0; index < BYTES; index++) begin
      if (index < int'(release_count)) begin
        release_data[8*index+:8] = joined[8*index+:8];
      end
    end
    hold_d       = hold_q;
    hold_count_d = hold_base;
    if (fragment_beat) begin
      hold_d       = (8 * HOLD_BYTES)'(joined >> (8 * int'(release_count)));
      hold_count_d = (joined_count > 5'(HOLD_BYTES)) ? 3'(HOLD_BYTES) : 3'(joined_count);
    end
  end

  // PACKET END
  logic end_fragment;
  logic end_short;
  logic end_fcs_good;
  logic end_mcrc_good;
  logic end_final;  // good FCS: the frame is complete
  logic end_more;  // good mCRC: more fragments follow
  logic end_bad;
  logic verify_good;

  assign end_fragment = end_i && (packet_now == PACKET_FRAGMENT);
  assign end_short = (packet_bytes_d < COUNT_W'(MIN_MPACKET_BYTES));
  assign end_fcs_good = (crc_end == FCS_RESIDUE);
  assign end_mcrc_good = (crc_end == MCRC_RESIDUE);
  assign end_final = end_fragment && !end_error_i && !end_short && end_fcs_good;
  assign end_more = end_fragment && !end_error_i && !end_short && end_mcrc_good;
  assign end_bad = end_fragment && !end_final && !end_more;
  assign verify_good = end_i && (packet_now == PACKET_VERIFY) && !end_error_i
      && (packet_bytes_d == COUNT_W'(VERIFY_BYTES)) && end_mcrc_good;

  assign verify_o.verify = verify_good && !respond_q;
  assign verify_o.respond = verify_good && respond_q;

  // Length limit, checked on released bytes so that the cut comes early.
  // The limit is registered to keep the subtract off the close path.
  logic             oversize;
  logic [LEN_W-1:0] data_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_limit_q <= LEN_W'(MAX_STORED_BYTES);
    end else begin
      data_limit_q <= (max_length_i - LEN_W'(4) > LEN_W'(MAX_STORED_BYTES)) ?
          LEN_W'(MAX_STORED_BYTES) : max_length_i - LEN_W'(4);
    end
  end

  assign length_d = (start_fragment ? '0 : length_q) + LEN_W'(fragment_beat ? release_count : 4'd0);
  assign oversize = fragment_beat && (length_d > data_limit_q);

  // ASSEMBLY OUTCOME
  logic close_good;  // frame complete, written with eof
  logic close_bad;  // assembly discarded, closed with eop_error if written
  logic close_now_bad;  // a fragment of the assembly in progress failed

  assign close_now_bad = (end_bad || oversize) && !start_abort;
  assign close_good = end_final && !oversize;
  assign close_bad = start_abort || close_now_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_q       <= PACKET_NONE;
      respond_q      <= 1'b0;
      packet_bytes_q <= '0;
      crc_q          <= '1;
      hold_q         <= '0;
      hold_count_q   <= '0;
      assembling_q   <= 1'b0;
      frame_q        <= '0;
      next_count_q   <= '0;
      resume_crc_q   <= '1;
      drop_q         <= 1'b0;
      length_q       <= '0;
      ts_q           <= '0;
    end else begin
      packet_q       <= packet_now;
      packet_bytes_q <= packet_bytes_d;
      hold_q         <= hold_d;
      hold_count_q   <= hold_count_d;
      length_q       <= length_d;
      if (beat_valid_i) begin
        crc_q <= crc_next;
      end else begin
        crc_q <= crc_start;
      end
      if (start_i) begin
        respond_q <= (start_smd_i.kind == MPACKET_RESPOND);
      end
      if (start_fragment) begin
        assembling_q <= 1'b1;
        frame_q      <= start_smd_i.frame;
        next_count_q <= '0;
        drop_q       <= !core_ready_i || flush;
        ts_q         <= start_ts_i;
      end else if (start_abort) begin
        assembling_q <= 1'b0;
      end
      if (start_continue_ok) begin
        next_count_q <= next_count_q + 1'b1;
      end
      if (flush && assembling_q) begin
        drop_q <= 1'b1;
      end
      if (end_more) begin
        // The mCRC field holds the CRC register that the next fragment
        // continues from, complemented and masked.
        resume_crc_q <= ~hold_d ^ MCRC_MASK;
      end
      if (close_now_bad || close_good) begin
        assembling_q <= 1'b0;
        packet_q     <= PACKET_IGNORE;
      end
      if (end_i) begin
        packet_q <= PACKET_NONE;
      end
    end
  end

  // PACKING
  // Released bytes are appended to a two-word accumulator at any byte
  // offset, since a fragment may end anywhere in a word. A word leaves once
  // a byte of the next one has arrived, so the last word of a frame is
  // always still here to take eof.
  logic [8*ACC_BYTES-1:0] acc_q;
  logic [     FILL_W-1:0] fill_q;
  logic [8*ACC_BYTES-1:0] acc_base;
  logic [     FILL_W-1:0] fill_base;
  logic [8*ACC_BYTES-1:0] acc_merged;
  logic [     FILL_W-1:0] fill_merged;
  logic                   acc_pop;
  logic                   writing;  // assembly writes to the lane
  logic                   keep;  // accumulator takes this cycle's bytes
  logic [            7:0] words_out_q;  // words that left the accumulator, saturating
  logic [            7:0] words_out_d;

  // TAIL
  // A closed frame moves to the tail, which drains it ahead of the
  // accumulator in at most three cycles while the next assembly begins.
  logic [8*ACC_BYTES-1:0] tail_q;
  logic [     FILL_W-1:0] tail_fill_q;
  logic                   tail_bad_q;
  logic [            1:0] tail_pad_q;  // filler words before a closing word
  logic [            1:0] tail_pad_d;
  logic [      LEN_W-1:0] tail_length_q;
  logic                   tail_busy;
  logic                   tail_load;
  logic                   tail_load_bad;

  assign tail_busy = (tail_fill_q != '0);
  assign writing = assembling_q && !drop_q && !flush;
  assign keep = start_fragment ? (core_ready_i && !flush) : writing;
  assign acc_pop = writing && (fill_q > FILL_W'(WORD_BYTES)) && !tail_busy && !start_abort;

  always_comb begin
    acc_base  = acc_q;
    fill_base = fill_q;
    if (start_abort || start_fragment) begin
      acc_base  = '0;
      fill_base = '0;
    end else if (acc_pop) begin
      acc_base  = acc_q >> (8 * WORD_BYTES);
      fill_base = fill_q - FILL_W'(WORD_BYTES);
    end
    acc_merged  = acc_base;
    fill_merged = fill_base;
    if (fragment_beat) begin
      acc_merged  = acc_base | ((8 * ACC_BYTES)'(release_data) << (8 * int'(fill_base)));
      fill_merged = fill_base + FILL_W'(release_count);
    end
  end

  assign words_out_d = (start_fragment ? '0 : words_out_q) + 8'(acc_pop && words_out_q != '1);

  // A start abort moves the old frame as it stands, the new fragment's first
  // bytes go to the cleared accumulator. A discarded frame gets filler words
  // up to four words with its closing word, so that it is never shorter than
  // a minimum frame.
  always_comb begin
    tail_load     = 1'b0;
    tail_load_bad = 1'b0;
    tail_pad_d    = '0;
    if (start_abort) begin
      tail_load     = writing && (words_out_q != '0);
      tail_load_bad = 1'b1;
      tail_pad_d    = (words_out_q >= 8'd3) ? 2'd0 : 2'(8'd3 - words_out_q);
    end else if (close_now_bad) begin
      tail_load     = writing && (words_out_d != '0);
      tail_load_bad = 1'b1;
      tail_pad_d    = (words_out_d >= 8'd3) ? 2'd0 : 2'(8'd3 - words_out_d);
    end else if (close_good) begin
      tail_load = writing;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q         <= '0;
      fill_q        <= '0;
      words_out_q   <= '0;
      tail_q        <= '0;
      tail_fill_q   <= '0;
      tail_bad_q    <= 1'b0;
      tail_pad_q    <= '0;
      tail_length_q <= '0;
    end else if (flush) begin
      acc_q       <= '0;
      fill_q      <= '0;
      words_out_q <= '0;
      tail_fill_q <= '0;
    end else begin
      words_out_q <= words_out_d;
      if (tail_load) begin
        tail_q <= start_abort ? acc_q : acc_merged;
        tail_fill_q   <= start_abort ? (fill_q == '0 ? FILL_W'(1) : fill_q)
                       : (fill_merged == '0 ? FILL_W'(1) : fill_merged);
        tail_bad_q <= tail_load_bad;
        tail_pad_q <= tail_pad_d;
        tail_length_q <= length_d;
      end else if (tail_busy) begin
        if (tail_bad_q && tail_pad_q != '0) begin
          tail_q     <= tail_q >> (8 * WORD_BYTES);
          tail_pad_q <= tail_pad_q - 1'b1;
        end else if (tail_bad_q || tail_fill_q <= FILL_W'(WORD_BYTES)) begin
          tail_fill_q <= '0;
        end else begin
          tail_q      <= tail_q >> (8 * WORD_BYTES);
          tail_fill_q <= tail_fill_q - FILL_W'(WORD_BYTES);
        end
      end
      if ((start_abort && !start_fragment) || !keep) begin
        acc_q  <= '0;
        fill_q <= '0;
      end else if (close_now_bad || close_good) begin
        acc_q  <= '0;
        fill_q <= '0;
      end else begin
        acc_q  <= acc_merged;
        fill_q <= fill_merged;
      end
    end
  end

  // OUTPUT STAGE
  logic       out_valid_q;
  lane_word_t out_word_q;
  logic       out_bad_q;  // closing word of a discarded assembly

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_word_q  <= '0;
      out_bad_q   <= 1'b0;
    end else begin
      out_valid_q <= 1'b0;
      out_bad_q   <= 1'b0;
      if (flush) begin
        out_word_q <= '0;
      end else if (tail_busy) begin
        out_valid_q     <= 1'b1;
        out_word_q      <= '0;
        out_word_q.data <= tail_q[WORD_W-1:0];
        if (tail_bad_q && tail_pad_q != '0) begin
          out_word_q.eof <= 1'b0;
        end else if (tail_bad_q) begin
          out_word_q.eof        <= 1'b1;
          out_word_q.last_bytes <= 4'd15;
          out_bad_q             <= 1'b1;
        end else if (tail_fill_q <= FILL_W'(WORD_BYTES)) begin
          out_word_q.eof        <= 1'b1;
          out_word_q.last_bytes <= 4'(tail_fill_q - FILL_W'(1));
          out_word_q.side       <= 64'({1'b0, tail_length_q});
        end
      end else if (acc_pop) begin
        out_valid_q     <= 1'b1;
        out_word_q      <= '0;
        out_word_q.sof  <= (words_out_q == '0);
        out_word_q.data <= acc_q[WORD_W-1:0];
        out_word_q.side <= (words_out_q == '0) ? 64'(ts_q) : '0;
      end
    end
  end

  // LANE WRITER
  // A frame starts only with two free words, and every later word but the
  // last needs two, so one is always left for a closing word.
  logic             open_q;
  logic             cut_q;  // rest of the frame is dropped
  logic [LEN_W-1:0] written_q;
  logic             room_for_word;
  logic             overflow_event;

  assign room_for_word = lane_ready_i && (lane_space_i >= SPACE_W'(2));

  always_comb begin
    lane_valid_o   = 1'b0;
    lane_word_o    = out_word_q;
    overflow_event = 1'b0;
    if (out_valid_q && !flush) begin
      if (out_word_q.sof) begin
        if (room_for_word) begin
          lane_valid_o = 1'b1;
        end else begin
          overflow_event = 1'b1;
        end
      end else if (open_q && !cut_q) begin
        if (out_word_q.eof) begin
          lane_valid_o = 1'b1;
          if (out_bad_q) begin
            lane_word_o.side = 64'({1'b1, written_q + LEN_W'(WORD_BYTES)});
          end
        end else if (room_for_word) begin
          lane_valid_o = 1'b1;
        end else begin
          lane_valid_o           = 1'b1;
          lane_word_o.eof        = 1'b1;
          lane_word_o.last_bytes = 4'd15;
          lane_word_o.side       = 64'({1'b1, written_q + LEN_W'(WORD_BYTES)});
          overflow_event         = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= 1'b0;
      cut_q     <= 1'b0;
      written_q <= '0;
    end else if (flush) begin
      open_q    <= 1'b0;
      cut_q     <= 1'b0;
      written_q <= '0;
    end else if (out_valid_q) begin
      if (out_word_q.sof) begin
        open_q    <= 1'b1;
        cut_q     <= !lane_valid_o;
        written_q <= LEN_W'(WORD_BYTES);
      end else begin
        written_q <= written_q + LEN_W'(WORD_BYTES);
        if (lane_valid_o && lane_word_o.eof) begin
          cut_q <= !out_word_q.eof;
        end
        if (out_word_q.eof) begin
          open_q <= 1'b0;
          cut_q  <= 1'b0;
        end
      end
    end
  end

  // ENDED FRAMES
  // A frame that moves to the tail is ended for the lane in the cycle that
  // it is counted, while its last word still drains, so that an rx reset
  // never loses a counted frame without the lane giving it as lost. Frames
  // cut for room end for the lane with their closing word.
  logic lane_open_after;  // the lane frame is open and not cut after this cycle
  logic lane_counted_q;  // ended at its close, eof word still to come

  always_comb begin
    lane_open_after = open_q && !cut_q;
    if (flush) begin
      lane_open_after = 1'b0;
    end else if (out_valid_q && out_word_q.sof) begin
      lane_open_after = lane_valid_o;
    end else if (out_valid_q && (out_word_q.eof || (lane_valid_o && lane_word_o.eof))) begin
      lane_open_after = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_counted_q <= 1'b0;
    end else if (flush || (lane_valid_o && lane_word_o.eof)) begin
      lane_counted_q <= 1'b0;
    end else if (tail_load && lane_open_after) begin
      lane_counted_q <= 1'b1;
    end
  end

  assign lane_ended_o = (tail_load && lane_open_after)
      || (lane_valid_o && lane_word_o.eof && !lane_counted_q);

  `MTN_ASSERT_NEVER(ClosedTwice, tail_load && lane_counted_q, clk_i, rst_ni)

  // EVENTS
  always_comb begin
    events_o                       = '0;
    events_o[RX_EV_SMD_ERROR]      = smd_error_event;
    events_o[RX_EV_FRAGMENT]       = start_continue_ok;
    events_o[RX_EV_ASSEMBLY_ERROR] = close_bad;
    events_o[RX_EV_ASSEMBLY_OK]    = close_good;
    events_o[RX_EV_GOOD]           = close_good && !drop_q && !flush;
    events_o[RX_EV_NOT_READY]      = close_good && (drop_q || flush);
    events_o[RX_EV_OVERFLOW]       = overflow_event;
  end

  assign octets_o = events_o[RX_EV_GOOD] ? 16'(length_d) + 16'd4 : '0;

  `MTN_ASSERT_NEVER(TailOverrun, tail_load && tail_busy, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(AccumulatorOverflow, fill_merged > FILL_W'(ACC_BYTES), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(LaneWriteRefused, lane_valid_o && !lane_ready_i, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(SofInsideFrame, lane_valid_o && lane_word_o.sof && open_q && !cut_q, clk_i,
                    rst_ni)
  `MTN_ASSERT_NEVER(StartAndEnd, start_i && end_i, clk_i, rst_ni)
  `MTN_ASSERT_KNOWN(PacketKnown, packet_q, clk_i, rst_ni)

endmodule
