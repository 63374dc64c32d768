// Stream table load with 1,024 random destination keys, and per-stream counters under traffic.

if (1) begin : tb_top_streams
  localparam int STREAMS = 1024;
  localparam int TRAFFIC_STREAMS = 16;

  initial if (test_is("tb_top_streams")) begin
    logic [47:0] keys[STREAMS];
    int vids[STREAMS];
    int accepted;
    int in_cam;
    logic [31:0] cam_count;
    u_h.open_captures("tb_top_streams");
    u_h.watchdog_cycles = 6_000_000;
    u_h.release_all_resets();
    u_h.open_switch();

    // Random unicast keys, each with a random VID of 1 to 4
    for (int s = 0; s < STREAMS; s++) begin
      int status;
      int index;
      keys[s] = {8'h02, 8'($urandom), 32'($urandom)};
      vids[s] = 1 + int'($urandom_range(3));
      u_h.stream_add_index(s, keys[s], vids[s], 1'b0, status, index);
      if (status == STATUS_OK) accepted++;
      else u_h.fail($sformatf("stream %0d refused with status %0d", s, status));
      if (status == STATUS_OK && stream_index_in_cam(index)) in_cam++;
    end
    u_h.reg_read(FWD_BASE + REG_FWD_STREAM_CAM_ENTRIES, cam_count);
    $display("streams accepted %0d of %0d, %0d held in the CAM", accepted, STREAMS, in_cam);
    if (cam_count[5:0] != 6'(in_cam))
      u_h.fail($sformatf("CAM count register %0d, inserts placed %0d there", cam_count[5:0], in_cam
               ));

    // Traffic on a few of them, counted per stream
    for (int s = 0; s < TRAFFIC_STREAMS; s++) begin
      automatic int from = s % N_LINE;
      automatic int to = (s + 3) % N_LINE;
      u_h.fdb_static(vids[s], keys[s], mask_t'(1) << to);
      if (vids[s] != 1) u_h.vlan_set(vids[s], {1'b0, {N_LINE{1'b1}}}, '0);
      repeat (5)
      u_h.send(from, make_frame(
               keys[s],
               u_h.station(
                   from
               ),
               u_h.random_length(),
               u_h.new_id(),
               vids[s] != 1,
               12'(vids[s]),
               7
               ));
    end
    u_h.wait_drained();
    for (int s = 0; s < TRAFFIC_STREAMS; s++) u_h.check_stream(s);
    u_h.finish_test(TRAFFIC_STREAMS * 5, 1);
  end
end
