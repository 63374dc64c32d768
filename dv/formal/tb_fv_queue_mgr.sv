// Runs the queue manager proof harness under random enqueues, dequeues and resets.

`timescale 1ns / 1ps

module tb_fv_queue_mgr;

  import mtn_pkg::*;

  localparam int unsigned CYCLES = 60000;
  localparam int unsigned NUM_MGRS = 2;
  localparam int unsigned SMALL_QUEUES = 2 * NUM_CLASSES;
  localparam int unsigned LARGE_QUEUES = 3 * NUM_CLASSES;

  logic                            clk;
  logic                            rst_n;
  logic        [NUM_MGRS-1:0]      enq;
  logic        [NUM_MGRS-1:0][4:0] enq_queue;
  copy_t       [NUM_MGRS-1:0]      enq_copy;
  logic        [NUM_MGRS-1:0]      deq;
  logic        [NUM_MGRS-1:0][4:0] deq_queue;
  int unsigned                     enqueues   [NUM_MGRS];
  int unsigned                     dequeues   [NUM_MGRS];
  int unsigned                     refills    [NUM_MGRS];
  int unsigned                     full_cycles[NUM_MGRS];
  int unsigned                     meetings   [NUM_MGRS];
  int unsigned                     failures;
  int unsigned                     cycle;

  initial begin
    clk = 1'b0;
    forever #1.389ns clk = !clk;
  end

  fv_queue_mgr #(
      .N_LINE_PORTS(1),
      .N_QENTRIES  (4)
  ) u_small (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .enq_i      (enq[0]),
      .enq_queue_i(enq_queue[0][3:0]),
      .enq_copy_i (enq_copy[0]),
      .deq_i      (deq[0]),
      .deq_queue_i(deq_queue[0][3:0])
  );

  fv_queue_mgr #(
      .N_LINE_PORTS(2),
      .N_QENTRIES  (32)
  ) u_large (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .enq_i      (enq[1]),
      .enq_queue_i(enq_queue[1]),
      .enq_copy_i (enq_copy[1]),
      .deq_i      (deq[1]),
      .deq_queue_i(deq_queue[1])
  );

  // CHECKS
  // The harness asserts every property. They are counted here as well, with
  // the events that exercise them, so an idle run fails.
  function automatic logic all_right(input logic [6:0] properties);
    return &properties;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (!all_right(
              {u_small.copy_right, u_small.lengths_right, u_small.heads_right,
                      u_small.entries_conserved, u_small.entry_taken_free,
                      u_small.entry_returned_used, u_small.head_progress}
          ) || !all_right(
              {u_large.copy_right, u_large.lengths_right, u_large.heads_right,
                      u_large.entries_conserved, u_large.entry_taken_free,
                      u_large.entry_returned_used, u_large.head_progress}
          )) begin
        failures++;
      end
      enqueues[0] <= enqueues[0] + 32'(u_small.enq_valid);
      enqueues[1] <= enqueues[1] + 32'(u_large.enq_valid);
      dequeues[0] <= dequeues[0] + 32'(u_small.deq_copy_valid);
      dequeues[1] <= dequeues[1] + 32'(u_large.deq_copy_valid);
      refills[0] <= refills[0] + 32'(u_small.u_dut.refill_q);
      refills[1] <= refills[1] + 32'(u_large.u_dut.refill_q);
      full_cycles[0] <= full_cycles[0] + 32'(u_small.init_done && (u_small.free_entries == '0));
      full_cycles[1] <= full_cycles[1] + 32'(u_large.init_done && (u_large.free_entries == '0));
      meetings[0] <= meetings[0] + 32'(u_small.enq_valid && u_small.deq_valid &&
                                       (u_small.enq_queue_i == u_small.deq_queue_i));
      meetings[1] <= meetings[1] + 32'(u_large.enq_valid && u_large.deq_valid &&
                                       (u_large.enq_queue_i == u_large.deq_queue_i));
    end
  end

  // STIMULUS
  // Each phase of 1000 cycles draws new rates and a few favoured queues,
  // so that queues fill, run dry and meet an enqueue and a dequeue in one
  // cycle.
  function automatic logic [4:0] pick_queue(
      input int unsigned num_queues, input logic [4:0] favoured, input int unsigned favour_percent);
    if ($urandom_range(0, 99) < favour_percent) begin
      return favoured + 5'($urandom_range(0, 1));
    end
    return 5'($urandom_range(0, num_queues - 1));
  endfunction

  initial begin
    int unsigned enq_percent;
    int unsigned deq_percent;
    int unsigned favour_percent;
    logic [4:0] favoured[NUM_MGRS];
    enqueues = '{default: 0};
    dequeues = '{default: 0};
    refills = '{default: 0};
    full_cycles = '{default: 0};
    meetings = '{default: 0};
    failures = 0;
    rst_n = 1'b0;
    enq = '0;
    enq_queue = '0;
    enq_copy = '0;
    deq = '0;
    deq_queue = '0;
    repeat (3) @(posedge clk);
    #0.2ns rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 1000 == 0) begin
        enq_percent = $urandom_range(10, 100);
        deq_percent = $urandom_range(10, 100);
        favour_percent = $urandom_range(0, 100);
        favoured[0] = 5'($urandom_range(0, SMALL_QUEUES - 2));
        favoured[1] = 5'($urandom_range(0, LARGE_QUEUES - 2));
      end
      @(posedge clk);
      #0.2ns;
      for (int unsigned m = 0; m < NUM_MGRS; m++) begin
        int unsigned num_queues;
        num_queues = (m == 0) ? SMALL_QUEUES : LARGE_QUEUES;
        enq[m] = ($urandom_range(0, 99) < enq_percent);
        enq_queue[m] = pick_queue(num_queues, favoured[m], favour_percent);
        for (int unsigned w = 0; w < ($bits(copy_t) + 31) / 32; w++) begin
          enq_copy[m][w*32+:32] = $urandom();
        end
        deq[m] = ($urandom_range(0, 99) < deq_percent);
        deq_queue[m] = pick_queue(num_queues, favoured[m], favour_percent);
      end
      if ($urandom_range(0, 9999) == 0) begin
        #0.3ns rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #0.2ns rst_n = 1'b1;
      end
    end

    for (int unsigned m = 0; m < NUM_MGRS; m++) begin
      $display("manager %0d: %0d enqueues, %0d dequeues, %0d head refills, %0d cycles full,", m,
               enqueues[m], dequeues[m], refills[m], full_cycles[m],
               " %0d enqueue and dequeue of one queue", meetings[m]);
      if ((enqueues[m] < 5000) || (dequeues[m] < 5000) || (refills[m] < 1000) ||
          (full_cycles[m] < 100) || (meetings[m] < 100)) begin
        $error("manager %0d was barely exercised", m);
      end
    end
    if (failures == 0) begin
      $display("PASS tb_fv_queue_mgr");
    end else begin
      $error("%0d cycles with a property false", failures);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(CYCLES * 2 * 2.778ns);
    $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

endmodule
