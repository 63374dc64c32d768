// Proof harness of the buffer manager: cells are conserved and never handed out twice.

`include "mtn_assert.svh"

module fv_buffer_mgr
  import mtn_pkg::*;
  import mtn_store_pkg::*;
#(
    parameter int unsigned N_CELLS = 8
) (
    input logic        clk_i,
    input logic        rst_ni,
    // wishes of the environment, carried out only where legal
    input logic        take_i,     // take the free head into the open frame
    input port_t       port_i,     // ingress port of a new frame
    input logic        close_i,    // commit the open frame
    input logic  [1:0] release_i,  // splice the frame held in slot k
    input logic        drop_i,     // splice through the drop queue, else the release queue
    input logic        read_i      // read the link of the head of slot 0
);

  localparam int unsigned N_LINE_PORTS = 2;
  localparam int unsigned ADDR_W = $clog2(N_CELLS);
  localparam int unsigned N_SLOTS = 2;

  typedef struct packed {
    logic               valid;
    cell_t              head;
    cell_t              tail;
    frame_cells_t       cells;
    port_t              port;
    logic [N_CELLS-1:0] members;
  } chain_t;

  logic                                      init_done;
  logic                                      free_ok;
  cell_t                                     free_head;
  logic                                      pop;
  logic                                      link_we;
  cell_t                                     link_addr;
  cell_t                                     link_data;
  logic                                      drop_splice_valid;
  splice_t                                   drop_splice;
  logic                                      rel_splice_valid;
  splice_t                                   rel_splice;
  logic                                      commit_valid;
  frame_cells_t                              commit_cells;
  logic                                      rd_req;
  cell_t                                     rd_cell;
  cell_t                                     rd_next;
  count_t                                    free_count;
  count_t                                    recv_count;
  count_t                                    held_count;
  logic                                      invariant_ok;
  logic         [N_LINE_PORTS-1:0][CELL_W:0] port_use;
  logic         [             1:0]           phase_q;

  chain_t                                    open_q;
  chain_t       [     N_SLOTS-1:0]           slot_q;
  logic                                      link_pending_q;
  cell_t                                     link_addr_q;
  cell_t                                     link_data_q;
  logic         [     N_CELLS-1:0]           owned_q;  // cells the environment holds
  logic         [     N_CELLS-1:0]           owned_next;
  cell_t        [     N_CELLS-1:0]           shadow_link_q;
  logic         [             2:0]           read_wait_q;  // rd_next_o is due at 1
  cell_t                                     read_expect_q;
  logic                                      close;
  logic                                      park_free;
  logic                                      park_index;
  logic         [     N_SLOTS-1:0]           splice_go;
  logic                                      splice_drop;

  port_t                                     pop_port;

  mtn_buffer_mgr #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_CELLS     (N_CELLS)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .phase_i            (phase_q),
      .init_done_o        (init_done),
      .free_ok_o          (free_ok),
      .free_head_o        (free_head),
      .pop_i              (pop),
      .pop_line_i         (1'b1),
      .pop_port_i         (pop_port),
      .link_we_i          (link_we),
      .link_addr_i        (link_addr),
      .link_data_i        (link_data),
      .drop_splice_valid_i(drop_splice_valid),
      .drop_splice_i      (drop_splice),
      .rel_splice_valid_i (rel_splice_valid),
      .rel_splice_i       (rel_splice),
      .commit_valid_i     (commit_valid),
      .commit_cells_i     (commit_cells),
      .rd_req_i           (rd_req),
      .rd_cell_i          (rd_cell),
      .rd_next_o          (rd_next),
      .free_count_o       (free_count),
      .recv_count_o       (recv_count),
      .held_count_o       (held_count),
      .invariant_ok_o     (invariant_ok),
      .port_use_o         (port_use)
  );

  // ENVIRONMENT
  // One frame is received at a time. A taken cell is linked behind the
  // frame's tail in the next phase 0, and no cell is taken while that link
  // waits. A closed frame is committed and parked in a free slot until it is
  // spliced back. The read engine reads the link of a parked frame's head in
  // a read slot, and the frame stays parked until the link has come back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 2'd1;
    end
  end

  // The eager environment reads a link wherever it may and never splices,
  // so that a short run reaches link reads.
  logic       read;
  logic [1:0] release_slot;

`ifdef FV_EAGER
  assign read         = 1'b1;
  assign release_slot = 2'b00;
`else
  assign read         = read_i;
  assign release_slot = release_i;
`endif

  assign pop = init_done && take_i && free_ok && !link_pending_q &&
      (!open_q.valid || (open_q.cells < frame_cells_t'(N_CELLS)));
  assign pop_port = open_q.valid ? open_q.port : port_t'(port_i[0]);
  assign link_we = link_pending_q && (phase_q == 2'd0);
  assign link_addr = link_addr_q;
  assign link_data = link_data_q;

  assign park_free = !slot_q[0].valid || !slot_q[1].valid;
  assign park_index = slot_q[0].valid;
  assign close = close_i && open_q.valid && !link_pending_q && !pop && park_free;
  assign commit_valid = close;
  assign commit_cells = open_q.cells;

  // Slot 0 stays parked while its link read is out
  assign splice_go[0] = release_slot[0] && slot_q[0].valid && (read_wait_q == '0) && !rd_req;
  assign splice_go[1] = release_slot[1] && slot_q[1].valid;
  assign splice_drop = drop_i;

  // Two splices in one cycle take one queue each
  always_comb begin
    drop_splice_valid = 1'b0;
    rel_splice_valid  = 1'b0;
    drop_splice       = '0;
    rel_splice        = '0;
    if (splice_go[0]) begin
      if (splice_drop) begin
        drop_splice_valid = 1'b1;
        drop_splice = '{
            head: slot_q[0].head,
            tail: slot_q[0].tail,
            cells: slot_q[0].cells,
            src_port: slot_q[0].port
        };
      end else begin
        rel_splice_valid = 1'b1;
        rel_splice = '{
            head: slot_q[0].head,
            tail: slot_q[0].tail,
            cells: slot_q[0].cells,
            src_port: slot_q[0].port
        };
      end
    end
    if (splice_go[1]) begin
      if (!drop_splice_valid) begin
        drop_splice_valid = 1'b1;
        drop_splice = '{
            head: slot_q[1].head,
            tail: slot_q[1].tail,
            cells: slot_q[1].cells,
            src_port: slot_q[1].port
        };
      end else begin
        rel_splice_valid = 1'b1;
        rel_splice = '{
            head: slot_q[1].head,
            tail: slot_q[1].tail,
            cells: slot_q[1].cells,
            src_port: slot_q[1].port
        };
      end
    end
  end

  assign rd_req = init_done && read && (phase_q == 2'd1) && slot_q[0].valid &&
      (slot_q[0].cells > frame_cells_t'(1)) && (read_wait_q == '0);
  assign rd_cell = slot_q[0].head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q         <= '0;
      slot_q         <= '0;
      link_pending_q <= 1'b0;
      link_addr_q    <= '0;
      link_data_q    <= '0;
      owned_q        <= '0;
      read_wait_q    <= '0;
      read_expect_q  <= '0;
    end else begin
      if (pop) begin
        if (!open_q.valid) begin
          open_q <= '{
              valid: 1'b1,
              head: free_head,
              tail: free_head,
              cells: frame_cells_t'(1),
              port: pop_port,
              members: N_CELLS'(1) << ADDR_W'(free_head)
          };
        end else begin
          open_q.tail    <= free_head;
          open_q.cells   <= open_q.cells + frame_cells_t'(1);
          open_q.members <= open_q.members | (N_CELLS'(1) << ADDR_W'(free_head));
          link_pending_q <= 1'b1;
          link_addr_q    <= open_q.tail;
          link_data_q    <= free_head;
        end
      end
      if (link_we) begin
        link_pending_q <= 1'b0;
      end

      if (close) begin
        open_q.valid       <= 1'b0;
        slot_q[park_index] <= open_q;
      end
      for (int unsigned k = 0; k < N_SLOTS; k++) begin
        if (splice_go[k]) begin
          slot_q[k].valid <= 1'b0;
        end
      end
      owned_q <= owned_next;

      if (rd_req) begin
        read_wait_q   <= 3'd3;
        read_expect_q <= shadow_link_q[ADDR_W'(slot_q[0].head)];
      end else if (read_wait_q != '0) begin
        read_wait_q <= read_wait_q - 3'd1;
      end
    end
  end

  // Cells taken and spliced in this cycle
  always_comb begin
    owned_next = owned_q;
    for (int unsigned k = 0; k < N_SLOTS; k++) begin
      if (splice_go[k]) begin
        owned_next = owned_next & ~slot_q[k].members;
      end
    end
    if (pop) begin
      owned_next[ADDR_W'(free_head)] = 1'b1;
    end
  end

  // Links as the environment wrote them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_link_q <= '0;
    end else if (link_we) begin
      shadow_link_q[ADDR_W'(link_addr)] <= link_data;
    end
  end

  // PROPERTIES
  logic [ADDR_W:0] owned_count;
  logic            splices_waiting;
  logic            head_not_owned;
  logic            head_in_range;
  logic            conserved;
  logic            reception_right;
  logic            link_read_right;
  logic            counters_right;

  always_comb begin
    owned_count = '0;
    for (int unsigned c = 0; c < N_CELLS; c++) begin
      owned_count = owned_count + (ADDR_W + 1)'(owned_q[c]);
    end
  end

  assign splices_waiting = u_dut.drop_valid || u_dut.rel_valid;
  assign head_in_range = !free_ok || (32'(free_head) < N_CELLS);
  assign head_not_owned = !free_ok || !owned_q[ADDR_W'(free_head)];
  assign conserved       = !init_done || splices_waiting ||
      (32'(free_count) + 32'(owned_count) == N_CELLS);
  assign reception_right = !init_done || (32'(recv_count) == (open_q.valid ? 32'(open_q.cells) : 0));
  assign counters_right  = !init_done ||
      (32'(free_count) + 32'(recv_count) + 32'(held_count) == N_CELLS);
  assign link_read_right = (read_wait_q != 3'd1) || (rd_next == read_expect_q);

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      assert (head_in_range);
      assert (head_not_owned);
      assert (conserved);
      assert (reception_right);
      assert (counters_right);
      assert (link_read_right);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
`ifdef FV_EAGER
      cover (read_wait_q == 3'd1);
`else
      cover (pop && (owned_count == (ADDR_W + 1)'(3)));
      cover (splice_go[0] && splice_go[1] && pop);
`endif
    end
  end
`else
  `MTN_ASSERT(HeadInRange, head_in_range, clk_i, rst_ni)
  `MTN_ASSERT(HeadNotOwned, head_not_owned, clk_i, rst_ni)
  `MTN_ASSERT(Conserved, conserved, clk_i, rst_ni)
  `MTN_ASSERT(ReceptionRight, reception_right, clk_i, rst_ni)
  `MTN_ASSERT(CountersRight, counters_right, clk_i, rst_ni)
  `MTN_ASSERT(LinkReadRight, link_read_right, clk_i, rst_ni)
`endif

endmodule
