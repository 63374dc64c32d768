// Unicast between every pair of line ports through static entries, mixed sizes.

if (1) begin : tb_top_unicast
  localparam int FRAMES_PER_PORT = 24;

  initial if (test_is("tb_top_unicast")) begin
    int ports[$];
    u_h.open_captures("tb_top_unicast");
    u_h.watchdog_cycles = 2_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    for (int p = 0; p < N_LINE; p++) begin
      ports.push_back(p);
      u_h.fdb_static(1, u_h.station(p), mask_t'(1) << p);
    end

    // Tagged and untagged frames of every size from every port at once, with
    // two bad frames from each port: a wrong FCS and a receive error
    for (int p = 0; p < N_LINE; p++) begin
      u_h.send_unicast(p, FRAMES_PER_PORT / 2, ports);
      send_bad(p, 1'b1);
      u_h.send_unicast(p, FRAMES_PER_PORT / 2, ports, 1, 1'b1, p % 8, 64);
      send_bad(p, 1'b0);
    end
    u_h.wait_drained();
    for (int p = 0; p < N_LINE; p++)
      u_h.check_port_drops(p, DROP_RX_ERROR, u_h.model.port_drop[p][DROP_RX_ERROR]);
    u_h.finish_test(N_LINE * FRAMES_PER_PORT, 1);
  end

  task automatic send_bad(int port, bit fcs);
    tb_frame frame = make_frame(
        u_h.station((port + 1) % N_LINE), u_h.station(port), u_h.random_length(100), u_h.new_id()
    );
    frame.fcs_error = fcs;
    frame.rx_error  = !fcs;
    u_h.send(port, frame);
  endtask
end
