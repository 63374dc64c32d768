// gPTP and LLDP trapped to the host with their metadata; other link-local frames filtered.

module tb_top_trap;
  timeunit 1ns; timeprecision 1ps;
  import tb_top_pkg::*;

  tb_harness u_h ();

  initial begin
    tb_frame gptp[$];
    tb_frame lldp[$];
    tb_frame link_local[$];
    u_h.open_captures("tb_top_trap");
    u_h.watchdog_cycles = 2_000_000;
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

    // Each capture from every line port in turn
    for (int p = 0; p < N_LINE; p++) begin
      foreach (gptp[i]) send_copy(p, gptp[i]);
      foreach (lldp[i]) send_copy(p, lldp[i]);
      foreach (link_local[i]) send_copy(p, link_local[i]);
    end
    u_h.wait_drained();
    for (int p = 0; p < N_LINE; p++) begin
      u_h.check_port_drops(p, DROP_FILTER, link_local.size());
      if (u_h.egress_seen[p] != 0)
        u_h.fail($sformatf("%0d frames left port %0d", u_h.egress_seen[p], p));
    end
    if (u_h.egress_seen[HOST_PORT] != N_LINE * (gptp.size() + lldp.size()))
      u_h.fail($sformatf("host got %0d frames", u_h.egress_seen[HOST_PORT]));
    $display("worst ingress timestamp error: GMII %0.2f ns, XGMII %0.2f ns",
             u_h.worst_ts_error_ns[0], u_h.worst_ts_error_ns[N_GMII]);
    u_h.finish_test(N_LINE * (gptp.size() + lldp.size()));
  end

  task automatic send_copy(int port, tb_frame frame);
    tb_frame copy = frame.clone();
    copy.stamp_trailer(u_h.new_id());
    u_h.send(port, copy);
  endtask
endmodule
