// Oversubscribed egress ports send back to back at the minimum gap, with preemption off and on.

if (1) begin : tb_top_egress_rate
  localparam int OUT_1G = 2;
  localparam int OUT_10G = 9;
  localparam int SOURCES_1G[2] = '{0, 1};  // into the 1G port
  localparam int SOURCES_10G[3] = '{8, 4, 5};  // into the 10G port
  localparam int EXPRESS_IN = 6;

  initial if (test_is("tb_top_egress_rate")) begin
    u_h.open_captures("tb_top_egress_rate");
    u_h.watchdog_cycles = 8_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    for (int p = 0; p < N_LINE; p++) u_h.fdb_static(1, u_h.station(p), mask_t'(1) << p);
    u_h.fdb_static(1, u_h.station(OUT_1G, 7), mask_t'(1) << OUT_1G);
    u_h.fdb_static(1, u_h.station(OUT_10G, 7), mask_t'(1) << OUT_10G);
    u_h.lane_map(OUT_1G, 8'h7F);
    u_h.lane_map(OUT_10G, 8'h7F);

    run_phase(1'b0);
    u_h.merge_enable(OUT_1G, 1'b0);
    u_h.merge_enable(OUT_10G, 1'b1);
    run_phase(1'b1);
    begin
      int fragments;
      int assembled;
      for (int k = 0; k < 2; k++) begin
        u_h.merge_counts(k == 0 ? OUT_1G : OUT_10G, fragments, assembled);
        if (assembled == 0)
          u_h.fail($sformatf("port %0d: no frame was preempted", k == 0 ? OUT_1G : OUT_10G));
      end
    end
    u_h.finish_test(100);
  end

  // Both egress ports get twice their line rate or more from full-speed
  // senders. While the senders run, their backlog never empties, so every
  // packet must follow the one before it at the minimum gap. With
  // preemption on, express frames cut the best-effort frames now and then.
  task automatic run_phase(bit preempt);
    longint from_ps;
    longint to_1g_ps;
    longint to_10g_ps;
    log_gaps[OUT_1G]  = 1'b1;
    log_gaps[OUT_10G] = 1'b1;
    gaps[OUT_1G].delete();
    gaps[OUT_10G].delete();
    from_ps = u_h.now_ps() + 20_000_000;
    foreach (SOURCES_1G[i])
      repeat (20)
      u_h.send(SOURCES_1G[i], make_frame(u_h.station(OUT_1G), u_h.station(SOURCES_1G[i]),
                                         u_h.random_length(), u_h.new_id()));
    foreach (SOURCES_10G[i])
      repeat (is_xgmii(SOURCES_10G[i]) ? 150 : 15)
      u_h.send(SOURCES_10G[i], make_frame(u_h.station(OUT_10G), u_h.station(SOURCES_10G[i]),
                                          u_h.random_length(), u_h.new_id()));
    fork
      if (preempt)
        for (int i = 0; i < 40; i++) begin
          #((2500 + $urandom_range(1000)) * 1ns);
          u_h.send(EXPRESS_IN, make_frame(u_h.station(i % 2 ? OUT_1G : OUT_10G, 7),
                                          u_h.station(EXPRESS_IN), 64, u_h.new_id(), 1'b1, 1, 7));
        end
      begin
        wait_sources(SOURCES_1G);
        to_1g_ps = u_h.now_ps();
      end
      begin
        wait_sources(SOURCES_10G);
        to_10g_ps = u_h.now_ps();
      end
    join
    u_h.wait_drained();
    log_gaps[OUT_1G]  = 1'b0;
    log_gaps[OUT_10G] = 1'b0;
    check_gaps(OUT_1G, preempt, from_ps, to_1g_ps);
    check_gaps(OUT_10G, preempt, from_ps, to_10g_ps);
  endtask

  // The backlog grows until the first sender is done
  task automatic wait_sources(int sources[]);
    bit busy;
    do begin
      #100ns;
      busy = 1'b1;
      foreach (sources[i]) busy &= to_line[sources[i]].num() != 0 || line_busy[sources[i]] != 0;
    end while (busy);
  endtask

  // GMII: exactly 12 idle cycles. XGMII: 9 to 15 bytes from the terminate
  // to the next start, 12 on average over the run.
  task automatic check_gaps(int port, bit preempt, longint from_ps, longint to_ps);
    int checked = 0;
    int total = 0;
    int worst = 0;
    // The 10G talker alone runs at the partner's clock, which may be slower
    // than ours, so the backlog is only sure once the 1G talkers add to it
    foreach (gaps[port][i]) begin
      int gap = gaps[port][i].gap_bytes;
      if (gaps[port][i].start_ps < from_ps) continue;
      if (gaps[port][i].start_ps > to_ps) break;
      checked++;
      total += gap;
      if (gap > worst) worst = gap;
      if (is_xgmii(port) ? (gap < 9 || gap > 15) : gap != 12)
        u_h.fail($sformatf("port %0d, preemption %0d: gap of %0d bytes ahead of the packet at %0d ps",
                           port, preempt, gap, gaps[port][i].start_ps));
    end
    $display("port %0d, preemption %0d: %0d packets back to back, mean gap %0.2f bytes, widest %0d",
             port, preempt, checked, real'(total) / real'(checked), worst);
    if (checked < 10) u_h.fail($sformatf("port %0d: only %0d gaps checked", port, checked));
    else if (is_xgmii(port) && real'(total) / real'(checked) > 12.0 + 3.0 / real'(checked))
      u_h.fail($sformatf("port %0d, preemption %0d: mean gap %0.2f bytes", port, preempt,
                         real'(total) / real'(checked)));
  endtask
end
