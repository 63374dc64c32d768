// Rx reset and tx reset of one port in mid-traffic: the per-stream invariant holds and the port works again.

if (1) begin : tb_top_reset_port
  localparam int RX_PORT = 2;
  localparam int TX_PORT = 5;
  localparam int XGMII_PORT = 9;
  localparam int END_RESET_PORTS[2] = '{TX_PORT, XGMII_PORT};

  int sent_on_wire[int];
  int reset_at_end = -1;  // port whose tx side is reset as soon as a copy has left its wire
  int end_resets;

  initial if (test_is("tb_top_reset_port")) begin
    int status;
    u_h.open_captures("tb_top_reset_port");
    u_h.watchdog_cycles = 4_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);

    // One unicast stream per port pair: port p sends to port p + 3
    for (int p = 0; p < N_LINE; p++) begin
      u_h.fdb_static(1, u_h.station(p), mask_t'(1) << p);
      u_h.stream_add(p, u_h.station((p + 3) % N_LINE), 1, 1'b0, status);
      if (status != STATUS_OK) u_h.fail($sformatf("stream %0d refused", p));
    end
    u_h.egress_tap = new();
    fork
      count_wire();
      reset_at_gmii_end();
    join_none

    // Rx reset of one 1G port and tx reset of another, then of a 10G port
    traffic(20);
    #20us;
    u_h.open_tolerance(u_h.now_ps() - 40_000_000);
    u_h.port_rx_reset(RX_PORT, 1'b0);
    u_h.port_tx_reset(TX_PORT, 1'b0);
    #3us;
    u_h.port_rx_reset(RX_PORT, 1'b1);
    u_h.port_tx_reset(TX_PORT, 1'b1);
    #2us;
    u_h.port_tx_reset(XGMII_PORT, 1'b0);
    u_h.port_rx_reset(XGMII_PORT, 1'b0);
    #1us;
    u_h.port_tx_reset(XGMII_PORT, 1'b1);
    u_h.port_rx_reset(XGMII_PORT, 1'b1);
    #2us;

    // Tx resets just as a copy has left the wire, so that its tx record may
    // still be in the port's record crossing and the copy must count as
    // sent all the same. Records are matched to frames in
    // order, so no copy may leave the port while the harness still waits
    // for a lost record.
    foreach (END_RESET_PORTS[i])
      repeat (3) begin
        int to = END_RESET_PORTS[i];
        int from = (to + N_LINE - 3) % N_LINE;
        reset_at_end = to;
        repeat (3)
          u_h.send(from, make_frame(u_h.station(to), u_h.station(from), u_h.random_length(),
                                    u_h.new_id()));
        wait (reset_at_end < 0);
        #15us;
      end
    u_h.tolerant_to_ps = u_h.now_ps();
    $display("loss window from %0d ps to %0d ps", u_h.tolerant_from_ps, u_h.tolerant_to_ps);
    u_h.wait_sent();

    // The ports carry traffic again
    traffic(6);
    u_h.wait_drained();
    for (int p = 0; p < N_LINE; p++)
    u_h.check_stream_invariant(p, sent_on_wire.exists(p) ? sent_on_wire[p] : 0);
    $display("%0d tx resets as a copy left the wire", end_resets);
    u_h.finish_test(N_LINE * 6);
  end

  task automatic traffic(int frames);
    for (int p = 0; p < N_LINE; p++)
      repeat (frames)
        u_h.send(p, make_frame(
                 u_h.station((p + 3) % N_LINE), u_h.station(p), u_h.random_length(), u_h.new_id()));
  endtask

  // On GMII the reset falls with tx_en at the end of the copy's FCS
  task automatic reset_at_gmii_end();
    forever begin
      @(negedge u_h.gmii_tx_en[TX_PORT]);
      if (reset_at_end == TX_PORT) begin
        reset_at_end = -1;
        end_resets++;
        u_h.port_tx_reset(TX_PORT, 1'b0);
        fork
          release_tx(TX_PORT);
        join_none
      end
    end
  endtask

  task automatic release_tx(int port);
    #1us;
    u_h.port_tx_reset(port, 1'b1);
  endtask

  // Copies of each stream seen on the wire, good or not
  task automatic count_wire();
    tb_frame frame;
    forever begin
      u_h.egress_tap.get(frame);
      if (frame.port == reset_at_end && is_xgmii(frame.port) && !frame.error_marked) begin
        reset_at_end = -1;
        end_resets++;
        u_h.port_tx_reset(frame.port, 1'b0);
        fork
          release_tx(frame.port);
        join_none
      end
      if (frame.port < N_LINE) begin
        int stream = (frame.port + N_LINE - 3) % N_LINE;
        sent_on_wire[stream] = sent_on_wire.exists(stream) ? sent_on_wire[stream] + 1 : 1;
      end
    end
  endtask
end
