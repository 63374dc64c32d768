// A robot cell: motion talkers in their windows, a bursty camera, a grandmaster and mixed traffic at once.

if (1) begin : tb_top_cell
  // Periods are scaled down from 250 us and 1 ms to keep the run short
  localparam int ROBOT_PERIOD_NS = 25_000;
  localparam int DRIVE_PERIOD_NS = 100_000;
  localparam int MOTION_VID = 100;
  localparam int CAMERA_PORT = 8;
  localparam int PLC_PORT = 9;

  int robot_ids[$];
  int drive_ids[$];

  initial if (test_is("tb_top_cell")) begin
    tb_frame gptp[$];
    tb_frame mixed[$];
    int status;
    u_h.open_captures("tb_top_cell");
    u_h.watchdog_cycles = 20_000_000;
    if (read_pcapng(
            "dv/tests/cases/gptp.pcapng", gptp
        ) < 2 || read_pcapng(
            "dv/tests/cases/mixed.pcapng", mixed
        ) < 1)
      $fatal(1, "stimulus captures missing");
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.vlan_set(1, '1, '1);
    u_h.vlan_set(MOTION_VID, {1'b0, {N_LINE{1'b1}}}, '0);
    for (int p = 0; p < N_LINE; p++) u_h.fdb_static(1, u_h.station(p), mask_t'(1) << p);

    // Robots on ports 0 to 3 and drives on ports 4 and 5 talk to the PLC
    for (int p = 0; p < 6; p++) begin
      u_h.fdb_static(MOTION_VID, u_h.station(PLC_PORT, 16 + p), mask_t'(1) << PLC_PORT);
      u_h.stream_add(p, u_h.station(PLC_PORT, 16 + p), MOTION_VID, 1'b0, status);
    end
    fork
      for (int p = 0; p < 4; p++)
      fork
        automatic int port = p;
        u_h.motion_talker(port, u_h.station(PLC_PORT, 16 + port), MOTION_VID, ROBOT_PERIOD_NS, 16,
                          100, robot_ids);
      join_none
      for (int p = 4; p < 6; p++)
      fork
        automatic int port = p;
        u_h.motion_talker(port, u_h.station(PLC_PORT, 16 + port), MOTION_VID, DRIVE_PERIOD_NS, 4,
                          300, drive_ids);
      join_none
      u_h.camera(CAMERA_PORT, u_h.station(PLC_PORT), 8, 24, 20_000);
      u_h.grandmaster(6, gptp, 62_500, 6);
      foreach (mixed[i]) begin
        automatic tb_frame frame = mixed[i].clone();
        frame.stamp_trailer(u_h.new_id());
        u_h.send(7, frame);
        #3us;
      end
    join
    wait fork;
    u_h.wait_drained();
    // Every motion frame reaches the PLC within its own period
    for (int s = 0; s < 6; s++) begin
      u_h.check_stream(s);
      if (u_h.model.latency[s].max_ns > (s < 4 ? ROBOT_PERIOD_NS : DRIVE_PERIOD_NS))
        u_h.fail($sformatf(
                 "stream %0d latency %0d ns exceeds its window", s, u_h.model.latency[s].max_ns));
      $display("motion stream %0d: worst latency %0d ns", s, u_h.model.latency[s].max_ns);
    end
    u_h.finish_test(16 * 4 + 4 * 2 + 8 * 24);
  end
end
