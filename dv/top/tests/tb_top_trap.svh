// gPTP and LLDP trapped to the host with their metadata; other link-local frames filtered, then one trapped.

if (1) begin : tb_top_trap
  localparam logic [15:0] TRAP_MASK = 16'h0008;  // 01-80-C2-00-00-03 only

  initial if (test_is("tb_top_trap")) begin
    tb_frame gptp[$];
    tb_frame lldp[$];
    tb_frame link_local[$];
    int trapped;
    u_h.open_captures("tb_top_trap");
    u_h.watchdog_cycles = 3_000_000;
    if (read_pcapng(
            "dv/tests/cases/gptp.pcapng", gptp
        ) < 1 || read_pcapng(
            "dv/tests/cases/lldp.pcapng", lldp
        ) < 1 || read_pcapng(
            "dv/tests/cases/link_local.pcapng", link_local
        ) < 1)
      $fatal(1, "stimulus captures missing");
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.vlan_set(1, '1, '1);

    // Each capture from every line port in turn, with the link-local trap off
    for (int p = 0; p < N_LINE; p++) begin
      foreach (gptp[i]) send_copy(p, gptp[i]);
      foreach (lldp[i]) send_copy(p, lldp[i]);
      foreach (link_local[i]) send_copy(p, link_local[i]);
    end
    u_h.wait_drained();

    // Link-local frames again with one address trapped to the host
    u_h.model.link_local_trap = TRAP_MASK;
    u_h.reg_write(FWD_BASE + REG_FWD_LINK_LOCAL_TRAP, 32'(TRAP_MASK));
    trapped = 0;
    foreach (link_local[i]) trapped += TRAP_MASK[link_local[i].dst_mac() & 48'hF];
    if (trapped == 0 || trapped == link_local.size())
      $fatal(1, "link-local capture holds no trapped and filtered mix");
    for (int p = 0; p < N_LINE; p++) foreach (link_local[i]) send_copy(p, link_local[i]);
    u_h.wait_drained();

    for (int p = 0; p < N_LINE; p++) begin
      u_h.check_port_drops(p, DROP_FILTER, 2 * link_local.size() - trapped);
      if (u_h.egress_seen[p] != 0)
        u_h.fail($sformatf("%0d frames left port %0d", u_h.egress_seen[p], p));
    end
    if (u_h.egress_seen[HOST_PORT] != N_LINE * (gptp.size() + lldp.size() + trapped))
      u_h.fail($sformatf("host got %0d frames", u_h.egress_seen[HOST_PORT]));
    $display("worst ingress timestamp error: GMII %0.2f ns, XGMII %0.2f ns",
             u_h.worst_ts_error_ns[0], u_h.worst_ts_error_ns[N_GMII]);
    u_h.finish_test(N_LINE * (gptp.size() + lldp.size() + trapped));
  end

  task automatic send_copy(int port, tb_frame frame);
    tb_frame copy = frame.clone();
    copy.stamp_trailer(u_h.new_id());
    u_h.send(port, copy);
  endtask
end
