// Host injection with a port mask and with normal forwarding, under random backpressure.

if (1) begin : tb_top_host
  localparam int FRAMES = 40;

  initial if (test_is("tb_top_host")) begin
    int masked;
    u_h.open_captures("tb_top_host");
    u_h.watchdog_cycles = 2_000_000;
    u_h.u_axis.valid_percent = 60;
    u_h.u_axis.ready_percent = 40;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.vlan_set(1, '1, '1);
    for (int p = 0; p < N_LINE; p++) u_h.fdb_static(1, u_h.station(p), mask_t'(1) << p);

    for (int i = 0; i < FRAMES; i++) begin
      automatic tb_host_meta meta = new();
      tb_frame frame;
      automatic int to = int'($urandom_range(N_LINE - 1));
      meta.use_mask = i % 2 == 0;
      meta.mask = mask_t'($urandom_range(2 ** N_LINE - 1, 1));
      meta.class_valid = 1'b1;
      meta.tclass = int'($urandom_range(7));
      if (meta.use_mask) masked += popcount(meta.mask);
      // Masked frames go out as sent, whatever their destination address
      frame = make_frame(
          meta.use_mask ? BROADCAST : u_h.station(
              to
          ),
          u_h.station(
              HOST_PORT
          ),
          u_h.random_length(),
          u_h.new_id(),
          i % 3 == 0,
          1,
          3'(i)
      );
      u_h.send_host(frame, meta);
    end

    u_h.wait_drained(3000);

    // Line ports send to the host station, which is learned from its frames
    for (int p = 0; p < N_LINE; p++)
    u_h.send(p, make_frame(u_h.station(HOST_PORT), u_h.station(p), u_h.random_length(), u_h.new_id()
             ));
    u_h.wait_drained();
    u_h.finish_test(masked + FRAMES / 2, 1);
  end
end
