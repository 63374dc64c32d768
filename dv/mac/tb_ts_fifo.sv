// Host timestamp FIFO against a queue model.

`timescale 1ns / 1ps

module tb_ts_fifo;
  import mtn_pkg::*;

  localparam int unsigned DEPTH = 64;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic      clk = 1'b0;
  logic      rst_n = 1'b0;
  logic      rx_valid = 1'b0;
  ts_event_t rx_event = '0;
  logic      tx_valid = 1'b0;
  ts_event_t tx_event = '0;
  reg_req_t  req = '0;
  reg_rsp_t  rsp;
  logic      irq_not_empty;
  logic      irq_overflow;

  always #1.389 clk = !clk;

  mtn_ts_fifo #(
      .DEPTH(DEPTH)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rx_valid_i     (rx_valid),
      .rx_event_i     (rx_event),
      .tx_valid_i     (tx_valid),
      .tx_event_i     (tx_event),
      .reg_req_i      (req),
      .reg_rsp_o      (rsp),
      .irq_not_empty_o(irq_not_empty),
      .irq_overflow_o (irq_overflow)
  );

  // MODEL
  // The model holds what software should read back. Losses follow the
  // documented rule: two input slots, and one FIFO write per cycle.
  ts_event_t expected[$];
  int unsigned expected_lost = 0;
  int unsigned errors = 0;
  int unsigned cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: no progress");
  end

  function automatic ts_event_t random_event(logic egress);
    ts_event_t value;
    value               = '0;
    value.egress        = egress;
    value.port          = port_t'($urandom_range(0, 10));
    value.host_tagged   = egress;
    value.msg_type      = 4'($urandom);
    value.seq_id_or_tag = 16'($urandom);
    value.ts.epoch      = 16'($urandom);
    value.ts.sec        = 16'($urandom);
    value.ts.ns         = 30'($urandom_range(0, 999_999_999));
    return value;
  endfunction

  task automatic reg_access(input logic write, input logic [15:0] address, input logic [31:0] data,
                            output logic [31:0] rdata, output logic error,
                            input bit first_after_reset = 0);
    // Start on a fresh edge, so that the previous access has dropped valid
    if (!first_after_reset) @(posedge clk);
    req.valid <= 1'b1;
    req.write <= write;
    req.addr  <= address;
    req.wdata <= data;
    req.wstrb <= 4'hF;
    do @(posedge clk); while (!rsp.ready);
    rdata = rsp.rdata;
    error = rsp.error;
    req.valid <= 1'b0;
  endtask

  task automatic check(input string what, input logic [31:0] got, input logic [31:0] want);
    if (got !== want) begin
      $error("%s: got %08h, expected %08h", what, got, want);
      errors++;
    end
  endtask

  // One entry read as three words, compared with the model
  task automatic pop_and_check();
    logic [31:0] word0, word_ns, word_sec;
    logic      error;
    ts_event_t want;
    reg_access(1'b0, 16'h010, '0, word0, error);
    reg_access(1'b0, 16'h014, '0, word_ns, error);
    reg_access(1'b0, 16'h018, '0, word_sec, error);
    if (expected.size() == 0) begin
      check("empty pop", word0, 32'h0);
      check("empty ns", word_ns, 32'h0);
    end else begin
      want = expected.pop_front();
      check("entry word 0", word0, {
            1'b1,
            want.egress,
            want.host_tagged,
            1'b0,
            want.port,
            want.msg_type,
            4'h0,
            want.seq_id_or_tag
            });
      check("entry ns", word_ns, 32'(want.ts.ns));
      check("entry sec", word_sec, {want.ts.epoch, want.ts.sec});
    end
  endtask

  // Drive events for one cycle and record them as expected
  // Inputs change on the falling edge, so each offer is one rising edge
  task automatic offer(input logic give_rx, input logic give_tx);
    ts_event_t a, b;
    a = random_event(1'b0);
    b = random_event(1'b1);
    @(negedge clk);
    rx_valid = give_rx;
    rx_event = a;
    tx_valid = give_tx;
    tx_event = b;
    if (give_rx) expected.push_back(a);
    if (give_tx) expected.push_back(b);
  endtask

  task automatic idle();
    offer(1'b0, 1'b0);
  endtask

  logic [31:0] value;
  logic        error;

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Access in the first cycle after reset
    reg_access(1'b0, 16'h000, '0, value, error, 1'b1);
    check("status after reset", value, 32'h0);
    check("status error", 32'(error), 32'h0);
    reg_access(1'b0, 16'h004, '0, value, error);
    check("overflow count after reset", value, 32'h0);
    reg_access(1'b0, 16'h100, '0, value, error);
    check("unmapped address error", 32'(error), 32'h1);
    pop_and_check();

    // Both inputs in the same cycle, then one idle cycle: nothing is lost
    repeat (5) begin
      offer(1'b1, 1'b1);
      idle();
    end
    repeat (5) @(posedge clk);
    if (!irq_not_empty) begin
      $error("interrupt level low with entries held");
      errors++;
    end
    reg_access(1'b0, 16'h000, '0, value, error);
    check("status count", value & 32'h0000_FF03, 32'h0000_0A01);

    // Writes to the entry words are refused and pop nothing
    for (logic [15:0] address = 16'h010; address <= 16'h018; address += 16'h004) begin
      reg_access(1'b1, address, 32'hFFFF_FFFF, value, error);
      check($sformatf("write to read-only %h error", address), 32'(error), 32'h1);
    end
    reg_access(1'b0, 16'h000, '0, value, error);
    check("status count after refused writes", value & 32'h0000_FF03, 32'h0000_0A01);
    while (expected.size() > 0) pop_and_check();
    repeat (3) @(posedge clk);
    if (irq_not_empty) begin
      $error("interrupt level high when empty");
      errors++;
    end

    // Both inputs in four cycles in a row: from the second cycle on, the
    // transmit event finds both slots taken and is lost
    for (int index = 0; index < 4; index++) begin
      offer(1'b1, 1'b1);
      if (index > 0) void'(expected.pop_back());
    end
    idle();
    repeat (5) @(posedge clk);
    reg_access(1'b0, 16'h004, '0, value, error);
    check("burst losses", value, 32'd3);
    check("burst loss interrupts", overflow_pulses, 32'd3);
    reg_access(1'b1, 16'h004, 32'h0, value, error);
    reg_access(1'b1, 16'h000, 32'h2, value, error);
    while (expected.size() > 0) pop_and_check();

    // Random traffic with reads in between
    for (int round = 0; round < 300; round++) begin
      offer(1'($urandom_range(0, 1)), 1'($urandom_range(0, 2) == 0));
      idle();
      if (expected.size() > 48 || ($urandom_range(0, 3) == 0 && expected.size() > 0)) begin
        repeat (3) @(posedge clk);
        pop_and_check();
      end
    end
    repeat (4) @(posedge clk);
    while (expected.size() > 0) pop_and_check();

    // Fill past the depth with one event a cycle: DEPTH + 2 are kept
    for (int index = 0; index < DEPTH + 20; index++) offer(1'b1, 1'b0);
    idle();
    repeat (4) @(posedge clk);
    expected_lost = expected.size() - (DEPTH + 2);
    while (expected.size() > DEPTH + 2) void'(expected.pop_back());
    reg_access(1'b0, 16'h004, '0, value, error);
    check("overflow count", value, expected_lost);
    reg_access(1'b0, 16'h000, '0, value, error);
    check("overflow sticky", value & 32'h2, 32'h2);
    reg_access(1'b1, 16'h000, 32'h2, value, error);
    reg_access(1'b1, 16'h004, 32'h0, value, error);
    reg_access(1'b0, 16'h000, '0, value, error);
    check("overflow sticky cleared", value & 32'h2, 32'h0);
    reg_access(1'b0, 16'h004, '0, value, error);
    check("overflow count cleared", value, 32'h0);
    while (expected.size() > 0) pop_and_check();
    pop_and_check();

    if (errors == 0) $display("PASS tb_ts_fifo");
    else $error("tb_ts_fifo: %0d mismatches", errors);
    $finish;
  end

  // Overflow interrupt pulses, one per cycle that loses events
  int unsigned overflow_pulses = 0;
  always @(posedge clk) if (irq_overflow) overflow_pulses <= overflow_pulses + 1;

endmodule
