// Express latency from last ingress byte to egress SFD under best-effort load in the lower classes.

module tb_perf_latency;
  timeunit 1ns; timeprecision 1ps;
  import tb_top_pkg::*;

  tb_harness u_h ();

  localparam int TALKER = 8;  // 10G, sends express and best-effort
  localparam int OUT_10G = 9;
  localparam int OUT_1G = 3;
  localparam int LOAD_1G = 2;  // best-effort into the 1G egress
  localparam int EXPRESS_FRAMES = 100;

  real worst_ns[N_LINE];
  real sum_ns[N_LINE];
  int count[N_LINE];

  initial begin
    u_h.open_captures("tb_perf_latency");
    u_h.watchdog_cycles = 20_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    for (int p = 0; p < N_LINE; p++) u_h.fdb_static(1, u_h.station(p), mask_t'(1) << p);
    u_h.fdb_static(1, u_h.station(OUT_10G, 7), mask_t'(1) << OUT_10G);
    u_h.fdb_static(1, u_h.station(OUT_1G, 7), mask_t'(1) << OUT_1G);
    u_h.lane_map(OUT_10G, 8'h7F);
    u_h.lane_map(OUT_1G, 8'h7F);
    u_h.egress_tap = new();
    fork
      measure();
    join_none

    // Best-effort frames of every size keep both egress ports busy, and an
    // express frame to each follows every few of them
    for (int i = 0; i < EXPRESS_FRAMES; i++) begin
      repeat (3)
      u_h.send(
          TALKER, make_frame(
          u_h.station(OUT_10G), u_h.station(TALKER), u_h.random_length(), u_h.new_id(), 1'b1, 1, 0
          ));
      u_h.send(TALKER, make_frame(
               u_h.station(OUT_10G, 7), u_h.station(TALKER), 64, u_h.new_id(), 1'b1, 1, 7));
      if (i % 8 == 0) begin
        u_h.send(LOAD_1G, make_frame(u_h.station(OUT_1G), u_h.station(LOAD_1G), 1514, u_h.new_id()
                 ));
        u_h.send(TALKER, make_frame(
                 u_h.station(OUT_1G, 7), u_h.station(TALKER), 64, u_h.new_id(), 1'b1, 1, 7));
      end
    end
    u_h.wait_drained();
    $display("express latency 10G: worst %0.1f ns, mean %0.1f ns over %0d (target 500 ns)",
             worst_ns[OUT_10G], sum_ns[OUT_10G] / count[OUT_10G], count[OUT_10G]);
    $display("express latency 1G: worst %0.1f ns, mean %0.1f ns over %0d (target 2000 ns)",
             worst_ns[OUT_1G], sum_ns[OUT_1G] / count[OUT_1G], count[OUT_1G]);
    if (worst_ns[OUT_10G] > 500.0) u_h.fail("10G express latency target missed");
    if (worst_ns[OUT_1G] > 2000.0) u_h.fail("1G express latency target missed");
    u_h.finish_test(EXPRESS_FRAMES * 4 + (EXPRESS_FRAMES + 7) / 8 * 2);
  end

  task automatic measure();
    tb_frame frame;
    forever begin
      u_h.egress_tap.get(frame);
      if (frame.dst_mac() != u_h.station(frame.port, 7)) continue;
      if (!u_h.scoreboard.decisions.exists(int'(frame.trailer_id()))) continue;
      begin
        real latency_ns = real'(frame.sfd_ps -
                                u_h.scoreboard.decisions[int'(frame.trailer_id())].frame.end_ps) / 1000.0;
        count[frame.port]++;
        sum_ns[frame.port] += latency_ns;
        if (latency_ns > worst_ns[frame.port]) worst_ns[frame.port] = latency_ns;
      end
    end
  endtask
endmodule
