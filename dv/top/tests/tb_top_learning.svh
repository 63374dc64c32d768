// Source learning, station moves and aging.

if (1) begin : tb_top_learning
  initial if (test_is("tb_top_learning")) begin
    int ports[$];
    tb_frame frame;
    u_h.open_captures("tb_top_learning");
    u_h.watchdog_cycles = 2_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.aging_set(0);

    // Unknown destinations flood, and every source is learned. Frames go one
    // at a time so that no lookup races the learning of its destination.
    for (int p = 0; p < N_LINE; p++) begin
      ports.push_back(p);
      u_h.send(p, make_frame(u_h.station((p + 1) % N_LINE), u_h.station(p), 64, u_h.new_id()));
      u_h.wait_drained(2000);
    end
    for (int p = 0; p < N_LINE; p++)
    if (!u_h.model.fdb_has(1, u_h.station(p))) u_h.fail($sformatf("port %0d not learned", p));

    // Learned destinations are unicast
    for (int p = 0; p < N_LINE; p++) u_h.send_unicast(p, 6, ports);
    u_h.wait_drained(3000);

    // A station moves from port 0 to port 3
    u_h.send(3, make_frame(u_h.station(5), u_h.station(0), 80, u_h.new_id()));
    u_h.wait_drained(3000);
    u_h.send(7, make_frame(u_h.station(0), u_h.station(7), 80, u_h.new_id()));
    u_h.wait_drained(3000);

    // A short period, then every entry is gone and frames flood again. Two
    // periods of 22.8 us and a pass take well under the 120 us waited.
    u_h.aging_set(2);
    #120us;
    u_h.send(2, make_frame(u_h.station(4), u_h.station(2), 100, u_h.new_id()));
    u_h.wait_drained(3000);
    if (u_h.egress_seen[4] == 0 || u_h.scoreboard.matched[9] == 0)
      u_h.fail("no flood seen after aging");
    u_h.finish_test(10 * 9 + 60, 1);
  end
end
