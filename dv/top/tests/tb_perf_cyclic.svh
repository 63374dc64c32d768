// Cyclic express streams into every egress port at once, against preemptable load at line rate.

if (1) begin : tb_perf_cyclic
  localparam int CYCLES = 200;
  localparam real CYCLE_NS = 20_000.0;
  localparam int MARGIN_BYTES = 48;  // idle ahead of each express frame
  localparam int OVERHEAD_BYTES = 24;  // preamble, FCS and gap of a frame
  localparam int PREEMPT_BYTES = 28;  // mCRC, gap, preamble and SMD-C, XGMII column
  localparam int LAST_MIN = 512;  // shortest preemptable frame ahead of an express frame
  localparam int WARM_UP = 2;  // cycles before the express ends are aligned
  localparam real ALIGN_NS = 20.0;
  localparam real TARGET_1G_NS = 2000.0;
  localparam real TARGET_10G_NS = 500.0;
  localparam int EXPRESS_LENGTHS[3] = '{60, 124, 252};
  localparam int N_OFFSETS = 25;
  localparam real SLOT_NS = 4.0 * CORE_PERIOD_PS / 1000.0;

  // LOAD PLAN
  // Every port sends preemptable class 0 frames to its partner p ^ 1 and one
  // express frame a cycle to port (p + 2) mod 10, so every egress takes one
  // express stream from a port other than the one that fills it. In each
  // cycle all ten express frames have one length, and their last bytes reach
  // the switch together, those from the 10G ports shifted by a step of one
  // read slot that sweeps 25 offsets (-12 to +12 slots) over the cycles. The
  // copies are then selected together and meet in the read-slot arbiter while
  // every preemptable lane is sending.
  //
  // A port fills each cycle back to back with frames of random length up to
  // MARGIN_BYTES ahead of its express frame. The last of them is at least
  // LAST_MIN bytes, so that the egress that takes it is still sending it
  // when the express frame from another port arrives there. An egress then
  // carries the cycle less the sender's margin plus one preemption, which
  // stays below its line rate.
  int express_sent;
  int express_cycle[int];  // frame id to cycle
  real correction_ns[N_LINE];  // put-to-end offset learned from the last express frames
  real express_end_ns[N_LINE][$];  // by cycle
  longint egress_bytes[N_LINE];
  longint planned_bytes[N_LINE];
  real load_start_ns;
  real last_end_ns;

  function automatic int express_target(int port);
    return (port + 2) % N_LINE;
  endfunction

  function automatic real byte_ns(int port);
    return is_xgmii(port) ? 0.8 : 8.0;
  endfunction

  function automatic int express_length(int cycle);
    return EXPRESS_LENGTHS[cycle % 3];
  endfunction

  function automatic real offset_ns(int port, int cycle);
    return is_xgmii(port) ? real'((7 * cycle) % N_OFFSETS - N_OFFSETS / 2) * SLOT_NS : 0.0;
  endfunction

  task automatic put_frame(int port, int egress, tb_frame frame);
    planned_bytes[egress] += frame.length() + OVERHEAD_BYTES;
    u_h.send(port, frame);
  endtask

  // Preemptable frames from free_ns up to limit_ns
  task automatic fill(int port, inout real free_ns, input real limit_ns);
    int room = int'($floor((limit_ns - free_ns) / byte_ns(port)));
    while (room >= 60 + OVERHEAD_BYTES) begin
      int length;
      if (room - OVERHEAD_BYTES <= 1514) length = room - OVERHEAD_BYTES;
      else begin
        length = u_h.random_length(60, 1514);
        if (room - (length + OVERHEAD_BYTES) - OVERHEAD_BYTES < LAST_MIN)
          length = room - 2 * OVERHEAD_BYTES - LAST_MIN;
      end
      put_frame(port, port ^ 1, make_frame(u_h.station(port ^ 1, 0), u_h.station(port), length,
                                           u_h.new_id()));
      room -= length + OVERHEAD_BYTES;
      free_ns += real'(length + OVERHEAD_BYTES) * byte_ns(port);
    end
  endtask

  // Learns when a put frame really ends, so that the next express frame of
  // the port ends on its target
  task automatic learn(int port, tb_frame frame, real target_ns);
    real wait_ns = target_ns - $realtime;
    if (wait_ns > 0.0) #(wait_ns * 1ns);
    while (frame.end_ps == 0) #4ns;
    express_end_ns[port].push_back(real'(frame.end_ps) / 1000.0);
    correction_ns[port] += 0.5 * (real'(frame.end_ps) / 1000.0 - target_ns);
  endtask

  task automatic feed(int port, int cycles, real first_end_ns);
    real free_ns = $realtime;
    correction_ns[port] = is_xgmii(port) ? 16.0 : 4.0;
    for (int k = 0; k < cycles; k++) begin
      int length = express_length(k);
      real target_ns = first_end_ns + real'(k) * CYCLE_NS + offset_ns(port, k);
      real put_ns;
      real room_ns;
      real wait_ns;
      tb_frame frame;
      put_ns = target_ns - real'(length + 12) * byte_ns(port) - correction_ns[port];
      room_ns = put_ns - real'(MARGIN_BYTES) * byte_ns(port);
      fill(port, free_ns, room_ns);
      wait_ns = put_ns - $realtime;
      if (wait_ns > 0.0) #(wait_ns * 1ns);
      frame = make_frame(u_h.station(express_target(port), 7), u_h.station(port), length,
                         u_h.new_id(), 1'b1, 1, 3'd7);
      express_cycle[frame.id] = k;
      express_sent++;
      put_frame(port, express_target(port), frame);
      fork
        learn(port, frame, target_ns);
      join_none
      free_ns = $realtime + real'(length + OVERHEAD_BYTES) * byte_ns(port) + correction_ns[port];
    end
  endtask

  // WIRE CHECKS
  real worst_ns[2];
  real sum_ns[2];
  int count[2];
  int late[2];
  real worst_port_ns[N_LINE];
  int worst_cycle[2];

  task automatic measure();
    tb_frame frame;
    forever begin
      longint id;
      tb_decision d;
      u_h.egress_tap.get(frame);
      if (frame.port >= N_LINE) continue;
      if (real'(frame.sfd_ps) / 1000.0 <= last_end_ns)
        egress_bytes[frame.port] += frame.data.size() + OVERHEAD_BYTES;
      id = frame.trailer_id();
      if (id < 0 || !u_h.scoreboard.decisions.exists(int'(id)) || !express_cycle.exists(int'(id)))
        continue;
      d = u_h.scoreboard.decisions[int'(id)];
      begin
        int speed = is_xgmii(frame.port);
        real latency_ns = real'(frame.sfd_ps - d.frame.end_ps) / 1000.0;
        real target_ns = speed ? TARGET_10G_NS : TARGET_1G_NS;
        count[speed]++;
        sum_ns[speed] += latency_ns;
        if (latency_ns > worst_ns[speed]) begin
          worst_ns[speed] = latency_ns;
          worst_cycle[speed] = express_cycle[int'(id)];
        end
        if (latency_ns > worst_port_ns[frame.port]) worst_port_ns[frame.port] = latency_ns;
        if (latency_ns > target_ns) begin
          late[speed]++;
          if (late[speed] <= 10)
            u_h.fail($sformatf("port %0d: express frame %0d of cycle %0d from port %0d %0.1f ns from last ingress byte to SFD, target %0.0f ns",
                               frame.port, id, express_cycle[int'(id)], d.in_port, latency_ns,
                               target_ns));
        end
      end
    end
  endtask

  // The express frames of one cycle end together, per ingress speed
  task automatic check_alignment(int cycles);
    real worst_spread_ns[2];
    for (int k = WARM_UP; k < cycles; k++) begin
      for (int speed = 0; speed < 2; speed++) begin
        real low = 1.0e18;
        real high = -1.0e18;
        for (int p = 0; p < N_LINE; p++) begin
          if (is_xgmii(p) != speed || express_end_ns[p].size() <= k) continue;
          if (express_end_ns[p][k] - offset_ns(p, k) < low) low = express_end_ns[p][k] - offset_ns(p, k);
          if (express_end_ns[p][k] - offset_ns(p, k) > high) high = express_end_ns[p][k] - offset_ns(p, k);
        end
        if (high - low > worst_spread_ns[speed]) worst_spread_ns[speed] = high - low;
      end
    end
    $display("tb_perf_cyclic: last ingress bytes of a cycle within %0.1f ns (1G ports) and %0.1f ns (10G ports)",
             worst_spread_ns[0], worst_spread_ns[1]);
    for (int speed = 0; speed < 2; speed++)
      if (worst_spread_ns[speed] > ALIGN_NS)
        u_h.fail($sformatf("express frames of the %s ports end %0.1f ns apart in one cycle, at most %0.0f ns planned",
                           speed ? "10G" : "1G", worst_spread_ns[speed], ALIGN_NS));
  endtask

  // TEST
  initial if (test_is("tb_perf_cyclic")) begin
    automatic int cycles = CYCLES;
    automatic int divisor = 1;
    automatic int handle = 0;
    automatic int expected_copies = 0;
    real first_end_ns;
    real end_ns;
    void'($value$plusargs("divide=%d", divisor));
    cycles = CYCLES / divisor > WARM_UP + 1 ? CYCLES / divisor : WARM_UP + 1;
    u_h.open_captures("tb_perf_cyclic");
    u_h.watchdog_cycles = 40_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);

    // Streams: preemptable at (p, 0), express at (p, 7)
    for (int p = 0; p < N_LINE; p++) begin
      for (int i = 0; i < 2; i++) begin
        int status;
        automatic logic [47:0] station = u_h.station(p, i == 0 ? 0 : 7);
        u_h.fdb_static(1, station, mask_t'(1) << p);
        u_h.stream_add(handle, station, 1, 1'b0, status);
        if (status != STATUS_OK) u_h.fail($sformatf("stream %0d not added (%0d)", handle, status));
        handle++;
      end
    end

    // Classes 0 to 6 preemptable, verification with every partner
    for (int p = 0; p < N_LINE; p++) u_h.lane_map(p, 8'h7F);
    for (int p = 0; p < N_LINE; p++) u_h.merge_enable(p, 1'b1);

    u_h.egress_tap = new();
    fork
      measure();
    join_none

    load_start_ns = $realtime;
    first_end_ns = $realtime + CYCLE_NS;
    last_end_ns = first_end_ns + real'(cycles - 1) * CYCLE_NS;
    for (int p = 0; p < N_LINE; p++) begin
      automatic int port = p;
      fork
        feed(port, cycles, first_end_ns);
      join_none
    end
    #((real'(cycles) * CYCLE_NS) * 1ns);
    // The drain stops after two quiet periods with no frame out, which must
    // outlast a 1,518-byte frame on a 1G port (12.3 us)
    u_h.wait_drained(10_000);
    end_ns = $realtime;
    foreach (u_h.scoreboard.matched[p]) expected_copies += u_h.scoreboard.matched[p];
    expected_copies += u_h.scoreboard.missing();

    // Results
    for (int p = 0; p < N_LINE; p++) begin
      int fragments;
      int assembled;
      automatic real span_ns = last_end_ns - load_start_ns;
      automatic real planned = real'(planned_bytes[p] + longint'(PREEMPT_BYTES) * cycles) * byte_ns(p) /
          (real'(cycles) * CYCLE_NS);
      u_h.merge_counts(p, fragments, assembled);
      $display("tb_perf_cyclic: port %0d sent %0d, received %0d, %0d frames preempted, egress load %0.3f (planned %0.3f with one preemption a cycle), express worst %0.1f ns",
               p, line_sent[p], u_h.egress_seen[p], assembled,
               real'(egress_bytes[p]) * byte_ns(p) / span_ns, planned, worst_port_ns[p]);
      if (planned > 1.0) u_h.fail($sformatf("port %0d: egress oversubscribed (%0.3f)", p, planned));
      if (assembled == 0) u_h.fail($sformatf("port %0d: no frame was preempted", p));
      if (partner_merge[p].verifies == 0)
        u_h.fail($sformatf("port %0d: preemption active without a verify mPacket", p));
    end
    $display("tb_perf_cyclic: %0d cycles, %0d frames in, %0d copies expected, %0d lost, %0.1f us",
             cycles, u_h.scoreboard.seen_ingress, expected_copies,
             u_h.scoreboard.missing(), (end_ns - load_start_ns) / 1000.0);
    for (int speed = 0; speed < 2; speed++)
      $display("tb_perf_cyclic: express latency %s: max %0.1f ns (cycle %0d), mean %0.1f ns over %0d frames, %0d over the target of %0.0f ns",
               speed ? "10G" : "1G", worst_ns[speed], worst_cycle[speed],
               count[speed] > 0 ? sum_ns[speed] / count[speed] : 0.0, count[speed], late[speed],
               speed ? TARGET_10G_NS : TARGET_1G_NS);
    if (count[0] + count[1] != express_sent)
      u_h.fail($sformatf("%0d express frames sent, %0d measured", express_sent,
                         count[0] + count[1]));
    check_alignment(cycles);
    for (int h = 0; h < handle; h++) u_h.check_stream(h);
    u_h.finish_test(expected_copies);
  end
end
