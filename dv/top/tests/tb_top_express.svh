// Flood bursts from every lane ahead of express frames: latency from last ingress byte to egress SFD.

if (1) begin : tb_top_express
  localparam int EXPRESS_IN = 8;  // 10G talker
  localparam int EXPRESS_OUT_10G = 9;
  localparam int EXPRESS_OUT_1G = 3;
  localparam int BURSTS = 12;
  localparam real TARGET_10G_NS = 500.0;
  localparam real TARGET_1G_NS = 2000.0;

  longint express_end_ps[int];  // last ingress byte per express frame id
  real worst_10g_ns;
  real worst_1g_ns;
  int express_seen;

  initial if (test_is("tb_top_express")) begin
    u_h.open_captures("tb_top_express");
    u_h.watchdog_cycles = 4_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    for (int p = 0; p < N_LINE; p++) u_h.fdb_static(1, u_h.station(p), mask_t'(1) << p);
    u_h.fdb_static(1, u_h.station(EXPRESS_OUT_10G, 7), mask_t'(1) << EXPRESS_OUT_10G);
    u_h.fdb_static(1, u_h.station(EXPRESS_OUT_1G, 7), mask_t'(1) << EXPRESS_OUT_1G);
    u_h.lane_map(EXPRESS_OUT_10G, 8'h7F);
    u_h.lane_map(EXPRESS_OUT_1G, 8'h7F);
    u_h.egress_tap = new();
    fork
      measure();
    join_none

    // Each burst: 64-byte broadcasts from every other port (one copy to each
    // port), then an express frame to each target while they are enqueued
    for (int b = 0; b < BURSTS; b++) begin
      for (int p = 0; p < N_LINE; p++) begin
        if (p == EXPRESS_IN) continue;
        repeat (is_xgmii(
            p
        ) ? 11 : 2)
        u_h.send(p, make_frame(BROADCAST, u_h.station(p), 60, u_h.new_id()));
      end
      #200ns;
      u_h.send(
          EXPRESS_IN, make_frame(
          u_h.station(EXPRESS_OUT_10G, 7), u_h.station(EXPRESS_IN), 64, u_h.new_id(), 1'b1, 1, 7));
      u_h.send(EXPRESS_IN, make_frame(
               u_h.station(EXPRESS_OUT_1G, 7), u_h.station(EXPRESS_IN), 64, u_h.new_id(), 1'b1, 1, 7
               ));
      #15us;
    end
    u_h.wait_drained();
    $display(
        "express latency, last ingress byte to egress SFD: 10G worst %0.1f ns (target %0.0f), 1G worst %0.1f ns (target %0.0f), %0d frames",
        worst_10g_ns, TARGET_10G_NS, worst_1g_ns, TARGET_1G_NS, express_seen);
    if (express_seen != 2 * BURSTS)
      u_h.fail($sformatf("%0d express frames measured", express_seen));
    if (worst_10g_ns > TARGET_10G_NS) u_h.fail("10G express latency target missed");
    if (worst_1g_ns > TARGET_1G_NS) u_h.fail("1G express latency target missed");
    u_h.finish_test(2 * BURSTS);
  end

  // Ingress end times come from the decisions, egress SFD times from the tap
  task automatic measure();
    tb_frame frame;
    forever begin
      u_h.egress_tap.get(frame);
      if (frame.port != EXPRESS_OUT_10G && frame.port != EXPRESS_OUT_1G) continue;
      if (frame.dst_mac() != u_h.station(frame.port, 7)) continue;
      if (!u_h.scoreboard.decisions.exists(int'(frame.trailer_id()))) continue;
      begin
        real latency_ns = real'(frame.sfd_ps -
                                u_h.scoreboard.decisions[int'(frame.trailer_id())].frame.end_ps) / 1000.0;
        express_seen++;
        if (frame.port == EXPRESS_OUT_10G && latency_ns > worst_10g_ns) worst_10g_ns = latency_ns;
        if (frame.port == EXPRESS_OUT_1G && latency_ns > worst_1g_ns) worst_1g_ns = latency_ns;
      end
    end
  endtask
end
