// Rx reset and tx reset of one port in mid-traffic: the per-stream invariant holds and the port works again.

module tb_top_reset_port;
  timeunit 1ns; timeprecision 1ps;
  import tb_top_pkg::*;

  tb_harness u_h ();

  localparam int RX_PORT = 2;
  localparam int TX_PORT = 5;
  localparam int XGMII_PORT = 9;

  int sent_on_wire[int];

  initial begin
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
    u_h.tolerant_to_ps = u_h.now_ps();
    $display("loss window from %0d ps to %0d ps", u_h.tolerant_from_ps, u_h.tolerant_to_ps);
    u_h.wait_sent();

    // The ports carry traffic again
    traffic(6);
    u_h.wait_drained();
    for (int p = 0; p < N_LINE; p++)
    u_h.check_stream_invariant(p, sent_on_wire.exists(p) ? sent_on_wire[p] : 0);
    u_h.finish_test(N_LINE * 6);
  end

  task automatic traffic(int frames);
    for (int p = 0; p < N_LINE; p++)
      repeat (frames)
        u_h.send(p, make_frame(
                 u_h.station((p + 3) % N_LINE), u_h.station(p), u_h.random_length(), u_h.new_id()));
  endtask

  // Copies of each stream seen on the wire, good or not
  task automatic count_wire();
    tb_frame frame;
    forever begin
      u_h.egress_tap.get(frame);
      if (frame.port < N_LINE) begin
        int stream = (frame.port + N_LINE - 3) % N_LINE;
        sent_on_wire[stream] = sent_on_wire.exists(stream) ? sent_on_wire[stream] + 1 : 1;
      end
    end
  endtask
endmodule
