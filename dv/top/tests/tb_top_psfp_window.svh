// Frames of a gated stream next to the edges of its stream gate windows, idle and under load, checked on the wire and in the egress queues.

if (1) begin : tb_top_psfp_window
  localparam logic [19:0] PSFP_BASE = 20'h0_9000;
  localparam logic [19:0] GATE_BASE = 20'h0_7000;
  localparam logic [11:0] REG_EGR_QUEUE_LENGTH = 12'h200;
  localparam int TABLE_FILTER = 8'h18;
  localparam int TABLE_GATE = 8'h1A;
  localparam int DROP_STREAM_GATE = 4;

  localparam int VID = 10;
  localparam int HANDLE = 20;
  localparam int GATE = 7;
  localparam int FROM = 3;
  localparam int TO = 6;
  localparam int LOAD_VID = 20;
  localparam mask_t LOAD_MEMBERS = {1'b0, {N_LINE{1'b1}}} & ~(mask_t'(1) << FROM) &
      ~(mask_t'(1) << TO);

  // Stream gate list: open with IPV 4, open with IPV 2, closed, 20 us each,
  // which is the shortest interval for which the judgement does not depend
  // on the wait for commit
  localparam int ENTRIES = 3;
  localparam int ENTRY_NS = 20_000;
  localparam int CYCLE_NS = ENTRIES * ENTRY_NS;
  localparam bit OPEN[ENTRIES] = '{1, 1, 0};
  localparam int IPV[ENTRIES] = '{4, 2, 0};

  // The egress port holds classes 2 and 4 behind closed gates, so that the
  // queue a frame joins shows the internal priority it was given
  localparam logic [7:0] HELD_CLASSES = 8'h14;

  localparam int LONG = 1500;  // 12,032 ns from the SFD to the end of the FCS
  localparam int SHORT = 200;
  localparam longint PLACE_NS = 30;  // largest miss of an SFD target
  localparam longint COMMIT_NS = 5_000;  // from the last byte to the enqueue, with room

  typedef struct {
    string name;
    int entry_from;  // entry boundary the target is taken from (3: the next cycle start)
    longint offset_ns;  // SFD target relative to that boundary
    int length;
  } edge_case_t;

  // Per cycle of the gate, cases placed so that none overlaps the next on
  // the wire. LONG frames end 12,032 ns after their SFD.
  localparam int N_CASES = 7;
  edge_case_t cases[N_CASES] = '{
      '{"SFD in the IPV 4 entry, end in the IPV 2 entry", 1, -6_000, LONG},
      '{"end 150 ns inside the window", 2, -12_032 - 150, LONG},
      '{"SFD 40 ns before the window opens", 3, -40, SHORT},
      '{"SFD 40 ns after the IPV 2 entry starts", 1, 40, SHORT},
      '{"SFD inside, end 150 ns past the close", 2, -12_032 + 150, LONG},
      '{"SFD 40 ns past the close", 2, 40, SHORT},
      '{"SFD 40 ns after the window opens", 3, 40, SHORT}
  };
  localparam int N_PLANS = 3;
  localparam int PLANS[N_PLANS][3] = '{'{0, 1, 2}, '{3, 4, -1}, '{5, 6, -1}};
  int checks_open;
  longint worst_enqueue_ns[2] = '{-1, -1};

  longint origin_ns;
  int queue_seen[8];  // last QUEUE_LENGTH read for the held classes of the egress port
  int outcome[N_CASES][2];  // -1 dropped, else the class, per load
  bit placed[N_CASES][2];

  typedef struct {
    bit open;
    int ipv;
  } gate_t;

  function automatic gate_t state_at(longint t_ns);
    gate_t state;
    longint position = (t_ns - origin_ns) % CYCLE_NS;
    int entry;
    if (position < 0) position += CYCLE_NS;
    entry = int'(position / ENTRY_NS);
    state.open = OPEN[entry];
    state.ipv = IPV[entry];
    return state;
  endfunction

  function automatic logic [19:0] gate_reg(int offset);
    return PSFP_BASE + 20'h100 + 20'(GATE) * 20'h40 + 20'(offset);
  endfunction

  function automatic logic [19:0] port_gate_reg(int offset);
    return GATE_BASE + 20'(TO) * 20'h100 + 20'(offset);
  endfunction

  function automatic longint now_ns();
    return u_h.ptp.ns_at(core_cycles);
  endfunction

  // SETUP
  task automatic setup();
    int status;
    int index;
    entry_t data = '0;
    logic [31:0] word_ns;
    logic [31:0] word_sec;
    u_h.vlan_set(VID, {1'b0, {N_LINE{1'b1}}}, '0);
    u_h.vlan_set(LOAD_VID, LOAD_MEMBERS, '0);
    u_h.fdb_static(VID, u_h.station(TO, 8'h60), mask_t'(1) << TO);
    for (int p = 0; p < N_LINE; p++) u_h.fdb_static(1, u_h.station(p), mask_t'(1) << p);
    u_h.stream_add(HANDLE, u_h.station(TO, 8'h60), VID, 1'b0, status);
    if (status != STATUS_OK) u_h.fail($sformatf("stream %0d refused (%0d)", HANDLE, status));
    data[31] = 1'b1;
    data[39:32] = 8'(GATE);
    u_h.table_expect_ok(TABLE_FILTER, OP_WRITE, HANDLE, data, index);

    u_h.reg_write(port_gate_reg('h04), 32'(8'hFF & ~HELD_CLASSES));
    u_h.reg_write(port_gate_reg('h00), 32'd1);

    for (int e = 0; e < ENTRIES; e++) begin
      data = '0;
      data[0] = OPEN[e];
      data[1] = OPEN[e];
      data[6:4] = 3'(IPV[e]);
      data[63:32] = 32'(ENTRY_NS);
      u_h.table_expect_ok(TABLE_GATE, OP_WRITE, GATE * 32 + e, data, index);
    end
    u_h.reg_write(gate_reg('h00), 32'(1 | (ENTRIES << 16)));
    u_h.reg_write(gate_reg('h04), 32'(CYCLE_NS));
    u_h.reg_write(gate_reg('h08), 32'd0);
    u_h.reg_write(gate_reg('h0C), 32'd0);
    u_h.reg_write(gate_reg('h10), 32'd0);
    u_h.reg_write(gate_reg('h14), 32'd0);
    u_h.reg_write(gate_reg('h18), 32'd1);
    u_h.wait_cycles(310);
    u_h.reg_read(gate_reg('h20), word_ns);
    u_h.reg_read(gate_reg('h24), word_sec);
    origin_ns = longint'(word_sec) * 1_000_000_000 + longint'(word_ns[29:0]);
    if (origin_ns % CYCLE_NS != 0)
      u_h.fail($sformatf("stream gate %0d: change at %0d ns, off its cycle grid", GATE, origin_ns));
    while (now_ns() < origin_ns + 100) u_h.wait_cycles(16);
    $display("stream gate %0d: list from %0d ns", GATE, origin_ns);
  endtask

  // LOAD
  // Short broadcast frames in a VLAN of every port but the two of the
  // stream, from each of its ports and ending about when the edge frame
  // ends, so that its write slot, commit and enqueue wait behind theirs.
  // Each takes seven copies. The 1G members cannot drain them all, so a load
  // copy may be lost for congestion, and the scoreboard lets it go.
  task automatic load_burst(longint until_ns);
    while (now_ns() < until_ns - 3_000) u_h.wait_cycles(4);
    for (int p = 0; p < N_LINE; p++) begin
      if (!LOAD_MEMBERS[p]) continue;
      repeat (is_xgmii(p) ? 45 : 4) begin
        tb_frame frame = make_frame(48'hFFFF_FFFF_FFFF, u_h.station(p), 60, u_h.new_id(), 1'b1,
                                    12'(LOAD_VID), 3'd0);
        u_h.scoreboard.tolerant[frame.id] = 1'b1;
        u_h.send(p, frame);
      end
    end
  endtask

  // ONE EDGE FRAME
  // The check runs beside the next frame, which may be due before the
  // enqueue of this one
  task automatic edge_frame(int k, bit load, longint cycle_start);
    longint target = cycle_start + longint'(cases[k].entry_from) * ENTRY_NS + cases[k].offset_ns;
    tb_frame frame;
    if (load)
      fork
        load_burst(target + longint'(cases[k].length + 4) * 8);
      join_none

    // The SFD timestamp point follows the hand-over by about 76 ns
    while (now_ns() < target - 76) u_h.wait_cycles(1);
    frame = make_frame(u_h.station(TO, 8'h60), u_h.station(FROM, 1), cases[k].length,
                       u_h.new_id(), 1'b1, 12'(VID), 3'd7);
    u_h.send(FROM, frame);
    checks_open++;
    fork
      check_frame(k, load, frame, target, cycle_start);
    join_none
  endtask

  task automatic check_frame(int k, bit load, tb_frame frame, longint target,
                             longint cycle_start);
    longint sfd_ns;
    longint end_ns;
    tb_decision decision;
    gate_t want;
    int seen_class;
    longint enqueue_ns;
    logic [31:0] value;
    for (int i = 0; i < 100_000 && !u_h.scoreboard.decisions.exists(frame.id); i++)
      u_h.wait_cycles(4);
    if (!u_h.scoreboard.decisions.exists(frame.id)) begin
      u_h.fail($sformatf("case %0d: frame %0d never ended on the wire", k, frame.id));
      checks_open--;
      return;
    end
    decision = u_h.scoreboard.decisions[frame.id];
    sfd_ns = u_h.ptp.ns_at(frame.sfd_cycle) + longint'(frame.sfd_extra_ns);
    end_ns = sfd_ns + (frame.end_ps - frame.sfd_ps) / 1000;
    placed[k][load] = sfd_ns >= target - PLACE_NS && sfd_ns <= target + PLACE_NS;
    if (!placed[k][load])
      u_h.fail($sformatf("case %0d: SFD at %0d ns, target %0d ns", k, sfd_ns, target));

    // Expected outcome from the gate state at the SFD
    want = state_at(sfd_ns);
    if (!want.open) begin
      foreach (decision.copies[p]) u_h.scoreboard.expected[p].delete(frame.id);
      u_h.model.drop_decided(decision, DROP_STREAM_GATE);
    end else decision.tclass = want.ipv;

    // Time from the last byte to the enqueue, polled on the expected queue
    enqueue_ns = -1;
    if (want.open)
      while (now_ns() < end_ns + COMMIT_NS && enqueue_ns < 0) begin
        u_h.reg_read(EGRESS_BASE + REG_EGR_QUEUE_LENGTH + 12'(4 * (8 * TO + want.ipv)), value);
        if (int'(value) != queue_seen[want.ipv]) enqueue_ns = now_ns() - end_ns;
      end
    if (enqueue_ns > worst_enqueue_ns[load]) worst_enqueue_ns[load] = enqueue_ns;

    // Seen outcome from the held queues of the egress port
    while (now_ns() < end_ns + COMMIT_NS) u_h.wait_cycles(16);
    seen_class = -1;
    for (int c = 0; c < 8; c++) begin
      if (!HELD_CLASSES[c]) continue;
      u_h.reg_read(EGRESS_BASE + REG_EGR_QUEUE_LENGTH + 12'(4 * (8 * TO + c)), value);
      if (int'(value) == queue_seen[c] + 1) seen_class = c;
      else if (int'(value) != queue_seen[c])
        u_h.fail($sformatf("case %0d: queue of class %0d went from %0d to %0d", k, c,
                           queue_seen[c], value));
      queue_seen[c] = int'(value);
    end
    outcome[k][load] = seen_class;
    $display("case %0d %0s (%0s): SFD %0d ns after the cycle start, end %0d ns, gate at the SFD %0s IPV %0d, seen %0s, enqueue seen %0d ns after the end",
             k, cases[k].name, load ? "under load" : "idle", sfd_ns - cycle_start,
             end_ns - cycle_start, want.open ? "open" : "closed", want.ipv,
             seen_class < 0 ? "no copy queued" : $sformatf("class %0d", seen_class), enqueue_ns);
    if (seen_class != (want.open ? want.ipv : -1))
      u_h.fail($sformatf("case %0d (%0s, %0s): frame %0d expected %0s, seen %0s", k,
                         cases[k].name, load ? "under load" : "idle", frame.id,
                         want.open ? $sformatf("in class %0d", want.ipv) : "dropped",
                         seen_class < 0 ? "no copy queued" : $sformatf("in class %0d", seen_class)));
    checks_open--;
  endtask

  initial if (test_is("tb_top_psfp_window")) begin
    u_h.open_captures("tb_top_psfp_window");
    u_h.watchdog_cycles = 3_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    setup();

    for (int load = 0; load < 2; load++)
      for (int i = 0; i < N_PLANS; i++) begin
        automatic longint now = now_ns();
        automatic longint cycle_start = now - ((now - origin_ns) % CYCLE_NS) + CYCLE_NS;
        for (int j = 0; j < 3; j++) if (PLANS[i][j] >= 0) edge_frame(PLANS[i][j], load, cycle_start);
        wait (checks_open == 0);
      end

    $display("latest enqueue after the last byte: %0d ns idle, %0d ns under load",
             worst_enqueue_ns[0], worst_enqueue_ns[1]);

    // Same outcome idle and under load
    for (int k = 0; k < N_CASES; k++)
      if (outcome[k][0] != outcome[k][1])
        u_h.fail($sformatf("case %0d (%0s): %0d idle, %0d under load", k, cases[k].name,
                           outcome[k][0], outcome[k][1]));

    // The held copies leave, and the stream's counters follow the model
    u_h.reg_write(port_gate_reg('h04), 32'hFF);
    u_h.wait_drained();
    u_h.check_stream(HANDLE);
    u_h.finish_test(10);
  end
end
