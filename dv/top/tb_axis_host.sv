// AXI4-Stream side of the host: sends and receives frames behind their metadata header.

module tb_axis_host
  import tb_top_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,      // beats seen while the core is in reset are ignored
  output logic [63:0] s_tdata_o,
  output logic [ 7:0] s_tkeep_o,
  output logic        s_tvalid_o,
  output logic        s_tlast_o,
  input  logic        s_tready_i,
  input  logic [63:0] m_tdata_i,
  input  logic [ 7:0] m_tkeep_i,
  input  logic        m_tvalid_i,
  input  logic        m_tlast_i,
  output logic        m_tready_o
);
  timeunit 1ns; timeprecision 1ps;

  int valid_percent = 100;  // chance of tvalid in a cycle while sending
  int ready_percent = 70;  // chance of tready in a cycle
  int meta_bytes = HOST_META_BYTES;
  mailbox #(tb_frame) to_switch = new();
  int unsigned sent;
  int unsigned received;
  int busy;
  int ready_low_in_frame;  // cycles with tready low inside a frame
  bit in_frame;

  initial begin
    s_tdata_o  = '0;
    s_tkeep_o  = '0;
    s_tvalid_o = 1'b0;
    s_tlast_o  = 1'b0;
  end

  // SEND
  // A frame's meta bytes go first, then its data, packed into beats.
  initial begin
    tb_frame frame;
    bytes_t  bytes;
    forever begin
      to_switch.get(frame);
      busy++;
      @(negedge clk_i);
      bytes = frame.meta;
      foreach (frame.data[i]) bytes.push_back(frame.data[i]);
      while (bytes.size() > 0) begin
        automatic logic [63:0] data = '0;
        automatic logic [ 7:0] keep = '0;
        for (int i = 0; i < 8 && bytes.size() > 0; i++) begin
          data[8*i+:8] = bytes.pop_front();
          keep[i] = 1'b1;
        end
        while (int'($urandom_range(
            99
        )) >= valid_percent) begin
          s_tvalid_o <= 1'b0;
          @(posedge clk_i);
        end
        s_tdata_o  <= data;
        s_tkeep_o  <= keep;
        s_tlast_o  <= bytes.size() == 0;
        s_tvalid_o <= 1'b1;
        do @(posedge clk_i); while (s_tready_i !== 1'b1);
        if (bytes.size() == 0) begin
          frame.end_ps = longint'($realtime * 1000.0);
          frame.sfd_cycle = core_cycles;
        end
      end
      s_tvalid_o <= 1'b0;
      s_tlast_o  <= 1'b0;
      sent++;
      busy--;
      frame.port = HOST_PORT;
      ingress.put(frame);
    end
  end

  // RECEIVE
  // The first meta_bytes of each packet are its metadata header.
  initial begin
    bytes_t bytes;
    automatic int beats = 0;
    longint first_data_cycle;
    m_tready_o = 1'b0;
    forever begin
      m_tready_o <= int'($urandom_range(99)) < ready_percent;
      @(posedge clk_i);
      if (m_tvalid_i === 1'b1 && !m_tready_o && in_frame) ready_low_in_frame++;
      if (m_tvalid_i === 1'b1 && m_tready_o) in_frame = !m_tlast_i;
      if (rst_ni !== 1'b1) begin
        bytes.delete();
        beats = 0;
        in_frame = 1'b0;
      end else if (m_tvalid_i === 1'b1 && m_tready_o) begin
        for (int i = 0; i < 8; i++) if (m_tkeep_i[i]) bytes.push_back(m_tdata_i[8*i+:8]);
        if (beats == meta_bytes / 8) first_data_cycle = core_cycles;
        beats++;
        if (m_tlast_i) begin
          automatic tb_frame frame = new();
          beats = 0;
          frame.port = HOST_PORT;
          frame.sfd_cycle = first_data_cycle;
          frame.end_ps = longint'($realtime * 1000.0);
          for (int i = 0; i < meta_bytes && bytes.size() > 0; i++)
          frame.meta.push_back(bytes.pop_front());
          frame.data = bytes;
          bytes.delete();
          received++;
          egress.put(frame);
        end
      end
    end
  end
endmodule
