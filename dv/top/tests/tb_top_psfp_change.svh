// A stream gate whose list changes and whose time is stepped while its stream is policed.

if (1) begin : tb_top_psfp_change
  import tb_psfp_probe_pkg::*;

`include "tb_psfp_requests.svh"

  localparam int VID = 10;
  localparam int GATE = 3;
  localparam int N_STREAMS = 2;
  localparam int HANDLE[N_STREAMS] = '{40, 41};
  localparam int FROM[N_STREAMS] = '{9, 2};
  localparam int TO[N_STREAMS] = '{6, 7};

  // Lists: the first runs from a base time of 0, the second replaces it at
  // the next boundary of its own cycle
  localparam int N_LISTS = 2;
  localparam int MAX_ENTRIES = 4;
  localparam int LENGTH[N_LISTS] = '{4, 3};
  localparam int CYCLE_NS[N_LISTS] = '{12_000, 8_000};
  localparam bit OPEN[N_LISTS][MAX_ENTRIES] = '{'{1, 0, 1, 0}, '{0, 1, 1, 0}};
  localparam bit IPV_VALID[N_LISTS][MAX_ENTRIES] = '{'{0, 0, 1, 0}, '{0, 0, 1, 0}};
  localparam int IPV[N_LISTS][MAX_ENTRIES] = '{'{0, 0, 2, 0}, '{0, 0, 1, 0}};
  localparam int ENTRY_NS[N_LISTS][MAX_ENTRIES] = '{'{3000, 2000, 3000, 4000}, '{1500, 2500, 4000, 0}};

  localparam longint EDGE_NS = 12;  // a check this close to an entry start may see either entry
  localparam longint STAMP_NS = 10;  // an SFD this close to a change may be stamped on either side
  localparam longint STEP_QUICK_NS = 128;  // a change this soon after a step point may land late
  localparam longint STEP_LATE_NS = 112;  // by up to the refills of every gate, 39 cycles
  localparam longint STEP_NS[2] = '{7_777, -23_459};
  localparam longint PHASE_NS = 40_000;

  // A second gate whose entries last the shortest stream gate interval, for
  // frames whose SFD or end falls next to a window edge
  localparam int EDGE_GATE = 4;
  localparam int EDGE_HANDLE = 42;
  localparam int EDGE_FROM = 3;
  localparam int EDGE_TO = 5;
  localparam int EDGE_CYCLE_NS = 40_000;  // open with IPV 4 for 20 us, then closed
  localparam int EDGE_OPEN_NS = 20_000;
  localparam int EDGE_IPV = 4;
  localparam int EDGE_LONG = 1500;  // 12,032 ns from SFD to the end of its FCS
  localparam int EDGE_CASES = 6;

  // GATE MODEL
  longint origin_ns[N_LISTS];  // -1 until the list runs
  longint change_ns = -1;
  longint edge_origin_ns = -1;

  typedef struct {
    bit open;
    bit ipv_valid;
    int ipv;
  } gate_t;

  // State of the gate at PTP time t. Steps only go to times after the
  // change, so the list follows from t alone.
  function automatic gate_t state_at(longint t_ns, bit edge_gate = 1'b0);
    gate_t state = '{default: 0};
    int list = change_ns >= 0 && t_ns >= change_ns ? 1 : 0;
    longint position;
    longint offset = 0;
    int entry = 0;
    if (edge_gate) begin
      if (edge_origin_ns < 0 || t_ns < edge_origin_ns) return state;
      position = (t_ns - edge_origin_ns) % EDGE_CYCLE_NS;
      if (position < 0) position += EDGE_CYCLE_NS;
      state.open = position < EDGE_OPEN_NS;
      state.ipv_valid = state.open;
      state.ipv = state.open ? EDGE_IPV : 0;
      return state;
    end
    if (origin_ns[0] < 0 || t_ns < origin_ns[0]) return state;
    position = (t_ns - origin_ns[list]) % CYCLE_NS[list];
    if (position < 0) position += CYCLE_NS[list];
    for (int e = 0; e < LENGTH[list]; e++) begin
      if (offset <= position) entry = e;
      offset += ENTRY_NS[list][e];
    end
    state.open = OPEN[list][entry];
    state.ipv_valid = OPEN[list][entry] && IPV_VALID[list][entry];
    state.ipv = state.ipv_valid ? IPV[list][entry] : 0;
    return state;
  endfunction

  // Start of the entry in force at t, which is the gate's last change
  // unless a step came later, and -1 before the first list
  function automatic longint start_at(longint t_ns, bit edge_gate = 1'b0);
    int list = change_ns >= 0 && t_ns >= change_ns ? 1 : 0;
    longint position;
    longint offset = 0;
    longint start;
    if (edge_gate) begin
      if (edge_origin_ns < 0 || t_ns < edge_origin_ns) return -1;
      position = (t_ns - edge_origin_ns) % EDGE_CYCLE_NS;
      if (position < 0) position += EDGE_CYCLE_NS;
      return t_ns - position + (position < EDGE_OPEN_NS ? 0 : EDGE_OPEN_NS);
    end
    if (origin_ns[0] < 0 || t_ns < origin_ns[0]) return -1;
    position = (t_ns - origin_ns[list]) % CYCLE_NS[list];
    if (position < 0) position += CYCLE_NS[list];
    start = t_ns - position;
    for (int e = 0; e < LENGTH[list]; e++) begin
      if (offset <= position) start = t_ns - position + offset;
      offset += ENTRY_NS[list][e];
    end
    if (list == 1 && start < change_ns) start = change_ns;
    return start;
  endfunction

  // The states that may judge a frame whose gate is read at t_check (in
  // epoch e) and whose SFD was stamped at ts (in epoch sfd_epoch): the state
  // before the gate's last change when the SFD came before it or in an
  // earlier epoch, the current state otherwise. Both are kept next to the
  // read's entry edge, next to the change, and while a change that came
  // soon after a step may still land late.
  function automatic void judging(bit edge_gate, longint t_check, int e, longint ts,
                                  int sfd_epoch, ref gate_t states[$]);
    longint reads[$];
    states.delete();
    reads = '{t_check - EDGE_NS, t_check + EDGE_NS};
    if (e > 0) begin
      longint landed = u_h.ptp.ns_at(u_h.ptp.step_cycles[e-1]);
      longint next_start = start_at(t_check, edge_gate);
      if (next_start > landed && next_start < landed + STEP_QUICK_NS &&
          t_check < next_start + STEP_LATE_NS)
        reads.push_back(next_start - 1);
    end
    foreach (reads[i]) begin
      longint start = start_at(reads[i], edge_gate);
      longint last_change = start;
      gate_t current = state_at(reads[i], edge_gate);
      gate_t earlier = start < 0 ? current : state_at(start - 1, edge_gate);
      if (e > 0) begin
        longint step_cycle = u_h.ptp.step_cycles[e-1];
        longint landed = u_h.ptp.ns_at(step_cycle);
        if (landed >= start) begin
          last_change = landed;
          earlier = state_at(u_h.ptp.ns_at(step_cycle - 1), edge_gate);
        end
      end
      if (start < 0) states.push_back(current);
      else if (sfd_epoch == e) begin
        if (ts >= last_change - STAMP_NS) states.push_back(current);
        if (ts < last_change + STAMP_NS) states.push_back(earlier);
      end
    end
    if (sfd_epoch != e && e > 0) before_step(edge_gate, e, ts, states);
  endfunction

  // An SFD of the epoch before the step is judged on the time before it: by
  // the state at the step edge, or by the state before the last change ahead
  // of the step when the SFD came before that change
  function automatic void before_step(bit edge_gate, int e, longint ts, ref gate_t states[$]);
    longint step_cycle = u_h.ptp.step_cycles[e-1];
    longint edge_ns = u_h.ptp.ns_at(step_cycle - 1);
    longint start = start_at(edge_ns, edge_gate);
    gate_t shown = state_at(edge_ns, edge_gate);
    gate_t earlier = start < 0 ? shown : state_at(start - 1, edge_gate);
    if (e > 1) begin
      longint landed = u_h.ptp.ns_at(u_h.ptp.step_cycles[e-2]);
      if (landed >= start && landed <= edge_ns) begin
        start = landed;
        earlier = state_at(u_h.ptp.ns_at(u_h.ptp.step_cycles[e-2] - 1), edge_gate);
      end
    end
    if (start < 0 || ts >= start - STAMP_NS) states.push_back(shown);
    if (start >= 0 && ts < start + STAMP_NS) states.push_back(earlier);
  endfunction

  tb_frame sent_frames[int unsigned];
  int answered;
  int edge_checks;
  int after_step_checks;  // frames whose SFD came in the epoch before the gate read
  int judged_before;  // frames whose judging state is not the one at the gate read
  int ipv_frames[N_LISTS];
  int drops_by_list[N_LISTS];
  int passes_by_list[N_LISTS];
  int in_epoch[int];  // answers per epoch
  bit running = 1'b1;

  initial if (test_is("tb_top_psfp_change")) probe_on = 1'b1;

  initial if (test_is("tb_top_psfp_change")) begin
    u_h.open_captures("tb_top_psfp_change");
    u_h.watchdog_cycles = 2_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    u_h.vlan_set(VID, {1'b0, {N_LINE{1'b1}}}, '0);
    origin_ns[0] = -1;
    origin_ns[1] = -1;
    for (int s = 0; s < N_STREAMS; s++) add_stream(s);
    add_edge_stream();
    write_list(0);
    start_gate();
    start_edge_gate();

    fork
      follow_requests();
      talker(0);
      talker(1);
      edge_frames();
    join_none
    #(PHASE_NS * 1ns);
    write_list(1);
    change_list();
    #(PHASE_NS * 1ns);
    foreach (STEP_NS[i]) begin
      u_h.time_step(STEP_NS[i]);
      #(PHASE_NS * 1ns);
    end
    wait (edge_done);
    running = 1'b0;
    u_h.wait_drained();
    u_h.wait_cycles(100);

    check_end();
    u_h.finish_test(100);
  end

  task automatic add_stream(int s);
    int status;
    int index;
    entry_t data = '0;
    logic [47:0] station = u_h.station(TO[s], 8'h50 + s);
    u_h.fdb_static(VID, station, mask_t'(1) << TO[s]);
    u_h.stream_add(HANDLE[s], station, VID, 1'b0, status);
    if (status != STATUS_OK) u_h.fail($sformatf("stream %0d refused (%0d)", HANDLE[s], status));
    data[31] = 1'b1;
    data[39:32] = 8'(GATE);
    u_h.table_expect_ok(TABLE_FILTER, OP_WRITE, HANDLE[s], data, index);
    sent_ids[HANDLE[s]] = {};
  endtask

  function automatic logic [19:0] gate_reg(int offset);
    return PSFP_BASE + 20'h100 + 20'(GATE) * 20'h40 + 20'(offset);
  endfunction

  // Admin list and cycle of one of the two lists, base time 0
  task automatic write_list(int list);
    for (int e = 0; e < LENGTH[list]; e++) begin
      entry_t data = '0;
      int index;
      data[0] = OPEN[list][e];
      data[1] = IPV_VALID[list][e];
      data[6:4] = 3'(IPV[list][e]);
      data[63:32] = 32'(ENTRY_NS[list][e]);
      u_h.table_expect_ok(TABLE_GATE, OP_WRITE, GATE * 32 + e, data, index);
    end
    u_h.reg_write(gate_reg('h00), 32'(1 | (LENGTH[list] << 16)));
    u_h.reg_write(gate_reg('h04), 32'(CYCLE_NS[list]));
    u_h.reg_write(gate_reg('h08), 32'd0);
    u_h.reg_write(gate_reg('h0C), 32'd0);
    u_h.reg_write(gate_reg('h10), 32'd0);
    u_h.reg_write(gate_reg('h14), 32'd0);
  endtask

  task automatic config_change(output longint change_at_ns, output longint command_ns);
    logic [31:0] status;
    logic [31:0] change_word_ns;
    logic [31:0] change_sec;
    command_ns = u_h.ptp.ns_at(core_cycles);
    u_h.reg_write(gate_reg('h18), 32'd1);
    u_h.wait_cycles(310);
    u_h.reg_read(gate_reg('h1C), status);
    u_h.reg_read(gate_reg('h20), change_word_ns);
    u_h.reg_read(gate_reg('h24), change_sec);
    change_at_ns = longint'(change_sec) * 1_000_000_000 + longint'(change_word_ns[29:0]);
  endtask

  // The first list starts at the next boundary of its cycle
  task automatic start_gate();
    longint command_ns;
    longint first_ns;
    logic [31:0] status;
    config_change(first_ns, command_ns);
    check_change_time(0, first_ns, command_ns);
    origin_ns[0] = first_ns;
    do begin
      u_h.reg_read(gate_reg('h1C), status);
      u_h.wait_cycles(100);
    end while (!status[0] || status[1]);
    $display("stream gate %0d: first list from %0d ns", GATE, first_ns);
  endtask

  // The second list replaces the first while frames are policed
  task automatic change_list();
    longint command_ns;
    longint at_ns;
    logic [31:0] status;
    config_change(at_ns, command_ns);
    check_change_time(1, at_ns, command_ns);
    change_ns = at_ns;
    origin_ns[1] = at_ns;
    $display("stream gate %0d: second list from %0d ns, asked at %0d ns", GATE, at_ns, command_ns);
    for (int i = 0; i < 100; i++) begin
      u_h.reg_read(gate_reg('h1C), status);
      if (!status[1]) break;
      u_h.wait_cycles(200);
    end
    if (status[1] || !status[0])
      u_h.fail($sformatf("stream gate %0d: change still pending, status %08h", GATE, status));
    check_oper(1);
  endtask

  // The change time is the first boundary of the new cycle at or after the
  // request plus the setup margin, on the grid of base time 0
  function automatic void check_change_time(int list, longint at_ns, longint command_ns);
    longint earliest = command_ns + 4096;
    if (at_ns % CYCLE_NS[list] != 0 || at_ns < earliest - 10 ||
        at_ns > earliest + CYCLE_NS[list] + 10)
      u_h.fail($sformatf("stream gate %0d: change at %0d ns for a request at %0d ns, cycle %0d",
                         GATE, at_ns, command_ns, CYCLE_NS[list]));
  endfunction

  // Oper list after the change, with each entry's start in the cycle
  task automatic check_oper(int list);
    longint offset = 0;
    for (int e = 0; e < LENGTH[list]; e++) begin
      int status;
      int index;
      entry_t result;
      u_h.table_command(TABLE_GATE, OP_READ, GATE * 32 + 16 + e, '0, status, index, result);
      if (status != STATUS_OK || result[0] != OPEN[list][e] ||
          int'(result[63:32]) != ENTRY_NS[list][e] || longint'(result[127:96]) != offset)
        u_h.fail($sformatf("oper entry %0d: status %0d open %0d interval %0d start %0d", e, status,
                           result[0], result[63:32], result[127:96]));
      offset += ENTRY_NS[list][e];
    end
  endtask

  // Frames of both streams at random times, a few in bursts
  task automatic talker(int s);
    while (running) begin
      int burst = $urandom_range(5) == 0 ? 3 : 1;
      repeat (burst) begin
        tb_frame frame = make_frame(u_h.station(TO[s], 8'h50 + s), u_h.station(FROM[s], 1),
                                    int'($urandom_range(200, 64)), u_h.new_id(), 1'b1, 12'(VID),
                                    3'd7);
        sent_frames[frame.id] = frame;
        sent_ids[HANDLE[s]].push_back(frame.id);
        u_h.send(FROM[s], frame);
      end
      #($urandom_range(2400, 600) * 1ns);
    end
  endtask

  // WINDOW EDGES
  task automatic add_edge_stream();
    int status;
    int index;
    entry_t data = '0;
    logic [47:0] station = u_h.station(EDGE_TO, 8'h5F);
    u_h.fdb_static(VID, station, mask_t'(1) << EDGE_TO);
    u_h.stream_add(EDGE_HANDLE, station, VID, 1'b0, status);
    if (status != STATUS_OK) u_h.fail($sformatf("stream %0d refused (%0d)", EDGE_HANDLE, status));
    data[31] = 1'b1;
    data[39:32] = 8'(EDGE_GATE);
    u_h.table_expect_ok(TABLE_FILTER, OP_WRITE, EDGE_HANDLE, data, index);
    sent_ids[EDGE_HANDLE] = {};
  endtask

  function automatic logic [19:0] edge_reg(int offset);
    return PSFP_BASE + 20'h100 + 20'(EDGE_GATE) * 20'h40 + 20'(offset);
  endfunction

  task automatic start_edge_gate();
    logic [31:0] status;
    logic [31:0] change_word_ns;
    logic [31:0] change_sec;
    for (int e = 0; e < 2; e++) begin
      entry_t data = '0;
      int index;
      data[0] = e == 0;
      data[1] = e == 0;
      data[6:4] = e == 0 ? 3'(EDGE_IPV) : 3'd0;
      data[63:32] = 32'(EDGE_OPEN_NS);
      u_h.table_expect_ok(TABLE_GATE, OP_WRITE, EDGE_GATE * 32 + e, data, index);
    end
    u_h.reg_write(edge_reg('h00), 32'(1 | (2 << 16)));
    u_h.reg_write(edge_reg('h04), 32'(EDGE_CYCLE_NS));
    u_h.reg_write(edge_reg('h08), 32'd0);
    u_h.reg_write(edge_reg('h0C), 32'd0);
    u_h.reg_write(edge_reg('h10), 32'd0);
    u_h.reg_write(edge_reg('h14), 32'd0);
    u_h.reg_write(edge_reg('h18), 32'd1);
    u_h.wait_cycles(310);
    u_h.reg_read(edge_reg('h20), change_word_ns);
    u_h.reg_read(edge_reg('h24), change_sec);
    edge_origin_ns = longint'(change_sec) * 1_000_000_000 + longint'(change_word_ns[29:0]);
    if (edge_origin_ns % EDGE_CYCLE_NS != 0)
      u_h.fail($sformatf("stream gate %0d: change at %0d ns, off its cycle grid", EDGE_GATE,
                         edge_origin_ns));
    $display("stream gate %0d: list from %0d ns", EDGE_GATE, edge_origin_ns);
  endtask

  // Per window cycle one frame next to the close and one next to the open,
  // the close case cycling through: ending 150 ns inside the window, ending
  // 150 ns past it with its SFD inside, and an SFD 40 ns past the close.
  // Every second cycle the frame meets bursts of the other two streams.
  bit edge_done;
  int edge_seen[2][2][2];  // [load][SFD inside the open window][answer passed]

  task automatic edge_frames();
    longint now;
    longint cycle_start;
    for (int k = 0; k < EDGE_CASES; k++) begin
      bit load = k % 2;
      int close_case = (k / 2) % 3;
      longint close_ns;
      longint open_ns;
      longint targets[2];
      int lengths[2];
      now = u_h.ptp.ns_at(core_cycles);
      cycle_start = now - ((now - edge_origin_ns) % EDGE_CYCLE_NS) + EDGE_CYCLE_NS;
      close_ns = cycle_start + EDGE_OPEN_NS;
      open_ns = cycle_start + EDGE_CYCLE_NS;
      lengths[0] = close_case == 2 ? 200 : EDGE_LONG;
      targets[0] = close_case == 0 ? close_ns - (EDGE_LONG + 4) * 8 - 150 :
          close_case == 1 ? close_ns - (EDGE_LONG + 4) * 8 + 150 : close_ns + 40;
      lengths[1] = 200;
      targets[1] = k % 4 < 2 ? open_ns - 40 : open_ns + 40;
      for (int f = 0; f < 2; f++) begin
        tb_frame frame;
        // the SFD follows the preamble, 64 ns after the frame is handed over
        while (u_h.ptp.ns_at(core_cycles) < targets[f] - 64 - (load ? 2_000 : 0))
          u_h.wait_cycles(1);
        if (load) begin
          for (int s = 0; s < N_STREAMS; s++)
            repeat (12) begin
              tb_frame burst = make_frame(u_h.station(TO[s], 8'h50 + s), u_h.station(FROM[s], 1),
                                          int'($urandom_range(200, 64)), u_h.new_id(), 1'b1,
                                          12'(VID), 3'd7);
              sent_frames[burst.id] = burst;
              sent_ids[HANDLE[s]].push_back(burst.id);
              u_h.send(FROM[s], burst);
            end
          while (u_h.ptp.ns_at(core_cycles) < targets[f] - 64) u_h.wait_cycles(1);
        end
        frame = make_frame(u_h.station(EDGE_TO, 8'h5F), u_h.station(EDGE_FROM, 1), lengths[f],
                           u_h.new_id(), 1'b1, 12'(VID), 3'd7);
        sent_frames[frame.id] = frame;
        sent_ids[EDGE_HANDLE].push_back(frame.id);
        edge_load[frame.id] = load;
        u_h.send(EDGE_FROM, frame);
      end
    end
    now = u_h.ptp.ns_at(core_cycles);
    while (u_h.ptp.ns_at(core_cycles) < now + 20_000) u_h.wait_cycles(16);
    edge_done = 1'b1;
  endtask

  bit edge_load[int unsigned];

  // Entries of the shortest interval or longer: the answer is the state at
  // the SFD, whatever the wait for commit
  function automatic void edge_outcome(int unsigned id, tb_frame frame, longint sfd_ns,
                                       int sfd_epoch, int epoch, mtn_pkg::psfp_res_t res);
    gate_t at_sfd = state_at(sfd_ns, 1'b1);
    longint start = start_at(sfd_ns, 1'b1);
    bit passed = res.drop == 0;
    if (sfd_epoch != epoch || sfd_ns - start < STAMP_NS) return;
    if (start_at(sfd_ns + STAMP_NS, 1'b1) != start) return;
    edge_seen[edge_load[id]][at_sfd.open][passed]++;
    if (passed != at_sfd.open)
      u_h.fail($sformatf("edge frame %0d of %0d bytes, SFD at %0d ns (%0s): %0s, gate at the SFD %0s",
                         id, frame.length(), sfd_ns, edge_load[id] ? "under load" : "idle",
                         passed ? "passed" : "dropped", at_sfd.open ? "open" : "closed"));
  endfunction

  // Each answer against the gate model, by the state at the frame's SFD
  task automatic follow_requests();
    psfp_event_t seen;
    forever begin
      int handle;
      int unsigned id;
      longint t_ns;
      longint sfd_ns;
      int sfd_epoch;
      int epoch;
      tb_frame frame;
      gate_t states[$];
      gate_t want;
      int list;
      next_request(seen, handle, id);
      frame = sent_frames[id];
      t_ns = time_ns(seen.now_gate);
      epoch = int'(seen.now_gate.epoch);
      sfd_ns = u_h.ptp.ns_at(frame.sfd_cycle) + longint'(frame.sfd_extra_ns);
      sfd_epoch = u_h.ptp.epoch_at(frame.sfd_cycle);
      in_epoch[epoch] = in_epoch.exists(epoch) ? in_epoch[epoch] + 1 : 1;
      judging(handle == EDGE_HANDLE, t_ns, epoch, sfd_ns, sfd_epoch, states);
      want = states[0];
      foreach (states[i]) begin
        if (states[i] != states[0]) begin
          edge_checks++;
          break;
        end
      end
      foreach (states[i]) begin
        if (same_answer(states[i], seen.res)) begin
          want = states[i];
          break;
        end
      end
      if (sfd_epoch != epoch) after_step_checks++;
      if (state_at(t_ns, handle == EDGE_HANDLE) != want) judged_before++;
      if (handle == EDGE_HANDLE) edge_outcome(id, frame, sfd_ns, sfd_epoch, epoch, seen.res);
      if (!same_answer(want, seen.res))
        u_h.fail($sformatf("stream %0d frame %0d SFD at %0d ns (epoch %0d), gate read at %0d ns (epoch %0d): answer drop %0d ipv %0d/%0d, gate model open %0d ipv %0d/%0d",
                           handle, id, sfd_ns, sfd_epoch, t_ns, epoch, seen.res.drop,
                           seen.res.ipv_valid, seen.res.ipv, want.open, want.ipv_valid, want.ipv));
      list = change_ns >= 0 && t_ns >= change_ns ? 1 : 0;
      if (want.open) passes_by_list[list]++;
      else drops_by_list[list]++;
      if (want.ipv_valid) ipv_frames[list]++;
      apply(id, handle, want);
      answered++;
    end
  endtask

  function automatic bit same_answer(gate_t state, mtn_pkg::psfp_res_t res);
    return (int'(res.drop) == (state.open ? 0 : DROP_STREAM_GATE)) &&
        res.ipv_valid == state.ipv_valid && int'(res.ipv) == state.ipv && !res.drop_eligible;
  endfunction

  task automatic apply(int unsigned id, int handle, gate_t state);
    tb_decision decision;
    bit found;
    decision_of(id, decision, found);
    if (!found) return;
    if (decision.stream != handle)
      u_h.fail($sformatf("frame %0d: stream %0d in the model, %0d at policing", id,
                         decision.stream, handle));
    if (!state.open) begin
      foreach (decision.copies[p]) u_h.scoreboard.expected[p].delete(id);
      u_h.model.drop_decided(decision, DROP_STREAM_GATE);
      u_h.model.hit("policing stream gate drop after a change or step");
    end else if (state.ipv_valid) decision.tclass = state.ipv;
  endtask

  task automatic check_end();
    int epochs = 0;
    check_all_requested();
    foreach (in_epoch[e]) epochs++;
    if (epochs != 3) u_h.fail($sformatf("answers seen in %0d time epochs, expected 3", epochs));
    for (int list = 0; list < N_LISTS; list++)
      if (passes_by_list[list] == 0 || drops_by_list[list] == 0 || ipv_frames[list] == 0)
        u_h.fail($sformatf("list %0d: %0d passes, %0d drops, %0d with an IPV", list,
                           passes_by_list[list], drops_by_list[list], ipv_frames[list]));
    if (protocol_errors != 0) u_h.fail($sformatf("%0d policing handshake errors", protocol_errors));
    for (int s = 0; s < N_STREAMS; s++) u_h.check_stream(HANDLE[s]);
    u_h.check_stream(EDGE_HANDLE);
    for (int load = 0; load < 2; load++) begin
      $display("edge frames %0s: SFD in the window %0d passed %0d dropped, outside %0d passed %0d dropped",
               load ? "under load" : "idle", edge_seen[load][1][1], edge_seen[load][1][0],
               edge_seen[load][0][1], edge_seen[load][0][0]);
      if (edge_seen[load][1][1] == 0 || edge_seen[load][0][0] == 0)
        u_h.fail($sformatf("edge frames %0s: no frame judged on both sides of a window edge",
                           load ? "under load" : "idle"));
    end
    $display("stream gate %0d: %0d answers, %0d next to a change, %0d with the SFD before a step",
             GATE, answered, edge_checks, after_step_checks);
    $display("%0d frames judged by a state other than the one at the gate read", judged_before);
    if (judged_before == 0) u_h.fail("no frame was judged by the state before a change");
    for (int list = 0; list < N_LISTS; list++)
      $display("list %0d: %0d passed (%0d with an IPV), %0d dropped", list, passes_by_list[list],
               ipv_frames[list], drops_by_list[list]);
  endtask
end
