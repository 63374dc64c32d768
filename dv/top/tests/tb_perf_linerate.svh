// Zero loss at line rate on every port with no egress oversubscribed, one test per frame size.

if (1) begin : tb_perf_linerate
  // Port p sends to its neighbour p ^ 1, so every egress takes exactly one ingress
  task automatic run_line_rate(string name, int min_length, int max_length);
    int frames_1g = 2000;
    int frames_10g = 20000;
    int divisor = 1;
    longint start_ps;
    longint end_ps;
    int total = 0;
    void'($value$plusargs("divide=%d", divisor));
    frames_1g /= divisor;
    frames_10g /= divisor;
    u_h.open_captures(name);
    u_h.watchdog_cycles = 200_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    for (int p = 0; p < N_LINE; p++) u_h.fdb_static(1, u_h.station(p), mask_t'(1) << p);

    start_ps = u_h.now_ps();
    for (int p = 0; p < N_LINE; p++) begin
      int n = is_xgmii(p) ? frames_10g : frames_1g;
      for (int i = 0; i < n; i++) begin
        int length = min_length == max_length ? min_length :
            u_h.random_length(min_length, max_length);
        u_h.send(p, make_frame(u_h.station(p ^ 1), u_h.station(p), length, u_h.new_id()));
      end
      total += n;
    end
    // The drain stops after two quiet periods with no frame out, which must
    // outlast a 1,518-byte frame on a 1G port (12.3 us)
    u_h.wait_drained(10_000);
    end_ps = u_h.now_ps();
    for (int p = 0; p < N_LINE; p++)
      $display("%s: port %0d sent %0d, received %0d", name, p, line_sent[p], u_h.egress_seen[p]);
    $display("%s: %0d frames, %0d lost, %0.1f us", name, total, u_h.scoreboard.missing(),
             real'(end_ps - start_ps) / 1.0e6);
    u_h.finish_test(total, 1);
  endtask

  initial
    if (test_is("tb_perf_linerate_64")) run_line_rate("tb_perf_linerate_64", 60, 60);
    else if (test_is("tb_perf_linerate_1518")) run_line_rate("tb_perf_linerate_1518", 1514, 1514);
    else if (test_is("tb_perf_linerate_mixed")) run_line_rate("tb_perf_linerate_mixed", 60, 1514);
end
