// Proof harness of the egress queue manager: order per queue, entries and lengths conserved.

`include "mtn_assert.svh"

module fv_queue_mgr
  import mtn_pkg::*;
#(
    parameter int unsigned N_LINE_PORTS = 1,
    parameter int unsigned N_QENTRIES = 4,
    parameter logic [63:0] USED_QUEUES = '1,  // queues that the environment may use
    localparam int unsigned NUM_QUEUES = (N_LINE_PORTS + 1) * NUM_CLASSES,
    localparam int unsigned INDEX_W = $clog2(NUM_QUEUES)
) (
    input logic                clk_i,
    input logic                rst_ni,
    // wishes of the scheduler, carried out only where legal
    input logic                enq_i,
    input logic  [INDEX_W-1:0] enq_queue_i,
    input copy_t               enq_copy_i,   // all but the tag fields
    input logic                deq_i,
    input logic  [INDEX_W-1:0] deq_queue_i
);

  localparam int unsigned QUEUE_W = PORT_W + CLASS_W;
  localparam int unsigned LENGTH_W = $clog2(N_QENTRIES + 1);
  localparam int unsigned ENTRY_W = $clog2(N_QENTRIES);
  localparam int unsigned SEQ_W = $clog2(N_QENTRIES + 1) + 1;  // wider than any queue length

  logic                                    enq_valid;
  enqueue_t                                enq;
  logic                                    deq_valid;
  logic     [   QUEUE_W-1:0]               deq_queue;
  logic                                    deq_copy_valid;
  copy_t                                   deq_copy;
  logic     [NUM_QUEUES-1:0][LENGTH_W-1:0] queue_length;
  logic     [NUM_QUEUES-1:0]               occupied;
  logic     [NUM_QUEUES-1:0]               head_known;
  len_t     [NUM_QUEUES-1:0]               head_length;
  logic     [  LENGTH_W-1:0]               free_entries;
  logic                                    init_done;

  mtn_queue_mgr #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_QENTRIES  (N_QENTRIES)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enq_valid_i     (enq_valid),
      .enq_i           (enq),
      .deq_valid_i     (deq_valid),
      .deq_queue_i     (deq_queue),
      .deq_copy_valid_o(deq_copy_valid),
      .deq_copy_o      (deq_copy),
      .queue_length_o  (queue_length),
      .occupied_o      (occupied),
      .head_known_o    (head_known),
      .head_length_o   (head_length),
      .free_entries_o  (free_entries),
      .init_done_o     (init_done)
  );

  // TAGS
  // Every copy carries its queue and its number within the queue, in the
  // head cell field and again, in another order, in the wire length.
  function automatic cell_t head_tag(logic [INDEX_W-1:0] queue, logic [SEQ_W-1:0] seq);
    return cell_t'({queue, seq});
  endfunction

  function automatic len_t length_tag(logic [INDEX_W-1:0] queue, logic [SEQ_W-1:0] seq);
    return len_t'({seq, queue});
  endfunction

  function automatic logic [QUEUE_W-1:0] queue_number(logic [INDEX_W-1:0] queue);
    return {port_t'(queue >> CLASS_W), class_t'(queue)};
  endfunction

  // ENVIRONMENT
  // Enqueue only after the init sweep and with a free entry, as admission
  // guarantees. Dequeue only a queue with a known head that was not
  // dequeued in the cycle before, as the scheduler does. Only the queues of
  // USED_QUEUES are used.
  logic [NUM_QUEUES-1:0][SEQ_W-1:0] enq_count_q;
  logic [NUM_QUEUES-1:0][SEQ_W-1:0] deq_count_q;
  logic                             deq_pending_q;
  logic [   INDEX_W-1:0]            deq_pending_queue_q;
  logic [     SEQ_W-1:0]            deq_expect_q;

  assign enq_valid = enq_i && (32'(enq_queue_i) < NUM_QUEUES) && USED_QUEUES[enq_queue_i] &&
      init_done && (free_entries != '0);
  assign deq_valid = deq_i && (32'(deq_queue_i) < NUM_QUEUES) && USED_QUEUES[deq_queue_i] &&
      occupied[deq_queue_i] && head_known[deq_queue_i] &&
      !(deq_pending_q && (deq_pending_queue_q == deq_queue_i));
  assign deq_queue = queue_number(deq_queue_i);

  always_comb begin
    enq = '{
        port: port_t'(enq_queue_i >> CLASS_W),
        tclass: class_t'(enq_queue_i),
        copy: enq_copy_i
    };
`ifdef FORMAL
    // Only the tag fields are followed, so the rest is left constant.
    enq.copy = '0;
`endif
    enq.copy.head        = head_tag(enq_queue_i, enq_count_q[enq_queue_i]);
    enq.copy.wire_length = length_tag(enq_queue_i, enq_count_q[enq_queue_i]);
  end

  // MODEL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_count_q         <= '0;
      deq_count_q         <= '0;
      deq_pending_q       <= 1'b0;
      deq_pending_queue_q <= '0;
      deq_expect_q        <= '0;
    end else begin
      if (enq_valid) begin
        enq_count_q[enq_queue_i] <= enq_count_q[enq_queue_i] + SEQ_W'(1);
      end
      if (deq_valid) begin
        deq_count_q[deq_queue_i] <= deq_count_q[deq_queue_i] + SEQ_W'(1);
        deq_pending_queue_q      <= deq_queue_i;
        deq_expect_q             <= deq_count_q[deq_queue_i];
      end
      deq_pending_q <= deq_valid;
    end
  end

  // Entries taken from the free list and not yet returned
  logic [N_QENTRIES-1:0] in_use_q;
  logic [N_QENTRIES-1:0] in_use_next;

  always_comb begin
    in_use_next = in_use_q;
    if (init_done && u_dut.free_push) begin
      in_use_next[u_dut.free_push_entry] = 1'b0;
    end
    if (enq_valid) begin
      in_use_next[u_dut.free_entry] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q <= '0;
    end else begin
      in_use_q <= in_use_next;
    end
  end

  // Cycles that a non-empty queue has spent without a known head
  logic [NUM_QUEUES-1:0][1:0] waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (!occupied[q] || head_known[q]) begin
          waiting_q[q] <= '0;
        end else if (waiting_q[q] != 2'd3) begin
          waiting_q[q] <= waiting_q[q] + 2'd1;
        end
      end
    end
  end

  // PROPERTIES
  logic [SEQ_W+LENGTH_W:0] total_length;
  logic                    copy_right;
  logic                    lengths_right;
  logic                    heads_right;
  logic                    entries_conserved;
  logic                    entry_taken_free;
  logic                    entry_returned_used;
  logic                    head_progress;

  always_comb begin
    total_length = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [SEQ_W-1:0] model_length;
      model_length = enq_count_q[q] - deq_count_q[q];
      total_length = total_length + ($bits(total_length))'(model_length);
    end
  end

  assign copy_right = (deq_copy_valid == deq_pending_q) && (!deq_pending_q ||
      ((deq_copy.head == head_tag(
      deq_pending_queue_q, deq_expect_q
  )) && (deq_copy.wire_length == length_tag(
      deq_pending_queue_q, deq_expect_q
  ))));

  always_comb begin
    lengths_right = 1'b1;
    heads_right   = 1'b1;
    head_progress = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [SEQ_W-1:0] model_length;
      model_length = enq_count_q[q] - deq_count_q[q];
      if ((SEQ_W'(queue_length[q]) != model_length) || (occupied[q] != (model_length != '0))) begin
        lengths_right = 1'b0;
      end
      if (head_known[q] && (head_length[q] != length_tag(INDEX_W'(q), deq_count_q[q]))) begin
        heads_right = 1'b0;
      end
      if (occupied[q] && !head_known[q] && (waiting_q[q] >= 2'd2)) begin
        head_progress = 1'b0;
      end
    end
  end

  assign entries_conserved = !init_done ||
      (32'(free_entries) + 32'(total_length) + 32'(deq_pending_q) == N_QENTRIES);
  assign entry_taken_free = !enq_valid || !in_use_q[u_dut.free_entry];
  assign entry_returned_used = !(init_done && u_dut.free_push) || in_use_q[u_dut.free_push_entry];

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Start in reset and stay out of it. The RAMs and head copies have no
  // reset and start from any value, so a later reset reaches no new state.
  always_comb begin
    assume (rst_ni == started_q);
  end

  always_comb begin
    if (rst_ni && started_q) begin
      assert (copy_right);
      assert (lengths_right);
      assert (heads_right);
      assert (entries_conserved);
      assert (entry_taken_free);
      assert (entry_returned_used);
      assert (head_progress);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      cover (enq_valid && (free_entries == LENGTH_W'(1)));
      cover (deq_copy_valid && u_dut.refill_q && (deq_expect_q == SEQ_W'(2)));
      cover (enq_valid && deq_valid && (enq_queue_i == deq_queue_i) &&
             (queue_length[deq_queue_i] == LENGTH_W'(1)));
    end
  end
`else
  `MTN_ASSERT(CopyRight, copy_right, clk_i, rst_ni)
  `MTN_ASSERT(LengthsRight, lengths_right, clk_i, rst_ni)
  `MTN_ASSERT(HeadsRight, heads_right, clk_i, rst_ni)
  `MTN_ASSERT(EntriesConserved, entries_conserved, clk_i, rst_ni)
  `MTN_ASSERT(EntryTakenFree, entry_taken_free, clk_i, rst_ni)
  `MTN_ASSERT(EntryReturnedUsed, entry_returned_used, clk_i, rst_ni)
  `MTN_ASSERT(HeadProgress, head_progress, clk_i, rst_ni)
`endif

endmodule
