// Host Sync and Pdelay_Resp with timestamp tags to every line port: the FIFO returns port, tag and wire time.

if (1) begin : tb_top_tsfifo
  initial if (test_is("tb_top_tsfifo")) begin
    tb_frame gptp[$];
    tb_frame sent[int];  // by tag
    int tags_seen;
    u_h.open_captures("tb_top_tsfifo");
    u_h.watchdog_cycles = 2_000_000;
    if (read_pcapng("dv/tests/cases/gptp.pcapng", gptp) < 5) $fatal(1, "stimulus capture missing");
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.egress_tap = new();

    // Sync (first) and Pdelay_Resp (fourth) of the capture, one per port each
    for (int p = 0; p < N_LINE; p++) begin
      foreach (gptp[i]) begin
        automatic tb_host_meta meta = new();
        tb_frame frame;
        if (i != 0 && i != 3) continue;
        frame = gptp[i].clone();
        frame.stamp_trailer(u_h.new_id());
        meta.use_mask = 1'b1;
        meta.mask = mask_t'(1) << p;
        meta.ts_req = 1'b1;
        meta.ts_tag = 8'(2 * p + (i == 3));
        sent[meta.ts_tag] = frame;
        u_h.send_host(frame, meta);
      end
    end
    u_h.wait_drained();

    // Wire times of the copies, from the captures
    while (u_h.egress_tap.num() > 0) begin
      tb_frame frame;
      void'(u_h.egress_tap.try_get(frame));
      foreach (sent[tag])
      if (sent[tag].id == frame.trailer_id()) begin
        sent[tag].sfd_cycle = frame.sfd_cycle;
        sent[tag].sfd_extra_ns = frame.sfd_extra_ns;
      end
    end

    // Every tag comes back once with its port and time
    forever begin
      int port;
      int tag;
      longint ns;
      bit valid;
      bit egress;
      bit host_tagged;
      u_h.tsfifo_pop(valid, egress, host_tagged, port, tag, ns);
      if (!valid) break;
      tags_seen++;
      if (!egress || !host_tagged)
        u_h.fail($sformatf("FIFO entry egress %0d tagged %0d, expected both", egress, host_tagged));
      if (!sent.exists(tag)) begin
        u_h.fail($sformatf("FIFO returned unknown tag %0d", tag));
        continue;
      end
      if (port != tag / 2) u_h.fail($sformatf("tag %0d returned with port %0d", tag, port));
      u_h.check_time("egress timestamp", tag / 2, ns, sent[tag].sfd_cycle, sent[tag].sfd_extra_ns);
      sent.delete(tag);
    end
    if (sent.num() != 0) u_h.fail($sformatf("%0d tags never returned", sent.num()));
    if (u_h.egress_seen[HOST_PORT] != 0) u_h.fail("a tagged frame came back to the host");
    $display("tags returned %0d, worst egress timestamp error GMII %0.2f ns XGMII %0.2f ns",
             tags_seen, u_h.worst_gmii_error(), u_h.worst_xgmii_error());
    u_h.finish_test(2 * N_LINE);
  end
end
