// GMII link partner with its own drifting receive clock.

module tb_gmii_partner
  import tb_top_pkg::*;
#(
    parameter int PORT = 0
) (
  output logic       rx_clk_o,
  output logic [7:0] rxd_o,
  output logic       rx_dv_o,
  output logic       rx_er_o,
  input  logic       tx_clk_i,
  input  logic [7:0] txd_i,
  input  logic       tx_en_i,
  input  logic       tx_er_i,
  input  logic       monitor_en_i  // low while the switch holds its tx side in reset
);
  timeunit 1ns; timeprecision 1ps;

  real ppm;  // offset of the receive clock from nominal
  int  ifg_bytes = 12;
  int  cut_frames;
  bit  answer_verify = 1'b1;  // send a respond mPacket for each verify
  int  verifies_unanswered;  // first verify mPackets left without a respond
  int  respond_delay_ns;  // time from a verify to its respond
  longint respond_due_ns[$];
  tb_mm_receiver merge = new(PORT);
  tb_frame urgent[$];  // respond mPackets, ahead of the frames
  tb_frame waiting[$];  // frames taken from the mailbox
  int queued;  // packets in both queues

  initial partner_merge[PORT] = merge;

  // RECEIVE CLOCK
  // Edges are placed on the ideal drifting grid and rounded to the
  // picosecond, so the long-term rate is exact.
  initial begin
    real half_ns;
    real start_ns;
    automatic longint edges = 0;
    ppm = real'(int'(($urandom + PORT * 7919) % 61) - 30);
    if (ppm == 0.0) ppm = 7.0;
    half_ns  = GMII_PERIOD_PS / (1.0 + ppm * 1.0e-6) / 2000.0;
    rx_clk_o = 1'b0;
    start_ns = $realtime + 0.137 * real'(PORT + 1);
    forever begin
      edges++;
      #(start_ns + real'(edges) * half_ns - $realtime);
      rx_clk_o = ~rx_clk_o;
    end
  end

  // SEND
  initial begin
    tb_frame frame;
    wait (to_line[PORT] != null);
    forever begin
      to_line[PORT].get(frame);
      line_busy[PORT]++;
      waiting.push_back(frame);
      queued++;
    end
  end

  initial begin
    tb_frame frame;
    bytes_t  line_bytes;
    rxd_o   = '0;
    rx_dv_o = 1'b0;
    rx_er_o = 1'b0;
    forever begin
      wait (queued > 0);
      queued--;
      frame = urgent.size() > 0 ? urgent.pop_front() : waiting.pop_front();
      line_bytes = frame.control ? verify_bytes() : frame.wire_bytes();
      frame.port = PORT;
      repeat (frame.preamble_bytes) begin
        @(posedge rx_clk_o);
        rxd_o   <= 8'h55;
        rx_dv_o <= 1'b1;
      end
      @(posedge rx_clk_o);
      rxd_o <= frame.delimiter;
      // The timestamp point is the edge that samples the first byte after
      // the SFD, which is the edge that launches the second one
      foreach (line_bytes[i]) begin
        @(posedge rx_clk_o);
        if (i == 1) begin
          frame.sfd_ps = longint'($realtime * 1000.0);
          frame.sfd_cycle = core_cycles;
        end
        rxd_o   <= line_bytes[i];
        rx_er_o <= frame.rx_error && i == line_bytes.size() / 2;
      end
      @(posedge rx_clk_o);
      frame.end_ps = longint'($realtime * 1000.0);
      rxd_o   <= '0;
      rx_dv_o <= 1'b0;
      rx_er_o <= 1'b0;
      if (!frame.control) begin
        line_sent[PORT]++;
        line_busy[PORT]--;
        ingress.put(frame);
      end
      repeat (ifg_bytes - 1) @(posedge rx_clk_o);
    end
  end

  // RECEIVE
  // The egress timestamp point is the edge that launches the first byte
  // after the SFD, which is the edge at which the SFD is sampled here.
  initial begin
    bytes_t bytes;
    bit error_seen;
    automatic longint sfd_ps = -1;
    automatic int idle_cycles = 1000;
    longint sfd_cycle;
    forever begin
      @(posedge tx_clk_i);
      if (monitor_en_i !== 1'b1) begin
        // A frame cut by a tx reset is discarded, as a PHY would. One whose
        // FCS had left when the reset fell is whole, and is taken.
        if (bytes.size() > 0 && whole_frame(bytes)) finish(bytes, error_seen, sfd_ps, sfd_cycle);
        else if (bytes.size() > 0) cut_frames++;
        merge.drop_assembly();
        bytes.delete();
        error_seen = 1'b0;
        sfd_ps = -1;
      end else if (tx_en_i === 1'b1) begin
        if (bytes.size() == 0 && log_gaps[PORT])
          gaps[PORT].push_back('{start_ps: longint'($realtime * 1000.0), gap_bytes: idle_cycles});
        idle_cycles = 0;
        if (sfd_ps < 0 && ((bytes.size() <= 8 && txd_i == SMD_E) ||
                           (bytes.size() == 7 && is_smd_s(txd_i) && bytes[6] == 8'h55))) begin
          sfd_ps = longint'($realtime * 1000.0);
          sfd_cycle = core_cycles;
        end
        bytes.push_back(txd_i);
        if (tx_er_i !== 1'b0) error_seen = 1'b1;
      end else begin
        idle_cycles++;
        if (bytes.size() > 0) finish(bytes, error_seen, sfd_ps, sfd_cycle);
        bytes.delete();
        error_seen = 1'b0;
        sfd_ps = -1;
      end
    end
  end

  function automatic bit whole_frame(bytes_t bytes);
    bytes_t data;
    bytes_t tail;
    if (bytes.size() < 8 + 64 || bytes[7] != SMD_E) return 1'b0;
    for (int i = 8; i < bytes.size() - 4; i++) data.push_back(bytes[i]);
    for (int i = bytes.size() - 4; i < bytes.size(); i++) tail.push_back(bytes[i]);
    return fcs_good(data, tail);
  endfunction

  function automatic void push_respond();
    tb_frame respond = new();
    respond.control = 1'b1;
    respond.delimiter = SMD_R;
    urgent.push_back(respond);
    queued++;
  endfunction

  // Late responds
  initial
    forever begin
      longint now_ns;
      wait (respond_due_ns.size() > 0);
      // A cast of $realtime inside a delay stops Verilator, so the time is taken first
      now_ns = longint'($realtime);
      if (respond_due_ns[0] > now_ns) #((respond_due_ns[0] - now_ns) * 1ns);
      void'(respond_due_ns.pop_front());
      push_respond();
    end

  function automatic void finish(bytes_t bytes, bit error_seen, longint sfd_ps, longint sfd_cycle);
    tb_frame frame = new();
    tb_frame assembled;
    bit verify_seen;
    logic [31:0] fcs;
    int n;

    // mPackets of the MAC merge
    if (merge.take(bytes, 8, error_seen, sfd_ps, sfd_cycle, 0.0, longint'($realtime * 1000.0),
                   assembled, verify_seen)) begin
      if (verify_seen && answer_verify) begin
        if (verifies_unanswered > 0) verifies_unanswered--;
        else if (respond_delay_ns > 0)
          respond_due_ns.push_back(longint'($realtime) + respond_delay_ns);
        else push_respond();
      end
      if (assembled != null) begin
        line_received[PORT]++;
        void'(egress.try_put(assembled));
      end
      return;
    end

    frame.port = PORT;
    frame.sfd_ps = sfd_ps;
    frame.sfd_cycle = sfd_cycle;
    frame.end_ps = longint'($realtime * 1000.0);
    frame.error_marked = error_seen;
    frame.framing_error = error_seen || bytes.size() < 8 + 64;
    for (int i = 0; i < 7 && i < bytes.size(); i++) if (bytes[i] != 8'h55) frame.framing_error = 1;
    if (bytes.size() > 7 && bytes[7] != 8'hD5) frame.framing_error = 1;
    repeat (8) if (bytes.size() > 0) void'(bytes.pop_front());
    n = bytes.size();
    frame.raw = bytes;
    if (n >= 4) begin
      fcs = {bytes[n-1], bytes[n-2], bytes[n-3], bytes[n-4]};
      repeat (4) void'(bytes.pop_back());
      frame.fcs_error = crc32(bytes) != fcs;
    end else frame.fcs_error = 1'b1;
    frame.data = bytes;
    line_received[PORT]++;
    void'(egress.try_put(frame));
  endfunction
endmodule
