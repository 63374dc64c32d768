// Time unit: master clock, its registers, PPS and two capture inputs.

`include "mtn_assert.svh"

module mtn_time_unit
  import mtn_pkg::*;
(
    input  logic              clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input  logic              rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  reg_req_t          reg_req_i,
    output reg_rsp_t          reg_rsp_o,
    output ptp_time_t         now_o,
    output time_bcast_t       bcast_o,
    output logic              pps_o,
    input  logic        [1:0] capture_i,
    output logic        [1:0] irq_capture_o,
    output logic              irq_pps_o
);

  // REGISTER OFFSETS
  localparam logic [11:0] TIME_NS = 12'h000;
  localparam logic [11:0] TIME_SEC_LO = 12'h004;
  localparam logic [11:0] TIME_SEC_HI = 12'h008;
  localparam logic [11:0] TIME_FRAC = 12'h00C;
  localparam logic [11:0] INCR_NS = 12'h010;
  localparam logic [11:0] INCR_FRAC = 12'h014;
  localparam logic [11:0] CONTROL = 12'h018;
  localparam logic [11:0] PPS_WIDTH = 12'h01C;
  localparam logic [11:0] SET_NS = 12'h020;
  localparam logic [11:0] SET_SEC_LO = 12'h024;
  localparam logic [11:0] SET_SEC_HI = 12'h028;
  localparam logic [11:0] STEP_NS = 12'h030;
  localparam logic [11:0] STEP_SEC_LO = 12'h034;
  localparam logic [11:0] STEP_SEC_HI = 12'h038;
  localparam logic [11:0] COMMAND = 12'h040;
  localparam logic [11:0] STATUS = 12'h044;
  localparam logic [11:0] STEP_AT_NS = 12'h048;
  localparam logic [11:0] STEP_AT_SEC_LO = 12'h04C;
  localparam logic [11:0] CAPTURE_BASE = 12'h050;  // 0x50 capture 0, 0x60 capture 1
  localparam logic [3:0] CAPTURE_NS = 4'h0;
  localparam logic [3:0] CAPTURE_SEC_LO = 4'h4;
  localparam logic [3:0] CAPTURE_SEC_HI = 4'h8;
  localparam logic [3:0] CAPTURE_STATUS = 4'hC;

  localparam logic [1:0] COMMAND_SET = 2'd1;
  localparam logic [1:0] COMMAND_STEP = 2'd2;

  localparam logic [NS_W-1:0] STEP_LEAD_NS = NS_W'(1000);
  localparam logic [NS_W-1:0] RESET_PPS_WIDTH = NS_W'(100_000_000);
  localparam logic [7:0] RESET_INCR_NS = 8'd2;
  localparam logic [FRAC_W-1:0] RESET_INCR_FRAC = 32'hC71C_71C7;
  localparam logic signed [NS_W+1:0] BILLION = (NS_W + 2)'(NS_PER_SEC);

  // SOFTWARE REGISTERS
  logic [        7:0]                    incr_ns_q;
  logic [ FRAC_W-1:0]                    incr_frac_q;
  logic [ FRAC_W-1:0]                    incr_frac_staged_q;
  logic                                  pps_enable_q;
  logic [        1:0]                    capture_enable_q;
  logic [   NS_W-1:0]                    pps_width_q;
  logic [   NS_W-1:0]                    set_ns_q;
  logic [  SEC_W-1:0]                    set_sec_q;
  logic [   NS_W-1:0]                    step_ns_q;
  logic [  SEC_W-1:0]                    step_sec_q;
  logic                                  step_negative_q;
  logic                                  refused_q;
  logic [EPOCH_W-1:0]                    latched_epoch_q;
  logic [  SEC_W-1:0]                    latched_sec_q;
  logic [ FRAC_W-1:0]                    latched_frac_q;
  logic [        1:0][EPOCH_W+SEC_W-1:0] capture_latched_q;

  // COMMAND SEQUENCE
  // A set is turned into an offset from the time at the command write, and
  // every command is scheduled STEP_LEAD_NS after that time.
  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_LEAD,    // step_at = command time + lead, before the seconds wrap
    SEQ_WRAP,
    SEQ_DIFF,    // set only: set value minus command time
    SEQ_BORROW,
    SEQ_SIGN,
    SEQ_ARM
  } sequence_e;

  sequence_e                          sequence_q;
  logic                               is_set_q;
  logic        [      SEC_W-1:0]      command_sec_q;
  logic        [       NS_W-1:0]      command_ns_q;
  logic signed [       NS_W+1:0]      at_ns_raw_q;
  logic        [      SEC_W-1:0]      at_sec_q;
  logic        [       NS_W-1:0]      at_ns_q;
  logic signed [       NS_W+1:0]      diff_ns_q;
  logic signed [        SEC_W:0]      diff_sec_q;
  logic                               arm_negative_q;
  logic        [      SEC_W-1:0]      arm_sec_q;
  logic        [       NS_W-1:0]      arm_ns_q;

  logic                               clock_busy;
  logic                               arm;

  // BUS DECODE
  logic                               access;
  logic                               read;
  logic                               write;
  logic        [           11:0]      offset;
  logic        [           31:0]      wdata;
  logic                               capture_window;
  logic                               capture_index;
  logic        [            3:0]      capture_offset;
  logic                               command_valid;
  logic                               command_refused;
  logic        [            1:0]      capture_pop;
  logic        [            1:0]      capture_clear;
  logic                               read_ok;
  logic                               write_ok;
  logic        [           31:0]      read_data;
  reg_rsp_t                           rsp_q;
  logic                               unused_strobes;

  // CAPTURES
  logic        [            1:0]      capture_valid;
  ptp_time_t   [            1:0]      capture_head;
  logic        [            1:0][2:0] capture_level;
  logic        [            1:0][7:0] capture_overflow;
  logic        [NS_W+FRAC_W-1:0]      capture_latency_q;

  // The bus holds a request until ready, so a request is taken only in a
  // cycle that is not already answering.
  // Writes are full words, so the byte strobes are not looked at.
  assign unused_strobes = ^reg_req_i.wstrb;

  assign access = reg_req_i.valid && !rsp_q.ready;
  assign read = access && !reg_req_i.write;
  assign write = access && reg_req_i.write;
  assign offset = reg_req_i.addr[11:0];
  assign wdata = reg_req_i.wdata;
  assign capture_window = ((offset[11:4] == CAPTURE_BASE[11:4]) ||
                           (offset[11:4] == CAPTURE_BASE[11:4] + 8'd1)) && (offset[1:0] == 2'b00);
  assign capture_index = (offset[11:4] == CAPTURE_BASE[11:4] + 8'd1);
  assign capture_offset = offset[3:0];

  assign command_valid = (wdata[1:0] == COMMAND_SET) ||
      ((wdata[1:0] == COMMAND_STEP) && (32'(step_ns_q) < NS_PER_SEC));
  assign command_refused = write && (offset == COMMAND) &&
      (!command_valid || (sequence_q != SEQ_IDLE) || clock_busy);

  always_comb begin
    read_ok = 1'b1;
    read_data = '0;
    capture_pop = '0;
    unique case (offset)
      TIME_NS: read_data = 32'(now_o.ns);
      TIME_SEC_LO: read_data = latched_sec_q[31:0];
      TIME_SEC_HI: read_data = {latched_epoch_q, latched_sec_q[47:32]};
      TIME_FRAC: read_data = latched_frac_q;
      INCR_NS: read_data = 32'(incr_ns_q);
      INCR_FRAC: read_data = incr_frac_q;
      CONTROL: read_data = {29'd0, capture_enable_q, pps_enable_q};
      PPS_WIDTH: read_data = 32'(pps_width_q);
      SET_NS: read_data = 32'(set_ns_q);
      SET_SEC_LO: read_data = set_sec_q[31:0];
      SET_SEC_HI: read_data = 32'(set_sec_q[47:32]);
      STEP_NS: read_data = 32'(step_ns_q);
      STEP_SEC_LO: read_data = step_sec_q[31:0];
      STEP_SEC_HI: read_data = {step_negative_q, 15'd0, step_sec_q[47:32]};
      COMMAND: read_data = '0;
      STATUS: read_data = {now_o.epoch, 14'd0, refused_q, clock_busy || (sequence_q != SEQ_IDLE)};
      STEP_AT_NS: read_data = 32'(bcast_o.step_at_ns);
      STEP_AT_SEC_LO: read_data = bcast_o.step_at_sec[31:0];
      default: begin
        read_ok = 1'b0;
        if (capture_window) begin
          read_ok = 1'b1;
          unique case (capture_offset)
            CAPTURE_NS: begin
              read_data = capture_valid[capture_index] ?
                  {2'b10, capture_head[capture_index].ns} : '0;
              capture_pop[capture_index] = read && capture_valid[capture_index];
            end
            CAPTURE_SEC_LO: read_data = capture_latched_q[capture_index][31:0];
            CAPTURE_SEC_HI: read_data = capture_latched_q[capture_index][63:32];
            default:
            read_data = {
              16'd0, capture_overflow[capture_index], 5'd0, capture_level[capture_index]
            };
          endcase
        end
      end
    endcase
  end

  always_comb begin
    write_ok = 1'b1;
    capture_clear = '0;
    unique case (offset)
      INCR_NS, INCR_FRAC, CONTROL, PPS_WIDTH, SET_NS, SET_SEC_LO, SET_SEC_HI, STEP_NS,
      STEP_SEC_LO, STEP_SEC_HI, STATUS:
      write_ok = 1'b1;
      COMMAND: write_ok = !command_refused;
      default: begin
        write_ok = capture_window && (capture_offset == CAPTURE_STATUS);
        capture_clear[capture_index] = write && write_ok;
      end
    endcase
  end

  // REGISTER WRITES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      incr_ns_q          <= RESET_INCR_NS;
      incr_frac_q        <= RESET_INCR_FRAC;
      incr_frac_staged_q <= RESET_INCR_FRAC;
      pps_enable_q       <= 1'b1;
      capture_enable_q   <= '0;
      pps_width_q        <= RESET_PPS_WIDTH;
      set_ns_q           <= '0;
      set_sec_q          <= '0;
      step_ns_q          <= '0;
      step_sec_q         <= '0;
      step_negative_q    <= 1'b0;
      refused_q          <= 1'b0;
      latched_epoch_q    <= '0;
      latched_sec_q      <= '0;
      latched_frac_q     <= '0;
      capture_latched_q  <= '0;
      rsp_q              <= '0;
    end else begin
      rsp_q <= '0;
      if (access) begin
        rsp_q.ready <= 1'b1;
        rsp_q.error <= write ? !write_ok : !read_ok;
        rsp_q.rdata <= read ? read_data : '0;
      end

      if (read && offset == TIME_NS) begin
        latched_epoch_q <= now_o.epoch;
        latched_sec_q   <= now_o.sec;
        latched_frac_q  <= now_o.frac;
      end
      for (int i = 0; i < 2; i++) begin
        if (capture_pop[i]) begin
          capture_latched_q[i] <= {capture_head[i].epoch, capture_head[i].sec};
        end
      end

      if (write) begin
        unique case (offset)
          INCR_NS: begin
            incr_ns_q   <= wdata[7:0];
            incr_frac_q <= incr_frac_staged_q;
          end
          INCR_FRAC:   incr_frac_staged_q <= wdata;
          CONTROL: begin
            pps_enable_q     <= wdata[0];
            capture_enable_q <= wdata[2:1];
          end
          PPS_WIDTH:   pps_width_q <= wdata[NS_W-1:0];
          SET_NS:      set_ns_q <= wdata[NS_W-1:0];
          SET_SEC_LO:  set_sec_q[31:0] <= wdata;
          SET_SEC_HI:  set_sec_q[47:32] <= wdata[15:0];
          STEP_NS:     step_ns_q <= wdata[NS_W-1:0];
          STEP_SEC_LO: step_sec_q[31:0] <= wdata;
          STEP_SEC_HI: begin
            step_sec_q[47:32] <= wdata[15:0];
            step_negative_q   <= wdata[31];
          end
          STATUS: begin
            if (wdata[1]) refused_q <= 1'b0;
          end
          default:     ;
        endcase
      end
      if (command_refused) begin
        refused_q <= 1'b1;
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  // COMMAND SEQUENCER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sequence_q     <= SEQ_IDLE;
      is_set_q       <= 1'b0;
      command_sec_q  <= '0;
      command_ns_q   <= '0;
      at_ns_raw_q    <= '0;
      at_sec_q       <= '0;
      at_ns_q        <= '0;
      diff_ns_q      <= '0;
      diff_sec_q     <= '0;
      arm_negative_q <= 1'b0;
      arm_sec_q      <= '0;
      arm_ns_q       <= '0;
    end else begin
      unique case (sequence_q)
        SEQ_IDLE: begin
          if (write && offset == COMMAND && !command_refused) begin
            sequence_q     <= SEQ_LEAD;
            is_set_q       <= (wdata[1:0] == COMMAND_SET);
            command_sec_q  <= now_o.sec;
            command_ns_q   <= now_o.ns;
            arm_negative_q <= step_negative_q;
            arm_sec_q      <= step_sec_q;
            arm_ns_q       <= step_ns_q;
          end
        end
        SEQ_LEAD: begin
          at_ns_raw_q <= (NS_W + 2)'(command_ns_q) + (NS_W + 2)'(STEP_LEAD_NS) - BILLION;
          at_sec_q    <= command_sec_q;
          sequence_q  <= SEQ_WRAP;
        end
        SEQ_WRAP: begin
          if (at_ns_raw_q < 0) begin
            at_ns_q <= NS_W'(at_ns_raw_q + BILLION);
          end else begin
            at_ns_q  <= NS_W'(at_ns_raw_q);
            at_sec_q <= at_sec_q + 1'b1;
          end
          sequence_q <= is_set_q ? SEQ_DIFF : SEQ_ARM;
        end
        SEQ_DIFF: begin
          diff_ns_q  <= (NS_W + 2)'(set_ns_q) - (NS_W + 2)'(command_ns_q);
          diff_sec_q <= (SEC_W + 1)'(set_sec_q) - (SEC_W + 1)'(command_sec_q);
          sequence_q <= SEQ_BORROW;
        end
        SEQ_BORROW: begin
          if (diff_ns_q < 0) begin
            diff_ns_q  <= diff_ns_q + BILLION;
            diff_sec_q <= diff_sec_q - 1'b1;
          end
          sequence_q <= SEQ_SIGN;
        end
        SEQ_SIGN: begin
          // Sign and magnitude: -(s * 1e9 + n) = (-s - 1) * 1e9 + (1e9 - n)
          arm_negative_q <= diff_sec_q < 0;
          if (diff_sec_q >= 0) begin
            arm_sec_q <= SEC_W'(diff_sec_q);
            arm_ns_q  <= NS_W'(diff_ns_q);
          end else if (diff_ns_q == 0) begin
            arm_sec_q <= SEC_W'(-diff_sec_q);
            arm_ns_q  <= '0;
          end else begin
            arm_sec_q <= SEC_W'(~diff_sec_q);
            arm_ns_q  <= NS_W'(BILLION - diff_ns_q);
          end
          sequence_q <= SEQ_ARM;
        end
        default: begin
          sequence_q <= SEQ_IDLE;
        end
      endcase
    end
  end

  assign arm = (sequence_q == SEQ_ARM);

  // MASTER CLOCK
  logic second;

  mtn_time_clock #(
      .RESET_INCR_NS  (RESET_INCR_NS),
      .RESET_INCR_FRAC(RESET_INCR_FRAC)
  ) u_clock (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .incr_ns_i      (incr_ns_q),
      .incr_frac_i    (incr_frac_q),
      .arm_i          (arm),
      .step_at_sec_i  (at_sec_q),
      .step_at_ns_i   (at_ns_q),
      .step_negative_i(arm_negative_q),
      .step_sec_i     (arm_sec_q),
      .step_ns_i      (arm_ns_q),
      .pps_enable_i   (pps_enable_q),
      .pps_width_i    (pps_width_q),
      .now_o          (now_o),
      .bcast_o        (bcast_o),
      .busy_o         (clock_busy),
      .pps_o          (pps_o),
      .second_o       (second)
  );

  assign irq_pps_o = second;

  // CAPTURE INPUTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_latency_q <= '0;
    end else begin
      capture_latency_q <= {NS_W'(incr_ns_q), incr_frac_q} + ({NS_W'(incr_ns_q), incr_frac_q} >> 1);
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_capture
    mtn_time_capture #(
        .DEPTH(4)
    ) u_capture (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .enable_i        (capture_enable_q[i]),
        .capture_i       (capture_i[i]),
        .now_i           (now_o),
        .latency_i       (capture_latency_q),
        .pop_i           (capture_pop[i]),
        .valid_o         (capture_valid[i]),
        .head_o          (capture_head[i]),
        .level_o         (capture_level[i]),
        .clear_overflow_i(capture_clear[i]),
        .overflow_o      (capture_overflow[i])
    );
  end

  assign irq_capture_o = capture_valid;

  // ASSERTIONS
  `MTN_ASSERT(ReadyIsOnePulse, reg_rsp_o.ready |=> !reg_rsp_o.ready, clk_i, rst_ni)
  `MTN_ASSERT(ReadyOnlyForRequest, reg_rsp_o.ready |-> $past(reg_req_i.valid), clk_i, rst_ni)
  `MTN_ASSERT_HANDSHAKE(RequestHeld, reg_req_i.valid, reg_rsp_o.ready, {
                        reg_req_i.write, reg_req_i.addr, reg_req_i.wdata}, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(ArmWhileBusy, arm && clock_busy, clk_i, rst_ni)

endmodule
