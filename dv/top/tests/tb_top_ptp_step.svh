// Offset steps during latency measurement, some while frames wait in a backlog.

if (1) begin : tb_top_ptp_step
  localparam int STREAMS = 4;
  localparam longint STEPS[4] = '{1_000_000, -500_000, 250, -7};

  initial if (test_is("tb_top_ptp_step")) begin
    tb_frame gptp[$];
    int status;
    u_h.open_captures("tb_top_ptp_step");
    u_h.model.ptp = u_h.ptp;
    u_h.watchdog_cycles = 6_000_000;
    if (read_pcapng("dv/tests/cases/gptp.pcapng", gptp) < 1) $fatal(1, "stimulus capture missing");
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.vlan_set(1, '1, '1);
    u_h.learning_set(1'b0);

    // Streams from ports 0, 2, 8 and 9 to ports 1, 3, 9 and 8
    for (int s = 0; s < STREAMS; s++) begin
      u_h.fdb_static(1, u_h.station(target(s)), mask_t'(1) << target(s));
      u_h.stream_add(s, u_h.station(target(s)), 1, 1'b0, status);
    end

    // A backlog on port 1 holds stream 0 frames for tens of microseconds
    // while the steps land. Every step is also seen by a gPTP frame.
    repeat (16) u_h.send(4, make_frame(u_h.station(1), u_h.station(4), 1514, u_h.new_id()));
    fork
      for (int i = 0; i < 40; i++) begin
        for (int s = 0; s < STREAMS; s++)
        u_h.send(source(s), make_frame(
                 u_h.station(target(s)), u_h.station(source(s)), u_h.random_length(), u_h.new_id()
                 ));
        #2us;
      end
      foreach (STEPS[i]) begin
        #15us;
        u_h.time_step(STEPS[i]);
        #3us;
        send_gptp(gptp[0], i % N_LINE);
      end
    join
    u_h.wait_drained();
    for (int s = 0; s < STREAMS; s++) begin
      u_h.check_stream(s);
      $display("stream %0d: latency count %0d, skipped %0d", s, u_h.model.latency[s].count,
               u_h.model.latency[s].skipped);
    end
    $display("worst timestamp error GMII %0.2f ns XGMII %0.2f ns", u_h.worst_gmii_error(),
             u_h.worst_xgmii_error());
    u_h.finish_test(STREAMS * 40);
  end

  function automatic int source(int s);
    return s < 2 ? 2 * s : 6 + s;
  endfunction

  function automatic int target(int s);
    return s < 2 ? 2 * s + 1 : (s == 2 ? 9 : 8);
  endfunction

  task automatic send_gptp(tb_frame frame, int port);
    tb_frame copy = frame.clone();
    copy.stamp_trailer(u_h.new_id());
    u_h.send(port, copy);
  endtask
end
