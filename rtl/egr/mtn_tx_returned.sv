// Copies of one line lane returned late, kept as one list per class in a shared store.

`include "mtn_assert.svh"

module mtn_tx_returned #(
    parameter int unsigned DEPTH = 16,
    localparam int unsigned NUM_CLASSES = mtn_pkg::NUM_CLASSES,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH) + 1
) (
    input logic clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // a late record of a copy that came from its queue
    input logic push_i,
    input mtn_pkg::class_t push_class_i,
    input mtn_pkg::copy_t push_copy_i,
    output logic room_o,
    // the front copy of a class is selected again
    input logic take_i,
    input mtn_pkg::class_t take_class_i,
    // outcome of a front copy on its way again, which leaves unless it was late
    input logic finish_i,
    input mtn_pkg::class_t finish_class_i,
    input logic finish_leave_i,
    // the front copy of a class is dropped as too long
    input logic discard_i,
    input mtn_pkg::class_t discard_class_i,
    // front copies
    output logic [NUM_CLASSES-1:0] ready_o,  // front copy free to be selected
    output logic [NUM_CLASSES-1:0] held_o,  // class holds a returned copy
    output mtn_pkg::len_t [NUM_CLASSES-1:0] length_o,
    output logic [NUM_CLASSES-1:0][INDEX_W-1:0] front_o,  // store entry of each front copy
    input logic [INDEX_W-1:0] read_index_i,
    output mtn_pkg::copy_t read_copy_o,
    output logic [COUNT_W-1:0] waiting_o  // copies held, those on their way again not counted
);

  // STORE
  mtn_pkg::copy_t [DEPTH-1:0] entry_q;
  logic [DEPTH-1:0][INDEX_W-1:0] next_q;
  logic [DEPTH-1:0] free_q;
  logic [NUM_CLASSES-1:0][INDEX_W-1:0] head_q;
  logic [NUM_CLASSES-1:0][INDEX_W-1:0] tail_q;
  logic [NUM_CLASSES-1:0][COUNT_W-1:0] count_q;
  logic [NUM_CLASSES-1:0] busy_q;  // front copy on its way again
  logic [COUNT_W-1:0] waiting_q;

  logic [INDEX_W-1:0] new_index;
  logic push;
  logic leave;

  always_comb begin
    new_index = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (free_q[i]) begin
        new_index = INDEX_W'(i);
      end
    end
  end

  assign room_o = |free_q;
  assign push   = push_i && room_o;
  assign leave  = finish_i && finish_leave_i;

  // LISTS
  // A class can lose its front to an outcome or a discard and gain a copy in
  // the same cycle, and the two losses are always of different classes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q  <= '0;
      free_q  <= '1;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic lose;
        logic gain;
        lose = (leave && (finish_class_i == mtn_pkg::class_t'(c))) ||
            (discard_i && (discard_class_i == mtn_pkg::class_t'(c)));
        gain = push && (push_class_i == mtn_pkg::class_t'(c));
        count_q[c] <= count_q[c] + COUNT_W'(gain) - COUNT_W'(lose);
        if (lose) begin
          head_q[c] <= next_q[head_q[c]];
        end
        if (gain) begin
          tail_q[c] <= new_index;
          if (count_q[c] == COUNT_W'(lose)) begin
            head_q[c] <= new_index;
          end else begin
            next_q[tail_q[c]] <= new_index;
          end
        end
      end
      if (leave) begin
        free_q[head_q[finish_class_i]] <= 1'b1;
      end
      if (discard_i) begin
        free_q[head_q[discard_class_i]] <= 1'b1;
      end
      if (push) begin
        free_q[new_index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[new_index] <= push_copy_i;
    end
  end

  // FRONT COPIES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      waiting_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (take_i && (take_class_i == mtn_pkg::class_t'(c))) begin
          busy_q[c] <= 1'b1;
        end else if (finish_i && (finish_class_i == mtn_pkg::class_t'(c))) begin
          busy_q[c] <= 1'b0;
        end
      end
      waiting_q <= waiting_q + COUNT_W'(push) + COUNT_W'(finish_i && !finish_leave_i) -
          COUNT_W'(take_i) - COUNT_W'(discard_i);
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_front
    assign held_o[c]   = (count_q[c] != '0);
    assign ready_o[c]  = held_o[c] && !busy_q[c];
    assign length_o[c] = entry_q[head_q[c]].wire_length;
  end

  assign front_o     = head_q;
  assign read_copy_o = entry_q[read_index_i];
  assign waiting_o   = waiting_q;

  // CHECKS
  `MTN_ASSERT_NEVER(PushWithoutRoom, push_i && !room_o, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(TakeEmpty, take_i && !held_o[take_class_i], clk_i, rst_ni)
  `MTN_ASSERT_NEVER(TakenTwice, take_i && busy_q[take_class_i], clk_i, rst_ni)
  `MTN_ASSERT_NEVER(FinishIdle, finish_i && !busy_q[finish_class_i], clk_i, rst_ni)
  `MTN_ASSERT_NEVER(DiscardBusy, discard_i && busy_q[discard_class_i], clk_i, rst_ni)
  `MTN_ASSERT_NEVER(DiscardEmpty, discard_i && !held_o[discard_class_i], clk_i, rst_ni)
  `MTN_ASSERT_NEVER(TwoLossesOneClass, leave && discard_i && (finish_class_i == discard_class_i),
                    clk_i, rst_ni)
  `MTN_ASSERT_NEVER(WaitingWrong,
                    32'(waiting_q) != (DEPTH - $countones(free_q) - $countones(busy_q)), clk_i,
                    rst_ni)
  `MTN_COVER(TwoClassesOnTheirWay, $countones(busy_q) > 1, clk_i, rst_ni)
  `MTN_COVER(OtherClassWhileBusy, take_i && (busy_q != '0), clk_i, rst_ni)

endmodule
