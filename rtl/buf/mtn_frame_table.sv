// Frame table of committed frames and the release pipeline that drops their references.

`include "mtn_assert.svh"

module mtn_frame_table
  import mtn_pkg::*;
  import mtn_store_pkg::*;
#(
    parameter int unsigned N_CELLS = 4096
) (
    input logic clk_i,
    input logic rst_ni,

    // commit writes one entry
    input logic         commit_we_i,
    input cell_t        commit_head_i,
    input frame_entry_t commit_entry_i,
    input logic         commit_next_i,   // commit writes in the next cycle

    // releases from the read engine
    input logic     rel_valid_i,
    input release_t rel_i,

    // charges returned and chains freed
    output logic            charge_valid_o,
    output release_charge_t charge_o,
    output logic            splice_valid_o,
    output splice_t         splice_o
);

  localparam int unsigned ADDR_W = $clog2(N_CELLS);
  localparam int unsigned REL_DEPTH = 16;

  // RELEASE QUEUE
  logic                           queue_valid;
  release_t                       queue_head;
  logic                           queue_ready;
  logic                           take;
  logic     [$clog2(REL_DEPTH):0] queue_count;

  mtn_sync_fifo #(
      .WIDTH($bits(release_t)),
      .DEPTH(REL_DEPTH)
  ) u_releases (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(rel_valid_i),
      .wr_data_i (rel_i),
      .wr_ready_o(queue_ready),
      .rd_valid_o(queue_valid),
      .rd_data_o (queue_head),
      .rd_ready_i(take),
      .count_o   (queue_count)
  );

  logic unused_count;
  assign unused_count = ^queue_count;

  if (ADDR_W < CELL_W) begin : g_unused_high
    logic unused_high;
    assign unused_high = ^commit_head_i[CELL_W-1:ADDR_W];
  end

  // A release is taken only when its write-back cycle is free of commit writes.
  assign take = queue_valid && !commit_next_i;

  // TABLE
  logic                      ram_we;
  logic         [ADDR_W-1:0] ram_waddr;
  frame_entry_t              ram_wdata;
  frame_entry_t              ram_rdata;

  logic                      r1_valid_q;
  release_t                  r1_rel_q;
  logic                      forward_q;
  frame_entry_t              forward_entry_q;
  frame_entry_t              r1_entry;
  frame_entry_t              r1_new;

  mtn_ram_1r1w #(
      .WIDTH($bits(frame_entry_t)),
      .DEPTH(N_CELLS)
  ) u_table (
      .clk_i  (clk_i),
      .re_i   (take),
      .raddr_i(ADDR_W'(queue_head.head)),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  // READ-MODIFY-WRITE
  // Back-to-back releases of one frame: the read returns the old entry while
  // the previous release writes it, so that release's result is forwarded.
  assign r1_entry = forward_q ? forward_entry_q : ram_rdata;

  always_comb begin
    r1_new      = r1_entry;
    r1_new.refs = r1_entry.refs - 1'b1;
  end

  always_comb begin
    ram_we    = 1'b0;
    ram_waddr = '0;
    ram_wdata = '0;
    if (commit_we_i) begin
      ram_we    = 1'b1;
      ram_waddr = ADDR_W'(commit_head_i);
      ram_wdata = commit_entry_i;
    end else if (r1_valid_q) begin
      ram_we    = 1'b1;
      ram_waddr = ADDR_W'(r1_rel_q.head);
      ram_wdata = r1_new;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q      <= 1'b0;
      r1_rel_q        <= '0;
      forward_q       <= 1'b0;
      forward_entry_q <= '0;
    end else begin
      r1_valid_q      <= take;
      r1_rel_q        <= queue_head;
      forward_q       <= take && r1_valid_q && (r1_rel_q.head == queue_head.head);
      forward_entry_q <= r1_new;
    end
  end

  // CHARGES AND CHAINS
  logic last_ref;
  assign last_ref           = r1_valid_q && (r1_entry.refs == 4'd1);

  assign charge_valid_o     = r1_valid_q;
  assign charge_o.port      = r1_rel_q.port;
  assign charge_o.tclass    = r1_rel_q.tclass;
  assign charge_o.cells     = r1_entry.cells;
  assign charge_o.res_cells = r1_entry.res_cells;
  assign charge_o.entry_res = r1_entry.entry_res[r1_rel_q.port];
  assign charge_o.pool_sub  = last_ref ? r1_entry.pool_cells : '0;

  assign splice_valid_o     = last_ref;
  assign splice_o.head      = r1_rel_q.head;
  assign splice_o.tail      = r1_entry.tail;
  assign splice_o.cells     = r1_entry.cells;
  assign splice_o.src_port  = r1_entry.src_port;

  // ASSERTIONS
  `MTN_ASSERT_NEVER(ReleaseQueueOverflow, rel_valid_i && !queue_ready, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(ReleaseWithoutReference, r1_valid_q && (r1_entry.refs == '0), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(CommitMeetsRelease, commit_we_i && r1_valid_q, clk_i, rst_ni)
  `MTN_ASSERT(ReleaseCopyOfFrame, r1_valid_q |-> r1_entry.cells != '0, clk_i, rst_ni)

endmodule
