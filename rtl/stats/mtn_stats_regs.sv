// Register block of the statistics unit: snapshot control, record window and average.

`include "mtn_assert.svh"

module mtn_stats_regs
  import mtn_pkg::*;
  import mtn_stats_pkg::*;
#(
    parameter int unsigned N_LINE_PORTS = MAX_LINE_PORTS,
    parameter int unsigned N_STREAMS = MAX_STREAMS,
    parameter int unsigned N_RECORDS = N_STREAMS + N_LINE_PORTS + 1
) (
    input  logic                 clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Writes are full words, so the byte strobes are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  reg_req_t             reg_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg_rsp_t             reg_rsp_o,
    // snapshot control
    output logic                 snap_cmd_o,
    output logic                 clear_on_read_o,
    output logic                 time_arm_o,
    output logic          [47:0] snap_at_sec_o,
    output logic          [29:0] snap_at_ns_o,
    input  logic                 time_fired_i,
    input  logic                 busy_i,
    input  logic                 done_i,
    input  logic                 init_done_i,
    // shadow record window
    output logic                 window_req_o,
    output record_index_t        window_index_o,
    input  logic                 window_valid_i,
    input  stat_record_t         window_i
);

  typedef enum logic [1:0] {
    ACCESS_IDLE,
    ACCESS_WINDOW_WAIT,
    ACCESS_WINDOW_LOAD,
    ACCESS_DIVIDE
  } access_state_e;

  // REGISTERS
  access_state_e state_q;
  reg_rsp_t rsp_q;
  logic clear_on_read_q;
  logic time_arm_q;
  logic done_q;
  logic [31:0] snap_count_q;
  logic [29:0] snap_at_ns_q;
  logic [47:0] snap_at_sec_q;
  record_index_t select_q;
  // The generation bit of the window is never read.
  /* verilator lint_off UNUSEDSIGNAL */
  stat_record_t window_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SUM_W-1:32] average_high_q;

  logic [11:0] offset;
  logic new_access;
  logic is_write;
  logic [31:0] wdata;

  assign offset = reg_req_i.addr[11:0];
  assign new_access = reg_req_i.valid && !rsp_q.ready && (state_q == ACCESS_IDLE);
  assign is_write = reg_req_i.write;
  assign wdata = reg_req_i.wdata;

  // RECORD FIELD READS
  // A 48-bit or 56-bit field reads as a low word at its offset and a high
  // word four bytes above it, both from the window, so they always agree.
  logic [63:0] field;
  logic field_hit;
  logic [3:0] drop_code;

  assign drop_code = offset[6:3];

  always_comb begin
    field = '0;
    field_hit = 1'b1;
    unique case ({
      offset[11:3], 3'b000
    })
      STATS_RECEIVED:    field = 64'(window_q.received);
      STATS_FORWARDED:   field = 64'(window_q.forwarded);
      STATS_TRANSMITTED: field = 64'(window_q.transmitted);
      STATS_LAT_COUNT:   field = 64'(window_q.lat_count);
      STATS_LAT_SKIPPED: field = 64'(window_q.lat_skipped);
      STATS_LAT_MIN:     field = 64'(window_q.lat_min);
      STATS_LAT_MAX:     field = 64'(window_q.lat_max);
      STATS_LAT_SUM:     field = 64'(window_q.lat_sum);
      default: begin
        field_hit = 1'b0;
        for (int unsigned r = 1; r < NUM_DROP_REASONS; r++) begin
          if ((offset[11:7] == STATS_DROPPED[11:7]) && (32'(drop_code) == r)) begin
            field = 64'(window_q.dropped[r]);
            field_hit = 1'b1;
          end
        end
      end
    endcase
  end

  // DIVIDER
  logic divider_start;
  // Only the overlap assertion looks at the divider's busy flag.
  /* verilator lint_off UNUSEDSIGNAL */
  logic divider_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic divider_done;
  sum_t quotient;

  mtn_stats_divider u_divider (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (divider_start),
      .dividend_i(window_q.lat_sum),
      .divisor_i (window_q.lat_count),
      .busy_o    (divider_busy),
      .done_o    (divider_done),
      .quotient_o(quotient)
  );

  // ACCESS DECODE
  logic read_hit;
  logic [31:0] read_data;

  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    unique case (offset)
      STATS_CONTROL: begin
        read_data[CONTROL_CLEAR_ON_READ] = clear_on_read_q;
        read_data[CONTROL_TIME_ARM] = time_arm_q;
      end
      STATS_COMMAND: read_data = '0;
      STATS_STATUS: begin
        read_data[STATUS_BUSY] = busy_i;
        read_data[STATUS_DONE] = done_q;
        read_data[STATUS_INIT_DONE] = init_done_i;
      end
      STATS_SNAP_COUNT: read_data = snap_count_q;
      STATS_SNAP_NS: read_data = 32'(snap_at_ns_q);
      STATS_SNAP_SEC_LO: read_data = snap_at_sec_q[31:0];
      STATS_SNAP_SEC_HI: read_data = 32'(snap_at_sec_q[47:32]);
      STATS_SELECT: read_data = 32'(select_q);
      STATS_GEOMETRY: read_data = {8'd0, 8'(N_LINE_PORTS + 1), 16'(N_STREAMS)};
      STATS_LAT_AVG + 12'd4: read_data = 32'(average_high_q);
      default: begin
        read_hit  = field_hit;
        read_data = offset[2] ? field[63:32] : field[31:0];
      end
    endcase
  end

  // ACCESS STATE MACHINE
  logic command_write;
  logic average_read;

  assign command_write = new_access && is_write && (offset == STATS_COMMAND);
  assign average_read = new_access && !is_write && (offset == STATS_LAT_AVG);
  assign divider_start = average_read;
  assign snap_cmd_o = command_write && wdata[0] && !busy_i && init_done_i;
  assign window_req_o = (state_q == ACCESS_WINDOW_WAIT) && !busy_i && init_done_i;
  assign window_index_o = select_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ACCESS_IDLE;
      rsp_q           <= '0;
      clear_on_read_q <= 1'b0;
      time_arm_q      <= 1'b0;
      done_q          <= 1'b0;
      snap_count_q    <= '0;
      snap_at_ns_q    <= '0;
      snap_at_sec_q   <= '0;
      select_q        <= '0;
      window_q        <= '0;
      average_high_q  <= '0;
    end else begin
      rsp_q <= '0;

      // snapshot status
      if (time_fired_i) begin
        time_arm_q <= 1'b0;
      end
      if (done_i) begin
        done_q       <= 1'b1;
        snap_count_q <= snap_count_q + 1'b1;
      end

      unique case (state_q)
        ACCESS_IDLE: begin
          if (new_access && is_write) begin
            rsp_q.ready <= 1'b1;
            unique case (offset)
              STATS_CONTROL: begin
                clear_on_read_q <= wdata[CONTROL_CLEAR_ON_READ];
                if (!time_fired_i) begin
                  time_arm_q <= wdata[CONTROL_TIME_ARM];
                end
              end
              STATS_COMMAND:     rsp_q.error <= wdata[0] && (busy_i || !init_done_i);
              STATS_STATUS: begin
                if (wdata[STATUS_DONE] && !done_i) begin
                  done_q <= 1'b0;
                end
              end
              STATS_SNAP_NS:     snap_at_ns_q <= wdata[29:0];
              STATS_SNAP_SEC_LO: snap_at_sec_q[31:0] <= wdata;
              STATS_SNAP_SEC_HI: snap_at_sec_q[47:32] <= wdata[15:0];
              STATS_SELECT: begin
                if (32'(wdata) < N_RECORDS) begin
                  select_q    <= record_index_t'(wdata);
                  state_q     <= ACCESS_WINDOW_WAIT;
                  rsp_q.ready <= 1'b0;
                end else begin
                  rsp_q.error <= 1'b1;
                end
              end
              default:           rsp_q.error <= 1'b1;
            endcase
          end else if (new_access) begin
            if (offset == STATS_LAT_AVG) begin
              state_q <= ACCESS_DIVIDE;
            end else begin
              rsp_q.ready <= 1'b1;
              rsp_q.error <= !read_hit;
              rsp_q.rdata <= read_data;
            end
          end
        end
        ACCESS_WINDOW_WAIT: begin
          if (window_req_o) begin
            state_q <= ACCESS_WINDOW_LOAD;
          end
        end
        ACCESS_WINDOW_LOAD: begin
          if (window_valid_i) begin
            window_q    <= window_i;
            state_q     <= ACCESS_IDLE;
            rsp_q.ready <= 1'b1;
          end
        end
        ACCESS_DIVIDE: begin
          if (divider_done) begin
            average_high_q <= quotient[SUM_W-1:32];
            state_q        <= ACCESS_IDLE;
            rsp_q.ready    <= 1'b1;
            rsp_q.rdata    <= quotient[31:0];
          end
        end
        default: state_q <= ACCESS_IDLE;
      endcase
    end
  end

  assign reg_rsp_o = rsp_q;
  assign clear_on_read_o = clear_on_read_q;
  assign time_arm_o = time_arm_q;
  assign snap_at_sec_o = snap_at_sec_q;
  assign snap_at_ns_o = snap_at_ns_q;

  // ASSERTIONS
  `MTN_ASSERT_NEVER(a_divider_overlap, divider_start && divider_busy, clk_i, rst_ni)
  `MTN_ASSERT(a_window_answers, window_req_o |=> window_valid_i, clk_i, rst_ni)
  `MTN_ASSERT(a_request_held, (reg_req_i.valid && !reg_rsp_o.ready) |=> reg_req_i.valid, clk_i,
              rst_ni)
  `MTN_ASSERT(a_ready_needs_request, reg_rsp_o.ready |-> reg_req_i.valid, clk_i, rst_ni)

endmodule
