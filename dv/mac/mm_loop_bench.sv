// Port with its transmit pins looped to its receive pins, MAC merge on.

`timescale 1ns / 1ps

module mm_loop_bench #(
    parameter bit XGMII = 1'b0,
    parameter string NAME = "gmii loop"
) (
    output logic done_o,
    output int unsigned errors_o
);
  import mtn_pkg::*;
  import mtn_mac_pkg::*;
  import mac_tb_pkg::*;

  localparam realtime LINE_PERIOD = XGMII ? 6.4ns : 8.0ns;
  localparam int unsigned TX_FIFO_DEPTH = 32;
  localparam int unsigned PORT_INDEX = 1;
  localparam int unsigned FRAMES = 6;

  // Offsets of the specification
  localparam logic [15:0] MM_CONTROL = 16'h024;
  localparam logic [15:0] MM_STATUS = 16'h030;
  localparam logic [15:0] RX_FRAMES = 16'h100;
  localparam logic [15:0] RX_MM_ASSEMBLY_ERRORS = 16'h12C;
  localparam logic [15:0] RX_MM_SMD_ERRORS = 16'h130;
  localparam logic [15:0] RX_MM_ASSEMBLY_OK = 16'h134;
  localparam logic [15:0] RX_MM_FRAGMENTS = 16'h138;
  localparam logic [15:0] TX_FRAMES = 16'h180;
  localparam logic [15:0] TX_MM_FRAGMENTS = 16'h194;

  // CLOCKS AND RESETS
  logic clk = 1'b0;
  logic line_clk = 1'b0;
  // Resets start high and fall at time zero, so that asserting them is an edge
  logic rst_n = 1'b1;
  logic line_rst_n = 1'b1;

  always #1.389ns clk = !clk;
  always #(LINE_PERIOD / 2) line_clk = !line_clk;

  // Both directions of the port run on the one line clock and reset
  wire rx_clk = line_clk;
  wire tx_clk = line_clk;
  wire rx_rst_n = line_rst_n;
  wire tx_rst_n = line_rst_n;

  time_bcast_t bcast = '0;
  always @(posedge clk) bcast.now.ns <= 30'($realtime / 1ns);

  // DUT
  logic                                       core_ready = 1'b0;
  reg_req_t                                   req = '0;
  reg_rsp_t                                   rsp;
  logic                                       irq_error;
  logic       [CELL_W:0]                      buffer_use = '0;
  logic                                       mm_hold = 1'b0;
  gate_gen_t                                  gate_generation = '0;
  logic       [ 1:0]                          rx_ready = 2'b11;
  logic                                       txrec_ready = 1'b1;
  logic                                       tx_written_valid;
  logic       [ 1:0][                    3:0] tx_written;
  logic                                       preempt_active;
  logic                                       irq_merge;
  logic       [ 1:0]                          rx_valid;
  lane_word_t [ 1:0]                          rx_word;
  logic                                       rx_flush;
  logic       [ 1:0]                          tx_valid = '0;
  lane_word_t [ 1:0]                          tx_word = '0;
  logic       [ 1:0]                          tx_ready;
  logic       [ 1:0][$clog2(TX_FIFO_DEPTH):0] tx_space;
  logic                                       tx_active;
  logic                                       tx_flush;
  logic                                       txrec_valid;
  tx_record_t                                 txrec;
  logic       [ 7:0]                          gmii_txd;
  logic                                       gmii_tx_en;
  logic                                       gmii_tx_er;
  logic       [63:0]                          xgmii_txd;
  logic       [ 7:0]                          xgmii_txc;
  logic       [ 7:0]                          gmii_rxd = '0;
  logic                                       gmii_rx_dv = 1'b0;
  logic                                       gmii_rx_er = 1'b0;
  logic       [63:0]                          xgmii_rxd = {8{8'h07}};
  logic       [ 7:0]                          xgmii_rxc = 8'hFF;

  // One flop of wire between the pins
  always @(posedge line_clk) begin
    gmii_rxd   <= gmii_txd;
    gmii_rx_dv <= gmii_tx_en;
    gmii_rx_er <= gmii_tx_er;
    xgmii_rxd  <= xgmii_txd;
    xgmii_rxc  <= xgmii_txc;
  end

`include "port_dut.svh"

  int unsigned errors = 0;

  task automatic fail(input string message);
    $error("%s %s", NAME, message);
    errors++;
  endtask

  // REGISTER ACCESS
  task automatic reg_read(input logic [15:0] address, output logic [31:0] value);
    @(posedge clk);
    req <= '{valid: 1'b1, write: 1'b0, addr: address, wdata: '0, wstrb: 4'hF};
    do @(posedge clk); while (!rsp.ready);
    value = rsp.rdata;
    req <= '0;
  endtask

  task automatic reg_write(input logic [15:0] address, input logic [31:0] value);
    @(posedge clk);
    req <= '{valid: 1'b1, write: 1'b1, addr: address, wdata: value, wstrb: 4'hF};
    do @(posedge clk); while (!rsp.ready);
    req <= '0;
  endtask

  // TX LANES
  lane_word_t tx_queue[2][$];

  always @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (tx_valid[lane] && tx_ready[lane]) void'(tx_queue[lane].pop_front());
    end
    for (int lane = 0; lane < 2; lane++) begin
      tx_valid[lane] <= tx_queue[lane].size() > 0;
      if (tx_queue[lane].size() > 0) tx_word[lane] <= tx_queue[lane][0];
    end
  end

  task automatic send_copy(bytes_t data, bit preempt);
    tx_edit_t    edit;
    int unsigned words;
    edit        = '0;
    edit.length = LEN_W'(data.size());
    words       = (data.size() + 15) / 16;
    for (int word_index = 0; word_index < words; word_index++) begin
      lane_word_t word;
      word            = '0;
      word.sof        = (word_index == 0);
      word.eof        = (word_index == words - 1);
      word.last_bytes = 4'(data.size() - 1);
      for (int index = 0; index < 16; index++) begin
        if (16 * word_index + index < data.size())
          word.data[8*index+:8] = data[16*word_index+index];
      end
      if (word.sof) word.side = 64'(edit);
      tx_queue[preempt].push_back(word);
    end
  endtask

  // RX LANES
  bytes_t      received         [2] [$];
  bit          received_error   [2] [$];
  bytes_t      building         [2];
  int unsigned merge_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && irq_merge) merge_pulses++;
    for (int lane = 0; lane < 2; lane++) begin
      if (rst_n && rx_valid[lane]) begin
        int unsigned count;
        if (rx_word[lane].sof) building[lane].delete();
        count = rx_word[lane].eof ? int'(rx_word[lane].last_bytes) + 1 : 16;
        for (int index = 0; index < count; index++)
        building[lane].push_back(rx_word[lane].data[8*index+:8]);
        if (rx_word[lane].eof) begin
          rx_status_t status;
          status = rx_status_t'(rx_word[lane].side[$bits(rx_status_t)-1:0]);
          received[lane].push_back(building[lane]);
          received_error[lane].push_back(status.eop_error);
        end
      end
    end
  end

  // MAIN
  initial begin
    logic   [31:0] value;
    bytes_t        preemptable[$];
    bytes_t        express    [$];
    done_o     = 1'b0;
    rst_n      = 1'b0;
    line_rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n      <= 1'b1;
    line_rst_n <= 1'b1;
    repeat (50) @(posedge clk);
    core_ready <= 1'b1;
    repeat (2000) @(posedge clk);

    // Verification against itself: the verify mPacket comes back and is
    // answered, and the respond comes back too
    reg_write(MM_CONTROL, 32'h1);
    repeat (20000) @(posedge clk);
    reg_read(MM_STATUS, value);
    if (value != 32'hB) fail($sformatf("MM_STATUS %h after verification, want 0xB", value));
    if (!preempt_active) fail("preemption not active after verification");
    if (merge_pulses == 0) fail("no status interrupt during verification");

    // A long preemptable copy, then an express copy while it is on the wire
    for (int index = 0; index < FRAMES; index++) begin
      preemptable.push_back(make_frame(600 + $urandom % 900, 16'h0800));
      express.push_back(make_frame(60 + $urandom % 100, 16'h0800));
      send_copy(preemptable[index], 1'b1);
      repeat (XGMII ? (80 + $urandom % 100) : (300 + $urandom % 600)) @(posedge clk);
      send_copy(express[index], 1'b0);
      repeat (XGMII ? 1000 : 8000) @(posedge clk);
    end
    repeat (4000) @(posedge clk);

    if (received[1].size() != FRAMES || received[0].size() != FRAMES)
      fail($sformatf(
           "%0d preemptable and %0d express frames back, want %0d each",
           received[1].size(),
           received[0].size(),
           FRAMES
           ));
    for (int index = 0; index < FRAMES && index < received[1].size(); index++) begin
      if (received[1][index] != preemptable[index] || received_error[1][index])
        fail($sformatf("preemptable frame %0d came back changed", index));
    end
    for (int index = 0; index < FRAMES && index < received[0].size(); index++) begin
      if (received[0][index] != express[index] || received_error[0][index])
        fail($sformatf("express frame %0d came back changed", index));
    end

    // Both sides agree on the fragments, nothing went wrong
    begin
      logic [31:0] rx_fragments;
      logic [31:0] tx_fragments;
      reg_read(RX_MM_FRAGMENTS, rx_fragments);
      reg_read(TX_MM_FRAGMENTS, tx_fragments);
      if (tx_fragments == 0) fail("no copy was preempted");
      if (rx_fragments != tx_fragments)
        fail($sformatf("%0d fragments received, %0d sent", rx_fragments, tx_fragments));
      reg_read(RX_MM_ASSEMBLY_OK, value);
      if (value != FRAMES) fail($sformatf("%0d assemblies, want %0d", value, FRAMES));
      reg_read(RX_MM_ASSEMBLY_ERRORS, value);
      if (value != 0) fail($sformatf("%0d assembly errors", value));
      reg_read(RX_MM_SMD_ERRORS, value);
      if (value != 0) fail($sformatf("%0d SMD errors", value));
      reg_read(RX_FRAMES, value);
      if (value != 2 * FRAMES) fail($sformatf("RX_FRAMES %0d, want %0d", value, 2 * FRAMES));
      reg_read(TX_FRAMES, value);
      if (value != 2 * FRAMES) fail($sformatf("TX_FRAMES %0d, want %0d", value, 2 * FRAMES));
      $display("%s: %0d fragments each way", NAME, tx_fragments);
    end

    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
