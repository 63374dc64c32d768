// 64-bit XGMII link partner with its own drifting receive clock.

module tb_xgmii_partner
  import tb_top_pkg::*;
#(
    parameter int PORT = N_GMII
) (
  output logic        rx_clk_o,
  output logic [63:0] rxd_o,
  output logic [ 7:0] rxc_o,
  input  logic        tx_clk_i,
  input  logic [63:0] txd_i,
  input  logic [ 7:0] txc_i,
  input  logic        monitor_en_i  // low while the switch holds its tx side in reset
);
  timeunit 1ns; timeprecision 1ps;

  localparam logic [7:0] IDLE = 8'h07;
  localparam logic [7:0] START = 8'hFB;
  localparam logic [7:0] TERMINATE = 8'hFD;
  localparam logic [7:0] ERROR = 8'hFE;

  real ppm;
  int  ifg_bytes = 12;
  int  cut_frames;  // terminate and idles, on average
  bit  answer_verify = 1'b1;  // send a respond mPacket for each verify
  int  verifies_unanswered;  // first verify mPackets left without a respond
  int  respond_delay_ns;  // time from a verify to its respond
  longint respond_due_ns[$];
  tb_mm_receiver merge = new(PORT);
  tb_frame urgent[$];  // respond mPackets, ahead of the frames

  initial partner_merge[PORT] = merge;

  // RECEIVE CLOCK
  initial begin
    real half_ns;
    real start_ns;
    automatic longint edges = 0;
    ppm = real'(int'(($urandom + PORT * 7919) % 61) - 30);
    if (ppm == 0.0) ppm = 7.0;
    half_ns  = XGMII_PERIOD_PS / (1.0 + ppm * 1.0e-6) / 2000.0;
    rx_clk_o = 1'b0;
    start_ns = $realtime + 0.211 * real'(PORT + 1);
    forever begin
      edges++;
      #(start_ns + real'(edges) * half_ns - $realtime);
      rx_clk_o = ~rx_clk_o;
    end
  end

  // SEND
  // Characters wait in a lane queue and leave eight per clock. The deficit
  // idle count keeps the gap at ifg_bytes on average while every start
  // falls on lane 0 or 4.
  logic [8:0] lanes[$];  // {control, byte}
  tb_frame pending[$];  // frames whose terminate is queued, with its lane index
  longint terminate_at[$];
  longint lanes_out = 0;
  int deficit = 0;

  task automatic queue_frame(tb_frame frame);
    bytes_t line_bytes = frame.control ? verify_bytes() : frame.wire_bytes();
    int gap;
    int position;
    frame.port = PORT;

    // Gap ahead of the start, aligned to lane 0 or 4
    gap = (lanes_out + lanes.size() == 0) ? 0 : ifg_bytes - 1;
    position = int'((lanes_out + lanes.size() + gap) % 8);
    if (frame.start_lane == 4 && position < 4) gap += 4 - position;
    else if (frame.start_lane == 0 && position != 0) gap += 8 - position;
    else if (position % 4 != 0) begin
      if (deficit + position % 4 <= 3) begin
        deficit += position % 4;
        gap -= position % 4;
      end else begin
        deficit -= 4 - position % 4;
        if (deficit < 0) deficit = 0;
        gap += 4 - position % 4;
      end
    end
    repeat (gap) lanes.push_back({1'b1, IDLE});

    if ((lanes_out + lanes.size()) % 8 == 4) xgmii_lane4_starts++;
    lanes.push_back({1'b1, START});
    repeat (6) lanes.push_back({1'b0, 8'h55});
    lanes.push_back({1'b0, frame.delimiter});
    foreach (line_bytes[i]) begin
      if (frame.rx_error && i == line_bytes.size() / 2) lanes.push_back({1'b1, ERROR});
      else lanes.push_back({1'b0, line_bytes[i]});
    end
    lanes.push_back({1'b1, TERMINATE});
    pending.push_back(frame);
    terminate_at.push_back(lanes_out + lanes.size());
  endtask

  // The ingress timestamp point is the edge that samples the column holding
  // the first byte after the SFD, plus 3.2 ns when that byte is in lane 4.
  tb_frame stamp_next;
  real stamp_extra_ns;
  bit after_sfd;

  initial begin
    tb_frame frame;
    rxd_o = {8{IDLE}};
    rxc_o = '1;
    wait (to_line[PORT] != null);
    forever begin
      @(posedge rx_clk_o);
      if (stamp_next != null) begin
        stamp_next.sfd_ps = longint'(($realtime + stamp_extra_ns) * 1000.0);
        stamp_next.sfd_cycle = core_cycles;
        stamp_next.sfd_extra_ns = stamp_extra_ns;
        stamp_next = null;
      end
      if (lanes.size() < 16 && urgent.size() > 0) queue_frame(urgent.pop_front());
      while (lanes.size() < 16 && to_line[PORT].try_get(
          frame
      )) begin
        line_busy[PORT]++;
        queue_frame(frame);
      end
      for (int i = 0; i < 8; i++) begin
        automatic logic [8:0] lane = lanes.size() > 0 ? lanes.pop_front() : {1'b1, IDLE};
        if (after_sfd) begin
          stamp_next = pending[0];
          stamp_extra_ns = i == 4 ? XGMII_PERIOD_PS / 2000.0 : 0.0;
          after_sfd = 1'b0;
        end
        if (lane == {1'b0, 8'hD5} && pending.size() > 0 && !pending[0].stamped) begin
          pending[0].stamped = 1'b1;
          after_sfd = 1'b1;
        end
        rxd_o[8*i+:8] <= lane[7:0];
        rxc_o[i] <= lane[8];
        lanes_out++;
        if (terminate_at.size() > 0 && lanes_out == terminate_at[0]) begin
          void'(terminate_at.pop_front());
          frame = pending.pop_front();
          frame.end_ps = longint'(($realtime + XGMII_PERIOD_PS / 1000.0) * 1000.0);
          if (!frame.control) begin
            line_sent[PORT]++;
            line_busy[PORT]--;
            ingress.put(frame);
          end
        end
      end
    end
  end

  // RECEIVE
  initial begin
    bytes_t bytes;
    longint previous_cycle;
    longint previous_ps;
    real extra_ns;
    bit marked;
    automatic bit in_frame = 1'b0;
    automatic bit bad = 1'b0;
    automatic int idle_lanes = 1000;  // from the terminate on
    longint sfd_ps;
    longint sfd_cycle;
    forever begin
      @(posedge tx_clk_i);
      if (monitor_en_i !== 1'b1) begin
        // A frame cut by a tx reset is discarded, as a PHY would
        if (in_frame) cut_frames++;
        merge.drop_assembly();
        in_frame = 1'b0;
        continue;
      end
      for (int i = 0; i < 8; i++) begin
        automatic logic [7:0] data = txd_i[8*i+:8];
        automatic logic control = txc_i[i];
        if (!in_frame) begin
          if (control && data == START) begin
            if (log_gaps[PORT])
              gaps[PORT].push_back('{start_ps: longint'($realtime * 1000.0), gap_bytes: idle_lanes});
            in_frame = 1'b1;
            marked = 1'b0;
            bad = i != 0 && i != 4;
            bytes.delete();
            sfd_ps = -1;
          end else if (control && data == IDLE) begin
            idle_lanes++;
          end else if (!control || data != 8'h9C) begin
            $error("XGMII port %0d: character %02h control %0d outside a frame", PORT, data,
                   control);
          end
        end else if (control && data == ERROR) begin
          // A cut frame carries an error character ahead of its terminate
          bad = 1'b1;
          marked = 1'b1;
        end else if (control) begin
          if (data != TERMINATE) bad = 1'b1;
          idle_lanes = 1;
          finish(bytes, bad, sfd_ps, sfd_cycle, extra_ns, marked);
          in_frame = 1'b0;
        end else begin
          if (bytes.size() == 6 && (data == SMD_E || (is_smd_s(data) && bytes[5] == 8'h55))) begin
            if (i == 3) begin
              extra_ns = XGMII_PERIOD_PS / 2000.0;
              sfd_ps = previous_ps + longint'(extra_ns * 1000.0);
              sfd_cycle = previous_cycle;
            end else begin
              extra_ns = 0.0;
              sfd_ps = longint'($realtime * 1000.0);
              sfd_cycle = core_cycles;
            end
          end
          bytes.push_back(data);
        end
      end
      previous_cycle = core_cycles;
      previous_ps = longint'($realtime * 1000.0);
    end
  end

  function automatic void push_respond();
    tb_frame respond = new();
    respond.control = 1'b1;
    respond.delimiter = SMD_R;
    urgent.push_back(respond);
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

  function automatic void finish(bytes_t bytes, bit bad, longint sfd_ps, longint sfd_cycle,
                                 real extra_ns, bit marked = 1'b0);
    tb_frame frame = new();
    tb_frame assembled;
    bit verify_seen;
    logic [31:0] fcs;
    int n;

    // mPackets of the MAC merge
    if (merge.take(bytes, 7, bad, sfd_ps, sfd_cycle, extra_ns, longint'($realtime * 1000.0),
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
    frame.sfd_extra_ns = extra_ns;
    frame.error_marked = marked;
    frame.end_ps = longint'($realtime * 1000.0);
    frame.framing_error = bad || bytes.size() < 7 + 64;
    for (int i = 0; i < 6 && i < bytes.size(); i++) if (bytes[i] != 8'h55) frame.framing_error = 1;
    if (bytes.size() > 6 && bytes[6] != 8'hD5) frame.framing_error = 1;
    repeat (7) if (bytes.size() > 0) void'(bytes.pop_front());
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
