// XGMII receive decoder: start on lane 0 or 4, realigned to 8-byte beats.

`include "mtn_assert.svh"

module mtn_xgmii_rx (
    input  logic                      clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input  logic                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  mtn_pkg::ptp_time_t        time_i,
    input  logic               [63:0] rxd_i,
    input  logic               [ 7:0] rxc_i,
    output logic                      start_o,
    output mtn_pkg::ts_t              start_ts_o,
    output mtn_mac_pkg::smd_t         start_smd_o,
    output logic                      beat_valid_o,
    output logic               [63:0] beat_data_o,
    output logic               [ 3:0] beat_bytes_o,
    output logic                      end_o,
    output logic                      end_error_o,
    output logic                      align_error_o,
    output logic                      symbol_error_o,
    output logic                      smd_error_o,     // unknown delimiter
    output logic                      local_fault_o,   // level, sequence ordered sets seen
    output logic                      remote_fault_o
);

  import mtn_mac_pkg::*;

  localparam int unsigned LANES = 8;
  localparam logic [7:0] IDLE_CHAR = 8'h07;
  localparam logic [7:0] START_CHAR = 8'hFB;
  localparam logic [7:0] TERMINATE_CHAR = 8'hFD;
  localparam logic [7:0] SEQUENCE_CHAR = 8'h9C;
  localparam logic [7:0] PREAMBLE = 8'h55;
  localparam logic [23:0] LOCAL_FAULT = 24'h01_0000;  // lanes 3..1
  localparam logic [23:0] REMOTE_FAULT = 24'h02_0000;
  localparam int unsigned FAULT_HOLD_COLUMNS = 128;

  typedef enum logic [1:0] {
    IDLE,
    SFD_COLUMN,  // started on lane 4, SFD due in lane 3 of this column
    DATA,
    TAIL         // realigned frame ended past lane 4, last beat still held
  } state_e;

  // INPUT REGISTERS
  logic [63:0] rxd_q;
  logic [ 7:0] rxc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rxd_q <= {LANES{IDLE_CHAR}};
      rxc_q <= '1;
    end else begin
      rxd_q <= rxd_i;
      rxc_q <= rxc_i;
    end
  end

  function automatic logic [7:0] lane_byte(logic [63:0] column, int unsigned lane);
    return column[8*lane+:8];
  endfunction

  // COLUMN DECODE
  logic       control_any;
  logic [2:0] control_lane;  // first control lane
  logic       start_lane0;
  logic       start_lane4;
  logic       preamble_lane0_ok;
  logic       preamble_lane4_ok;
  logic       sfd_lane3_ok;
  logic       error_in_idle;
  smd_t       smd_lane0;  // delimiter of a lane 0 start, this column
  smd_t       smd_lane4;  // delimiter of a lane 4 start, SFD column
  logic       unknown_lane0;
  logic       unknown_lane4;

  always_comb begin
    control_any  = |rxc_q;
    control_lane = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (rxc_q[lane]) begin
        control_lane = 3'(lane);
      end
    end
  end

  assign start_lane0 = rxc_q[0] && lane_byte(rxd_q, 0) == START_CHAR;
  assign start_lane4 = rxc_q[4] && lane_byte(rxd_q, 4) == START_CHAR;
  // The delimiter takes the last preamble lane, and an SMD-C the one before
  // it with its frag count octet in the last lane. Either way the data starts
  // at the same lane as after an SFD.
  function automatic smd_t delimiter_of(logic [7:0] second_last, logic [7:0] last);
    smd_t smd;
    if (second_last == PREAMBLE) begin
      smd = smd_decode(last);
      if (smd.kind == MPACKET_CONTINUE) begin
        smd.kind = MPACKET_UNKNOWN;
      end
    end else begin
      smd = smd_decode(second_last);
      if (smd.kind == MPACKET_CONTINUE) begin
        smd = frag_decode(smd, last);
      end else begin
        smd.kind = MPACKET_UNKNOWN;
      end
    end
    return smd;
  endfunction

  assign smd_lane0 = delimiter_of(lane_byte(rxd_q, 6), lane_byte(rxd_q, 7));
  assign smd_lane4 = delimiter_of(lane_byte(rxd_q, 2), lane_byte(rxd_q, 3));
  assign unknown_lane0 = (rxc_q[7:1] == '0) && (rxd_q[47:8] == {5{PREAMBLE}})
      && (smd_lane0.kind == MPACKET_UNKNOWN);
  assign unknown_lane4 = (rxc_q[3:0] == '0) && (rxd_q[15:0] == {2{PREAMBLE}})
      && (smd_lane4.kind == MPACKET_UNKNOWN);
  assign preamble_lane0_ok = (rxc_q[7:1] == '0) && (rxd_q[47:8] == {5{PREAMBLE}})
      && (smd_lane0.kind != MPACKET_UNKNOWN);
  assign preamble_lane4_ok = (rxc_q[7:5] == '0) && (rxd_q[63:40] == {3{PREAMBLE}});
  assign sfd_lane3_ok = (rxc_q[3:0] == '0) && (rxd_q[15:0] == {2{PREAMBLE}})
      && (smd_lane4.kind != MPACKET_UNKNOWN);

  always_comb begin
    error_in_idle = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (rxc_q[lane] && !(lane_byte(
              rxd_q, lane
          ) inside {IDLE_CHAR, START_CHAR, TERMINATE_CHAR, SEQUENCE_CHAR})) begin
        error_in_idle = 1'b1;
      end
    end
  end

  // Start characters on lanes other than 0 and 4 are alignment errors
  logic misplaced_start;

  always_comb begin
    misplaced_start = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane != 0 && lane != 4 && rxc_q[lane] && lane_byte(rxd_q, lane) == START_CHAR) begin
        misplaced_start = 1'b1;
      end
    end
  end

  // FRAMING
  state_e        state_q;
  state_e        state_d;
  logic          shifted_q;  // frame started on lane 4
  logic          shifted_d;
  logic   [31:0] held_q;  // lanes 4..7 of the previous column
  logic   [31:0] held_d;
  logic   [ 3:0] tail_bytes_q;
  logic   [ 3:0] tail_bytes_d;
  logic          error_q;
  logic          error_d;
  logic          start_due_q;  // lane 0 start, SFD checked, data begins now
  logic          start_due_d;
  smd_t          smd_q;
  smd_t          smd_d;

  logic          idle_column;  // this column is outside any frame

  always_comb begin
    state_d       = state_q;
    shifted_d     = shifted_q;
    held_d        = rxd_q[63:32];
    tail_bytes_d  = tail_bytes_q;
    error_d       = error_q;
    start_due_d   = 1'b0;
    smd_d         = smd_q;
    smd_error_o   = 1'b0;
    start_o       = 1'b0;
    beat_valid_o  = 1'b0;
    beat_data_o   = rxd_q;
    beat_bytes_o  = 4'd8;
    end_o         = 1'b0;
    align_error_o = 1'b0;
    idle_column   = 1'b0;

    unique case (state_q)
      IDLE: idle_column = 1'b1;

      SFD_COLUMN: begin
        if (sfd_lane3_ok && rxc_q[7:4] == '0) begin
          state_d   = DATA;
          shifted_d = 1'b1;
          start_o   = 1'b1;
          error_d   = 1'b0;
          smd_d     = smd_lane4;
        end else begin
          state_d       = IDLE;
          align_error_o = 1'b1;
          smd_error_o   = unknown_lane4 && rxc_q[7:4] == '0;
          idle_column   = 1'b1;
        end
      end

      DATA: begin
        start_o = start_due_q;
        if (shifted_q) begin
          beat_data_o = {rxd_q[31:0], held_q};
        end
        if (!control_any) begin
          beat_valid_o = 1'b1;
        end else if (start_due_q && control_lane == 3'd0) begin
          // Terminated right after the SFD: no frame at all
          start_o       = 1'b0;
          align_error_o = 1'b1;
          state_d       = IDLE;
        end else begin
          // The first control character ends the frame; anything but a
          // terminate there means the frame was cut
          error_d = error_q || (lane_byte(rxd_q, 32'(control_lane)) != TERMINATE_CHAR);
          if (!shifted_q) begin
            beat_valid_o = (control_lane != 3'd0);
            beat_bytes_o = 4'(control_lane);
            end_o        = 1'b1;
            state_d      = IDLE;
          end else if (control_lane <= 3'd4) begin
            beat_valid_o = 1'b1;
            beat_bytes_o = 4'd4 + 4'(control_lane);
            end_o        = 1'b1;
            state_d      = IDLE;
          end else begin
            beat_valid_o = 1'b1;
            tail_bytes_d = 4'(control_lane) - 4'd4;
            state_d      = TAIL;
          end
        end
      end

      TAIL: begin
        beat_valid_o = 1'b1;
        beat_data_o  = {32'h0, held_q};
        beat_bytes_o = tail_bytes_q;
        end_o        = 1'b1;
        state_d      = IDLE;
        idle_column  = 1'b1;
      end

      default: state_d = IDLE;
    endcase

    // New frames start only in a column that is free of the previous one
    if (idle_column && state_d == IDLE) begin
      if (start_lane0) begin
        if (preamble_lane0_ok) begin
          state_d     = DATA;
          shifted_d   = 1'b0;
          start_due_d = 1'b1;
          error_d     = 1'b0;
          smd_d       = smd_lane0;
        end else begin
          align_error_o = 1'b1;
          smd_error_o   = unknown_lane0;
        end
      end else if (start_lane4) begin
        if (preamble_lane4_ok) begin
          state_d = SFD_COLUMN;
        end else begin
          align_error_o = 1'b1;
        end
      end else if (misplaced_start) begin
        align_error_o = 1'b1;
      end
    end
  end

  assign symbol_error_o = (state_q == IDLE) && error_in_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= IDLE;
      shifted_q    <= 1'b0;
      held_q       <= '0;
      tail_bytes_q <= '0;
      error_q      <= 1'b0;
      start_due_q  <= 1'b0;
      smd_q        <= '{kind: MPACKET_EXPRESS, frame: 2'd0, count_valid: 1'b0, count: 2'd0};
    end else begin
      state_q      <= state_d;
      shifted_q    <= shifted_d;
      held_q       <= held_d;
      tail_bytes_q <= tail_bytes_d;
      error_q      <= error_d;
      start_due_q  <= start_due_d;
      smd_q        <= smd_d;
    end
  end

  // LANE 4 STAMP
  // The first byte of a lane 4 start is on the wire half a column after the
  // column edge, so 3.2 ns is added to the replica time, fraction included.
  localparam int unsigned FRAC_W = mtn_pkg::FRAC_W;
  localparam int unsigned NS_W = mtn_pkg::NS_W;
  localparam logic [FRAC_W:0] LANE4_FRAC = (FRAC_W + 1)'(858_993_459);  // 0.2 ns
  localparam logic [NS_W:0] LANE4_NS = (NS_W + 1)'(3);
  localparam logic [NS_W:0] NS_PER_SEC = (NS_W + 1)'(mtn_pkg::NS_PER_SEC);

  logic         [FRAC_W:0] lane4_frac;
  logic         [  NS_W:0] lane4_ns;
  mtn_pkg::ts_t            lane4_ts;

  always_comb begin
    lane4_frac = {1'b0, time_i.frac} + LANE4_FRAC;
    lane4_ns   = {1'b0, time_i.ns} + LANE4_NS + (NS_W + 1)'(lane4_frac[FRAC_W]);
    lane4_ts   = mtn_pkg::ts_of(time_i);
    if (lane4_ns >= NS_PER_SEC) begin
      lane4_ts.ns  = NS_W'(lane4_ns - NS_PER_SEC);
      lane4_ts.sec = time_i.sec[15:0] + 1'b1;
    end else begin
      lane4_ts.ns = lane4_ns[NS_W-1:0];
    end
  end

  assign start_ts_o  = (state_q == SFD_COLUMN) ? lane4_ts : mtn_pkg::ts_of(time_i);
  assign start_smd_o = (state_q == SFD_COLUMN) ? smd_lane4 : smd_q;
  assign end_error_o = error_d;

  // LINK FAULT
  // A fault is reported while sequence ordered sets keep arriving, and
  // cleared after FAULT_HOLD_COLUMNS columns without one.
  localparam int unsigned HOLD_W = $clog2(FAULT_HOLD_COLUMNS + 1);

  logic              local_seen;
  logic              remote_seen;
  logic [HOLD_W-1:0] local_hold_q;
  logic [HOLD_W-1:0] remote_hold_q;

  assign local_seen = (rxc_q[0] && lane_byte(
      rxd_q, 0
  ) == SEQUENCE_CHAR && rxd_q[31:8] == LOCAL_FAULT) || (rxc_q[4] && lane_byte(
      rxd_q, 4
  ) == SEQUENCE_CHAR && rxd_q[63:40] == LOCAL_FAULT);
  assign remote_seen = (rxc_q[0] && lane_byte(
      rxd_q, 0
  ) == SEQUENCE_CHAR && rxd_q[31:8] == REMOTE_FAULT) || (rxc_q[4] && lane_byte(
      rxd_q, 4
  ) == SEQUENCE_CHAR && rxd_q[63:40] == REMOTE_FAULT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_hold_q  <= '0;
      remote_hold_q <= '0;
    end else begin
      if (local_seen) begin
        local_hold_q <= HOLD_W'(FAULT_HOLD_COLUMNS);
      end else if (local_hold_q != '0) begin
        local_hold_q <= local_hold_q - 1'b1;
      end
      if (remote_seen) begin
        remote_hold_q <= HOLD_W'(FAULT_HOLD_COLUMNS);
      end else if (remote_hold_q != '0) begin
        remote_hold_q <= remote_hold_q - 1'b1;
      end
    end
  end

  assign local_fault_o  = (local_hold_q != '0);
  assign remote_fault_o = (remote_hold_q != '0);

  `MTN_ASSERT_NEVER(BeatBytesRange, beat_valid_o && (beat_bytes_o == '0 || beat_bytes_o > 4'd8),
                    clk_i, rst_ni)
  `MTN_ASSERT_NEVER(StartAndEnd, start_o && end_o, clk_i, rst_ni)
  `MTN_ASSERT_KNOWN(StateKnown, state_q, clk_i, rst_ni)

endmodule
