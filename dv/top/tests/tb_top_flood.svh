// Broadcast, unknown unicast and multicast masks.

if (1) begin : tb_top_flood
  localparam logic [47:0] GROUP_A = 48'h0100_5E00_0001;
  localparam logic [47:0] GROUP_B = 48'h0100_5E00_0002;
  localparam logic [47:0] UNKNOWN_GROUP = 48'h0100_5E00_0003;

  initial if (test_is("tb_top_flood")) begin
    u_h.open_captures("tb_top_flood");
    u_h.watchdog_cycles = 2_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    u_h.fdb_static(1, GROUP_A, 11'b011_0000_0110);  // ports 1, 2, 8, 9
    u_h.fdb_static(1, GROUP_B, 11'b000_1000_0001);  // ports 0, 7

    for (int p = 0; p < N_LINE; p++) begin
      u_h.send(p, make_frame(BROADCAST, u_h.station(p), u_h.random_length(), u_h.new_id()));
      u_h.send(p, make_frame(u_h.station(20), u_h.station(p), u_h.random_length(), u_h.new_id()));
      u_h.send(p, make_frame(GROUP_A, u_h.station(p), u_h.random_length(), u_h.new_id()));
      u_h.send(p, make_frame(GROUP_B, u_h.station(p), u_h.random_length(), u_h.new_id()));
      u_h.send(p, make_frame(UNKNOWN_GROUP, u_h.station(p), u_h.random_length(), u_h.new_id()));
    end
    u_h.wait_drained();
    u_h.finish_test(N_LINE * (9 + 9 + 3 + 1 + 9), 20);
  end
end
