// Express latency from last ingress byte to egress SFD with preemptable load in the lower classes.

if (1) begin : tb_perf_latency
  localparam int TALKER = 8;  // 10G, sends express and best-effort
  localparam int OUT_10G = 9;
  localparam int OUT_1G = 3;
  localparam int LOAD_1G = 2;  // best-effort into the 1G egress
  localparam int EXPRESS_1G_IN = 0;  // express talker of the line-rate phase
  localparam int EXPRESS_FRAMES = 100;
  localparam int LINE_RATE_EXPRESS = 60;
  localparam real TARGET_10G_NS = 500.0;
  localparam real TARGET_1G_NS = 2000.0;

  // Per phase (0 mixed load, 1 preemptable load at line rate) and port
  real worst_ns[2][N_LINE];
  real sum_ns[2][N_LINE];
  int count[2][N_LINE];
  int phase_of[int];  // express frame id to phase
  int express_sent;
  bit line_rate_busy;

  initial if (test_is("tb_perf_latency")) begin
    int fragments;
    int assembled;
    u_h.open_captures("tb_perf_latency");
    u_h.watchdog_cycles = 20_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    for (int p = 0; p < N_LINE; p++) u_h.fdb_static(1, u_h.station(p), mask_t'(1) << p);
    u_h.fdb_static(1, u_h.station(OUT_10G, 7), mask_t'(1) << OUT_10G);
    u_h.fdb_static(1, u_h.station(OUT_1G, 7), mask_t'(1) << OUT_1G);

    // Classes 0 to 6 preemptable. The 10G port verifies with its partner,
    // the 1G port runs with verification disabled.
    u_h.lane_map(OUT_10G, 8'h7F);
    u_h.lane_map(OUT_1G, 8'h7F);
    u_h.merge_enable(OUT_10G, 1'b1);
    u_h.merge_enable(OUT_1G, 1'b0);
    u_h.egress_tap = new();
    fork
      measure();
    join_none

    // MIXED LOAD
    // Best-effort frames of every size keep both egress ports busy, and an
    // express frame to each follows every few of them
    for (int i = 0; i < EXPRESS_FRAMES; i++) begin
      repeat (3)
      u_h.send(
          TALKER, make_frame(
          u_h.station(OUT_10G), u_h.station(TALKER), u_h.random_length(), u_h.new_id(), 1'b1, 1, 0
          ));
      send_express(TALKER, OUT_10G, 0);
      if (i % 8 == 0) begin
        u_h.send(LOAD_1G, make_frame(u_h.station(OUT_1G), u_h.station(LOAD_1G), 1514, u_h.new_id()
                 ));
        send_express(TALKER, OUT_1G, 0);
      end
    end
    u_h.wait_drained();

    // PREEMPTABLE LOAD AT LINE RATE
    // One talker per egress port fills it back to back, and express frames
    // from a third port meet it at random points of its frames
    fork
      begin
        repeat (230)
        u_h.send(TALKER, make_frame(u_h.station(OUT_10G), u_h.station(TALKER), u_h.random_length(),
                                    u_h.new_id(), 1'b1, 1, 0));
        repeat (24)
        u_h.send(LOAD_1G, make_frame(u_h.station(OUT_1G), u_h.station(LOAD_1G),
                                     u_h.random_length(), u_h.new_id(), 1'b1, 1, 3));
      end
      begin
        #5us;
        for (int i = 0; i < LINE_RATE_EXPRESS; i++) begin
          send_express(EXPRESS_1G_IN, i % 2 == 0 ? OUT_10G : OUT_1G, 1);
          #((2000 + $urandom_range(700)) * 1ns);
        end
      end
    join
    u_h.wait_drained();

    // Results
    for (int phase = 0; phase < 2; phase++) begin
      automatic string name = phase == 0 ? "mixed load" : "preemptable load at line rate";
      $display("express latency 10G, %s: worst %0.1f ns, mean %0.1f ns over %0d (target %0.0f ns)",
               name, worst_ns[phase][OUT_10G], sum_ns[phase][OUT_10G] / count[phase][OUT_10G],
               count[phase][OUT_10G], TARGET_10G_NS);
      $display("express latency 1G, %s: worst %0.1f ns, mean %0.1f ns over %0d (target %0.0f ns)",
               name, worst_ns[phase][OUT_1G], sum_ns[phase][OUT_1G] / count[phase][OUT_1G],
               count[phase][OUT_1G], TARGET_1G_NS);
      if (worst_ns[phase][OUT_10G] > TARGET_10G_NS)
        u_h.fail($sformatf("10G express latency target missed, %s", name));
      if (worst_ns[phase][OUT_1G] > TARGET_1G_NS)
        u_h.fail($sformatf("1G express latency target missed, %s", name));
    end
    if (count[0][OUT_10G] + count[0][OUT_1G] + count[1][OUT_10G] + count[1][OUT_1G] !=
        express_sent)
      u_h.fail($sformatf("%0d express frames sent, %0d measured", express_sent,
                         count[0][OUT_10G] + count[0][OUT_1G] + count[1][OUT_10G] +
                             count[1][OUT_1G]));

    // Preemption really cut frames on both ports
    for (int k = 0; k < 2; k++) begin
      automatic int port = k == 0 ? OUT_10G : OUT_1G;
      u_h.merge_counts(port, fragments, assembled);
      $display("port %0d: %0d continuation fragments, %0d frames reassembled from fragments",
               port, fragments, assembled);
      if (assembled == 0) u_h.fail($sformatf("port %0d: no frame was preempted", port));
    end
    if (partner_merge[OUT_10G].verifies == 0)
      u_h.fail($sformatf("port %0d verified without a verify mPacket", OUT_10G));
    if (partner_merge[OUT_1G].verifies != 0)
      u_h.fail($sformatf("port %0d sent verify mPackets with verification disabled", OUT_1G));
    u_h.finish_test(express_sent);
  end

  task automatic send_express(int from, int to, int phase);
    tb_frame frame = make_frame(u_h.station(to, 7), u_h.station(from), 64, u_h.new_id(), 1'b1, 1,
                                7);
    phase_of[frame.id] = phase;
    express_sent++;
    u_h.send(from, frame);
  endtask

  task automatic measure();
    tb_frame frame;
    forever begin
      int id;
      u_h.egress_tap.get(frame);
      if (frame.dst_mac() != u_h.station(frame.port, 7)) continue;
      id = int'(frame.trailer_id());
      if (!u_h.scoreboard.decisions.exists(id) || !phase_of.exists(id)) continue;
      begin
        int phase = phase_of[id];
        real latency_ns = real'(frame.sfd_ps - u_h.scoreboard.decisions[id].frame.end_ps) / 1000.0;
        count[phase][frame.port]++;
        sum_ns[phase][frame.port] += latency_ns;
        if (latency_ns > worst_ns[phase][frame.port]) worst_ns[phase][frame.port] = latency_ns;
      end
    end
  endtask
end
