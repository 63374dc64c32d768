// Rx lane crossing of a port: data and sideband FIFOs per lane, then a core-side RAM.

`include "mtn_assert.svh"

module mtn_rx_crossing
  import mtn_pkg::*;
  import mtn_mac_pkg::*;
#(
    parameter  int unsigned CROSS_DEPTH = 4,
    parameter  int unsigned RAM_DEPTH   = 64,
    localparam int unsigned SPACE_W     = $clog2(CROSS_DEPTH) + 1
) (
    // rx domain
    input  logic                                    rx_clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input  logic                                    rx_rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic       [          1:0]              lane_valid_i,
    input  lane_word_t [          1:0]              lane_word_i,
    output logic       [          1:0]              lane_ready_o,
    output logic       [          1:0][SPACE_W-1:0] lane_space_o,
    output logic       [          1:0]              lane_active_o,
    input  logic       [          1:0]              lane_ended_i,
    input  logic       [          1:0]              lane_unended_i,
    // core domain
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    output logic       [          1:0]              rx_valid_o,
    output lane_word_t [          1:0]              rx_word_o,
    input  logic       [          1:0]              rx_ready_i,
    output logic                                    rx_flush_o,
    output logic       [RX_LOST_W-1:0]              rx_lost_o
);

  logic           [1:0]                  data_valid;
  rx_cross_word_t [1:0]                  data_word;
  logic           [1:0]                  data_ready;
  logic           [1:0]                  data_active;
  logic           [1:0]                  data_flush;
  logic           [1:0]                  side_valid;
  logic           [1:0][  RX_SIDE_W-1:0] side_word;
  logic           [1:0]                  side_ready;
  logic           [1:0][EOF_COUNT_W-1:0] ended;
  logic                                  count_rst_n;

  // FRAMES ENDED
  // The count is cleared by the core reset and not by the rx reset, so the
  // core side can tell how many ended frames an rx reset flushed.
  mtn_reset_sync u_count_reset (
      .clk_i (rx_clk_i),
      .rst_ni(rst_ni),
      .rst_no(count_rst_n)
  );

  // Status outputs that the crossing does not need are left open.
  // verilator lint_off PINCONNECTEMPTY

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    logic                         need_side;
    logic                         data_wr_ready;
    logic                         side_wr_ready;
    logic           [SPACE_W-1:0] data_space;
    logic           [SPACE_W-1:0] side_space;
    logic                         data_wr_active;
    logic                         side_wr_active;
    rx_cross_word_t               cross_word;

    assign need_side = lane_word_i[lane].sof || lane_word_i[lane].eof;
    assign cross_word = '{
            sof: lane_word_i[lane].sof,
            eof: lane_word_i[lane].eof,
            last_bytes: lane_word_i[lane].last_bytes,
            data: lane_word_i[lane].data
        };

    // DATA FIFO
    mtn_async_fifo #(
        .WIDTH($bits(rx_cross_word_t)),
        .DEPTH(CROSS_DEPTH)
    ) u_data (
        .wr_clk_i   (rx_clk_i),
        .wr_rst_ni  (rx_rst_ni),
        .wr_valid_i (lane_valid_i[lane] && side_wr_ready),
        .wr_data_i  (cross_word),
        .wr_ready_o (data_wr_ready),
        .wr_space_o (data_space),
        .wr_active_o(data_wr_active),
        .wr_flush_o (),
        .rd_clk_i   (clk_i),
        .rd_rst_ni  (rst_ni),
        .rd_valid_o (data_valid[lane]),
        .rd_data_o  (data_word[lane]),
        .rd_ready_i (data_ready[lane]),
        .rd_active_o(data_active[lane]),
        .rd_flush_o (data_flush[lane])
    );

    // SIDEBAND FIFO
    mtn_async_fifo #(
        .WIDTH(RX_SIDE_W),
        .DEPTH(CROSS_DEPTH)
    ) u_side (
        .wr_clk_i   (rx_clk_i),
        .wr_rst_ni  (rx_rst_ni),
        .wr_valid_i (lane_valid_i[lane] && need_side && data_wr_ready),
        .wr_data_i  (lane_word_i[lane].side),
        .wr_ready_o (side_wr_ready),
        .wr_space_o (side_space),
        .wr_active_o(side_wr_active),
        .wr_flush_o (),
        .rd_clk_i   (clk_i),
        .rd_rst_ni  (rst_ni),
        .rd_valid_o (side_valid[lane]),
        .rd_data_o  (side_word[lane]),
        .rd_ready_i (side_ready[lane]),
        .rd_active_o(),
        .rd_flush_o ()
    );

    // The MAC sees the tighter of the two FIFOs, so a word it writes always
    // finds room in both.
    assign lane_ready_o[lane]  = data_wr_ready && side_wr_ready;
    assign lane_space_o[lane]  = (data_space < side_space) ? data_space : side_space;
    assign lane_active_o[lane] = data_wr_active && side_wr_active;

    // Ended count
    logic [EOF_COUNT_W-1:0] ended_count_q;
    logic [EOF_COUNT_W-1:0] ended_count_d;
    logic [EOF_COUNT_W-1:0] ended_gray_q;
    logic [EOF_COUNT_W-1:0] ended_gray_synced;

    assign ended_count_d = ended_count_q + EOF_COUNT_W'(lane_ended_i[lane])
        - EOF_COUNT_W'(lane_unended_i[lane]);

    always_ff @(posedge rx_clk_i or negedge count_rst_n) begin
      if (!count_rst_n) begin
        ended_count_q <= '0;
        ended_gray_q  <= '0;
      end else begin
        ended_count_q <= ended_count_d;
        ended_gray_q  <= ended_count_d ^ (ended_count_d >> 1);
      end
    end

    mtn_sync_2ff #(
        .WIDTH(EOF_COUNT_W)
    ) u_ended_sync (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (ended_gray_q),
        .q_o   (ended_gray_synced)
    );

    always_comb begin
      ended[lane][EOF_COUNT_W-1] = ended_gray_synced[EOF_COUNT_W-1];
      for (int bit_index = EOF_COUNT_W - 2; bit_index >= 0; bit_index--) begin
        ended[lane][bit_index] = ended_gray_synced[bit_index] ^ ended[lane][bit_index+1];
      end
    end

    `MTN_ASSERT_NEVER(WordRefused, lane_valid_i[lane] && !lane_ready_o[lane], rx_clk_i, rx_rst_ni)
    `MTN_ASSERT_NEVER(SideWithoutWord, side_ready[lane] && !side_valid[lane], clk_i, rst_ni)
  end

  // verilator lint_on PINCONNECTEMPTY

  // CORE SIDE
  mtn_rx_crossing_core #(
      .RAM_DEPTH(RAM_DEPTH)
  ) u_core (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .data_valid_i (data_valid),
      .data_i       (data_word),
      .data_ready_o (data_ready),
      .data_active_i(data_active),
      .data_flush_i (data_flush),
      .ended_i      (ended),
      .side_valid_i (side_valid),
      .side_i       (side_word),
      .side_ready_o (side_ready),
      .rx_valid_o   (rx_valid_o),
      .rx_word_o    (rx_word_o),
      .rx_ready_i   (rx_ready_i),
      .rx_flush_o   (rx_flush_o),
      .rx_lost_o    (rx_lost_o)
  );

endmodule
