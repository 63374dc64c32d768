// Host timestamp FIFO: gPTP event and tagged transmit timestamps for software.

`include "mtn_assert.svh"

module mtn_ts_fifo
  import mtn_pkg::*;
#(
    parameter int unsigned DEPTH = 64
) (
    input  logic      clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input  logic      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic      rx_valid_i,
    input  ts_event_t rx_event_i,
    input  logic      tx_valid_i,
    input  ts_event_t tx_event_i,
    // verilator lint_off UNUSEDSIGNAL
    // Byte strobes are ignored because every register is written as a word.
    input  reg_req_t  reg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output reg_rsp_t  reg_rsp_o,
    output logic      irq_not_empty_o,
    output logic      irq_overflow_o
);

  localparam logic [11:0] ADDR_STATUS = 12'h000;
  localparam logic [11:0] ADDR_OVERFLOW_COUNT = 12'h004;
  localparam logic [11:0] ADDR_ENTRY_POP = 12'h010;
  localparam logic [11:0] ADDR_ENTRY_NS = 12'h014;
  localparam logic [11:0] ADDR_ENTRY_SEC = 12'h018;
  localparam int unsigned COUNT_W = $clog2(DEPTH) + 1;

  // INPUT STAGE
  // Two events can arrive in one cycle and one enters the FIFO per cycle,
  // so up to two wait here. Events that find no room are counted and lost.
  ts_event_t [1:0] stage_q;
  logic      [1:0] stage_count_q;
  logic            fifo_ready;
  logic            fifo_push;
  logic      [1:0] lost;

  ts_event_t [1:0] stage_d;
  logic      [1:0] stage_count_d;

  assign fifo_push = (stage_count_q != '0) && fifo_ready;

  always_comb begin
    ts_event_t [1:0] queue;
    logic      [2:0] queued;

    queue  = '0;
    queued = '0;
    for (int index = 0; index < 2; index++) begin
      if (2'(index) < stage_count_q && !(fifo_push && index == 0)) begin
        queue[queued[0]] = stage_q[index];
        queued           = queued + 1'b1;
      end
    end
    if (rx_valid_i) begin
      if (queued < 3'd2) begin
        queue[queued[0]] = rx_event_i;
      end
      queued = queued + 1'b1;
    end
    if (tx_valid_i) begin
      if (queued < 3'd2) begin
        queue[queued[0]] = tx_event_i;
      end
      queued = queued + 1'b1;
    end
    stage_d       = queue;
    stage_count_d = (queued > 3'd2) ? 2'd2 : 2'(queued);
    lost          = (queued > 3'd2) ? 2'(queued - 3'd2) : 2'd0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q       <= '0;
      stage_count_q <= '0;
    end else begin
      stage_q       <= stage_d;
      stage_count_q <= stage_count_d;
    end
  end

  // FIFO
  logic                    fifo_valid;
  ts_event_t               fifo_head;
  logic                    fifo_pop;
  logic      [COUNT_W-1:0] fifo_count;

  mtn_sync_fifo #(
      .WIDTH($bits(ts_event_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(fifo_push),
      .wr_data_i (stage_q[0]),
      .wr_ready_o(fifo_ready),
      .rd_valid_o(fifo_valid),
      .rd_data_o (fifo_head),
      .rd_ready_i(fifo_pop),
      .count_o   (fifo_count)
  );

  // REGISTERS
  logic            accept;
  logic     [11:0] address;
  logic            known;
  logic            read_only;
  logic            refused;
  logic     [31:0] rdata;
  reg_rsp_t        rsp_q;
  logic            held_valid_q;
  ts_t             held_ts_q;
  logic            overflow_q;
  logic     [31:0] overflow_count_q;
  logic            clear_sticky;
  logic            clear_count;

  assign accept  = reg_req_i.valid && !rsp_q.ready;
  assign address = reg_req_i.addr[11:0];

  always_comb begin
    known     = (reg_req_i.addr[15:12] == '0);
    read_only = 1'b1;
    rdata     = '0;
    unique case (address)
      ADDR_STATUS: begin
        rdata     = {16'h0, 8'(fifo_count), 6'h0, overflow_q, fifo_valid};
        read_only = 1'b0;
      end
      ADDR_OVERFLOW_COUNT: begin
        rdata     = overflow_count_q;
        read_only = 1'b0;
      end
      ADDR_ENTRY_POP: begin
        rdata = {
          fifo_valid,
          fifo_head.egress,
          fifo_head.host_tagged,
          1'b0,
          fifo_head.port,
          fifo_head.msg_type,
          4'h0,
          fifo_head.seq_id_or_tag
        };
        if (!fifo_valid) begin
          rdata = '0;
        end
      end
      ADDR_ENTRY_NS:  rdata = held_valid_q ? 32'(held_ts_q.ns) : 32'h0;
      ADDR_ENTRY_SEC: rdata = held_valid_q ? {held_ts_q.epoch, held_ts_q.sec} : 32'h0;
      default:        known = 1'b0;
    endcase
  end

  assign fifo_pop = accept && !reg_req_i.write && known && (address == ADDR_ENTRY_POP) && fifo_valid;
  assign refused = !known || (reg_req_i.write && read_only);
  assign clear_sticky = accept && reg_req_i.write && !refused && (address == ADDR_STATUS) &&
      reg_req_i.wdata[1];
  assign clear_count = accept && reg_req_i.write && !refused && (address == ADDR_OVERFLOW_COUNT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q            <= '0;
      held_valid_q     <= 1'b0;
      held_ts_q        <= '0;
      overflow_q       <= 1'b0;
      overflow_count_q <= '0;
    end else begin
      rsp_q <= '0;
      if (accept) begin
        rsp_q.ready <= 1'b1;
        rsp_q.error <= refused;
        rsp_q.rdata <= reg_req_i.write ? 32'h0 : rdata;
        if (!reg_req_i.write && known && address == ADDR_ENTRY_POP) begin
          held_valid_q <= fifo_valid;
          held_ts_q    <= fifo_valid ? fifo_head.ts : '0;
        end
      end

      // A loss in the same cycle as a clear is kept
      if (lost != '0) begin
        overflow_q <= 1'b1;
      end else if (clear_sticky) begin
        overflow_q <= 1'b0;
      end
      overflow_count_q <= (clear_count ? 32'h0 : overflow_count_q) + 32'(lost);
    end
  end

  assign reg_rsp_o       = rsp_q;
  assign irq_not_empty_o = fifo_valid;
  assign irq_overflow_o  = (lost != '0);

  `MTN_ASSERT_NEVER(PopWhenEmpty, fifo_pop && !fifo_valid, clk_i, rst_ni)
  `MTN_ASSERT(StageBound, stage_count_q <= 2'd2, clk_i, rst_ni)
  `MTN_ASSERT(FifoCountBound, fifo_count <= COUNT_W'(DEPTH), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(ReadyTwice, rsp_q.ready && $past(rsp_q.ready), clk_i, rst_ni)

endmodule
