// Cell buffer: four single-port banks shared by the write and read sides through a fixed rotor.

`include "mtn_assert.svh"

module mtn_cell_buffer
  import mtn_pkg::*;
#(
    parameter int unsigned N_CELLS = 4096
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] phase_i,

    // write side, bank phase_i
    input logic               wr_en_i,
    input cell_t              wr_cell_i,
    input logic  [WORD_W-1:0] wr_data_i,

    // read slot, requested in phase 1 and read in phases 2, 3, 0, 1
    input  logic               rd_req_i,
    input  cell_t              rd_cell_i,
    input  lane_t              rd_lane_i,
    output logic               rd_word_valid_o,
    output logic  [WORD_W-1:0] rd_word_o,
    output lane_t              rd_word_lane_o,
    output logic  [       1:0] rd_word_index_o
);

  localparam int unsigned ADDR_W = $clog2(N_CELLS);

  logic                                   slot_valid_q;
  cell_t                                  slot_cell_q;
  lane_t                                  slot_lane_q;
  logic  [               1:0]             read_bank;
  logic                                   read_valid_q;
  lane_t                                  read_lane_q;
  logic  [               1:0]             read_index_q;
  logic  [WORDS_PER_CELL-1:0][WORD_W-1:0] bank_rdata;
  logic                                   out_valid_q;
  logic  [        WORD_W-1:0]             out_word_q;
  lane_t                                  out_lane_q;
  logic  [               1:0]             out_index_q;

  if (ADDR_W < CELL_W) begin : g_unused_high
    logic unused_high;
    assign unused_high = ^{wr_cell_i[CELL_W-1:ADDR_W], slot_cell_q[CELL_W-1:ADDR_W]};
  end

  // READ SLOT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
      slot_cell_q  <= '0;
      slot_lane_q  <= '0;
    end else if (phase_i == 2'd1) begin
      slot_valid_q <= rd_req_i;
      if (rd_req_i) begin
        slot_cell_q <= rd_cell_i;
        slot_lane_q <= rd_lane_i;
      end
    end
  end

  assign read_bank = phase_i + 2'd2;

  // BANKS
  for (genvar bank = 0; bank < WORDS_PER_CELL; bank++) begin : g_bank
    logic              bank_en;
    logic              bank_we;
    logic [ADDR_W-1:0] bank_addr;

    assign bank_we   = wr_en_i && (phase_i == 2'(bank));
    assign bank_en   = bank_we || (slot_valid_q && (read_bank == 2'(bank)));
    assign bank_addr = bank_we ? ADDR_W'(wr_cell_i) : ADDR_W'(slot_cell_q);

    mtn_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(N_CELLS)
    ) u_bank (
        .clk_i  (clk_i),
        .en_i   (bank_en),
        .we_i   (bank_we),
        .addr_i (bank_addr),
        .wdata_i(wr_data_i),
        .rdata_o(bank_rdata[bank])
    );
  end

  // READ DATA
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_lane_q  <= '0;
      read_index_q <= '0;
      out_valid_q  <= 1'b0;
      out_word_q   <= '0;
      out_lane_q   <= '0;
      out_index_q  <= '0;
    end else begin
      read_valid_q <= slot_valid_q;
      read_lane_q  <= slot_lane_q;
      read_index_q <= read_bank;
      out_valid_q  <= read_valid_q;
      out_lane_q   <= read_lane_q;
      out_index_q  <= read_index_q;
      if (read_valid_q) begin
        out_word_q <= bank_rdata[read_index_q];
      end
    end
  end

  assign rd_word_valid_o = out_valid_q;
  assign rd_word_o       = out_word_q;
  assign rd_word_lane_o  = out_lane_q;
  assign rd_word_index_o = out_index_q;

  `MTN_ASSERT(ReadWordOrder,
              out_valid_q && (out_index_q != 2'd3) |=> out_valid_q && (out_index_q == $past
              (out_index_q) + 2'd1), clk_i, rst_ni)
  `MTN_ASSERT_KNOWN(ReadValidKnown, out_valid_q, clk_i, rst_ni)

endmodule
