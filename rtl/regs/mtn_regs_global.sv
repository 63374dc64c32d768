// Global registers, table command interface and interrupt status.

`include "mtn_assert.svh"

module mtn_regs_global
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
    // Writes are full words, so the byte strobes are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  reg_req_t                     reg_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg_rsp_t                     reg_rsp_o,
    output tbl_req_t [NUM_TBL_UNITS-1:0] tbl_req_o,
    input  tbl_rsp_t [NUM_TBL_UNITS-1:0] tbl_rsp_i,
    input  logic                         core_ready_i,
    input  logic     [      NUM_IRQ-1:0] irq_src_i,
    output logic                         irq_o
);

  // REGISTERS
  reg_rsp_t rsp_q;
  logic [31:0] scratch_q;
  logic [NUM_IRQ-1:0] irq_status_q;
  logic [NUM_IRQ-1:0] irq_enable_q;
  logic [TBL_WORDS-1:0][31:0] tbl_data_q;
  logic [7:0] tbl_table_q;
  logic [15:0] tbl_index_q;
  tbl_op_e tbl_op_q;
  logic tbl_busy_q;
  logic tbl_sent_q;
  logic tbl_valid_q;
  logic tbl_done_q;
  tbl_status_e tbl_status_q;
  logic [15:0] tbl_result_index_q;
  logic [TBL_WORDS-1:0][31:0] tbl_result_q;

  logic [11:0] offset;
  logic new_access;
  logic [31:0] wdata;

  assign offset = reg_req_i.addr[11:0];
  assign new_access = reg_req_i.valid && !rsp_q.ready;
  assign wdata = reg_req_i.wdata;

  // TABLE OWNER
  // Numbers 0x00-0x3f belong to the four table units by their upper two
  // bits; higher numbers have no owner.
  logic [1:0] tbl_unit;
  logic tbl_owned;

  assign tbl_unit  = tbl_table_q[5:4];
  assign tbl_owned = tbl_table_q[7:6] == 2'b00;

  // READ DATA
  logic read_hit;
  logic [31:0] read_data;

  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    unique case (offset)
      GLOBAL_ID:          read_data = ID_VALUE;
      GLOBAL_VERSION:     read_data = VERSION_VALUE;
      GLOBAL_VARIANT:     read_data = {16'd0, 8'(N_LINE_PORTS), VARIANT};
      GLOBAL_CORE_STATUS: read_data = {31'd0, core_ready_i};
      GLOBAL_SCRATCH:     read_data = scratch_q;
      GLOBAL_IRQ_STATUS:  read_data = 32'(irq_status_q);
      GLOBAL_IRQ_ENABLE:  read_data = 32'(irq_enable_q);
      GLOBAL_IRQ_RAW:     read_data = 32'(irq_src_i);
      TBL_TABLE:          read_data = 32'(tbl_table_q);
      TBL_INDEX:          read_data = 32'(tbl_index_q);
      TBL_COMMAND:        read_data = 32'(tbl_op_q);
      TBL_STATUS: begin
        read_data[TBL_STATUS_BUSY] = tbl_busy_q;
        read_data[TBL_STATUS_DONE] = tbl_done_q;
        read_data[TBL_STATUS_CODE_LSB+:3] = tbl_status_q;
        read_data[TBL_STATUS_INDEX_LSB+:16] = tbl_result_index_q;
      end
      default: begin
        if ((offset[11:5] == TBL_DATA[11:5]) && (offset[1:0] == 2'b00)) begin
          read_data = tbl_data_q[offset[4:2]];
        end else if ((offset[11:5] == TBL_RESULT[11:5]) && (offset[1:0] == 2'b00)) begin
          read_data = tbl_result_q[offset[4:2]];
        end else begin
          read_hit = 1'b0;
        end
      end
    endcase
  end

  // WRITE DECODE
  logic write_scratch;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_data;
  logic write_table;
  logic write_index;
  logic write_command;
  logic write_hit;
  logic write_refused;
  logic command_valid;

  always_comb begin
    write_scratch = 1'b0;
    write_irq_status = 1'b0;
    write_irq_enable = 1'b0;
    write_data = 1'b0;
    write_table = 1'b0;
    write_index = 1'b0;
    write_command = 1'b0;
    write_hit = 1'b1;
    unique case (offset)
      GLOBAL_SCRATCH:    write_scratch = 1'b1;
      GLOBAL_IRQ_STATUS: write_irq_status = 1'b1;
      GLOBAL_IRQ_ENABLE: write_irq_enable = 1'b1;
      TBL_TABLE:         write_table = 1'b1;
      TBL_INDEX:         write_index = 1'b1;
      TBL_COMMAND:       write_command = 1'b1;
      default: begin
        if ((offset[11:5] == TBL_DATA[11:5]) && (offset[1:0] == 2'b00)) begin
          write_data = 1'b1;
        end else begin
          write_hit = 1'b0;
        end
      end
    endcase
  end

  // The shadow entry and the command are frozen while a command runs.
  assign command_valid = 32'(wdata[2:0]) <= 32'(TBL_OP_LOOKUP);
  assign write_refused = !write_hit ||
      (tbl_busy_q && (write_data || write_table || write_index || write_command)) ||
      (write_command && !command_valid);

  // ACCESS
  logic do_write;
  logic start_command;
  logic table_done;
  logic [NUM_IRQ-1:0] irq_raw;
  logic [NUM_IRQ-1:0] irq_clear;

  assign do_write = new_access && reg_req_i.write && !write_refused;
  assign start_command = do_write && write_command;
  assign table_done = (tbl_busy_q && tbl_sent_q && tbl_rsp_i[tbl_unit].done) ||
      (start_command && !tbl_owned);

  always_comb begin
    irq_raw = irq_src_i;
    irq_raw[IRQ_TABLE_DONE] = irq_src_i[IRQ_TABLE_DONE] || table_done;
    irq_clear = (do_write && write_irq_status) ? wdata[NUM_IRQ-1:0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      scratch_q <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      tbl_data_q <= '0;
      tbl_table_q <= '0;
      tbl_index_q <= '0;
      tbl_op_q <= TBL_OP_WRITE;
    end else begin
      rsp_q <= '0;
      if (new_access) begin
        rsp_q.ready <= 1'b1;
        if (reg_req_i.write) begin
          rsp_q.error <= write_refused;
        end else begin
          rsp_q.error <= !read_hit;
          rsp_q.rdata <= read_data;
        end
      end
      if (do_write && write_scratch) scratch_q <= wdata;
      if (do_write && write_irq_enable) irq_enable_q <= wdata[NUM_IRQ-1:0];
      if (do_write && write_data) tbl_data_q[offset[4:2]] <= wdata;
      if (do_write && write_table) tbl_table_q <= wdata[7:0];
      if (do_write && write_index) tbl_index_q <= wdata[15:0];
      if (start_command) tbl_op_q <= tbl_op_e'(wdata[2:0]);

      // a source still high keeps its bit set through a clear
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_raw;
    end
  end

  // TABLE COMMAND
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_busy_q <= 1'b0;
      tbl_sent_q <= 1'b0;
      tbl_valid_q <= 1'b0;
      tbl_done_q <= 1'b0;
      tbl_status_q <= TBL_OK;
      tbl_result_index_q <= '0;
      tbl_result_q <= '0;
    end else begin
      tbl_valid_q <= 1'b0;
      if (start_command) begin
        tbl_done_q <= 1'b0;
        if (tbl_owned) begin
          tbl_busy_q <= 1'b1;
          tbl_sent_q <= 1'b0;
        end else begin
          tbl_done_q <= 1'b1;
          tbl_status_q <= TBL_BAD_TABLE;
          tbl_result_index_q <= tbl_index_q;
          tbl_result_q <= '0;
        end
      end else if (tbl_busy_q && !tbl_sent_q && core_ready_i) begin
        tbl_valid_q <= 1'b1;
        tbl_sent_q  <= 1'b1;
      end else if (tbl_busy_q && tbl_sent_q && tbl_rsp_i[tbl_unit].done) begin
        tbl_busy_q <= 1'b0;
        tbl_done_q <= 1'b1;
        tbl_status_q <= tbl_rsp_i[tbl_unit].status;
        tbl_result_index_q <= tbl_rsp_i[tbl_unit].index;
        tbl_result_q <= tbl_rsp_i[tbl_unit].data;
      end
    end
  end

  always_comb begin
    for (int unsigned u = 0; u < NUM_TBL_UNITS; u++) begin
      tbl_req_o[u].valid = tbl_valid_q && (32'(tbl_unit) == u);
      tbl_req_o[u].table_id = tbl_id_e'(tbl_table_q);
      tbl_req_o[u].op = tbl_op_q;
      tbl_req_o[u].index = tbl_index_q;
      tbl_req_o[u].data = tbl_data_q;
    end
  end

  assign reg_rsp_o = rsp_q;
  assign irq_o = |(irq_status_q & irq_enable_q);

  // ASSERTIONS
  for (genvar u = 0; u < NUM_TBL_UNITS; u++) begin : g_table_checks
    `MTN_ASSERT_NEVER(a_unexpected_done,
                      tbl_rsp_i[u].done && !(tbl_busy_q && tbl_sent_q && (32'(tbl_unit) == u)),
                      clk_i, rst_ni)
  end
  `MTN_ASSERT_NEVER(a_command_before_ready, tbl_valid_q && !core_ready_i, clk_i, rst_ni)
  `MTN_ASSERT(a_one_command, tbl_valid_q |=> !tbl_valid_q, clk_i, rst_ni)
  `MTN_ASSERT(a_request_held, (reg_req_i.valid && !reg_rsp_o.ready) |=> reg_req_i.valid, clk_i,
              rst_ni)

endmodule
