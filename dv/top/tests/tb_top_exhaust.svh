// Buffer and queue-entry exhaustion by oversubscribed unicast and broadcast floods while motion streams run.

if (1) begin : tb_top_exhaust
  localparam int FLOOD_PORT = 8;
  localparam int SLOW_PORT = 1;
  localparam int MOTION_PERIOD_NS = 2000;
  localparam int MOTION_CYCLES = 40;
  localparam int FLOOD_HANDLE = 100;
  localparam int BULK_HANDLE = 101;  // 101 to 103, one per bulk sender
  localparam int MOTION_HANDLE = 0;  // 0 and 1
  localparam int BULK_PORTS[3] = '{0, 2, 4};

  int seen_on_wire[int];
  int motion_ids  [$];

  initial if (test_is("tb_top_exhaust")) begin
    int status;
    u_h.open_captures("tb_top_exhaust");
    u_h.watchdog_cycles = 6_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    u_h.reserve_class7(24, 32);
    for (int p = 0; p < N_LINE; p++) u_h.fdb_static(1, u_h.station(p), mask_t'(1) << p);

    // Streams: the flood and the bulk senders by source, the motion streams by destination
    u_h.stream_add(FLOOD_HANDLE, u_h.station(FLOOD_PORT), 1, 1'b1, status);
    foreach (BULK_PORTS[i])
    u_h.stream_add(BULK_HANDLE + i, u_h.station(BULK_PORTS[i]), 1, 1'b1, status);
    u_h.stream_add(MOTION_HANDLE, u_h.station(3, 7), 1, 1'b0, status);
    u_h.stream_add(MOTION_HANDLE + 1, u_h.station(6, 7), 1, 1'b0, status);
    u_h.fdb_static(1, u_h.station(3, 7), mask_t'(1) << 3);
    u_h.fdb_static(1, u_h.station(6, 7), mask_t'(1) << 6);
    u_h.egress_tap = new();
    fork
      count_wire();
    join_none

    // Best-effort frames may be dropped for congestion, never duplicated
    fork
      flood();
      bulk();
      motion();
    join
    u_h.wait_drained(30_000);

    // Every motion frame arrived, and every lost best-effort copy was counted
    foreach (motion_ids[i])
    if (u_h.scoreboard.tolerant.exists(motion_ids[i]))
      u_h.fail($sformatf("motion frame %0d marked tolerant", motion_ids[i]));
    u_h.check_stream_invariant(MOTION_HANDLE, seen(MOTION_HANDLE));
    u_h.check_stream_invariant(MOTION_HANDLE + 1, seen(MOTION_HANDLE + 1));
    foreach (BULK_PORTS[i]) u_h.check_stream_invariant(BULK_HANDLE + i, seen(BULK_HANDLE + i));
    u_h.check_stream_invariant(FLOOD_HANDLE, seen(FLOOD_HANDLE));
    u_h.finish_test(2 * MOTION_CYCLES);
  end

  function automatic int seen(int handle);
    return seen_on_wire.exists(handle) ? seen_on_wire[handle] : 0;
  endfunction

  // 64-byte broadcast at 10G line rate for 60 us
  task automatic flood();
    repeat (890) begin
      tb_frame frame = make_frame(BROADCAST, u_h.station(FLOOD_PORT), 60, u_h.new_id());
      mark_tolerant(frame);
      u_h.send(FLOOD_PORT, frame);
    end
  endtask

  // Three 1G ports send full-size frames to one 1G port
  task automatic bulk();
    foreach (BULK_PORTS[i])
      repeat (40) begin
        tb_frame frame = make_frame(
            u_h.station(SLOW_PORT), u_h.station(BULK_PORTS[i]), 1514, u_h.new_id()
        );
        mark_tolerant(frame);
        u_h.send(BULK_PORTS[i], frame);
      end
  endtask

  // Two cyclic PCP 7 streams, one from a 10G and one from a 1G talker
  task automatic motion();
    for (int cycle = 0; cycle < MOTION_CYCLES; cycle++) begin
      tb_frame first = make_frame(u_h.station(3, 7), u_h.station(9), 128, u_h.new_id(), 1'b1, 1, 7);
      tb_frame second = make_frame(
          u_h.station(6, 7), u_h.station(5), 128, u_h.new_id(), 1'b1, 1, 7
      );
      motion_ids.push_back(first.id);
      motion_ids.push_back(second.id);
      u_h.send(9, first);
      u_h.send(5, second);
      #(MOTION_PERIOD_NS * 1ns);
    end
  endtask

  function automatic void mark_tolerant(tb_frame frame);
    u_h.scoreboard.tolerant[frame.id] = 1'b1;
  endfunction

  task automatic count_wire();
    tb_frame frame;
    forever begin
      int handle = -1;
      u_h.egress_tap.get(frame);
      if (frame.src_mac() == u_h.station(FLOOD_PORT)) handle = FLOOD_HANDLE;
      foreach (BULK_PORTS[i])
      if (frame.src_mac() == u_h.station(BULK_PORTS[i])) handle = BULK_HANDLE + i;
      if (frame.dst_mac() == u_h.station(3, 7)) handle = MOTION_HANDLE;
      if (frame.dst_mac() == u_h.station(6, 7)) handle = MOTION_HANDLE + 1;
      if (handle >= 0) seen_on_wire[handle] = seen(handle) + 1;
    end
  endtask
end
