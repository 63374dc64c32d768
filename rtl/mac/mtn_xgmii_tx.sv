// XGMII transmit framer: 64-bit columns, start on lane 0 or 4, deficit idle count.

`include "mtn_assert.svh"

module mtn_xgmii_tx
  import mtn_pkg::*;
  import mtn_mac_pkg::*;
(
    input  logic             clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input  logic             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  ptp_time_t        time_i,
    input  logic             flush_i,         // core side out of service
    input  logic             local_fault_i,   // received, answered with remote fault
    input  logic             remote_fault_i,  // received, frames held back
    input  logic             word_valid_i,
    input  tx_word_t         word_i,
    output logic             word_ready_o,
    output logic      [63:0] txd_o,
    output logic      [ 7:0] txc_o,
    output logic             done_valid_o,
    output tx_done_t         done_o
);

  localparam logic [7:0] IDLE_CHAR = 8'h07;
  localparam logic [7:0] START_CHAR = 8'hFB;
  localparam logic [7:0] TERMINATE_CHAR = 8'hFD;
  localparam logic [7:0] ERROR_CHAR = 8'hFE;
  localparam logic [7:0] SEQUENCE_CHAR = 8'h9C;
  localparam logic [31:0] REMOTE_FAULT_SET = {8'h02, 8'h00, 8'h00, SEQUENCE_CHAR};
  localparam logic [63:0] START_COLUMN = {8'hD5, {6{8'h55}}, START_CHAR};
  localparam int unsigned MIN_DATA_BYTES = MIN_WIRE_BYTES - 4;

  typedef enum logic [1:0] {
    IDLE,
    DATA,
    SPILL  // FCS bytes and terminate that did not fit after the last beat
  } state_e;

  // FRAME STATE
  state_e               state_q;
  tx_word_t             word_q;
  logic                 word_valid_q;
  logic                 half_q;  // next beat is the high half of word_q
  logic                 padding_q;  // eof word sent, zero beats up to 60 bytes
  logic     [LEN_W-1:0] length_q;
  logic     [     31:0] crc_q;
  logic     [     31:0] fcs_q;
  logic     [      3:0] spill_q;  // bytes of the last beat, when the FCS spilled
  logic                 shift_q;  // frame placed four lanes later
  logic                 next_shift_q;
  logic     [      1:0] deficit_q;
  logic     [      1:0] gap_q;  // idle columns still owed
  logic     [     31:0] upper_data_q;  // lanes 4..7 of the previous aligned column
  logic     [      3:0] upper_control_q;
  logic                 drain_q;
  logic                 cut_q;  // frame on the wire when a flush came, no record
  logic                 stamp_q;
  ts_t                  ts_q;
  logic                 preempt_q;
  logic                 internal_q;
  logic     [     63:0] txd_q;
  logic     [      7:0] txc_q;

  // BEAT SOURCE
  // A beat is eight bytes except the last one of the frame. Padding fills
  // the rest of a short final data beat, so padding never misaligns a beat.
  logic     [      4:0] word_bytes;
  logic     [      3:0] data_count;
  logic                 beat_available;
  logic     [     63:0] beat_data;
  logic     [      3:0] beat_count;
  logic                 beat_last;
  logic                 beat_ends_word;
  logic     [LEN_W-1:0] pad_room;

  assign word_bytes = word_q.eof ? 5'(word_q.last_bytes) + 5'd1 : 5'd16;
  assign pad_room   = (length_q < LEN_W'(MIN_DATA_BYTES)) ? LEN_W'(MIN_DATA_BYTES) - length_q : '0;

  always_comb begin
    beat_data      = '0;
    beat_ends_word = 1'b0;
    data_count     = 4'd0;
    if (padding_q) begin
      beat_available = 1'b1;
    end else begin
      beat_available = word_valid_q;
      if (!half_q) begin
        data_count     = (word_bytes > 5'd8) ? 4'd8 : 4'(word_bytes);
        beat_ends_word = (word_bytes <= 5'd8);
        beat_data      = word_q.data[63:0];
      end else begin
        data_count     = 4'(word_bytes - 5'd8);
        beat_ends_word = 1'b1;
        beat_data      = word_q.data[127:64];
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
    beat_last = (padding_q || (beat_ends_word && word_q.eof))
        && (length_q + LEN_W'(beat_count) >= LEN_W'(MIN_DATA_BYTES));
  end

  logic [31:0] crc_next;

  mtn_crc32_d64 u_crc (
      .crc_i  (crc_q),
      .data_i (beat_data),
      .bytes_i(beat_count),
      .crc_o  (crc_next)
  );

  // COLUMN
  function automatic logic [7:0] fcs_byte(logic [31:0] fcs, logic [1:0] index);
    return fcs[8*index+:8];
  endfunction

  logic [63:0] column_data;
  logic [ 7:0] column_control;
  logic        starting;
  logic        underrun;
  logic        consume_word;
  logic        terminate;  // the terminate character is in this column
  logic [ 2:0] terminate_lane;
  logic [31:0] fcs_now;

  assign starting = (state_q == IDLE) && (gap_q == '0) && word_valid_q && word_q.sof && !drain_q
      && !local_fault_i && !remote_fault_i && !flush_i;
  assign underrun = (state_q == DATA) && !beat_available;
  assign consume_word = (state_q == DATA) && !padding_q && word_valid_q && beat_ends_word;
  assign fcs_now = ~crc_next;

  always_comb begin
    column_data    = {8{IDLE_CHAR}};
    column_control = 8'hFF;
    terminate      = 1'b0;
    terminate_lane = '0;

    unique case (state_q)
      IDLE: begin
        if (starting) begin
          column_data    = START_COLUMN;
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

  assign shift_now = starting ? next_shift_q : shift_q;
  assign out_data = shift_now ? {column_data[31:0], upper_data_q} : column_data;
  assign out_control = shift_now ? {column_control[3:0], upper_control_q} : column_control;

  // A flush empties the holding register, and the frame on the wire then
  // takes no word until it has ended as an underrun.
  assign word_ready_o = (!word_valid_q || consume_word || drain_q || underrun) && !flush_i && !cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= IDLE;
      word_q          <= '0;
      word_valid_q    <= 1'b0;
      half_q          <= 1'b0;
      padding_q       <= 1'b0;
      length_q        <= '0;
      crc_q           <= '1;
      fcs_q           <= '0;
      spill_q         <= '0;
      shift_q         <= 1'b0;
      next_shift_q    <= 1'b0;
      deficit_q       <= '0;
      gap_q           <= '0;
      upper_data_q    <= {4{IDLE_CHAR}};
      upper_control_q <= 4'hF;
      drain_q         <= 1'b0;
      cut_q           <= 1'b0;
      stamp_q         <= 1'b0;
      ts_q            <= '0;
      preempt_q       <= 1'b0;
      internal_q      <= 1'b0;
      txd_q           <= {8{IDLE_CHAR}};
      txc_q           <= 8'hFF;
      done_valid_o    <= 1'b0;
      done_o          <= '0;
    end else begin
      done_valid_o    <= 1'b0;
      stamp_q         <= 1'b0;
      txd_q           <= out_data;
      txc_q           <= out_control;
      upper_data_q    <= column_data[63:32];
      upper_control_q <= column_control[7:4];
      if (stamp_q) begin
        ts_q <= ts_of(time_i);
      end

      // Holding register
      if (word_valid_i && word_ready_o) begin
        word_q       <= word_i;
        word_valid_q <= !drain_q && !(underrun && !word_i.sof);
        if ((drain_q || underrun) && word_i.eof) begin
          drain_q <= 1'b0;
        end
      end else if (consume_word) begin
        word_valid_q <= 1'b0;
      end
      if (underrun && !(word_valid_i && word_i.eof) && !flush_i && !cut_q) begin
        drain_q <= 1'b1;
      end

      // Core-side flush
      if (flush_i) begin
        word_valid_q <= 1'b0;
        drain_q      <= 1'b0;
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
          if (starting) begin
            state_q    <= DATA;
            shift_q    <= next_shift_q;
            half_q     <= 1'b0;
            padding_q  <= 1'b0;
            length_q   <= '0;
            crc_q      <= '1;
            preempt_q  <= word_q.preempt;
            internal_q <= word_q.internal;
          end
        end

        DATA: begin
          if (!underrun) begin
            crc_q    <= crc_next;
            length_q <= length_q + LEN_W'(beat_count);
            stamp_q  <= (length_q == '0);
            half_q   <= !half_q && !beat_ends_word;
            if (consume_word && word_q.eof) begin
              padding_q <= 1'b1;
            end
            if (beat_last && beat_count >= 4'd4) begin
              state_q <= SPILL;
              spill_q <= beat_count;
              fcs_q   <= fcs_now;
            end
          end
        end

        SPILL: ;

        default: state_q <= IDLE;
      endcase

      if (terminate) begin
        state_q <= IDLE;
        gap_q <= 2'((gap_end >> 3) - 5'd1);
        next_shift_q <= gap_end[2];
        deficit_q <= deficit_next;
        done_valid_o <= 1'b1;
        done_o.sent <= !underrun;
        done_o.flushed <= cut_q || flush_i;
        done_o.preempt <= preempt_q;
        done_o.internal <= internal_q;
        done_o.octets       <= length_q + LEN_W'(4)
            + ((state_q == DATA && !underrun) ? LEN_W'(beat_count) : '0);
        done_o.egress_ts <= ts_q;
      end
    end
  end

  assign txd_o = txd_q;
  assign txc_o = txc_q;

  `MTN_ASSERT_NEVER(StrayWord, state_q == IDLE && word_valid_q && !word_q.sof && !drain_q, clk_i,
                    rst_ni)
  `MTN_ASSERT_NEVER(ShortBeatInside,
                    state_q == DATA && !underrun && !beat_last && beat_count != 4'd8, clk_i, rst_ni)
  `MTN_ASSERT(GapAtLeastNine,
              !terminate || gap_end >= 5'(terminate_lane) + (shift_q ? 5'd4 : 5'd0) + 5'd9, clk_i,
              rst_ni)
  `MTN_ASSERT_KNOWN(ControlKnown, txc_o, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(WordDuringCut, cut_q && word_valid_q, clk_i, rst_ni)

endmodule
