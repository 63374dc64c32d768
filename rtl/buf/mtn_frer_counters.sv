// Counters of the recovery functions, updated one stage behind their state.

`include "mtn_assert.svh"

module mtn_frer_counters
  import mtn_pkg::*;
  import mtn_store_pkg::*;
#(
    parameter  int unsigned DEPTH   = 1024,
    localparam int unsigned INDEX_W = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic               init_done_i,
    input logic [INDEX_W-1:0] init_index_i,

    // the operation leaving the state update, with its counts and history
    input rcvy_op_e op_i,
    input logic [INDEX_W-1:0] index_i,
    input rcvy_increments_t inc_i,
    input logic shifted_i,
    input logic [31:0] history_before_i,
    input logic [31:0] history_after_i,
    input logic [4:0] shift_i,
    input logic write_i,
    input logic counters_i,
    input logic [TBL_DATA_W-1:0] record_i,  // packed state record of a table operation
    input logic [TBL_DATA_W-1:0] tbl_data_i,

    output logic                  tbl_done_o,
    output logic [TBL_DATA_W-1:0] tbl_data_o
);

  // PIPELINE
  // Lost packets are the zeros shifted out of the history, counted from the
  // history before and after the shift one stage after the update.
  rcvy_op_e                          p_op_q;
  logic             [   INDEX_W-1:0] p_index_q;
  rcvy_increments_t                  p_inc_q;
  logic                              p_shifted_q;
  logic             [          31:0] p_before_q;
  logic             [          31:0] p_after_q;
  logic             [           4:0] p_shift_q;
  logic                              p_write_q;
  logic                              p_counters_q;
  logic             [TBL_DATA_W-1:0] p_record_q;

  rcvy_op_e                          u_op_q;
  logic             [   INDEX_W-1:0] u_index_q;
  rcvy_increments_t                  u_inc_q;
  logic                              u_write_q;
  logic                              u_counters_q;
  rcvy_counters_t                    counters_read_q;

  rcvy_op_e                          q_op_q;
  logic             [   INDEX_W-1:0] q_index_q;
  rcvy_increments_t                  q_inc_q;
  logic                              q_write_q;
  logic                              q_counters_q;

  logic                              cw_valid_q;
  logic                              cw_held_q;
  logic                              cw2_held_q;
  logic             [   INDEX_W-1:0] cw_index_q;
  rcvy_counters_t                    cw_counters_q;
  logic             [   INDEX_W-1:0] cw2_index_q;
  rcvy_counters_t                    cw2_counters_q;
  rcvy_counters_t                    cw3_counters_q;
  logic                              fwd_cw2_q;
  logic                              fwd_cw3_q;

  rcvy_counters_t                    counters_rdata;
  logic                              counters_we;
  logic             [   INDEX_W-1:0] counters_waddr;
  rcvy_counters_t                    counters_wdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_op_q       <= RCVY_OP_NONE;
      p_index_q    <= '0;
      p_inc_q      <= '0;
      p_shifted_q  <= 1'b0;
      p_before_q   <= '0;
      p_after_q    <= '0;
      p_shift_q    <= '0;
      p_write_q    <= 1'b0;
      p_counters_q <= 1'b0;
      p_record_q   <= '0;
    end else begin
      p_op_q       <= op_i;
      p_index_q    <= index_i;
      p_inc_q      <= inc_i;
      p_shifted_q  <= shifted_i;
      p_before_q   <= history_before_i;
      p_after_q    <= history_after_i;
      p_shift_q    <= shift_i;
      p_write_q    <= write_i;
      p_counters_q <= counters_i;
      if (op_i == RCVY_OP_TABLE) begin
        p_record_q <= record_i;
      end
    end
  end

  rcvy_increments_t p_inc;

  always_comb begin
    logic [5:0] ones_before;
    logic [5:0] ones_after;
    ones_before = '0;
    ones_after  = '0;
    for (int unsigned b = 0; b < 32; b++) begin
      ones_before = ones_before + 6'(p_before_q[b]);
      ones_after  = ones_after + 6'(p_after_q[b]);
    end
    p_inc = p_inc_q;
    // the new bit 0 is not a survivor of the shift
    if (p_shifted_q) begin
      p_inc[RCVY_LOST] = 6'(p_shift_q) - ones_before + ones_after - 6'd1;
    end
  end

  mtn_ram_1r1w #(
      .WIDTH($bits(rcvy_counters_t)),
      .DEPTH(DEPTH)
  ) u_counters (
      .clk_i  (clk_i),
      .re_i   (p_op_q != RCVY_OP_NONE),
      .raddr_i(p_index_q),
      .rdata_o(counters_rdata),
      .we_i   (counters_we),
      .waddr_i(counters_waddr),
      .wdata_i(counters_wdata)
  );

  // The counters are read at stage p, registered at stage u and updated at
  // stage q, with the same forwarding as the state loop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u_op_q          <= RCVY_OP_NONE;
      u_index_q       <= '0;
      u_inc_q         <= '0;
      u_write_q       <= 1'b0;
      u_counters_q    <= 1'b0;
      counters_read_q <= '0;
      q_op_q          <= RCVY_OP_NONE;
      q_index_q       <= '0;
      q_inc_q         <= '0;
      q_write_q       <= 1'b0;
      q_counters_q    <= 1'b0;
      cw_held_q       <= 1'b0;
      cw2_held_q      <= 1'b0;
      fwd_cw2_q       <= 1'b0;
      fwd_cw3_q       <= 1'b0;
    end else begin
      u_op_q          <= p_op_q;
      u_index_q       <= p_index_q;
      u_inc_q         <= p_inc;
      u_write_q       <= p_write_q;
      u_counters_q    <= p_counters_q;
      counters_read_q <= counters_rdata;
      q_op_q          <= u_op_q;
      q_index_q       <= u_index_q;
      q_inc_q         <= u_inc_q;
      q_write_q       <= u_write_q;
      q_counters_q    <= u_counters_q;
      cw_held_q       <= (q_op_q != RCVY_OP_NONE);
      cw2_held_q      <= cw_held_q;
      fwd_cw2_q       <= cw_held_q && (u_index_q == cw_index_q);
      fwd_cw3_q       <= cw2_held_q && (u_index_q == cw2_index_q);
    end
  end

  rcvy_counters_t counters_now;
  rcvy_counters_t counters_next;
  logic           counters_changed;

  always_comb begin
    if (fwd_cw2_q) begin
      counters_now = cw2_counters_q;
    end else if (fwd_cw3_q) begin
      counters_now = cw3_counters_q;
    end else begin
      counters_now = counters_read_q;
    end
    counters_changed = (q_inc_q != '0);
    for (int unsigned c = 0; c < RCVY_COUNTERS; c++) begin
      counters_next[c] = counters_now[c] + 32'(q_inc_q[c]);
    end
    if ((q_op_q == RCVY_OP_TABLE) && q_write_q && q_counters_q) begin
      counters_next    = tbl_data_i;
      counters_changed = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cw_valid_q     <= 1'b0;
      cw_index_q     <= '0;
      cw_counters_q  <= '0;
      cw2_index_q    <= '0;
      cw2_counters_q <= '0;
      cw3_counters_q <= '0;
      tbl_done_o     <= 1'b0;
      tbl_data_o     <= '0;
    end else begin
      cw_valid_q     <= counters_changed;
      cw_index_q     <= q_index_q;
      cw_counters_q  <= counters_next;
      cw2_index_q    <= cw_index_q;
      cw2_counters_q <= cw_counters_q;
      cw3_counters_q <= cw2_counters_q;
      tbl_done_o     <= (q_op_q == RCVY_OP_TABLE);
      if (q_op_q == RCVY_OP_TABLE) begin
        tbl_data_o <= q_counters_q ? TBL_DATA_W'(counters_now) : p_record_q;
      end
    end
  end

  assign counters_we    = !init_done_i || cw_valid_q;
  assign counters_waddr = init_done_i ? cw_index_q : init_index_i;
  assign counters_wdata = init_done_i ? cw_counters_q : '0;

  // ASSERTIONS
  `MTN_ASSERT_NEVER(LostOverHistory, q_inc_q[RCVY_LOST] > 6'd31, clk_i, rst_ni)

endmodule
