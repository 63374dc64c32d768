// Proof harness of the clock-crossing FIFO: order, no duplicate and no stale word across flushes.

`include "mtn_assert.svh"

module fv_async_fifo #(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned EPOCH_W = 4,
    parameter int unsigned INDEX_W = 4
) (
    (* gclk *) input logic formal_clk_i,  // step clock of the proof, unused in simulation
    input logic wr_clk_i,
    input logic wr_rst_ni,
    input logic wr_valid_i,
    input logic rd_clk_i,
    input logic rd_rst_ni,
    input logic rd_ready_i
);

  localparam int unsigned WIDTH = EPOCH_W + INDEX_W;
  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [INDEX_W-1:0] index;
  } tag_t;

  tag_t             wr_data;
  logic             wr_ready;
  logic [PTR_W-1:0] wr_space;
  logic             wr_active;
  logic             wr_flush;
  logic             rd_valid;
  tag_t             rd_data;
  logic             rd_active;
  logic             rd_flush;

  mtn_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .wr_clk_i   (wr_clk_i),
      .wr_rst_ni  (wr_rst_ni),
      .wr_valid_i (wr_valid_i),
      .wr_data_i  (wr_data),
      .wr_ready_o (wr_ready),
      .wr_space_o (wr_space),
      .wr_active_o(wr_active),
      .wr_flush_o (wr_flush),
      .rd_clk_i   (rd_clk_i),
      .rd_rst_ni  (rd_rst_ni),
      .rd_valid_o (rd_valid),
      .rd_data_o  (rd_data),
      .rd_ready_i (rd_ready_i),
      .rd_active_o(rd_active),
      .rd_flush_o (rd_flush)
  );

  // WRITE TAGS
  // Every word carries its write epoch and its number within the epoch. An
  // epoch ends whenever the write side leaves service, through its own reset
  // or the flush that follows a read-side reset. These counters have no reset
  // because they must survive both.
  logic [EPOCH_W-1:0] wr_epoch_q = '0;
  logic [INDEX_W-1:0] wr_index_q = '0;
  logic [INDEX_W-1:0] wr_last_count_q = '0;  // words written in the epoch before
  logic               wr_was_active_q = 1'b0;
  logic               wr_push;

  assign wr_push = wr_valid_i && wr_ready;
  assign wr_data = tag_t'{epoch: wr_epoch_q, index: wr_index_q};

  always_ff @(posedge wr_clk_i) begin
    wr_was_active_q <= wr_active;
    if (!wr_active) begin
      wr_index_q <= '0;
    end else if (wr_push) begin
      wr_index_q <= wr_index_q + 1'b1;
    end
    if (!wr_active && wr_was_active_q) begin
      wr_epoch_q      <= wr_epoch_q + 1'b1;
      wr_last_count_q <= wr_index_q;
    end
  end

  // READ EXPECTATION
  // While the read side is out of service it follows the write epoch. The
  // last value it takes, on the edge where the read side enters service, is
  // the epoch that the write side will use next, because the write side
  // starts only after that edge. Within service, words must come in order
  // from number 0 of that epoch.
  logic [EPOCH_W-1:0] rd_epoch_q = '0;
  logic [INDEX_W-1:0] rd_index_q = '0;
  logic               rd_pop;
  logic               read_word_right;

  assign rd_pop = rd_valid && rd_ready_i;
  logic read_was_written;

  // The offered word must also have been written, since the memory and the
  // pointers start from any value. Numbers wrap, and at most DEPTH words can
  // be waiting.
  function automatic logic written_before(logic [INDEX_W-1:0] written, logic [INDEX_W-1:0] index);
    logic [INDEX_W-1:0] ahead;
    ahead = written - index;
    return (ahead != '0) && (32'(ahead) <= DEPTH);
  endfunction

  assign read_was_written = ((rd_epoch_q == wr_epoch_q) && written_before(
      wr_index_q, rd_index_q
  )) || ((rd_epoch_q == wr_epoch_q - 1'b1) && written_before(
      wr_last_count_q, rd_index_q
  ));
  assign read_word_right = !rd_valid || ((rd_data == tag_t
'{epoch: rd_epoch_q, index: rd_index_q}
      ) && read_was_written);

  always_ff @(posedge rd_clk_i) begin
    if (!rd_active) begin
      rd_epoch_q <= wr_epoch_q;
      rd_index_q <= '0;
    end else if (rd_pop) begin
      rd_index_q <= rd_index_q + 1'b1;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge formal_clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!wr_rst_ni);
      assume (!rd_rst_ni);
    end
  end

  // RESETS AS THE SYNCHRONIZERS DELIVER THEM
  // A reset lasts at least two edges of its own clock and is released while
  // that clock is high, never on an edge.
  logic       wr_clk_past_q = 1'b0;
  logic       rd_clk_past_q = 1'b0;
  logic       wr_rst_past_q = 1'b0;
  logic       rd_rst_past_q = 1'b0;
  logic [1:0] wr_reset_edges_q = '0;
  logic [1:0] rd_reset_edges_q = '0;

  always_ff @(posedge formal_clk_i) begin
    wr_clk_past_q <= wr_clk_i;
    rd_clk_past_q <= rd_clk_i;
    wr_rst_past_q <= wr_rst_ni;
    rd_rst_past_q <= rd_rst_ni;
    if (wr_rst_ni) begin
      wr_reset_edges_q <= '0;
    end else if (wr_clk_i && !wr_clk_past_q && (wr_reset_edges_q != 2'd3)) begin
      wr_reset_edges_q <= wr_reset_edges_q + 2'd1;
    end
    if (rd_rst_ni) begin
      rd_reset_edges_q <= '0;
    end else if (rd_clk_i && !rd_clk_past_q && (rd_reset_edges_q != 2'd3)) begin
      rd_reset_edges_q <= rd_reset_edges_q + 2'd1;
    end
  end

  // Resets only while both sides are in service
`ifdef FV_RESET_IN_SERVICE
  always_comb begin
    if (started_q && wr_rst_past_q && rd_rst_past_q) begin
      assume ((wr_rst_ni && rd_rst_ni) || (wr_active && rd_active));
    end
  end
`endif

  always_comb begin
    if (started_q && wr_rst_ni && !wr_rst_past_q) begin
      assume (wr_clk_i && wr_clk_past_q && (wr_reset_edges_q >= 2'd2));
    end
    if (started_q && rd_rst_ni && !rd_rst_past_q) begin
      assume (rd_clk_i && rd_clk_past_q && (rd_reset_edges_q >= 2'd2));
    end
  end

  always_comb begin
    if (started_q) begin
      assert (read_word_right);
    end
  end

  always_ff @(posedge rd_clk_i) begin
    cover (rd_pop && (rd_data.index == INDEX_W'(1)));
  end

  always_ff @(posedge wr_clk_i) begin
    cover (wr_active && !wr_ready);
  end
`else
  `MTN_ASSERT(ReadWordRight, read_word_right, rd_clk_i, rd_rst_ni)
  `MTN_COVER(ReadAfterFlush, rd_pop && (rd_data.epoch != '0), rd_clk_i, 1'b1)
`endif

endmodule
