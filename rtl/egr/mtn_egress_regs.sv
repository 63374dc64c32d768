// Registers of the egress region.

`include "mtn_assert.svh"

module mtn_egress_regs #(
    parameter int unsigned N_LINE_PORTS = 10,
    parameter int unsigned N_QENTRIES = 4096,
    parameter int unsigned N_GMII = 8,
    localparam int unsigned NUM_PORTS = N_LINE_PORTS + 1,
    localparam int unsigned NUM_CLASSES = mtn_pkg::NUM_CLASSES,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned NUM_LINE_QUEUES = N_LINE_PORTS * NUM_CLASSES,
    localparam int unsigned LENGTH_W = $clog2(N_QENTRIES + 1),
    localparam int unsigned CREDIT_W = 40,
    localparam int unsigned BOUND_W = 23
) (
    input  logic                                                     clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  mtn_pkg::reg_req_t                                        reg_req_i,
    output mtn_pkg::reg_rsp_t                                        reg_rsp_o,
    // configuration
    output logic              [      NUM_PORTS-1:0][NUM_CLASSES-1:0] preempt_map_o,
    output logic              [      NUM_PORTS-1:0][NUM_CLASSES-1:0] cbs_enable_o,
    output logic              [     NUM_QUEUES-1:0][           31:0] idle_slope_o,
    output logic              [     NUM_QUEUES-1:0][    BOUND_W-1:0] hi_credit_o,
    output logic              [     NUM_QUEUES-1:0][    BOUND_W-1:0] lo_credit_o,
    output logic              [   N_LINE_PORTS-1:0][           15:0] path_express_o,
    output logic              [   N_LINE_PORTS-1:0][           15:0] path_preempt_o,
    output logic              [   N_LINE_PORTS-1:0][            1:0] add_frag_size_o,
    output mtn_pkg::len_t     [NUM_LINE_QUEUES-1:0]                  max_sdu_o,
    // status
    input  logic              [     NUM_QUEUES-1:0][   CREDIT_W-1:0] credit_i,
    input  logic              [     NUM_QUEUES-1:0][   LENGTH_W-1:0] queue_length_i,
    input  logic              [      NUM_PORTS-1:0][           31:0] projection_i,
    input  logic              [      NUM_PORTS-1:0][           31:0] sent_count_i,
    input  logic              [      NUM_PORTS-1:0][           31:0] drop_count_i,
    input  logic              [   N_LINE_PORTS-1:0][           31:0] late_count_i,
    input  logic              [   N_LINE_PORTS-1:0][           31:0] too_long_count_i,
    input  logic              [   N_LINE_PORTS-1:0][           31:0] overrun_count_i,
    input  logic              [       LENGTH_W-1:0]                  free_entries_i,
    input  logic                                                     init_done_i,
    input  logic              [               31:0]                  host_rx_frames_i,
    input  logic              [               31:0]                  host_rx_errors_i,
    input  logic              [               31:0]                  host_tx_frames_i
);

  localparam logic [11:0] LANE_MAP_BASE = 12'h000;
  localparam logic [11:0] CBS_ENABLE_BASE = 12'h040;
  localparam logic [11:0] PROJECTION_BASE = 12'h080;
  localparam logic [11:0] SENT_BASE = 12'h0c0;
  localparam logic [11:0] DROPPED_BASE = 12'h100;
  localparam logic [11:0] STATUS_ADDR = 12'h140;
  localparam logic [11:0] FREE_ENTRIES_ADDR = 12'h144;
  localparam logic [11:0] HOST_RX_FRAMES_ADDR = 12'h148;
  localparam logic [11:0] HOST_RX_ERRORS_ADDR = 12'h14c;
  localparam logic [11:0] HOST_TX_FRAMES_ADDR = 12'h150;
  localparam logic [11:0] QUEUE_LENGTH_BASE = 12'h200;
  localparam logic [11:0] SHAPER_BASE = 12'h400;
  localparam logic [11:0] PATH_BASE = 12'ha00;
  localparam logic [11:0] ADMIT_BASE = 12'ha40;
  localparam logic [11:0] LATE_BASE = 12'ha80;
  localparam logic [11:0] TOO_LONG_BASE = 12'hac0;
  localparam logic [11:0] OVERRUN_BASE = 12'hb00;
  localparam logic [11:0] MAX_SDU_BASE = 12'hc00;

  // Path bounds after reset, in ns (express, preemptable)
  localparam logic [15:0] PATH_EXPRESS_XGMII = 16'd137;
  localparam logic [15:0] PATH_EXPRESS_GMII = 16'd815;
  localparam logic [15:0] PATH_PREEMPT_XGMII = 16'd3348;
  localparam logic [15:0] PATH_PREEMPT_GMII = 16'd3359;

  function automatic logic [31:0] path_reset(int p);
    return (p >= int'(N_GMII)) ? {PATH_PREEMPT_XGMII, PATH_EXPRESS_XGMII} :
        {PATH_PREEMPT_GMII, PATH_EXPRESS_GMII};
  endfunction

  logic [11:0] addr;
  logic        start;
  logic        hit;
  logic [31:0] rdata;
  logic        write;

  assign addr  = reg_req_i.addr[11:0];
  assign start = reg_req_i.valid && !reg_rsp_o.ready;
  assign write = start && reg_req_i.write;

  // READ DECODE
  // Every register is a whole 32-bit word; byte strobes are ignored.
  always_comb begin
    hit   = 1'b0;
    rdata = '0;
    if ((reg_req_i.addr[15:12] == '0) && (addr[1:0] == 2'b00)) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if ((p < N_LINE_PORTS) && (addr == LANE_MAP_BASE + 12'(4 * p))) begin
          hit   = 1'b1;
          rdata = 32'(preempt_map_o[p]);
        end
        if (addr == CBS_ENABLE_BASE + 12'(4 * p)) begin
          hit   = 1'b1;
          rdata = 32'(cbs_enable_o[p]);
        end
        if (addr == PROJECTION_BASE + 12'(4 * p)) begin
          hit   = 1'b1;
          rdata = projection_i[p];
        end
        if (addr == SENT_BASE + 12'(4 * p)) begin
          hit   = 1'b1;
          rdata = sent_count_i[p];
        end
        if (addr == DROPPED_BASE + 12'(4 * p)) begin
          hit   = 1'b1;
          rdata = drop_count_i[p];
        end
        if (p < N_LINE_PORTS) begin
          if (addr == PATH_BASE + 12'(4 * p)) begin
            hit   = 1'b1;
            rdata = {path_preempt_o[p], path_express_o[p]};
          end
          if (addr == ADMIT_BASE + 12'(4 * p)) begin
            hit   = 1'b1;
            rdata = {30'd0, add_frag_size_o[p]};
          end
          if (addr == LATE_BASE + 12'(4 * p)) begin
            hit   = 1'b1;
            rdata = late_count_i[p];
          end
          if (addr == TOO_LONG_BASE + 12'(4 * p)) begin
            hit   = 1'b1;
            rdata = too_long_count_i[p];
          end
          if (addr == OVERRUN_BASE + 12'(4 * p)) begin
            hit   = 1'b1;
            rdata = overrun_count_i[p];
          end
        end
      end
      for (int q = 0; q < NUM_LINE_QUEUES; q++) begin
        if (addr == MAX_SDU_BASE + 12'(4 * q)) begin
          hit   = 1'b1;
          rdata = 32'(max_sdu_o[q]);
        end
      end
      unique case (addr)
        STATUS_ADDR: begin
          hit   = 1'b1;
          rdata = 32'(init_done_i);
        end
        FREE_ENTRIES_ADDR: begin
          hit   = 1'b1;
          rdata = 32'(free_entries_i);
        end
        HOST_RX_FRAMES_ADDR: begin
          hit   = 1'b1;
          rdata = host_rx_frames_i;
        end
        HOST_RX_ERRORS_ADDR: begin
          hit   = 1'b1;
          rdata = host_rx_errors_i;
        end
        HOST_TX_FRAMES_ADDR: begin
          hit   = 1'b1;
          rdata = host_tx_frames_i;
        end
        default: ;
      endcase
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (addr == QUEUE_LENGTH_BASE + 12'(4 * q)) begin
          hit   = 1'b1;
          rdata = 32'(queue_length_i[q]);
        end
        if (addr[11:4] == SHAPER_BASE[11:4] + 8'(q)) begin
          hit = 1'b1;
          unique case (addr[3:2])
            2'd0: rdata = idle_slope_o[q];
            2'd1: rdata = 32'(hi_credit_o[q]);
            2'd2: rdata = 32'(lo_credit_o[q]);
            default: rdata = credit_i[q][CREDIT_W-1:CREDIT_W-32];
          endcase
        end
      end
    end
  end

  // WRITES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preempt_map_o <= '0;
      cbs_enable_o  <= '0;
      idle_slope_o  <= '0;
      hi_credit_o   <= '0;
      lo_credit_o   <= '0;
      for (int p = 0; p < N_LINE_PORTS; p++) begin
        {path_preempt_o[p], path_express_o[p]} <= path_reset(p);
        add_frag_size_o[p] <= 2'd3;
      end
      max_sdu_o <= '0;
    end else if (write && hit) begin
      for (int p = 0; p < N_LINE_PORTS; p++) begin
        if (addr == PATH_BASE + 12'(4 * p)) begin
          path_express_o[p] <= reg_req_i.wdata[15:0];
          path_preempt_o[p] <= reg_req_i.wdata[31:16];
        end
        if (addr == ADMIT_BASE + 12'(4 * p)) begin
          add_frag_size_o[p] <= reg_req_i.wdata[1:0];
        end
      end
      for (int q = 0; q < NUM_LINE_QUEUES; q++) begin
        if (addr == MAX_SDU_BASE + 12'(4 * q)) begin
          max_sdu_o[q] <= reg_req_i.wdata[mtn_pkg::LEN_W-1:0];
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if ((p < N_LINE_PORTS) && (addr == LANE_MAP_BASE + 12'(4 * p))) begin
          preempt_map_o[p] <= reg_req_i.wdata[NUM_CLASSES-1:0];
        end
        if (addr == CBS_ENABLE_BASE + 12'(4 * p)) begin
          cbs_enable_o[p] <= reg_req_i.wdata[NUM_CLASSES-1:0];
        end
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (addr[11:4] == SHAPER_BASE[11:4] + 8'(q)) begin
          unique case (addr[3:2])
            2'd0: idle_slope_o[q] <= reg_req_i.wdata;
            2'd1: hi_credit_o[q] <= reg_req_i.wdata[BOUND_W-1:0];
            2'd2: lo_credit_o[q] <= reg_req_i.wdata[BOUND_W-1:0];
            default: ;
          endcase
        end
      end
    end
  end

  // RESPONSE
  // Reads and writes of read-only or unmapped words end with an error.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_o <= '0;
    end else begin
      logic writable;
      writable = hit && ((addr < PROJECTION_BASE) ||
                         ((addr >= SHAPER_BASE) && (addr < PATH_BASE) && (addr[3:2] != 2'd3)) ||
                         ((addr >= PATH_BASE) && (addr < LATE_BASE)) || (addr >= MAX_SDU_BASE));
      reg_rsp_o.ready <= start;
      reg_rsp_o.error <= start && (reg_req_i.write ? !writable : !hit);
      reg_rsp_o.rdata <= (start && !reg_req_i.write) ? rdata : '0;
    end
  end

  `MTN_ASSERT(ReadyIsPulse, reg_rsp_o.ready |=> !reg_rsp_o.ready, clk_i, rst_ni)
  `MTN_ASSERT_HANDSHAKE(RequestHeld, reg_req_i.valid, reg_rsp_o.ready, reg_req_i, clk_i, rst_ni)

endmodule
