// Tx resets of all ten ports at once under line-rate traffic, late copies included, with the per-stream invariant exact afterwards.

if (1) begin : tb_top_reset_alltx
  `include "tb_gate_lists.svh"

  // Ports 1 and 9 admit against a path bound far below the worst case, so
  // that late copies and their records are in flight when the resets come
  localparam logic [31:0] SHORT_PATH = 32'h0040_0040;
  localparam logic [11:0] REG_EGR_PATH = 12'hA00;
  localparam logic [11:0] REG_EGR_LATE = 12'hA80;
  localparam int LATE_PORTS[2] = '{1, 9};

  int seen_on_wire[int];

  // Port p sends to partner_of(p), so that no egress is oversubscribed
  function automatic int partner_of(int port);
    if (port >= N_GMII) return (port == N_GMII) ? N_GMII + 1 : N_GMII;
    return (port + 3) % N_GMII;
  endfunction

  function automatic int source_of(int port);
    for (int p = 0; p < N_LINE; p++) if (partner_of(p) == port) return p;
    return -1;
  endfunction

  task automatic count_wire();
    tb_frame frame;
    forever begin
      u_h.egress_tap.get(frame);
      if (frame.port < N_LINE) begin
        int stream = source_of(frame.port);
        seen_on_wire[stream] = seen_on_wire.exists(stream) ? seen_on_wire[stream] + 1 : 1;
      end
    end
  endtask

  // Back-to-back frames for about the same time on every port
  task automatic line_rate(int microseconds);
    for (int p = 0; p < N_LINE; p++) begin
      int frames = is_xgmii(p) ? microseconds * 10 / 7 : microseconds / 7;
      repeat (frames)
        u_h.send(p, make_frame(u_h.station(partner_of(p)), u_h.station(p), u_h.random_length(),
                               u_h.new_id()));
    end
  endtask

  task automatic all_tx_resets(bit value);
    for (int p = 0; p < N_LINE; p++) u_h.port_tx_reset(p, value);
  endtask

  initial if (test_is("tb_top_reset_alltx")) begin
    int status;
    logic [31:0] late[N_LINE];
    u_h.open_captures("tb_top_reset_alltx");
    u_h.watchdog_cycles = 3_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    for (int p = 0; p < N_LINE; p++) begin
      u_h.fdb_static(1, u_h.station(p), mask_t'(1) << p);
      u_h.stream_add(p, u_h.station(partner_of(p)), 1, 1'b0, status);
      if (status != STATUS_OK) u_h.fail($sformatf("stream %0d refused", p));
    end

    // Gates that open 5/6 of every cycle on the late ports, long enough for
    // the longest frame
    foreach (LATE_PORTS[i]) begin
      automatic int port = LATE_PORTS[i];
      automatic gate_list list = new();
      list.cycle = is_xgmii(port) ? 6000 : 30_000;
      list.add(8'hFF, list.cycle * 5 / 6);
      list.add(8'h00, list.cycle / 6);
      list.base = 0;
      u_h.reg_write(EGRESS_BASE + REG_EGR_PATH + 12'(4 * port), SHORT_PATH);
      write_admin(port, list);
      u_h.reg_write(gate_reg(port, GATE_ADMIN_STATES), 32'hFF);
      u_h.reg_write(gate_reg(port, GATE_CONTROL), 32'd1);
      request_change(port, list);
    end
    #10us;

    u_h.egress_tap = new();
    fork
      count_wire();
    join_none

    // Resets of every tx side in the middle of line-rate traffic. The gated
    // ports are oversubscribed, so copies queued from the start of the
    // traffic may be lost in the reset.
    line_rate(200);
    u_h.open_tolerance(u_h.now_ps());
    #100us;
    all_tx_resets(1'b0);
    #3us;
    all_tx_resets(1'b1);
    #40us;
    u_h.tolerant_to_ps = u_h.now_ps();
    $display("loss window from %0d ps to %0d ps", u_h.tolerant_from_ps, u_h.tolerant_to_ps);
    u_h.wait_sent();

    // Every port carries traffic again
    line_rate(30);
    u_h.wait_drained();
    foreach (LATE_PORTS[i]) begin
      u_h.reg_read(EGRESS_BASE + REG_EGR_LATE + 12'(4 * LATE_PORTS[i]), late[LATE_PORTS[i]]);
      $display("port %0d: %0d copies returned late", LATE_PORTS[i], late[LATE_PORTS[i]]);
    end
    if (late[1] + late[9] == 0) u_h.fail("no copy returned late on the gated ports");
    for (int p = 0; p < N_LINE; p++)
      u_h.check_stream_invariant(p, seen_on_wire.exists(p) ? seen_on_wire[p] : 0);
    u_h.finish_test(N_LINE * 4);
  end
end
