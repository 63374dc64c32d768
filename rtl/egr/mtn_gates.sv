// Scheduled gates of the line ports, with their registers and list table.

`include "mtn_assert.svh"

module mtn_gates #(
    parameter  int unsigned N_LINE_PORTS = 10,
    parameter  int unsigned DEPTH        = 256,
    localparam int unsigned NUM_CLASSES  = mtn_pkg::NUM_CLASSES,
    localparam int unsigned INDEX_W      = $clog2(DEPTH),
    localparam int unsigned LENGTH_W     = $clog2(DEPTH + 1),
  localparam int unsigned REMAIN_W     = mtn_pkg::GATE_REMAIN_W
) (
    input  logic                                     clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  mtn_pkg::time_bcast_t                     time_bcast_i,
    input  mtn_pkg::reg_req_t                        reg_req_i,
    output mtn_pkg::reg_rsp_t                        reg_rsp_o,
    // Entry data above the interval, states and operation is ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtn_pkg::tbl_req_t                        tbl_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output mtn_pkg::tbl_rsp_t                        tbl_rsp_o,
    output logic                                     init_done_o,
    output mtn_pkg::gate_status_t [N_LINE_PORTS-1:0] gate_status_o,
    output mtn_pkg::gate_runs_t   [N_LINE_PORTS-1:0] gate_runs_o,
    output logic                  [N_LINE_PORTS-1:0] gate_enable_o,      // GATE_CONTROL.ENABLE
    output mtn_pkg::gate_gen_t    [N_LINE_PORTS-1:0] gate_generation_o,
    input  logic                  [N_LINE_PORTS-1:0] renew_i,            // a copy in flight is stale
    output logic                                     irq_change_o
);

  import mtn_gate_pkg::*;

  // Resolution of the gate timing in tenths of a nanosecond: one core
  // cycle, rounded up
  localparam logic [31:0] TICK_GRANULARITY = 32'd28;

  // Admin closes: the generation advances at least QUIET_CYCLES after the
  // last advance or change request, and the classes close CLOSE_CYCLES after
  // the new generation shows. 711/256 ns is just below the nominal period.
  localparam int unsigned QUIET_CYCLES = 300;
  localparam int unsigned CLOSE_CYCLES = 360;
  localparam int unsigned PERIOD_FP = 711;
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);
  localparam int unsigned COUNT_W = $clog2(CLOSE_CYCLES + 3);
  localparam int unsigned LEFT_FP_W = $clog2((CLOSE_CYCLES + 2) * PERIOD_FP);

  // REGISTER OFFSETS INSIDE A PORT'S 0x100 BYTES
  localparam logic [7:0] CONTROL_ADDR = 8'h00;
  localparam logic [7:0] ADMIN_GATES_ADDR = 8'h04;
  localparam logic [7:0] ADMIN_LENGTH_ADDR = 8'h08;
  localparam logic [7:0] ADMIN_BASE_NS_ADDR = 8'h0c;
  localparam logic [7:0] ADMIN_BASE_SEC_LO_ADDR = 8'h10;
  localparam logic [7:0] ADMIN_BASE_SEC_HI_ADDR = 8'h14;
  localparam logic [7:0] ADMIN_CYCLE_ADDR = 8'h18;
  localparam logic [7:0] ADMIN_EXTENSION_ADDR = 8'h1c;
  localparam logic [7:0] HOLD_ADVANCE_ADDR = 8'h20;
  localparam logic [7:0] CONFIG_CHANGE_ADDR = 8'h24;
  localparam logic [7:0] STATUS_ADDR = 8'h28;
  localparam logic [7:0] CHANGE_NS_ADDR = 8'h2c;
  localparam logic [7:0] CHANGE_SEC_LO_ADDR = 8'h30;
  localparam logic [7:0] CHANGE_SEC_HI_ADDR = 8'h34;
  localparam logic [7:0] CHANGE_ERROR_ADDR = 8'h38;
  localparam logic [7:0] TICK_ADDR = 8'h3c;
  localparam logic [7:0] OPER_GATES_ADDR = 8'h40;
  localparam logic [7:0] OPER_LENGTH_ADDR = 8'h44;
  localparam logic [7:0] OPER_BASE_NS_ADDR = 8'h48;
  localparam logic [7:0] OPER_BASE_SEC_LO_ADDR = 8'h4c;
  localparam logic [7:0] OPER_BASE_SEC_HI_ADDR = 8'h50;
  localparam logic [7:0] OPER_CYCLE_ADDR = 8'h54;
  localparam logic [7:0] OPER_EXTENSION_ADDR = 8'h58;

  // ADMIN REGISTERS
  logic       [N_LINE_PORTS-1:0]                  enable_q;
  logic       [N_LINE_PORTS-1:0][NUM_CLASSES-1:0] admin_gates_q;
  logic       [N_LINE_PORTS-1:0][   LENGTH_W-1:0] admin_length_q;
  gate_time_t [N_LINE_PORTS-1:0]                  admin_base_q;
  logic       [N_LINE_PORTS-1:0][           31:0] admin_cycle_q;
  logic       [N_LINE_PORTS-1:0][           31:0] admin_extension_q;
  logic       [N_LINE_PORTS-1:0][           31:0] hold_advance_q;
  logic       [N_LINE_PORTS-1:0][           31:0] change_errors_q;
  logic       [N_LINE_PORTS-1:0]                  change;

  // ADMIN CLOSES
  logic       [N_LINE_PORTS-1:0][NUM_CLASSES-1:0] waiting_q;  // closed, no advance yet
  logic       [N_LINE_PORTS-1:0][NUM_CLASSES-1:0] closing_q;  // advanced, open until the count ends
  logic       [N_LINE_PORTS-1:0][    COUNT_W-1:0] close_count_q;
  logic       [N_LINE_PORTS-1:0][  LEFT_FP_W-1:0] close_left_q;  // ns to the close, 8 fraction bits
  logic       [N_LINE_PORTS-1:0][    QUIET_W-1:0] quiet_q;
  logic       [N_LINE_PORTS-1:0][            1:0] bump_q;
  logic       [N_LINE_PORTS-1:0]                  renew_start;
  logic       [N_LINE_PORTS-1:0]                  bumping;

  // ENGINE OUTPUTS
  logic       [N_LINE_PORTS-1:0][            1:0] change_errors;
  logic       [N_LINE_PORTS-1:0]                  pending;
  gate_time_t [N_LINE_PORTS-1:0]                  change_time;
  logic       [N_LINE_PORTS-1:0]                  changed;
  logic       [N_LINE_PORTS-1:0]                  accepted;
  logic       [N_LINE_PORTS-1:0]                  running;
  gate_time_t [N_LINE_PORTS-1:0]                  oper_base;
  logic       [N_LINE_PORTS-1:0][           31:0] oper_cycle;
  logic       [N_LINE_PORTS-1:0][           31:0] oper_extension;
  logic       [N_LINE_PORTS-1:0][   LENGTH_W-1:0] oper_length;
  logic       [N_LINE_PORTS-1:0][    INDEX_W-1:0] entry;
  logic       [N_LINE_PORTS-1:0]                  init_done;
  logic       [N_LINE_PORTS-1:0]                  table_valid;
  logic       [N_LINE_PORTS-1:0]                  table_done;
  logic       [N_LINE_PORTS-1:0]                  table_refused;
  logic       [N_LINE_PORTS-1:0][NUM_CLASSES-1:0] table_gates;
  logic       [N_LINE_PORTS-1:0][            1:0] table_op;
  logic       [N_LINE_PORTS-1:0][           31:0] table_interval;
  logic       [N_LINE_PORTS-1:0][           31:0] table_offset;

  // TABLE REQUEST
  // Index bits 7 to 0 select the entry, bit 8 the oper list and bits 12 to
  // 9 the port.
  typedef struct packed {
    logic             gate_table;
    mtn_pkg::tbl_op_e op;
    logic [15:0]      index;
    logic [41:0]      data;        // interval, gate states and operation
  } request_t;

  request_t                         request_q;
  logic                             request_valid_q;
  logic                             request_ok;
  // The operation of the current entry reaches the scheduler as the hold.
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [N_LINE_PORTS-1:0][1:0] current_op;
  /* verilator lint_on UNUSEDSIGNAL */

  assign request_ok = request_q.gate_table && (32'(request_q.index[12:9]) < N_LINE_PORTS) &&
      (request_q.index[15:13] == '0) &&
      ((request_q.op == mtn_pkg::TBL_OP_WRITE) || (request_q.op == mtn_pkg::TBL_OP_READ));

  // SHARED TIME TERMS
  mtn_gate_pkg::gate_clock_t gate_clock;
  mtn_gate_pkg::gate_time_t  now_margin;
  mtn_gate_pkg::gate_time_t  now_accept;

  mtn_gate_clock u_clock (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .time_bcast_i(time_bcast_i),
      .clock_o     (gate_clock),
      .now_margin_o(now_margin),
      .now_accept_o(now_accept)
  );

  for (genvar p = 0; p < N_LINE_PORTS; p++) begin : g_port
    assign table_valid[p] = request_valid_q && request_ok && (request_q.index[12:9] == 4'(p));

    mtn_gate_list #(
        .N_GATES (NUM_CLASSES),
        .EXTRA_W (2),
        .DEPTH   (DEPTH),
        .HOLD_OPS(1'b1)
    ) u_list (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .time_bcast_i     (time_bcast_i),
        .clock_i          (gate_clock),
        .now_margin_i     (now_margin),
        .now_accept_i     (now_accept),
        .enable_i         (enable_q[p]),
        .admin_gates_i    (admin_gates_q[p] | waiting_q[p] | closing_q[p]),
        .admin_extra_i    (2'(mtn_pkg::GATE_OP_SET)),
        .admin_base_i     (admin_base_q[p]),
        .admin_cycle_i    (admin_cycle_q[p]),
        .admin_extension_i(admin_extension_q[p]),
        .admin_length_i   (admin_length_q[p]),
        .hold_advance_i   (hold_advance_q[p]),
        .admin_close_i    (closing_q[p]),
        .admin_left_i     (REMAIN_W'(close_left_q[p][LEFT_FP_W-1:8])),
        .change_i         (change[p]),
        .change_errors_o  (change_errors[p]),
        .pending_o        (pending[p]),
        .change_time_o    (change_time[p]),
        .changed_o        (changed[p]),
        .accepted_o       (accepted[p]),
        .running_o        (running[p]),
        .oper_base_o      (oper_base[p]),
        .oper_cycle_o     (oper_cycle[p]),
        .oper_extension_o (oper_extension[p]),
        .oper_length_o    (oper_length[p]),
        .entry_o          (entry[p]),
        .tbl_valid_i      (table_valid[p]),
        .tbl_write_i      (request_q.op == mtn_pkg::TBL_OP_WRITE),
        .tbl_oper_i       (request_q.index[8]),
        .tbl_entry_i      (request_q.index[INDEX_W-1:0]),
        .tbl_gates_i      (request_q.data[39:32]),
        .tbl_extra_i      (request_q.data[41:40]),
        .tbl_interval_i   (request_q.data[31:0]),
        .tbl_done_o       (table_done[p]),
        .tbl_refused_o    (table_refused[p]),
        .tbl_gates_o      (table_gates[p]),
        .tbl_extra_o      (table_op[p]),
        .tbl_interval_o   (table_interval[p]),
        .tbl_offset_o     (table_offset[p]),
        .init_done_o      (init_done[p]),
        .open_o           (gate_status_o[p].open),
        .remain_o         (gate_status_o[p].remain),
        .hold_o           (gate_status_o[p].hold),
        .extra_o          (current_op[p]),
        .hold_remain_o    (gate_runs_o[p].hold_remain),
        .hold_limited_o   (gate_runs_o[p].hold_limited),
        .windows_known_o  (gate_runs_o[p].windows_known),
        .window_o         (gate_runs_o[p].window),
        .free_window_o    (gate_runs_o[p].free_window)
    );
  end

  assign init_done_o   = &init_done;
  assign gate_enable_o = enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q       <= '0;
      request_valid_q <= 1'b0;
      tbl_rsp_o       <= '0;
      irq_change_o    <= 1'b0;
    end else begin
      irq_change_o   <= |changed;
      tbl_rsp_o.done <= 1'b0;
      if (tbl_req_i.valid) begin
        request_q <= '{
            gate_table: tbl_req_i.table_id == mtn_pkg::TBL_GATE_LIST,
            op: tbl_req_i.op,
            index: tbl_req_i.index,
            data: tbl_req_i.data[41:0]
        };
        request_valid_q <= 1'b1;
      end else if (request_valid_q && !request_ok) begin
        request_valid_q  <= 1'b0;
        tbl_rsp_o.done   <= 1'b1;
        tbl_rsp_o.status <= request_q.gate_table ? mtn_pkg::TBL_BAD_INDEX : mtn_pkg::TBL_BAD_TABLE;
        tbl_rsp_o.index  <= request_q.index;
        tbl_rsp_o.data   <= '0;
      end else if (request_valid_q && |table_done) begin
        request_valid_q  <= 1'b0;
        tbl_rsp_o.done   <= 1'b1;
        tbl_rsp_o.status <= |table_refused ? mtn_pkg::TBL_BAD_INDEX : mtn_pkg::TBL_OK;
        tbl_rsp_o.index  <= request_q.index;
        tbl_rsp_o.data   <= '0;
        if (request_q.op == mtn_pkg::TBL_OP_READ) begin
          for (int unsigned p = 0; p < N_LINE_PORTS; p++) begin
            if (table_done[p]) begin
              tbl_rsp_o.data[31:0]  <= table_interval[p];
              tbl_rsp_o.data[39:32] <= table_gates[p];
              tbl_rsp_o.data[41:40] <= table_op[p];
              tbl_rsp_o.data[95:64] <= table_offset[p];
            end
          end
        end
      end
    end
  end

  // REGISTER DECODE
  logic [ 7:0] offset;
  logic        start;
  logic        write;
  logic        in_range;
  logic        hit;
  logic        writable;
  logic [31:0] rdata;

  assign offset = reg_req_i.addr[7:0];
  assign start = reg_req_i.valid && !reg_rsp_o.ready;
  assign write = start && reg_req_i.write;
  assign in_range = (reg_req_i.addr[15:12] == '0) && (32'(reg_req_i.addr[11:8]) < N_LINE_PORTS) &&
      (offset[1:0] == 2'b00);

  always_comb begin
    hit = 1'b0;
    writable = 1'b0;
    rdata = '0;
    for (int unsigned p = 0; p < N_LINE_PORTS; p++) begin
      if (in_range && (reg_req_i.addr[11:8] == 4'(p))) begin
        hit = 1'b1;
        writable = 1'b1;
        unique case (offset)
          CONTROL_ADDR: rdata = 32'(enable_q[p]);
          ADMIN_GATES_ADDR: rdata = 32'(admin_gates_q[p]);
          ADMIN_LENGTH_ADDR: rdata = 32'(admin_length_q[p]);
          ADMIN_BASE_NS_ADDR: rdata = 32'(admin_base_q[p].ns);
          ADMIN_BASE_SEC_LO_ADDR: rdata = admin_base_q[p].sec[31:0];
          ADMIN_BASE_SEC_HI_ADDR: rdata = 32'(admin_base_q[p].sec[47:32]);
          ADMIN_CYCLE_ADDR: rdata = admin_cycle_q[p];
          ADMIN_EXTENSION_ADDR: rdata = admin_extension_q[p];
          HOLD_ADVANCE_ADDR: rdata = hold_advance_q[p];
          CONFIG_CHANGE_ADDR: rdata = '0;
          default: begin
            writable = 1'b0;
            unique case (offset)
              STATUS_ADDR:
              rdata = {8'd0, 8'(entry[p]), 13'd0, init_done[p], running[p], pending[p]};
              CHANGE_NS_ADDR: rdata = 32'(change_time[p].ns);
              CHANGE_SEC_LO_ADDR: rdata = change_time[p].sec[31:0];
              CHANGE_SEC_HI_ADDR: rdata = 32'(change_time[p].sec[47:32]);
              CHANGE_ERROR_ADDR: rdata = change_errors_q[p];
              TICK_ADDR: rdata = TICK_GRANULARITY;
              OPER_GATES_ADDR: rdata = 32'(gate_status_o[p].open);
              OPER_LENGTH_ADDR: rdata = 32'(oper_length[p]);
              OPER_BASE_NS_ADDR: rdata = 32'(oper_base[p].ns);
              OPER_BASE_SEC_LO_ADDR: rdata = oper_base[p].sec[31:0];
              OPER_BASE_SEC_HI_ADDR: rdata = 32'(oper_base[p].sec[47:32]);
              OPER_CYCLE_ADDR: rdata = oper_cycle[p];
              OPER_EXTENSION_ADDR: rdata = oper_extension[p];
              default: hit = 1'b0;
            endcase
          end
        endcase
      end
    end
  end

  // ADMIN WRITES AND COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q          <= '0;
      admin_gates_q     <= '1;
      admin_length_q    <= '0;
      admin_base_q      <= '0;
      admin_cycle_q     <= '0;
      admin_extension_q <= '0;
      hold_advance_q    <= '0;
      change_errors_q   <= '0;
      change            <= '0;
    end else begin
      change <= '0;
      for (int unsigned p = 0; p < N_LINE_PORTS; p++) begin
        if (change_errors_q[p] > '1 - 32'(change_errors[p])) begin
          change_errors_q[p] <= '1;
        end else begin
          change_errors_q[p] <= change_errors_q[p] + 32'(change_errors[p]);
        end
      end
      for (int unsigned p = 0; p < N_LINE_PORTS; p++) begin
        if (write && writable && (reg_req_i.addr[11:8] == 4'(p))) begin
          unique case (offset)
            CONTROL_ADDR: enable_q[p] <= reg_req_i.wdata[0];
            ADMIN_GATES_ADDR: admin_gates_q[p] <= reg_req_i.wdata[NUM_CLASSES-1:0];
            ADMIN_LENGTH_ADDR: admin_length_q[p] <= reg_req_i.wdata[LENGTH_W-1:0];
            ADMIN_BASE_NS_ADDR: admin_base_q[p].ns <= reg_req_i.wdata[NS_W-1:0];
            ADMIN_BASE_SEC_LO_ADDR: admin_base_q[p].sec[31:0] <= reg_req_i.wdata;
            ADMIN_BASE_SEC_HI_ADDR: admin_base_q[p].sec[47:32] <= reg_req_i.wdata[15:0];
            ADMIN_CYCLE_ADDR: admin_cycle_q[p] <= reg_req_i.wdata;
            ADMIN_EXTENSION_ADDR: admin_extension_q[p] <= reg_req_i.wdata;
            HOLD_ADVANCE_ADDR: hold_advance_q[p] <= reg_req_i.wdata;
            CONFIG_CHANGE_ADDR: change[p] <= reg_req_i.wdata[0];
            default: ;
          endcase
        end
      end
    end
  end

  // CHANGE GENERATIONS
  // Each accepted change marks the copies selected before it, which MAC tx
  // then finds late. An admin close and a stale copy get an advance of their
  // own, which waits for a quiet time so that advances stay 298 cycles apart
  // and the generation cannot wrap within the reach of a latest start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_generation_o <= '0;
    end else begin
      for (int p = 0; p < N_LINE_PORTS; p++) begin
        if (accepted[p] || bump_q[p][1]) gate_generation_o[p] <= gate_generation_o[p] + 1'b1;
      end
    end
  end

  // ADMIN GATE STATE CLOSES
  // A class that a write of ADMIN_GATE_STATES or the enable closes while no
  // list runs stays open until the generation has advanced and crossed to
  // MAC tx, so that no copy selected while it was open starts after it.
  for (genvar p = 0; p < N_LINE_PORTS; p++) begin : g_close
    logic                   port_write;
    logic [NUM_CLASSES-1:0] value;

    assign port_write = write && writable && (reg_req_i.addr[11:8] == 4'(p));
    assign value = reg_req_i.wdata[NUM_CLASSES-1:0];
    assign bumping[p] = bump_q[p][1];
    assign renew_start[p] = ((|waiting_q[p]) || renew_i[p]) && !(|closing_q[p]) &&
        (quiet_q[p] == QUIET_W'(QUIET_CYCLES)) && !change[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waiting_q[p]     <= '0;
        closing_q[p]     <= '0;
        close_count_q[p] <= '0;
        close_left_q[p]  <= '0;
        quiet_q[p]       <= QUIET_W'(QUIET_CYCLES);
        bump_q[p]        <= '0;
      end else begin
        bump_q[p] <= {bump_q[p][0], renew_start[p]};

        if (change[p] || accepted[p] || bump_q[p][1]) begin
          quiet_q[p] <= '0;
        end else if (quiet_q[p] != QUIET_W'(QUIET_CYCLES)) begin
          quiet_q[p] <= quiet_q[p] + 1'b1;
        end

        // count down to the close
        if (|closing_q[p]) begin
          close_count_q[p] <= close_count_q[p] - 1'b1;
          close_left_q[p]  <= close_left_q[p] - LEFT_FP_W'(PERIOD_FP);
          if (close_count_q[p] == COUNT_W'(2)) closing_q[p] <= '0;
        end
        if (renew_start[p]) begin
          closing_q[p]     <= waiting_q[p];
          waiting_q[p]     <= '0;
          close_count_q[p] <= COUNT_W'(CLOSE_CYCLES + 2);
          close_left_q[p]  <= LEFT_FP_W'((CLOSE_CYCLES + 1) * PERIOD_FP);
        end

        // writes and the running list
        if (!enable_q[p] || running[p]) begin
          waiting_q[p] <= '0;
          closing_q[p] <= '0;
        end
        if (port_write && (offset == CONTROL_ADDR)) begin
          if (!reg_req_i.wdata[0]) begin
            waiting_q[p] <= '0;
            closing_q[p] <= '0;
          end else if (!enable_q[p] && !running[p]) begin
            waiting_q[p] <= ~admin_gates_q[p];
          end
        end
        if (port_write && (offset == ADMIN_GATES_ADDR) && enable_q[p] && !running[p]) begin
          waiting_q[p] <= ((renew_start[p] ? '0 : waiting_q[p]) & ~value) |
              (admin_gates_q[p] & ~value);
          closing_q[p] <= (renew_start[p] ? waiting_q[p] : closing_q[p]) & ~value;
        end
      end
    end
  end

  // RESPONSE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_o <= '0;
    end else begin
      reg_rsp_o.ready <= start;
      reg_rsp_o.error <= start && (reg_req_i.write ? !writable : !hit);
      reg_rsp_o.rdata <= (start && !reg_req_i.write) ? rdata : '0;
    end
  end

  `MTN_ASSERT(ReadyIsPulse, reg_rsp_o.ready |=> !reg_rsp_o.ready, clk_i, rst_ni)
  `MTN_ASSERT_HANDSHAKE(RequestHeld, reg_req_i.valid, reg_rsp_o.ready, reg_req_i, clk_i, rst_ni)
  `MTN_COVER(GenerationAdvanced, |accepted, clk_i, rst_ni)
  `MTN_COVER(AdminCloseAdvanced, |renew_start, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(AdvanceAtAcceptance, |(accepted & bumping), clk_i, rst_ni)
  `MTN_ASSERT(OneTableDone, $onehot0(table_done), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(TableOverlap, tbl_req_i.valid && request_valid_q, clk_i, rst_ni)

endmodule
