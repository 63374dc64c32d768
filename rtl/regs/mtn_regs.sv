// AXI4-Lite slave and address decoder for the register regions of every unit.

`include "mtn_assert.svh"

module mtn_regs
  import mtn_pkg::*;
  import mtn_regs_pkg::*;
#(
    parameter int unsigned N_LINE_PORTS = MAX_LINE_PORTS,
    parameter logic [7:0] VARIANT = 8'd0
) (
    input  logic                         clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // AXI4-Lite slave
    input  logic     [             19:0] s_axil_awaddr_i,
    input  logic                         s_axil_awvalid_i,
    output logic                         s_axil_awready_o,
    input  logic     [             31:0] s_axil_wdata_i,
    input  logic     [              3:0] s_axil_wstrb_i,
    input  logic                         s_axil_wvalid_i,
    output logic                         s_axil_wready_o,
    output logic     [              1:0] s_axil_bresp_o,
    output logic                         s_axil_bvalid_o,
    input  logic                         s_axil_bready_i,
    input  logic     [             19:0] s_axil_araddr_i,
    input  logic                         s_axil_arvalid_i,
    output logic                         s_axil_arready_o,
    output logic     [             31:0] s_axil_rdata_o,
    output logic     [              1:0] s_axil_rresp_o,
    output logic                         s_axil_rvalid_o,
    input  logic                         s_axil_rready_i,
    // unit regions
    output reg_req_t [  NUM_REGIONS-1:1] unit_req_o,
    input  reg_rsp_t [  NUM_REGIONS-1:1] unit_rsp_i,
    output reg_req_t [ N_LINE_PORTS-1:0] port_req_o,
    input  reg_rsp_t [ N_LINE_PORTS-1:0] port_rsp_i,
    // tables
    output tbl_req_t [NUM_TBL_UNITS-1:0] tbl_req_o,
    input  tbl_rsp_t [NUM_TBL_UNITS-1:0] tbl_rsp_i,
    input  logic                         core_ready_i,
    input  logic     [      NUM_IRQ-1:0] irq_src_i,
    output logic                         irq_o
);

  typedef enum logic [1:0] {
    TARGET_NONE,
    TARGET_REGION,
    TARGET_PORT
  } target_e;

  // CHANNEL BUFFERS
  logic active_q;
  logic aw_full_q;
  logic [19:0] aw_addr_q;
  logic w_full_q;
  logic [31:0] w_data_q;
  logic [3:0] w_strb_q;
  logic ar_full_q;
  logic [19:0] ar_addr_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;
  logic r_valid_q;
  logic [31:0] r_data_q;
  logic [1:0] r_resp_q;

  assign s_axil_awready_o = active_q && !aw_full_q;
  assign s_axil_wready_o  = active_q && !w_full_q;
  assign s_axil_arready_o = active_q && !ar_full_q;
  assign s_axil_bvalid_o  = b_valid_q;
  assign s_axil_bresp_o   = b_resp_q;
  assign s_axil_rvalid_o  = r_valid_q;
  assign s_axil_rdata_o   = r_data_q;
  assign s_axil_rresp_o   = r_resp_q;

  // ARBITRATION
  // A write waits for its address and data and for the previous write
  // response to be taken; a read waits for the previous read data. When both
  // wait, the kind not served last goes first.
  logic access_busy_q;
  logic last_write_q;
  logic write_waiting;
  logic read_waiting;
  logic grant_write;
  logic grant_read;

  assign write_waiting = aw_full_q && w_full_q && !b_valid_q;
  assign read_waiting = ar_full_q && !r_valid_q;
  assign grant_write = !access_busy_q && write_waiting && (!read_waiting || !last_write_q);
  assign grant_read = !access_busy_q && read_waiting && !grant_write;

  // DECODE
  logic [19:0] grant_addr;
  target_e grant_target;
  logic [3:0] grant_index;

  assign grant_addr  = grant_write ? aw_addr_q : ar_addr_q;
  assign grant_index = grant_addr[15:12];

  always_comb begin
    grant_target = TARGET_NONE;
    if (grant_addr[19:16] == 4'h0) begin
      if (32'(grant_index) < NUM_REGIONS) grant_target = TARGET_REGION;
    end else if (grant_addr[19:16] == 4'h1) begin
      if (32'(grant_index) < N_LINE_PORTS) grant_target = TARGET_PORT;
    end
  end

  // ACCESS
  logic access_write_q;
  target_e access_target_q;
  logic [3:0] access_index_q;
  reg_req_t access_req_q;
  reg_rsp_t access_rsp;
  reg_req_t global_req;
  reg_rsp_t global_rsp;
  logic access_done;

  always_comb begin
    access_rsp = '{ready: 1'b1, error: 1'b1, rdata: '0};
    if (access_target_q == TARGET_REGION) begin
      access_rsp = global_rsp;
      for (int unsigned r = 1; r < NUM_REGIONS; r++) begin
        if (32'(access_index_q) == r) access_rsp = unit_rsp_i[r];
      end
    end else if (access_target_q == TARGET_PORT) begin
      for (int unsigned p = 0; p < N_LINE_PORTS; p++) begin
        if (32'(access_index_q) == p) access_rsp = port_rsp_i[p];
      end
    end
  end

  assign access_done = access_busy_q && access_rsp.ready;

  always_comb begin
    global_req = access_req_q;
    global_req.valid = access_busy_q && (access_target_q == TARGET_REGION) &&
        (access_index_q == 4'(REGION_GLOBAL));
    for (int unsigned r = 1; r < NUM_REGIONS; r++) begin
      unit_req_o[r] = access_req_q;
      unit_req_o[r].valid = access_busy_q && (access_target_q == TARGET_REGION) &&
          (32'(access_index_q) == r);
    end
    for (int unsigned p = 0; p < N_LINE_PORTS; p++) begin
      port_req_o[p] = access_req_q;
      port_req_o[p].valid = access_busy_q && (access_target_q == TARGET_PORT) &&
          (32'(access_index_q) == p);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q        <= 1'b0;
      aw_full_q       <= 1'b0;
      aw_addr_q       <= '0;
      w_full_q        <= 1'b0;
      w_data_q        <= '0;
      w_strb_q        <= '0;
      ar_full_q       <= 1'b0;
      ar_addr_q       <= '0;
      b_valid_q       <= 1'b0;
      b_resp_q        <= RESP_OKAY;
      r_valid_q       <= 1'b0;
      r_data_q        <= '0;
      r_resp_q        <= RESP_OKAY;
      access_busy_q   <= 1'b0;
      last_write_q    <= 1'b0;
      access_write_q  <= 1'b0;
      access_target_q <= TARGET_NONE;
      access_index_q  <= '0;
      access_req_q    <= '0;
    end else begin
      active_q <= 1'b1;

      // address and data channels
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_full_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr_i;
      end else if (grant_write) begin
        aw_full_q <= 1'b0;
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end else if (grant_write) begin
        w_full_q <= 1'b0;
      end
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_full_q <= 1'b1;
        ar_addr_q <= s_axil_araddr_i;
      end else if (grant_read) begin
        ar_full_q <= 1'b0;
      end

      // start of an access
      if (grant_write || grant_read) begin
        access_busy_q      <= 1'b1;
        last_write_q       <= grant_write;
        access_write_q     <= grant_write;
        access_target_q    <= grant_target;
        access_index_q     <= grant_index;
        access_req_q.write <= grant_write;
        access_req_q.addr  <= {4'h0, grant_addr[11:0]};
        access_req_q.wdata <= w_data_q;
        access_req_q.wstrb <= w_strb_q;
      end

      // end of an access
      if (access_done) begin
        access_busy_q <= 1'b0;
        if (access_write_q) begin
          b_valid_q <= 1'b1;
          b_resp_q  <= access_rsp.error ? RESP_SLVERR : RESP_OKAY;
        end else begin
          r_valid_q <= 1'b1;
          r_resp_q  <= access_rsp.error ? RESP_SLVERR : RESP_OKAY;
          r_data_q  <= access_rsp.error ? '0 : access_rsp.rdata;
        end
      end

      // response channels
      if (b_valid_q && s_axil_bready_i) b_valid_q <= 1'b0;
      if (r_valid_q && s_axil_rready_i) r_valid_q <= 1'b0;
    end
  end

  // GLOBAL REGION
  mtn_regs_global #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .VARIANT     (VARIANT)
  ) u_global (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reg_req_i   (global_req),
      .reg_rsp_o   (global_rsp),
      .tbl_req_o   (tbl_req_o),
      .tbl_rsp_i   (tbl_rsp_i),
      .core_ready_i(core_ready_i),
      .irq_src_i   (irq_src_i),
      .irq_o       (irq_o)
  );

  // ASSERTIONS
  `MTN_ASSERT(a_bvalid_held, (b_valid_q && !s_axil_bready_i) |=> (b_valid_q && $stable(b_resp_q)),
              clk_i, rst_ni)
  `MTN_ASSERT(a_rvalid_held, (r_valid_q && !s_axil_rready_i) |=> (r_valid_q && $stable(r_data_q)
                             && $stable(r_resp_q)), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(a_no_decerr,
                    (b_valid_q && b_resp_q == 2'b11) || (r_valid_q && r_resp_q == 2'b11), clk_i,
                    rst_ni)
`ifndef SYNTHESIS
  logic [NUM_REGIONS+N_LINE_PORTS-1:0] request_valids;
  always_comb begin
    request_valids = '0;
    request_valids[0] = global_req.valid;
    for (int unsigned r = 1; r < NUM_REGIONS; r++) request_valids[r] = unit_req_o[r].valid;
    for (int unsigned p = 0; p < N_LINE_PORTS; p++) begin
      request_valids[NUM_REGIONS+p] = port_req_o[p].valid;
    end
  end
  `MTN_ASSERT(a_one_request, $onehot0(request_valids), clk_i, rst_ni)
`endif
  for (genvar r = 1; r < NUM_REGIONS; r++) begin : g_unit_checks
    `MTN_ASSERT_NEVER(a_unit_answer_unasked, unit_rsp_i[r].ready && !unit_req_o[r].valid, clk_i,
                      rst_ni)
    `MTN_ASSERT_HANDSHAKE(a_unit_request_stable, unit_req_o[r].valid, unit_rsp_i[r].ready,
                          unit_req_o[r], clk_i, rst_ni)
  end
  for (genvar p = 0; p < N_LINE_PORTS; p++) begin : g_port_checks
    `MTN_ASSERT_NEVER(a_port_answer_unasked, port_rsp_i[p].ready && !port_req_o[p].valid, clk_i,
                      rst_ni)
    `MTN_ASSERT_HANDSHAKE(a_port_request_stable, port_req_o[p].valid, port_rsp_i[p].ready,
                          port_req_o[p], clk_i, rst_ni)
  end
  `MTN_ASSERT(a_request_gap, access_done |=> !access_busy_q, clk_i, rst_ni)

endmodule
