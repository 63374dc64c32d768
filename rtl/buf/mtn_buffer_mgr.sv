// Buffer manager: free list and cell chains in the link RAM, and the cell accounting.

`include "mtn_assert.svh"

module mtn_buffer_mgr
  import mtn_pkg::*;
  import mtn_store_pkg::*;
#(
    parameter int unsigned N_LINE_PORTS = 10,
    parameter int unsigned N_CELLS = 4096
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic [1:0] phase_i,
    output logic       init_done_o,

    // free cells for the write side
    output logic  free_ok_o,
    output cell_t free_head_o,
    input  logic  pop_i,
    input  logic  pop_line_i,
    input  port_t pop_port_i,

    // chain link of a new cell, phase 0 only
    input logic  link_we_i,
    input cell_t link_addr_i,
    input cell_t link_data_i,

    // chains to free
    input  logic    drop_splice_valid_i,
    input  splice_t drop_splice_i,
    input  logic    rel_splice_valid_i,
    input  splice_t rel_splice_i,

    // frames leaving reception at commit
    input logic         commit_valid_i,
    input frame_cells_t commit_cells_i,

    // next cell for the read engine
    input  logic  rd_req_i,
    input  cell_t rd_cell_i,
    output cell_t rd_next_o,

    // accounting
    output count_t                              free_count_o,
    output count_t                              recv_count_o,
    output count_t                              held_count_o,
    output logic                                invariant_ok_o,
    output logic   [N_LINE_PORTS-1:0][CELL_W:0] port_use_o
);

  localparam int unsigned ADDR_W = $clog2(N_CELLS);
  localparam int unsigned SPLICE_DEPTH = 16;

  // INIT SWEEP
  logic   init_q;
  count_t init_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q       <= 1'b1;
      init_index_q <= '0;
    end else if (init_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == count_t'(N_CELLS - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_q;

  // SPLICE QUEUES
  logic    drop_valid;
  splice_t drop_head;
  logic    drop_pop;
  logic    drop_ready;
  logic    rel_valid;
  splice_t rel_head;
  logic    rel_pop;
  logic    rel_ready;
  logic [$clog2(SPLICE_DEPTH):0] drop_count;
  logic [$clog2(SPLICE_DEPTH):0] rel_count;

  mtn_sync_fifo #(
      .WIDTH($bits(splice_t)),
      .DEPTH(SPLICE_DEPTH)
  ) u_drop_splices (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(drop_splice_valid_i),
      .wr_data_i (drop_splice_i),
      .wr_ready_o(drop_ready),
      .rd_valid_o(drop_valid),
      .rd_data_o (drop_head),
      .rd_ready_i(drop_pop),
      .count_o   (drop_count)
  );

  mtn_sync_fifo #(
      .WIDTH($bits(splice_t)),
      .DEPTH(SPLICE_DEPTH)
  ) u_rel_splices (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(rel_splice_valid_i),
      .wr_data_i (rel_splice_i),
      .wr_ready_o(rel_ready),
      .rd_valid_o(rel_valid),
      .rd_data_o (rel_head),
      .rd_ready_i(rel_pop),
      .count_o   (rel_count)
  );

  logic unused_counts;
  assign unused_counts = ^{drop_count, rel_count};


  // LINK RAM PORTS
  // Writes: the init sweep, then the chain link of the cell being written
  // (phase 0), then one splice in any other cycle. Reads: the read engine's
  // cell in phase 2, the free-list prefetch otherwise.
  logic                 link_we;
  logic    [ADDR_W-1:0] link_waddr;
  cell_t                link_wdata;
  logic                 link_re;
  logic    [ADDR_W-1:0] link_raddr;
  cell_t                link_rdata;
  logic                 splice_go;
  splice_t              splice;
  logic                 prefer_rel_q;

  cell_t                fl_head_q;
  cell_t                fl_tail_q;
  count_t               free_count_q;
  cell_t                fl_next_q;
  logic                 fl_next_valid_q;
  logic                 prefetch_q;
  cell_t                prefetch_addr_q;
  logic                 prefetch_clobbered_q;
  logic                 rd_slot_q;
  cell_t                rd_cell_q;
  logic                 rd_link_q;
  cell_t                rd_next_q;

  assign splice_go = !init_q && !link_we_i && (drop_valid || rel_valid);
  assign drop_pop  = splice_go && drop_valid && (!rel_valid || !prefer_rel_q);
  assign rel_pop   = splice_go && rel_valid && !drop_pop;
  assign splice    = drop_pop ? drop_head : rel_head;

  always_comb begin
    link_we    = 1'b0;
    link_waddr = '0;
    link_wdata = '0;
    if (init_q) begin
      link_we    = 1'b1;
      link_waddr = ADDR_W'(init_index_q);
      link_wdata = cell_t'(init_index_q + 1'b1);
    end else if (link_we_i) begin
      link_we    = 1'b1;
      link_waddr = ADDR_W'(link_addr_i);
      link_wdata = link_data_i;
    end else if (splice_go) begin
      link_we    = 1'b1;
      link_waddr = ADDR_W'(fl_tail_q);
      link_wdata = splice.head;
    end
  end

  logic rd_link_now;
  logic prefetch_now;
  logic pop;

  assign pop          = pop_i;
  assign rd_link_now  = rd_slot_q && (phase_i == 2'd2);
  assign prefetch_now = !init_q && !rd_link_now && !fl_next_valid_q && !pop;
  assign link_re      = rd_link_now || prefetch_now;
  assign link_raddr   = rd_link_now ? ADDR_W'(rd_cell_q) : ADDR_W'(fl_head_q);

  mtn_ram_1r1w #(
      .WIDTH(CELL_W),
      .DEPTH(N_CELLS)
  ) u_links (
      .clk_i  (clk_i),
      .re_i   (link_re),
      .raddr_i(link_raddr),
      .rdata_o(link_rdata),
      .we_i   (link_we),
      .waddr_i(link_waddr),
      .wdata_i(link_wdata)
  );

  // FREE LIST
  // The list never runs empty: one cell always stays on it, so a splice
  // always appends to a valid tail. The prefetched link of the head is
  // dropped whenever the head's link is written.
  logic   head_written;
  count_t splice_cells;

  assign head_written = link_we && (link_waddr == ADDR_W'(fl_head_q));
  assign splice_cells = splice_go ? count_t'(splice.cells) : '0;
  assign free_ok_o    = !init_q && fl_next_valid_q && (free_count_q >= count_t'(2));
  assign free_head_o  = fl_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fl_head_q            <= '0;
      fl_tail_q            <= cell_t'(N_CELLS - 1);
      free_count_q         <= '0;
      fl_next_q            <= '0;
      fl_next_valid_q      <= 1'b0;
      prefetch_q           <= 1'b0;
      prefetch_addr_q      <= '0;
      prefetch_clobbered_q <= 1'b0;
      prefer_rel_q         <= 1'b0;
    end else begin
      prefetch_q           <= prefetch_now;
      prefetch_addr_q      <= fl_head_q;
      prefetch_clobbered_q <= head_written;
      if (splice_go) begin
        prefer_rel_q <= drop_pop;
      end

      // The sweep links one cell a cycle, and the count follows it.
      if (init_q) begin
        free_count_q <= init_index_q + count_t'(1);
        fl_tail_q    <= cell_t'(N_CELLS - 1);
      end else begin
        free_count_q <= free_count_q - count_t'(pop) + splice_cells;
        if (splice_go) begin
          fl_tail_q <= splice.tail;
        end
      end

      if (pop) begin
        fl_head_q       <= fl_next_q;
        fl_next_valid_q <= 1'b0;
      end else if (head_written) begin
        fl_next_valid_q <= 1'b0;
      end else if (prefetch_q && !prefetch_clobbered_q && (prefetch_addr_q == fl_head_q)) begin
        fl_next_q       <= link_rdata;
        fl_next_valid_q <= 1'b1;
      end
    end
  end

  // NEXT CELL FOR THE READ ENGINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_slot_q <= 1'b0;
      rd_cell_q <= '0;
      rd_link_q <= 1'b0;
      rd_next_q <= '0;
    end else begin
      if (phase_i == 2'd1) begin
        rd_slot_q <= rd_req_i;
        rd_cell_q <= rd_cell_i;
      end
      rd_link_q <= rd_link_now;
      if (rd_link_q) begin
        rd_next_q <= link_rdata;
      end
    end
  end

  assign rd_next_o = rd_next_q;

  // Cell numbers are CELL_W wide, the RAM needs only ADDR_W of them.
  if (ADDR_W < CELL_W) begin : g_unused_high
    logic unused_high;
    assign unused_high = ^{fl_tail_q[CELL_W-1:ADDR_W], rd_cell_q[CELL_W-1:ADDR_W]};
  end

  // ACCOUNTING
  // Cells are free, in reception (taken but the frame not yet committed),
  // or held (committed, or dropped and waiting to be spliced).
  count_t recv_count_q;
  count_t held_count_q;
  count_t commit_cells;
  logic [N_LINE_PORTS-1:0][CELL_W:0] port_use_q;

  assign commit_cells = commit_valid_i ? count_t'(commit_cells_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recv_count_q <= '0;
      held_count_q <= '0;
      port_use_q   <= '0;
    end else begin
      recv_count_q <= recv_count_q + count_t'(pop) - commit_cells;
      held_count_q <= held_count_q + commit_cells - splice_cells;
      for (int unsigned p = 0; p < N_LINE_PORTS; p++) begin
        port_use_q[p] <= port_use_q[p] +
            (CELL_W + 1)'(pop && pop_line_i && (pop_port_i == port_t'(p))) -
            ((splice_go && (splice.src_port == port_t'(p))) ? (CELL_W + 1)'(splice.cells) : '0);
      end
    end
  end

  assign free_count_o = free_count_q;
  assign recv_count_o = recv_count_q;
  assign held_count_o = held_count_q;
  assign invariant_ok_o = init_q ||
      ((free_count_q + recv_count_q + held_count_q) == count_t'(N_CELLS));
  assign port_use_o = port_use_q;

  // ASSERTIONS
  `MTN_ASSERT(CellInvariant, invariant_ok_o, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(DropSpliceOverflow, drop_splice_valid_i && !drop_ready, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(ReleaseSpliceOverflow, rel_splice_valid_i && !rel_ready, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(PopWithoutCell, pop_i && !free_ok_o, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(ChainLinkOutsidePhase0, link_we_i && (phase_i != 2'd0), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(FreeListEmpty, !init_q && (free_count_q == '0), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(ReadLinkDuringInit, rd_req_i && init_q, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Shadow of cell ownership: no free cell is ever linked into a chain or
  // taken twice, and every spliced chain is made of taken cells.
  logic  [N_CELLS-1:0] shadow_free;
  cell_t               shadow_link [N_CELLS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_free <= '1;
    end else if (!init_q) begin
      if (pop) begin
        if (!shadow_free[ADDR_W'(fl_head_q)]) begin
          $error("%m: cell %0d taken while not free", fl_head_q);
        end
        shadow_free[ADDR_W'(fl_head_q)] <= 1'b0;
      end
      if (link_we_i) begin
        if (shadow_free[ADDR_W'(link_addr_i)] || shadow_free[ADDR_W'(link_data_i)]) begin
          $error("%m: free cell linked into a chain (%0d -> %0d)", link_addr_i, link_data_i);
        end
        shadow_link[ADDR_W'(link_addr_i)] <= link_data_i;
      end
      if (splice_go) begin
        automatic cell_t walk = splice.head;
        for (int unsigned i = 0; i < 64; i++) begin
          if (i < splice.cells) begin
            if (shadow_free[ADDR_W'(walk)]) begin
              $error("%m: spliced chain holds free cell %0d", walk);
            end
            shadow_free[ADDR_W'(walk)] <= 1'b1;
            if (i + 1 < splice.cells) begin
              walk = shadow_link[ADDR_W'(walk)];
            end
          end
        end
        if (walk != splice.tail) begin
          $error("%m: chain from %0d does not end at its tail %0d", splice.head, splice.tail);
        end
      end
    end
  end
`endif

endmodule
