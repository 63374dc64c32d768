// Core reset in mid-traffic on every port, and an access in the first cycle after it.

if (1) begin : tb_top_reset_core
  longint reset_ps;

  initial if (test_is("tb_top_reset_core")) begin
    int ports[$];
    u_h.open_captures("tb_top_reset_core");
    u_h.watchdog_cycles = 4_000_000;
    u_h.check_sent = 1'b0;  // the reset clears the counters
    u_h.release_all_resets();
    program_tables();
    for (int p = 0; p < N_LINE; p++) ports.push_back(p);

    u_h.reg_write(GLOBAL_BASE + REG_SCRATCH, 32'h1234_5678);

    // Traffic on every port, then the reset in the middle of it
    for (int p = 0; p < N_LINE; p++) u_h.send_unicast(p, is_xgmii(p) ? 60 : 12, ports);
    #30us;
    u_h.open_tolerance(u_h.now_ps() - 40_000_000);
    reset_ps = u_h.now_ps();
    u_h.core_reset(40);

    // First cycle after the reset: the scratch register reads its reset
    // value, then takes a new one
    u_h.u_axil.expect_read(GLOBAL_BASE + REG_SCRATCH, 32'h0, '1, "first access");
    u_h.u_axil.write(GLOBAL_BASE + REG_SCRATCH, 32'hA5C3_0F96);
    u_h.u_axil.expect_read(GLOBAL_BASE + REG_SCRATCH, 32'hA5C3_0F96, '1, "second access");
    u_h.u_axil.expect_read(GLOBAL_BASE + REG_ID, ID_VALUE, '1, "identity");
    u_h.model.fdb_port.delete();
    u_h.port_cfg = '{default: PORT_CFG_RESET};
    program_tables();
    u_h.tolerant_to_ps = u_h.now_ps() + 2_000_000;

    // Traffic after the reset is delivered in full
    u_h.wait_sent();
    for (int p = 0; p < N_LINE; p++) u_h.send_unicast(p, 8, ports);
    u_h.wait_drained();
    // Frames that started while the core was not ready are counted by their
    // MAC, and so may be the one frame on the wire at the reset
    for (int p = 0; p < N_LINE; p++) begin
      longint counted;
      automatic int surely = 0;
      automatic int maybe = 0;
      foreach (u_h.scoreboard.decisions[id]) begin
        automatic tb_frame frame = u_h.scoreboard.decisions[id].frame;
        if (frame.port != p) continue;
        if (frame.sfd_ps >= reset_ps && frame.sfd_ps <= u_h.not_ready_seen_ps) surely++;
        else if (frame.end_ps >= reset_ps && frame.sfd_ps <= u_h.ready_seen_ps) maybe++;
      end
      u_h.port_drop_count(p, counted);
      $display("port %0d: %0d frames lost, %0d counted as not-ready drops (%0d to %0d expected)",
               p, u_h.scoreboard.lost(p), counted, surely, surely + maybe);
      if (counted < surely || counted > surely + maybe)
        u_h.fail($sformatf(
                 "port %0d counted %0d not-ready drops, expected %0d to %0d",
                 p,
                 counted,
                 surely,
                 surely + maybe
                 ));
    end
    u_h.finish_test(N_LINE * 8);
  end

  task automatic program_tables();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    for (int p = 0; p < N_LINE; p++) u_h.fdb_static(1, u_h.station(p), mask_t'(1) << p);
  endtask
end
