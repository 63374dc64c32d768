// Port registers and counters in the core domain.

`include "mtn_assert.svh"

module mtn_mac_counters
  import mtn_pkg::*;
  import mtn_mac_pkg::*;
#(
    parameter int unsigned STEP_W = 8,
    parameter int unsigned OCTET_STEP_W = 20
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // Byte strobes are ignored because every register is written as a word.
    input reg_req_t reg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output reg_rsp_t reg_rsp_o,
    input logic [CELL_W:0] buffer_use_i,
    input logic rx_step_valid_i,
    input logic [RX_EVENTS-1:0][STEP_W-1:0] rx_steps_i,
    input logic [OCTET_STEP_W-1:0] rx_octets_i,
    input logic tx_step_valid_i,
    input logic [TX_EVENTS-1:0][STEP_W-1:0] tx_steps_i,
    input logic [OCTET_STEP_W-1:0] tx_octets_i,
    input logic [4:0] status_i,  // STATUS bits 5..1, synchronized
    input mm_status_t mm_status_i,  // synchronized
    output rx_config_t rx_config_o,
    output tx_config_t tx_config_o,
    output logic congested_o,
    output logic irq_error_o,
    output logic irq_merge_o  // verify status changed
);

  // REGISTER MAP
  localparam logic [11:0] ADDR_CONTROL = 12'h000;
  localparam logic [11:0] ADDR_MAX_LENGTH = 12'h004;
  localparam logic [11:0] ADDR_PAUSE_QUANTA = 12'h008;
  localparam logic [11:0] ADDR_XOFF_THRESHOLD = 12'h00C;
  localparam logic [11:0] ADDR_XON_THRESHOLD = 12'h010;
  localparam logic [11:0] ADDR_SOURCE_LOW = 12'h014;
  localparam logic [11:0] ADDR_SOURCE_HIGH = 12'h018;
  localparam logic [11:0] ADDR_STATUS = 12'h01C;
  localparam logic [11:0] ADDR_COUNTER_CLEAR = 12'h020;
  localparam logic [11:0] ADDR_MM_CONTROL = 12'h024;
  localparam logic [11:0] ADDR_MM_VERIFY_TIME = 12'h028;
  localparam logic [11:0] ADDR_MM_VERIFY_LIMIT = 12'h02C;
  localparam logic [11:0] ADDR_MM_STATUS = 12'h030;
  localparam logic [11:0] ADDR_RX_BASE = 12'h100;  // RX_FRAMES, octets at +4 and +8 follow
  localparam logic [11:0] ADDR_TX_BASE = 12'h180;

  localparam logic [LEN_W-1:0] DEFAULT_MAX_LENGTH = LEN_W'(1522);
  localparam logic [LEN_W-1:0] LIMIT_MAX_LENGTH = LEN_W'(MAX_LENGTH_LIMIT);
  localparam int unsigned THRESHOLD_W = CELL_W + 1;
  localparam logic [7:0] DEFAULT_VERIFY_TIME = 8'd10;  // ms
  localparam logic [7:0] LIMIT_VERIFY_TIME = 8'd128;
  localparam logic [3:0] DEFAULT_VERIFY_LIMIT = 4'd3;

  // SETTINGS
  logic                             pause_rx_enable_q;
  logic                             pause_tx_enable_q;
  logic     [      LEN_W-1:0]       max_length_q;
  logic     [           15:0]       quanta_q;
  logic     [THRESHOLD_W-1:0]       xoff_threshold_q;
  logic     [THRESHOLD_W-1:0]       xon_threshold_q;
  logic     [           47:0]       source_mac_q;
  logic                             congested_q;
  logic                             preempt_enable_q;
  logic                             verify_disable_q;
  logic     [            1:0]       add_frag_size_q;
  logic     [            7:0]       verify_time_q;
  logic     [            3:0]       verify_limit_q;

  // COUNTERS
  // The rx block is RX_FRAMES, RX_OCTETS (two words), then one word per
  // remaining rx event in the order of rx_event_e. The tx block likewise.
  logic     [  RX_EVENTS-1:0][31:0] rx_count_q;
  logic     [  TX_EVENTS-1:0][31:0] tx_count_q;
  logic     [           63:0]       rx_octets_q;
  logic     [           63:0]       tx_octets_q;
  logic                             rx_carry_q;  // low half wrapped, high half not yet advanced
  logic                             tx_carry_q;
  logic     [           31:0]       octets_high_q;  // high word latched by a low-word read

  // ACCESS
  logic                             accept;
  logic                             write;
  logic     [           11:0]       address;
  logic     [           31:0]       wdata;
  logic     [           31:0]       rdata;
  logic                             known;
  logic                             writable;
  logic                             refused;
  logic                             clear;
  logic                             latch_rx_high;
  logic                             latch_tx_high;
  reg_rsp_t                         rsp_q;

  assign accept  = reg_req_i.valid && !rsp_q.ready;
  assign write   = reg_req_i.write;
  assign address = reg_req_i.addr[11:0];
  assign wdata   = reg_req_i.wdata;

  function automatic logic [11:0] rx_address(int unsigned event_index);
    // RX_FRAMES at the base, octets in the next two words, then the rest
    return (event_index == 0) ? ADDR_RX_BASE : ADDR_RX_BASE + 12'(4 * (event_index + 2));
  endfunction

  function automatic logic [11:0] tx_address(int unsigned event_index);
    return (event_index == 0) ? ADDR_TX_BASE : ADDR_TX_BASE + 12'(4 * (event_index + 2));
  endfunction

  always_comb begin
    rdata         = '0;
    known         = 1'b1;
    latch_rx_high = 1'b0;
    latch_tx_high = 1'b0;
    unique case (address)
      ADDR_CONTROL:         rdata = {30'h0, pause_tx_enable_q, pause_rx_enable_q};
      ADDR_MAX_LENGTH:      rdata = 32'(max_length_q);
      ADDR_PAUSE_QUANTA:    rdata = 32'(quanta_q);
      ADDR_XOFF_THRESHOLD:  rdata = 32'(xoff_threshold_q);
      ADDR_XON_THRESHOLD:   rdata = 32'(xon_threshold_q);
      ADDR_SOURCE_LOW:      rdata = source_mac_q[31:0];
      ADDR_SOURCE_HIGH:     rdata = 32'(source_mac_q[47:32]);
      ADDR_STATUS:          rdata = {26'h0, status_i, congested_q};
      ADDR_COUNTER_CLEAR:   rdata = '0;
      ADDR_MM_CONTROL:      rdata = {28'h0, add_frag_size_q, verify_disable_q, preempt_enable_q};
      ADDR_MM_VERIFY_TIME:  rdata = 32'(verify_time_q);
      ADDR_MM_VERIFY_LIMIT: rdata = 32'(verify_limit_q);
      ADDR_MM_STATUS:       rdata = {28'h0, mm_status_i.active, mm_status_i.verify};
      ADDR_RX_BASE + 12'h4: begin
        rdata         = rx_octets_q[31:0];
        latch_rx_high = !write;
      end
      ADDR_RX_BASE + 12'h8: rdata = octets_high_q;
      ADDR_TX_BASE + 12'h4: begin
        rdata         = tx_octets_q[31:0];
        latch_tx_high = !write;
      end
      ADDR_TX_BASE + 12'h8: rdata = octets_high_q;
      default: begin
        known = 1'b0;
        for (int index = 0; index < RX_EVENTS; index++) begin
          if (address == rx_address(index)) begin
            rdata = rx_count_q[index];
            known = 1'b1;
          end
        end
        for (int index = 0; index < TX_EVENTS; index++) begin
          if (address == tx_address(index)) begin
            rdata = tx_count_q[index];
            known = 1'b1;
          end
        end
      end
    endcase
    if (reg_req_i.addr[15:12] != '0 || address[1:0] != '0) begin
      known = 1'b0;
    end
  end

  // WRITABLE WORDS
  always_comb begin
    writable = 1'b0;
    unique case (address)
      ADDR_CONTROL, ADDR_MAX_LENGTH, ADDR_PAUSE_QUANTA, ADDR_XOFF_THRESHOLD, ADDR_XON_THRESHOLD,
          ADDR_SOURCE_LOW, ADDR_SOURCE_HIGH, ADDR_COUNTER_CLEAR, ADDR_MM_CONTROL,
          ADDR_MM_VERIFY_TIME, ADDR_MM_VERIFY_LIMIT:
      writable = 1'b1;
      default: writable = 1'b0;
    endcase
  end

  assign refused = !known || (write && !writable);
  assign clear   = accept && write && !refused && (address == ADDR_COUNTER_CLEAR) && wdata[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q             <= '0;
      pause_rx_enable_q <= 1'b0;
      pause_tx_enable_q <= 1'b0;
      max_length_q      <= DEFAULT_MAX_LENGTH;
      quanta_q          <= 16'hFFFF;
      xoff_threshold_q  <= '1;
      xon_threshold_q   <= '0;
      source_mac_q      <= '0;
      octets_high_q     <= '0;
      preempt_enable_q  <= 1'b0;
      verify_disable_q  <= 1'b0;
      add_frag_size_q   <= '0;
      verify_time_q     <= DEFAULT_VERIFY_TIME;
      verify_limit_q    <= DEFAULT_VERIFY_LIMIT;
    end else begin
      rsp_q <= '0;
      if (accept) begin
        rsp_q.ready <= 1'b1;
        rsp_q.error <= refused;
        rsp_q.rdata <= write ? 32'h0 : rdata;
        if (latch_rx_high) begin
          octets_high_q <= rx_octets_q[63:32] + 32'(rx_carry_q);
        end
        if (latch_tx_high) begin
          octets_high_q <= tx_octets_q[63:32] + 32'(tx_carry_q);
        end
        if (write && !refused) begin
          unique case (address)
            ADDR_CONTROL: begin
              pause_rx_enable_q <= wdata[0];
              pause_tx_enable_q <= wdata[1];
            end
            ADDR_MAX_LENGTH: begin
              max_length_q <= (wdata > 32'(LIMIT_MAX_LENGTH)) ? LIMIT_MAX_LENGTH : wdata[LEN_W-1:0];
            end
            ADDR_PAUSE_QUANTA:    quanta_q <= wdata[15:0];
            ADDR_XOFF_THRESHOLD:  xoff_threshold_q <= wdata[THRESHOLD_W-1:0];
            ADDR_XON_THRESHOLD:   xon_threshold_q <= wdata[THRESHOLD_W-1:0];
            ADDR_SOURCE_LOW:      source_mac_q[31:0] <= wdata;
            ADDR_SOURCE_HIGH:     source_mac_q[47:32] <= wdata[15:0];
            ADDR_MM_CONTROL: begin
              preempt_enable_q <= wdata[0];
              verify_disable_q <= wdata[1];
              add_frag_size_q  <= wdata[3:2];
            end
            ADDR_MM_VERIFY_TIME:  verify_time_q <= wdata[7:0];
            ADDR_MM_VERIFY_LIMIT: verify_limit_q <= wdata[3:0];
            default:              ;
          endcase
        end
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  // INCREMENTS
  // The synchronized increments are registered, zero when no transfer
  // arrives, so that the counter adds start on flops and not on the fan-out
  // of the crossing's valid.
  logic [   RX_EVENTS-1:0][STEP_W-1:0] rx_step_q;
  logic [   TX_EVENTS-1:0][STEP_W-1:0] tx_step_q;
  logic [OCTET_STEP_W-1:0]             rx_octet_step_q;
  logic [OCTET_STEP_W-1:0]             tx_octet_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_step_q       <= '0;
      tx_step_q       <= '0;
      rx_octet_step_q <= '0;
      tx_octet_step_q <= '0;
    end else begin
      rx_step_q       <= rx_step_valid_i ? rx_steps_i : '0;
      tx_step_q       <= tx_step_valid_i ? tx_steps_i : '0;
      rx_octet_step_q <= rx_step_valid_i ? rx_octets_i : '0;
      tx_octet_step_q <= tx_step_valid_i ? tx_octets_i : '0;
    end
  end

  // COUNT
  // A clear selects after the adder, which gives the same result as
  // clearing before it and keeps the register decode off the carry chain.
  // The octet counters add in two halves, and the carry of the low half
  // reaches the high half one cycle later. A low-word read latches the high
  // half with the pending carry added, so it sees the whole count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_count_q  <= '0;
      tx_count_q  <= '0;
      rx_octets_q <= '0;
      tx_octets_q <= '0;
      rx_carry_q  <= 1'b0;
      tx_carry_q  <= 1'b0;
    end else begin
      for (int index = 0; index < RX_EVENTS; index++) begin
        rx_count_q[index] <= clear ? 32'(rx_step_q[index])
                                   : rx_count_q[index] + 32'(rx_step_q[index]);
      end
      for (int index = 0; index < TX_EVENTS; index++) begin
        tx_count_q[index] <= clear ? 32'(tx_step_q[index])
                                   : tx_count_q[index] + 32'(tx_step_q[index]);
      end
      {rx_carry_q, rx_octets_q[31:0]} <= clear ? 33'(rx_octet_step_q)
          : {1'b0, rx_octets_q[31:0]} + 33'(rx_octet_step_q);
      {tx_carry_q, tx_octets_q[31:0]} <= clear ? 33'(tx_octet_step_q)
          : {1'b0, tx_octets_q[31:0]} + 33'(tx_octet_step_q);
      rx_octets_q[63:32] <= clear ? 32'h0 : rx_octets_q[63:32] + 32'(rx_carry_q);
      tx_octets_q[63:32] <= clear ? 32'h0 : tx_octets_q[63:32] + 32'(tx_carry_q);
    end
  end

  // Error counters are all rx events except good, PAUSE, not-ready, good
  // assemblies and fragments, and the tx underrun count. The pulse comes
  // with the counter update.
  logic error_step;

  always_comb begin
    error_step = 1'b0;
    for (int index = 0; index < RX_EVENTS; index++) begin
      if (index != RX_EV_GOOD && index != RX_EV_PAUSE && index != RX_EV_NOT_READY
          && index != RX_EV_ASSEMBLY_OK && index != RX_EV_FRAGMENT
          && rx_step_q[index] != '0) begin
        error_step = 1'b1;
      end
    end
    if (tx_step_q[TX_EV_UNDERRUN] != '0) begin
      error_step = 1'b1;
    end
  end

  // PAUSE LEVEL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      congested_q <= 1'b0;
      irq_error_o <= 1'b0;
    end else begin
      irq_error_o <= error_step;
      if (buffer_use_i >= xoff_threshold_q) begin
        congested_q <= 1'b1;
      end else if (buffer_use_i <= xon_threshold_q) begin
        congested_q <= 1'b0;
      end
    end
  end

  assign congested_o = congested_q;

  // Settings to the line domains
  always_comb begin
    rx_config_o.max_length = max_length_q;
    rx_config_o.pause_enable = pause_rx_enable_q;
    tx_config_o.pause_enable = pause_tx_enable_q;
    tx_config_o.xoff_quanta = quanta_q;
    tx_config_o.source_mac = source_mac_q;
    tx_config_o.merge = '{
        preempt_enable: preempt_enable_q,
        verify_disable: verify_disable_q,
        add_frag_size: add_frag_size_q,
        verify_time:
        (
        verify_time_q == '0
        ) ?
        8'd1
        : (
        verify_time_q > LIMIT_VERIFY_TIME
        ) ?
        LIMIT_VERIFY_TIME
        :
        verify_time_q,
        verify_limit: (verify_limit_q == '0) ? 4'd1 : verify_limit_q
    };
  end

  // VERIFY STATUS CHANGE
  // The first status after reset is taken as it is, so a reset raises no
  // interrupt.
  verify_status_e verify_seen_q;
  logic           verify_known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verify_seen_q  <= VERIFY_INITIAL;
      verify_known_q <= 1'b0;
      irq_merge_o    <= 1'b0;
    end else begin
      verify_seen_q  <= mm_status_i.verify;
      verify_known_q <= 1'b1;
      irq_merge_o    <= verify_known_q && (mm_status_i.verify != verify_seen_q);
    end
  end

  `MTN_ASSERT_NEVER(ReadyWithoutRequest, rsp_q.ready && !$past(reg_req_i.valid), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(ReadyTwice, rsp_q.ready && $past(rsp_q.ready), clk_i, rst_ni)
  `MTN_ASSERT_KNOWN(ResponseKnown, reg_rsp_o.ready, clk_i, rst_ni)

endmodule
