// GMII link partner that sends frames on its own clock and collects what the switch transmits.

module topregs_gmii_partner #(
    parameter real PERIOD_NS = 8.0  // receive clock period, off nominal to model a PHY's drift
) (
    output logic       rx_clk_o,
    output logic [7:0] rxd_o,
    output logic       rx_dv_o,
    output logic       rx_er_o,
    input  logic       tx_clk_i,
    input  logic [7:0] txd_i,
    input  logic       tx_en_i,
    input  logic       tx_er_i,
    input  logic       monitor_en_i  // low while the tx side is held in reset
);
  timeunit 1ns; timeprecision 1ps;

  typedef byte unsigned bytes_t[$];

  // Frames seen on the transmit pins, from the first byte after the SFD,
  // FCS included, with their framing verdict
  bytes_t received[$];
  bit received_framing_ok[$];
  int frames_sent;
  realtime last_first_byte_sample;  // rx edge at which the switch sampled the first byte after SFD

  initial begin
    rx_clk_o = 1'b0;
    forever #(PERIOD_NS / 2.0) rx_clk_o = ~rx_clk_o;
  end

  initial begin
    rxd_o   = '0;
    rx_dv_o = 1'b0;
    rx_er_o = 1'b0;
  end

  function automatic logic [31:0] crc32(bytes_t data);
    logic [31:0] crc = 32'hFFFF_FFFF;
    foreach (data[i]) begin
      crc ^= 32'(data[i]);
      repeat (8) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  // SEND
  // Seven preamble bytes, the SFD, the frame and its FCS, then 12 idle cycles
  task automatic send(bytes_t frame);
    logic [31:0] fcs = crc32(frame);
    bytes_t line = frame;
    for (int i = 0; i < 4; i++) line.push_back(fcs[8*i+:8]);
    @(posedge rx_clk_o);
    repeat (7) begin
      rxd_o   <= 8'h55;
      rx_dv_o <= 1'b1;
      @(posedge rx_clk_o);
    end
    rxd_o <= 8'hD5;
    foreach (line[i]) begin
      @(posedge rx_clk_o);
      rxd_o <= line[i];
      if (i == 1) last_first_byte_sample = $realtime;
    end
    @(posedge rx_clk_o);
    rxd_o   <= '0;
    rx_dv_o <= 1'b0;
    repeat (12) @(posedge rx_clk_o);
    frames_sent++;
  endtask

  // RECEIVE
  initial begin
    bytes_t bytes;
    bit error_seen;
    forever begin
      @(posedge tx_clk_i);
      if (monitor_en_i !== 1'b1) begin
        bytes.delete();
        error_seen = 1'b0;
      end else if (tx_en_i === 1'b1) begin
        bytes.push_back(txd_i);
        if (tx_er_i !== 1'b0) error_seen = 1'b1;
      end else if (bytes.size() > 0) begin
        automatic bit framing_ok = !error_seen && bytes.size() > 8;
        for (int i = 0; i < 7 && i < bytes.size(); i++) if (bytes[i] != 8'h55) framing_ok = 1'b0;
        if (bytes.size() > 7 && bytes[7] != 8'hD5) framing_ok = 1'b0;
        repeat (8) if (bytes.size() > 0) void'(bytes.pop_front());
        received.push_back(bytes);
        received_framing_ok.push_back(framing_ok);
        bytes.delete();
        error_seen = 1'b0;
      end
    end
  end
endmodule
