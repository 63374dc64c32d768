// MAC merge verification with partners that answer late or never, and fragments with addFragSize above 0.

if (1) begin : tb_top_merge_verify
  localparam logic [11:0] REG_PORT_MM_VERIFY_TIME = 12'h028;
  localparam logic [11:0] REG_PORT_MM_VERIFY_LIMIT = 12'h02C;
  localparam int MM_VERIFY_INITIAL = 1;
  localparam int MM_VERIFY_VERIFYING = 2;
  localparam int MM_VERIFY_FAILED = 4;

  // Merge ports and how their partners answer verify
  localparam int N_MERGE = 4;
  localparam int PORT[N_MERGE] = '{2, 3, 9, 8};
  localparam string NAME[N_MERGE] = '{"second verify answered", "answer 200 us late",
                                      "never answered", "verify disabled"};
  localparam int UNANSWERED[N_MERGE] = '{1, 0, 0, 0};
  localparam int DELAY_NS[N_MERGE] = '{0, 200_000, 0, 0};
  localparam bit ANSWER[N_MERGE] = '{1, 1, 0, 1};
  localparam bit VERIFY[N_MERGE] = '{1, 1, 1, 0};
  localparam int LIMIT[N_MERGE] = '{3, 3, 1, 3};
  localparam int ADD_FRAG[N_MERGE] = '{0, 1, 0, 2};
  localparam int FINAL_STATUS[N_MERGE] = '{MM_VERIFY_SUCCEEDED, MM_VERIFY_SUCCEEDED,
                                           MM_VERIFY_FAILED, MM_VERIFY_DISABLED};
  localparam int VERIFIES[N_MERGE] = '{2, 1, 1, 0};
  localparam longint VERIFY_TIME_NS = 1_000_000;  // MM_VERIFY_TIME of 1 ms

  // Talkers into each merge port: best effort that leaves preemptable, and
  // express frames in class 7
  localparam int BULK_FROM[N_MERGE] = '{0, 1, 4, 5};
  localparam int EXPRESS_FROM[N_MERGE] = '{6, 7, 8, 9};

  // Traffic runs while verification is under way, after the late respond,
  // and after the retry and the failure
  localparam int N_PHASES = 3;
  localparam longint PHASE_FROM_NS[N_PHASES] = '{0, 230_000, 1_010_000};
  localparam longint PHASE_TO_NS[N_PHASES] = '{60_000, 290_000, 1_090_000};
  localparam longint RUN_NS = 1_100_000;

  int verify_status[N_MERGE];
  bit active[N_MERGE];
  longint verifies_at_ns[N_MERGE][$];
  longint changed_ns[N_MERGE][$];  // times the verify status was seen to change
  int status_seen[N_MERGE][$];
  int smd_s_before_active[N_MERGE];  // frames behind an SMD-S while status was not active
  longint start_ns;
  bit running = 1'b1;

  initial if (test_is("tb_top_merge_verify")) begin
    u_h.open_captures("tb_top_merge_verify");
    u_h.watchdog_cycles = 2_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    configure();

    start_ns = longint'($realtime);
    fork
      for (int m = 0; m < N_MERGE; m++) begin
        automatic int k = m;
        fork
          watch_status(k);
          watch_verifies(k);
          bulk(k);
          express(k);
        join_none
      end
    join_none
    #(RUN_NS * 1ns);
    u_h.wait_drained();
    running = 1'b0;
    u_h.wait_cycles(2000);

    for (int m = 0; m < N_MERGE; m++) check_port(m);
    u_h.finish_test(100);
  end

  function automatic logic [47:0] express_station(int m);
    return u_h.station(PORT[m], 8'h70);
  endfunction

  function automatic logic [47:0] bulk_station(int m);
    return u_h.station(PORT[m], 8'h71);
  endfunction

  // Merge settings, one stream per talker, and the partners' answers
  task automatic configure();
    int status;
    for (int m = 0; m < N_MERGE; m++) begin
      int p = PORT[m];
      u_h.fdb_static(1, express_station(m), mask_t'(1) << p);
      u_h.fdb_static(1, bulk_station(m), mask_t'(1) << p);
      u_h.stream_add(2 * m, express_station(m), 1, 1'b0, status);
      u_h.stream_add(2 * m + 1, bulk_station(m), 1, 1'b0, status);
      u_h.lane_map(p, 8'h7F);
      u_h.reg_write(port_base(p) + REG_PORT_MM_VERIFY_TIME, 32'(VERIFY_TIME_NS / 1_000_000));
      u_h.reg_write(port_base(p) + REG_PORT_MM_VERIFY_LIMIT, 32'(LIMIT[m]));
      partner_merge[p].add_frag_size = ADD_FRAG[m];
    end
    u_h.g_gmii[PORT[0]].u_partner.verifies_unanswered = UNANSWERED[0];
    u_h.g_gmii[PORT[1]].u_partner.respond_delay_ns = DELAY_NS[1];
    u_h.g_xgmii[PORT[2]-N_GMII].u_partner.answer_verify = ANSWER[2];
    for (int m = 0; m < N_MERGE; m++)
      u_h.reg_write(port_base(PORT[m]) + REG_PORT_MM_CONTROL,
                    32'(1 | (VERIFY[m] ? 0 : 2) | (ADD_FRAG[m] << 2)));
  endtask

  // Verify status as software sees it, and the framing of what the partner
  // receives while preemption is off
  task automatic watch_status(int m);
    logic [31:0] value;
    int last = -1;
    while (running) begin
      int frames_s = partner_merge[PORT[m]].preempted_frames +
          partner_merge[PORT[m]].whole_preemptable;
      u_h.reg_read(port_base(PORT[m]) + REG_PORT_MM_STATUS, value);
      if (int'(value[2:0]) != last) begin
        last = int'(value[2:0]);
        changed_ns[m].push_back(longint'($realtime));
        status_seen[m].push_back(last);
      end
      if (!value[3]) smd_s_before_active[m] = frames_s;
      if (value[3] && !active[m]) $display("port %0d (%s): active at %0d ns", PORT[m], NAME[m],
                                           longint'($realtime));
      if (value[3] && int'(value[2:0]) != FINAL_STATUS[m])
        u_h.fail($sformatf("port %0d: active with verify status %0d", PORT[m], value[2:0]));
      active[m] = value[3];
      verify_status[m] = int'(value[2:0]);
      u_h.wait_cycles(360);
    end
  endtask

  // Polled every nanosecond rather than waited on, because Verilator
  // evaluates such a wait from time 0, before the partner registers its
  // receiver, and shares the wait among the forked watchers
  task automatic watch_verifies(int m);
    int seen = 0;
    forever begin
      #1ns;
      if (partner_merge[PORT[m]].verifies != seen) begin
        seen = partner_merge[PORT[m]].verifies;
        verifies_at_ns[m].push_back(longint'($realtime));
      end
    end
  endtask

  function automatic longint run_ns();
    return longint'($realtime) - start_ns;
  endfunction

  // Long best-effort frames at about half the line rate
  task automatic bulk(int m);
    longint byte_ps = is_xgmii(BULK_FROM[m]) ? 800 : 8000;
    for (int phase = 0; phase < N_PHASES; phase++) begin
      #((PHASE_FROM_NS[phase] - run_ns()) * 1ns);
      while (run_ns() < PHASE_TO_NS[phase]) begin
        int length = int'($urandom_range(1514, 300));
        tb_frame frame = make_frame(bulk_station(m), u_h.station(BULK_FROM[m]), length,
                                    u_h.new_id());
        u_h.send(BULK_FROM[m], frame);
        #(2 * (length + 24) * byte_ps * 1ps);
      end
    end
  endtask

  // Short PCP 7 frames at random times
  task automatic express(int m);
    longint byte_ps = is_xgmii(EXPRESS_FROM[m]) ? 800 : 8000;
    for (int phase = 0; phase < N_PHASES; phase++) begin
      #((PHASE_FROM_NS[phase] - run_ns()) * 1ns);
      while (run_ns() < PHASE_TO_NS[phase]) begin
        tb_frame frame = make_frame(express_station(m), u_h.station(EXPRESS_FROM[m], 1),
                                    int'($urandom_range(128, 64)), u_h.new_id(), 1'b1, 12'd1,
                                    3'd7);
        longint gap_bytes;
        u_h.send(EXPRESS_FROM[m], frame);

        // A cast call inside a delay stops Verilator, so the gap is drawn first
        gap_bytes = longint'($urandom_range(1500, 300));
        #(gap_bytes * byte_ps * 1ps);
      end
    end
  endtask

  task automatic check_port(int m);
    int p = PORT[m];
    int fragments;
    int assembled;
    string seen = "";
    foreach (status_seen[m][i]) seen = {seen, $sformatf(" %0d@%0dns", status_seen[m][i], changed_ns[m][i])};
    $display("port %0d (%s): verify status%s; verify mPackets at%s", p, NAME[m], seen,
             times(verifies_at_ns[m]));

    // Final status and the verify mPackets sent
    if (verify_status[m] != FINAL_STATUS[m])
      u_h.fail($sformatf("port %0d (%s): verify status %0d at the end, expected %0d", p, NAME[m],
                         verify_status[m], FINAL_STATUS[m]));
    if (active[m] != (FINAL_STATUS[m] != MM_VERIFY_FAILED))
      u_h.fail($sformatf("port %0d (%s): active %0d at the end", p, NAME[m], active[m]));
    if (partner_merge[p].verifies != VERIFIES[m])
      u_h.fail($sformatf("port %0d (%s): %0d verify mPackets, expected %0d", p, NAME[m],
                         partner_merge[p].verifies, VERIFIES[m]));

    // Status order: initial or verifying first, then the final status only
    foreach (status_seen[m][i]) begin
      bit last = i == status_seen[m].size() - 1;
      if (!last && !(status_seen[m][i] inside {MM_VERIFY_INITIAL, MM_VERIFY_VERIFYING}))
        u_h.fail($sformatf("port %0d (%s): status %0d before the end of verification", p,
                           NAME[m], status_seen[m][i]));
      if (last && status_seen[m][i] != FINAL_STATUS[m])
        u_h.fail($sformatf("port %0d (%s): last status change to %0d", p, NAME[m],
                           status_seen[m][i]));
    end

    // The retry and the failure come one verify time after a verify started
    // on the wire, and a late respond ends verification when it arrives
    if (VERIFY[m] && verifies_at_ns[m].size() > 0) begin
      longint first_ns = verifies_at_ns[m][0];
      longint final_ns = changed_ns[m][changed_ns[m].size()-1];
      longint wire_ns = is_xgmii(p) ? 100 : 600;  // verify mPacket on the wire
      longint after_ns = final_ns - first_ns;
      longint low_ns;
      longint high_ns;
      if (VERIFIES[m] > 1 && verifies_at_ns[m].size() > 1) begin
        longint retry_ns = verifies_at_ns[m][1] - first_ns;
        if (retry_ns < VERIFY_TIME_NS - wire_ns || retry_ns > VERIFY_TIME_NS + 20_000)
          u_h.fail($sformatf("port %0d: second verify %0d ns after the first", p, retry_ns));
      end
      low_ns = (VERIFIES[m] - 1) * VERIFY_TIME_NS + DELAY_NS[m];
      if (FINAL_STATUS[m] == MM_VERIFY_FAILED) low_ns = LIMIT[m] * VERIFY_TIME_NS - wire_ns;
      high_ns = low_ns + 25_000;
      if (after_ns < low_ns || after_ns > high_ns)
        u_h.fail($sformatf("port %0d (%s): final status seen %0d ns after the first verify, expected %0d to %0d",
                           p, NAME[m], after_ns, low_ns, high_ns));
    end

    // Nothing is fragmented before preemption is active, and a port whose
    // verification failed sends every frame behind an SFD
    if (smd_s_before_active[m] != 0)
      u_h.fail($sformatf("port %0d (%s): %0d frames behind an SMD-S before preemption was active",
                         p, NAME[m], smd_s_before_active[m]));
    u_h.merge_counts(p, fragments, assembled);
    if (FINAL_STATUS[m] == MM_VERIFY_FAILED) begin
      if (partner_merge[p].preempted_frames + partner_merge[p].whole_preemptable != 0)
        u_h.fail($sformatf("port %0d: SMD-S frames after a failed verification", p));
    end else if (assembled == 0)
      u_h.fail($sformatf("port %0d (%s): no frame was preempted", p, NAME[m]));
    $display("port %0d (%s): %0d preempted frames, %0d fragments, %0d whole preemptable, %0d express, addFragSize %0d",
             p, NAME[m], assembled, fragments, partner_merge[p].whole_preemptable,
             partner_merge[p].express_frames, ADD_FRAG[m]);
  endtask

  function automatic string times(longint at[$]);
    string text = "";
    foreach (at[i]) text = {text, $sformatf(" %0d ns", at[i])};
    return text;
  endfunction
end
