// Buffer manager against its M50 copy, with the link read raised in every read slot.

module M50_read
  import mtn_pkg::*;
  import mtn_store_pkg::*;
#(
    parameter int unsigned N_LINE_PORTS = 1,
    parameter int unsigned N_CELLS = 4
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         pop_i,
    input logic         pop_line_i,
    input port_t        pop_port_i,
    input logic         link_we_i,
    input cell_t        link_addr_i,
    input cell_t        link_data_i,
    input logic         drop_splice_valid_i,
    input splice_t      drop_splice_i,
    input logic         rel_splice_valid_i,
    input splice_t      rel_splice_i,
    input logic         commit_valid_i,
    input frame_cells_t commit_cells_i,
    input logic         rd_slot_i,            // rd_slot_o of the store
    input logic         rd_req_valid_i,
    input cell_t        rd_req_cell_i
);

  // OUTPUTS OF BOTH SIDES
  typedef struct packed {
    logic                              init_done;
    logic                              free_ok;
    cell_t                             free_head;
    count_t                            free_count;
    count_t                            recv_count;
    count_t                            held_count;
    logic                              invariant_ok;
    logic [N_LINE_PORTS-1:0][CELL_W:0] port_use;
  } outputs_t;

  outputs_t       gold;
  outputs_t       gate;
  cell_t          gold_rd_next;
  cell_t          gate_rd_next;
  logic     [1:0] phase_q;

  // Phase of the store's rotor, counted from reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 2'd1;
    end
  end

  mtn_buffer_mgr #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_CELLS     (N_CELLS)
  ) u_gold (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .phase_i            (phase_q),
      .init_done_o        (gold.init_done),
      .free_ok_o          (gold.free_ok),
      .free_head_o        (gold.free_head),
      .pop_i              (pop_i),
      .pop_line_i         (pop_line_i),
      .pop_port_i         (pop_port_i),
      .link_we_i          (link_we_i),
      .link_addr_i        (link_addr_i),
      .link_data_i        (link_data_i),
      .drop_splice_valid_i(drop_splice_valid_i),
      .drop_splice_i      (drop_splice_i),
      .rel_splice_valid_i (rel_splice_valid_i),
      .rel_splice_i       (rel_splice_i),
      .commit_valid_i     (commit_valid_i),
      .commit_cells_i     (commit_cells_i),
      .rd_req_i           (rd_slot_i && rd_req_valid_i),
      .rd_cell_i          (rd_req_cell_i),
      .rd_next_o          (gold_rd_next),
      .free_count_o       (gold.free_count),
      .recv_count_o       (gold.recv_count),
      .held_count_o       (gold.held_count),
      .invariant_ok_o     (gold.invariant_ok),
      .port_use_o         (gold.port_use)
  );

  mtn_buffer_mgr #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_CELLS     (N_CELLS)
  ) u_gate (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .phase_i            (phase_q),
      .init_done_o        (gate.init_done),
      .free_ok_o          (gate.free_ok),
      .free_head_o        (gate.free_head),
      .pop_i              (pop_i),
      .pop_line_i         (pop_line_i),
      .pop_port_i         (pop_port_i),
      .link_we_i          (link_we_i),
      .link_addr_i        (link_addr_i),
      .link_data_i        (link_data_i),
      .drop_splice_valid_i(drop_splice_valid_i),
      .drop_splice_i      (drop_splice_i),
      .rel_splice_valid_i (rel_splice_valid_i),
      .rel_splice_i       (rel_splice_i),
      .commit_valid_i     (commit_valid_i),
      .commit_cells_i     (commit_cells_i),
      .rd_req_i           (rd_slot_i || rd_req_valid_i),
      .rd_cell_i          (rd_req_cell_i),
      .rd_next_o          (gate_rd_next),
      .free_count_o       (gate.free_count),
      .recv_count_o       (gate.recv_count),
      .held_count_o       (gate.held_count),
      .invariant_ok_o     (gate.invariant_ok),
      .port_use_o         (gate.port_use)
  );

  // ASSUMPTIONS
  // A request is presented only while rd_slot_o is high, which is in phase 1
  // once the free list is built (Store, Read slots and Reset). rd_slot_i may
  // also stay low in such a cycle, so the run covers any slot pattern. The
  // link of a request is due three cycles later, with word 0. A cell is
  // taken only in phase 3, where the write-slot decision falls (Store, Write
  // side), and only from a free list that offers one, as M50_write.sby
  // shows for the write side. Cells are named within the buffer, and every
  // other input is free.
  logic       started_q = 1'b0;
  logic [2:0] due_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q <= '0;
    end else begin
      due_q <= {due_q[1:0], rd_slot_i && rd_req_valid_i};
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (!rd_req_valid_i || rd_slot_i);
    assume (!rd_slot_i || ((phase_q == 2'd1) && gold.init_done));
    assume (!pop_i || ((phase_q == 2'd3) && gold.free_ok));
    assume (32'(link_addr_i) < N_CELLS && 32'(link_data_i) < N_CELLS && 32'(rd_req_cell_i) < N_CELLS);
    assume (32'(drop_splice_i.head) < N_CELLS && 32'(drop_splice_i.tail) < N_CELLS);
    assume (32'(rel_splice_i.head) < N_CELLS && 32'(rel_splice_i.tail) < N_CELLS);
    assume (32'(pop_port_i) < N_LINE_PORTS);
  end

  // COMPARISON
  // The free head is compared where the write side takes it, the link where
  // the read engine takes it, and the counts in every cycle.
  always_comb begin
    if (started_q && rst_ni) begin
      assert (gold.init_done == gate.init_done);
      assert (gold.free_count == gate.free_count);
      assert (gold.recv_count == gate.recv_count);
      assert (gold.held_count == gate.held_count);
      assert (gold.invariant_ok == gate.invariant_ok);
      assert (gold.port_use == gate.port_use);
      if (phase_q == 2'd3)
        assert ((gold.free_ok == gate.free_ok) && (gold.free_head == gate.free_head));
      if (due_q[2]) assert (gold_rd_next == gate_rd_next);
    end
  end

  always_comb begin
    if (started_q && rst_ni) cover (due_q[2] && gold.init_done);
  end

endmodule
