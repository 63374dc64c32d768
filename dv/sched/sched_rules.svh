  // DIRECTED CASES OF THE GATE AND ADMISSION RULES
  // Each case runs on a quiet port after the random run and reports its own
  // result, counting every error raised while it runs.
  localparam longint FLAG_CYCLES = 5;  // admission flag of a copy enqueued to an empty queue
  localparam longint NEXT_FLAG_CYCLES = 7;  // flag of the copy behind a dequeued one
  // The drop and its event take a few register stages, for which no
  // figure is specified, and a tx record takes two cycles to reach the
  // scheduler
  localparam longint DROP_EVENT_CYCLES = 4;
  localparam longint RECORD_CYCLES = 3;
  localparam longint BUILD_MIN_CYCLES = 256;  // a walk writes one row per cycle
  localparam longint BUILD_MAX_CYCLES = 2 * 256 + 16 + 2;

  int unsigned case_errors;
  string case_results[$];
  bit dense_hold[MAX_LINE];  // hold_remain checked in every cycle
  int unsigned dense_checks = 0;
  int unsigned dense_failures = 0;
  int unsigned prepare_failures = 0;
  string prepare_first;
  longint prepare_worst = 0;  // ns above the rule
  longint prepare_last = 0;  // last cycle after the request with the bound of the preparation

  task automatic case_begin(string name);
    case_errors = errors;
    $display("%s: case %s from %0d ns", NAME, name, master_ns);
  endtask

  task automatic case_end(string name);
    string result;
    if (errors == case_errors) result = $sformatf("%s passed", name);
    else result = $sformatf("%s failed with %0d errors", name, errors - case_errors);
    case_results.push_back(result);
    $display("%s: case %s", NAME, result);
  endtask

  task automatic wait_until(longint t);
    while (master_ns < t) @(posedge clk);
  endtask

  // Waits until the copy's first word reaches its lane
  task automatic wait_lane(int unsigned id, longint limit_ns);
    longint finish;
    finish = master_ns + limit_ns;
    while (copies[id].state == COPY_QUEUED && master_ns < finish) @(posedge clk);
    if (copies[id].state == COPY_QUEUED)
      fail($sformatf("copy %0d of class %0d never selected", id, copies[id].tclass));
  endtask

  task automatic wait_done(int unsigned id, longint limit_ns);
    longint finish;
    finish = master_ns + limit_ns;
    while (copies[id].state != COPY_DONE && master_ns < finish) @(posedge clk);
  endtask

  // A list that starts 10 us from now, and the wait for it. The base is
  // taken once a change still pending has ended, or it could lie before the
  // request plus the setup margin and move the change a whole cycle on.
  task automatic start_list(int unsigned port, gate_config_t list);
    while (gates[port].pending) @(posedge clk);
    list.base = master_ns + 10_000;
    program_list(port, list, 1'b1);
    while (gates[port].pending) @(posedge clk);
    wait_ns(2_000);
  endtask

  task automatic quiet_ports();
    source_on = 1'b0;
    traffic = '0;
    force_late_percent = 0;
    wait_drained(2_000_000);
    min_length = 60;
    max_length = 1518;
    backlog = 2;
    for (int p = 0; p < N_LINE; p++) begin
      pause_until[p] = 0;
      preempt_toggled[p] = 1'b0;
      service_exact[p] = 1'b0;
    end
  endtask

  task automatic read_counter(logic [15:0] base, int unsigned port, output longint value);
    logic [31:0] data;
    egress_read(base + 16'(4 * port), data);
    value = longint'(data);
  endtask

  // SATURATED LATEST START
  // Class 1 is open for 30 ms, so its close lies past the range of remain
  // when a preemptable copy of it is selected behind express load. A step
  // then brings the close 60 us near while the copy waits in its lane, and
  // later a step goes back 5 ms with another copy waiting. Each copy must
  // carry the saturated bound, come back late at the step and start only
  // with its class open.
  function automatic longint saturated_slack(int unsigned port, int unsigned id);
    return longint'((1 << GATE_REMAIN_W) - 1) + ((byte_ns[port] > 1.0) ? 96 : 9) -
        bytes_ns(port, need_bytes(port, copies[id].wire_length, copies[id].preempt,
                                  preempt_active[port])) - 8;
  endfunction

  task automatic check_saturated(int unsigned id);
    longint highest;
    longint lowest;
    // the latest start comes with the second word, a few cycles after the first
    for (int k = 0; k < 100 && !copies[id].latest.valid; k++) @(posedge clk);
    if (!copies[id].latest.valid) begin
      fail($sformatf("copy %0d of class %0d, its close past the range of remain: no latest start",
                     id, copies[id].tclass));
      return;
    end
    // selected at most a preemptable path bound before its first word
    highest = copies[id].lane_ns + saturated_slack(copies[id].port, id);
    lowest = highest - path_ns(copies[id].port, 1'b1) - 200;
    if (copies[id].latest_ns < lowest || copies[id].latest_ns > highest)
      fail($sformatf("copy %0d: latest start %0d, saturated bound between %0d and %0d", id,
                     copies[id].latest_ns, lowest, highest));
  endtask

  task automatic case_saturated();
    gate_config_t list;
    longint close_at;
    int unsigned first;
    int unsigned second;
    case_begin("saturated latest start");
    set_lanes(0, 8'h02);
    preempt_active[0] = 1'b1;
    list = empty_list(0);
    add_entry(list, 8'h22, 30_000_000);
    add_entry(list, 8'h20, 200_000);
    close_cycle(list);
    start_list(0, list);
    close_at = gates[0].cycle_start + 30_000_000;

    // express load of class 5 keeps the preemptable lane off the wire
    min_length = 1400;
    backlog = 3;
    traffic[0] = 8'h20;
    source_on = 1'b1;
    wait_ns(30_000);
    first = offer(0, 1, 1518);
    wait_lane(first, 50_000);
    check_saturated(first);
    wait_ns(5_000);
    step_time(close_at - 60_000, 1'b1);
    wait_until(close_at + 30_000);
    traffic[0] = '0;
    wait_until(close_at + 260_000);
    if (copies[first].state != COPY_DONE)
      fail($sformatf("copy %0d not sent after class 1 opened again", first));
    else if (copies[first].start_ns >= close_at && copies[first].start_ns < close_at + 200_000)
      fail($sformatf("copy %0d of class 1 starts at %0d, in the closed time from %0d to %0d", first,
                     copies[first].start_ns, close_at, close_at + 200_000));
    if (copies[first].late_returns == 0)
      fail($sformatf("copy %0d waited across a step and was not returned late", first));

    // step back with a copy waiting on its saturated bound
    traffic[0] = 8'h20;
    wait_ns(30_000);
    second = offer(0, 1, 1518);
    wait_lane(second, 50_000);
    check_saturated(second);
    wait_ns(5_000);
    step_time(-5_000_000);
    wait_ns(30_000);
    traffic[0] = '0;
    wait_done(second, 300_000);
    if (copies[second].state != COPY_DONE) fail($sformatf("copy %0d not sent", second));
    if (copies[second].late_returns == 0)
      fail($sformatf("copy %0d waited across a step back and was not returned late", second));
    quiet_ports();
    case_end("saturated latest start");
  endtask

  // HOLD_REMAIN
  // Every cycle over two gate cycles with a hold entry and its release, and
  // then with a change pending whose Tc comes before the next hold.
  // hold_remain is R - HOLD_ADVANCE - 6 - t, bounded by Tc less the same
  // while a change is pending, so it reads 0 only from the cycle in which
  // hold may first rise.
  function automatic longint hold_figure(longint value);
    if (value < 0) return 0;
    if (value > longint'(1 << GATE_REMAIN_W) - 1) return longint'(1 << GATE_REMAIN_W) - 1;
    return value;
  endfunction

  function automatic void check_hold_exact(int p);
    longint rise;
    longint expected;
    longint other;
    longint reported;
    longint since_request;
    longint earliest;
    bit preparing;
    bit agrees;
    gate_runs_t figures;
    figures = observed_runs[p];
    since_request = cycle - last_request_cycle[p];
    if (step_pending || step_window || cycle <= step_cycle + EXACT_CYCLES ||
        recent_change(EXACT_CYCLES) || cycle < hold_quiet_until[p] ||
        (gates[p].pending && since_request < 5))
      return;
    rise = next_hold_rise(p, hold_horizon(p));
    expected = (rise == NEVER) ? NEVER : rise - hold_advance[p] - HOLD_EARLY - master_ns;
    other = expected;
    // While the change is prepared the bound is the earliest change time
    // that the request allows (its time plus the setup margin), from the
    // acceptance 300 cycles after the request it is Tc. The acceptance is
    // known here within a few cycles, so either bound passes around it.
    preparing = gates[p].pending && since_request < 312;
    if (gates[p].pending) begin
      longint at_tc;
      earliest = gates[p].accept_time - gates[p].accept_delay + gates[p].setup_margin -
          hold_advance[p] - HOLD_EARLY - master_ns;
      at_tc = gates[p].change_time - hold_advance[p] - HOLD_EARLY - master_ns;
      if (expected == NEVER || at_tc < expected) other = at_tc;
      if (since_request < 300) begin
        if (expected == NEVER || earliest < expected) expected = earliest;
      end else begin
        expected = other;
      end
      if (since_request < 296 || since_request >= 304) other = expected;
      else if (other == NEVER || (since_request >= 300 && earliest < other)) other = earliest;
    end
    if (expected == NEVER) return;
    expected = hold_figure(expected);
    other = (other == NEVER) ? expected : hold_figure(other);
    dense_checks++;
    reported = figures.hold_limited ? longint'(figures.hold_remain) : NEVER;
    // the time of the cycle has a fraction, so the value may be 1 ns lower
    agrees = (reported <= expected && reported + 1 >= expected) ||
        (reported <= other && reported + 1 >= other);
    if (agrees) return;
    if (preparing) begin
      if (prepare_failures++ == 0)
        prepare_first = $sformatf("hold_remain %0d at %0d, %0d cycles after the request, expected %0d",
                                  reported, master_ns, since_request, expected);
      if (reported - expected > prepare_worst) prepare_worst = reported - expected;
      if (since_request >= 304 && since_request > prepare_last) prepare_last = since_request;
    end else begin
      dense_failures++;
      if (dense_failures <= 10)
        fail($sformatf("port %0d: hold_remain %0d (limited %0b) at %0d, expected %0d%s", p,
                       figures.hold_remain, figures.hold_limited, master_ns, expected,
                       gates[p].pending ? " with a change pending" : ""));
    end
  endfunction

  task automatic case_hold_remain();
    gate_config_t list;
    gate_config_t next;
    longint start;
    case_begin("hold_remain");
    set_lanes(0, 8'h00);
    set_hold_advance(0, 300);
    list = empty_list(0);
    add_entry(list, 8'hff, 60_000);
    add_entry(list, 8'hff, 30_000, GATE_OP_HOLD);
    add_entry(list, 8'hff, 10_000, GATE_OP_RELEASE);
    close_cycle(list);
    start_list(0, list);
    dense_hold[0] = 1'b1;
    start = gates[0].cycle_start + 100_000;
    wait_until(start + 92_000);

    // requested after the release, with Tc 20 us before the next hold of
    // the running list
    next = empty_list(0);
    add_entry(next, 8'hff, 5_000);
    add_entry(next, 8'hff, 5_000, GATE_OP_HOLD);
    add_entry(next, 8'hff, 10_000, GATE_OP_RELEASE);
    close_cycle(next);
    next.base = start + 140_000;
    program_list(0, next, 1'b1);
    while (gates[0].pending) @(posedge clk);
    wait_ns(60_000);
    dense_hold[0] = 1'b0;
    if (dense_checks < 1000) fail($sformatf("only %0d hold_remain samples checked", dense_checks));
    $display("%s: %0d hold_remain samples checked in every cycle", NAME, dense_checks);
    set_hold_advance(0, 0);
    case_end("hold_remain");

    // The same run, in the 300 cycles in which the change was prepared:
    // bounded by the request's time plus the setup margin, less the advance
    // and 6 ns, from the fifth cycle after the request
    case_begin("hold_remain while a change is prepared");
    if (prepare_failures != 0)
      fail($sformatf(
           "port 0: %0d samples off the rule, up to %0d ns above it, off until %0d cycles after the request, the first %s",
           prepare_failures, prepare_worst, prepare_last, prepare_first));
    case_end("hold_remain while a change is prepared");
  endtask

  // COPIES TOO LONG FOR EVERY WINDOW
  // Express and preemptable copies that fit no window, enqueued to empty
  // queues of an idle port, a second one behind the first, and a copy that a
  // pause makes late across Tc into a list where it fits no window. Each is
  // dropped as soon as its admission flag is current, also from the front
  // of the returned copies.
  task automatic expect_drop(int unsigned id, longint from_cycle, longint limit, string what);
    longint finish;
    finish = cycle + limit + 2_000;
    while (copies[id].dropped_cycle < 0 && copies[id].state != COPY_DONE && cycle < finish)
      @(posedge clk);
    if (copies[id].dropped_cycle < 0)
      fail($sformatf("%s: copy %0d not dropped (%s)", what, id, copies[id].state.name()));
    else if (copies[id].dropped_cycle - from_cycle > limit)
      fail($sformatf("%s: copy %0d dropped %0d cycles on, within %0d expected", what, id,
                     copies[id].dropped_cycle - from_cycle, limit));
    else
      $display("%s: %s, copy %0d dropped %0d cycles on", NAME, what, id,
               copies[id].dropped_cycle - from_cycle);
  endtask

  task automatic case_too_long();
    gate_config_t list;
    gate_config_t next;
    int unsigned id;
    int unsigned behind;
    int unsigned waiting;
    int unsigned preemptable;
    int unsigned changes;
    longint start;
    longint returns;
    longint return_cycle;
    case_begin("too-long drop at once");
    set_lanes(0, 8'h08);
    preempt_active[0] = 1'b1;
    list = empty_list(0);
    add_entry(list, 8'h0c, 4_000);
    add_entry(list, 8'h00, 20_000);
    close_cycle(list);
    start_list(0, list);
    wait_ns(3_000);

    // one cycle for the enqueue register, then the flag
    id = offer(0, 2, 1518);
    expect_drop(id, copies[id].offered_cycle, 1 + FLAG_CYCLES + DROP_EVENT_CYCLES,
                "express head");
    id = offer(0, 3, 1518);
    expect_drop(id, copies[id].offered_cycle, 1 + FLAG_CYCLES + DROP_EVENT_CYCLES,
                "preemptable head");
    id = offer(0, 2, 1518);
    behind = offer(0, 2, 1400);
    expect_drop(id, copies[id].offered_cycle, 2 + FLAG_CYCLES + DROP_EVENT_CYCLES,
                "first of two");
    expect_drop(behind, copies[id].dropped_cycle, NEXT_FLAG_CYCLES + DROP_EVENT_CYCLES,
                "second of two");

    // List A opens classes 4 and 5 for 20 us and classes 3 and 6 for the
    // next 20 us. List B, from the end of the first window on, opens class 4
    // for 1 us, class 5 20 us later and classes 3 and 6 never. A pause holds
    // a short class 5 copy and a class 4 copy behind it across Tc, so both
    // come back late and the class 5 copy waits at the front for its window
    // while the class 4 copy fits no window of B. A preemptable class 3 copy
    // and an express class 6 copy wait in their queues for the window that B
    // takes away.
    list = empty_list(0);
    add_entry(list, 8'h30, 20_000);
    add_entry(list, 8'h48, 20_000);
    close_cycle(list);
    start_list(0, list);
    start = gates[0].cycle_start + 40_000;
    if (start < master_ns + 2_000) start += 40_000;
    next = empty_list(0);
    add_entry(next, 8'h10, 1_000);
    add_entry(next, 8'h00, 19_000);
    add_entry(next, 8'h20, 20_000);
    close_cycle(next);
    next.base = start + 20_000;
    program_list(0, next, 1'b1);
    wait_until(start + 3_000);
    waiting = offer(0, 6, 1518);
    preemptable = offer(0, 3, 1518);
    wait_until(start + 5_000);
    pause_until[0] = start + 22_000;
    behind = offer(0, 5, 200);
    wait_lane(behind, 2_000);
    id = offer(0, 4, 200);
    wait_lane(id, 4_000);
    changes = gates[0].changes;
    while (gates[0].changes == changes) @(posedge clk);
    return_cycle = cycle;
    expect_drop(waiting, return_cycle, 2 + 2 + DROP_EVENT_CYCLES, "express queue head across Tc");
    expect_drop(preemptable, return_cycle, 2 + 2 + 2 + DROP_EVENT_CYCLES,
                "preemptable queue head across Tc");
    returns = copies[id].late_returns;
    while (copies[id].late_returns == returns && copies[id].state != COPY_DONE &&
           master_ns < start + 40_000)
      @(posedge clk);
    return_cycle = cycle;
    if (copies[id].late_returns == returns)
      fail($sformatf("copy %0d held by the pause did not come back late", id));
    else
      expect_drop(id, return_cycle, RECORD_CYCLES + FLAG_CYCLES + DROP_EVENT_CYCLES,
                  "returned copy after Tc");
    wait_done(behind, 60_000);
    if (copies[behind].state != COPY_DONE || copies[behind].start_ns < start + 40_000)
      fail($sformatf("class 5 copy %0d not sent in its window of list B", behind));
    quiet_ports();
    case_end("too-long drop at once");
  endtask

  // PENDING WALK
  // Copies enqueued just after a change request to a list of 256 entries:
  // one fits only the new list, one fits neither. No copy is dropped for
  // its window while the new table is built, and after it a copy is judged
  // against both lists.
  task automatic case_walk();
    gate_config_t list;
    gate_config_t next;
    int unsigned fits_new;
    int unsigned fits_none;
    longint request;
    longint change_at;
    case_begin("no drop during a walk");
    set_lanes(1, 8'h00);
    // The window of the old list is shorter than the wire time of the
    // 1518-byte copies alone (1,235 ns at 10 Gb/s), so neither fits it
    // whatever PATH holds.
    list = empty_list(0);
    add_entry(list, 8'h0c, 1_000);
    add_entry(list, 8'h00, 19_000);
    close_cycle(list);
    start_list(1, list);
    wait_ns(3_000);
    next = empty_list(0);
    add_entry(next, 8'h08, 6_000);
    add_entry(next, 8'h04, 100);
    for (int i = 2; i < LIST_SIZE; i++) add_entry(next, 8'h00, 100);
    close_cycle(next);
    next.base = master_ns + 60_000;
    fits_new = 0;
    fits_none = 0;
    fork
      program_list(1, next, 1'b1);
      begin
        while (!gates[1].pending) @(posedge clk);
        request = change_write_cycle[1];
        fits_new = offer(1, 3, 1518);
        fits_none = offer(1, 2, 1518);
      end
    join
    change_at = gates[1].change_time;
    while (copies[fits_none].dropped_cycle < 0 && cycle < request + BUILD_MAX_CYCLES + 200)
      @(posedge clk);
    if (copies[fits_none].dropped_cycle < 0)
      fail($sformatf("copy %0d fits neither list and is not dropped after the walk", fits_none));
    else if (copies[fits_none].dropped_cycle < request + BUILD_MIN_CYCLES)
      fail($sformatf("copy %0d dropped %0d cycles after the request, while the walk runs",
                     fits_none, copies[fits_none].dropped_cycle - request));
    else if (copies[fits_none].dropped_cycle > request + 4 + BUILD_MAX_CYCLES + DROP_EVENT_CYCLES)
      fail($sformatf("copy %0d dropped %0d cycles after the request, late after the walk",
                     fits_none, copies[fits_none].dropped_cycle - request));
    else
      $display("%s: copy fitting neither list dropped %0d cycles after the request", NAME,
               copies[fits_none].dropped_cycle - request);
    wait_until(change_at + 10_000);
    wait_done(fits_new, 100_000);
    if (copies[fits_new].dropped_cycle >= 0)
      fail($sformatf("copy %0d fits the new list and was dropped %0d cycles after the request",
                     fits_new, copies[fits_new].dropped_cycle - request));
    else if (copies[fits_new].state != COPY_DONE)
      fail($sformatf("copy %0d fits the new list and was not sent", fits_new));
    else if (copies[fits_new].start_ns < change_at)
      fail($sformatf("copy %0d sent at %0d, before the new list at %0d", fits_new,
                     copies[fits_new].start_ns, change_at));
    quiet_ports();
    case_end("no drop during a walk");
  endtask

  // RETURNED COPIES PER CLASS
  // A pause holds three preemptable copies in the lane across the close of
  // class 0. The class 0 copy comes back really late, and the copies of
  // classes 1 and 2 behind it are returned late by the MAC. The other
  // classes must go on while the class 0 copy waits for its next window.
  task automatic case_returned_per_class();
    gate_config_t list;
    int unsigned waiting;
    int unsigned others[2];
    longint start;
    case_begin("returned copies per class");
    set_lanes(0, 8'h07);
    preempt_active[0] = 1'b1;
    list = empty_list(0);
    add_entry(list, 8'h27, 40_000);
    add_entry(list, 8'h26, 60_000);
    close_cycle(list);
    start_list(0, list);
    start = gates[0].cycle_start + 100_000;
    wait_until(start + 35_000);
    pause_until[0] = start + 43_000;
    waiting = offer(0, 0, 1518);
    wait_lane(waiting, 4_000);
    // selected once the class 0 copy has been read, behind it in the lane
    for (int k = 0; k < 2; k++) begin
      others[k] = offer(0, 1 + k, 1518);
      copies[others[k]].force_late = 1;
    end
    wait_until(start + 100_000);
    for (int k = 0; k < 2; k++) begin
      if (copies[others[k]].late_returns == 0)
        fail($sformatf("copy %0d of class %0d was not returned late", others[k], 1 + k));
      else if (copies[others[k]].state != COPY_DONE)
        fail($sformatf(
             "copy %0d of class %0d, returned behind a late class 0 copy, not sent while class 0 is closed (%s)",
             others[k], 1 + k, copies[others[k]].state.name()));
    end
    wait_done(waiting, 100_000);
    if (copies[waiting].late_returns == 0)
      fail($sformatf("class 0 copy %0d was not late", waiting));
    if (copies[waiting].state != COPY_DONE)
      fail($sformatf("class 0 copy %0d not sent in its next window", waiting));
    else if (copies[waiting].start_ns < start + 100_000)
      fail($sformatf("class 0 copy %0d started at %0d, before its next window", waiting,
                     copies[waiting].start_ns));
    quiet_ports();
    case_end("returned copies per class");
  endtask

  // TX_OVERRUN OF A PREEMPTED COPY
  // Preemptable class 1 closes 30 us into a 60 us cycle. A copy whose own
  // bytes end before the close is stretched past it by an express frame, one
  // is stretched by a short express frame and still ends before it, and one
  // starts near the close and runs past it whole. TX_OVERRUN counts the
  // first and the third.
  task automatic case_overrun();
    gate_config_t list;
    int unsigned ids[3];
    longint closes[3];
    int unsigned express[2] = '{1518, 200};
    longint overrun_before;
    longint overrun_after;
    int unsigned lowest;
    int unsigned highest;
    longint start;
    case_begin("TX_OVERRUN of a preempted copy");
    set_lanes(0, 8'h02);
    preempt_active[0] = 1'b1;
    list = empty_list(0);
    add_entry(list, 8'h42, 30_000);
    add_entry(list, 8'h40, 30_000);
    close_cycle(list);
    start_list(0, list);
    read_counter(16'h0B00, 0, overrun_before);
    start = gates[0].cycle_start + 60_000;
    for (int k = 0; k < 3; k++) begin
      longint cycle_start;
      cycle_start = start + 60_000 * k;
      closes[k] = cycle_start + 30_000;
      wait_until(cycle_start + ((k < 2) ? 8_000 : 25_000));
      ids[k] = offer(0, 1, 1518);
      if (k < 2) begin
        while (copies[ids[k]].state != COPY_WIRE && copies[ids[k]].state != COPY_SENT &&
               copies[ids[k]].state != COPY_DONE && master_ns < closes[k])
          @(posedge clk);
        wait_ns(2_000);
        void'(offer(0, 6, express[k]));
      end
      wait_until(cycle_start + 60_000);
    end
    wait_drained(200_000);
    read_counter(16'h0B00, 0, overrun_after);
    lowest = 0;
    highest = 0;
    for (int k = 0; k < 3; k++) begin
      $display("%s: copy %0d in %0d fragments ends at %0d, its close at %0d", NAME, ids[k],
               copies[ids[k]].fragments, copies[ids[k]].end_ns, closes[k]);
      if (copies[ids[k]].state != COPY_DONE) fail($sformatf("copy %0d not sent", ids[k]));
      if (copies[ids[k]].end_ns > closes[k] + 20) lowest++;
      if (copies[ids[k]].end_ns > closes[k] - 20) highest++;
    end
    if (copies[ids[0]].fragments < 2) fail($sformatf("copy %0d was not preempted", ids[0]));
    if (overrun_after - overrun_before < lowest || overrun_after - overrun_before > highest)
      fail($sformatf("TX_OVERRUN of port 0 counts %0d, %0d to %0d expected", overrun_after - overrun_before,
                     lowest, highest));
    quiet_ports();
    case_end("TX_OVERRUN of a preempted copy");
  endtask

  // ORDER ACROSS AN ACCEPTANCE
  // Short express copies of one class, 12 cycles apart, reach an idle 1 Gb/s
  // line around the acceptance of a change, 300 cycles after t0, while MAC
  // tx may not hold the new generation yet (up to 200 ns). The first copy is
  // offered a little later at each try, so that selections fall on both
  // sides of the acceptance. No copy may pass an earlier one of its class,
  // which the order check of every pick sees.
  task automatic case_acceptance_order();
    gate_config_t list;
    int unsigned ids[6];
    case_begin("order across an acceptance");
    set_lanes(0, 8'h00);
    list = empty_list(50_000);
    add_entry(list, 8'hff, 50_000);
    close_cycle(list);
    start_list(0, list);
    for (int lead = 20; lead >= -20; lead -= 4) begin
      while (gates[0].pending) @(posedge clk);
      wait_ns(2_000);
      list.base = master_ns + 10_000;
      fork
        program_list(0, list, 1'b1);
        begin
          while (!gates[0].pending) @(posedge clk);
          while (cycle < change_taken_cycle[0] + 300 - lead) @(posedge clk);
          for (int k = 0; k < 6; k++) begin
            ids[k] = offer(0, 4, 60);
            repeat (12) @(posedge clk);
          end
        end
      join
      for (int k = 0; k < 6; k++) begin
        wait_done(ids[k], 40_000);
        if (copies[ids[k]].state != COPY_DONE)
          fail($sformatf("copy %0d offered %0d cycles before the acceptance not sent", ids[k],
                         lead));
      end
    end
    quiet_ports();
    case_end("order across an acceptance");
  endtask

  // ADMIN CLOSE OF A HELD COPY
  // Port 0 runs no list, so its gates follow ADMIN_GATE_STATES. A class 2
  // copy is selected with the saturated bound while a pause holds the MAC,
  // and a write of ADMIN_GATE_STATES then closes class 2. The copy must come
  // back late instead of starting once the pause ends, and go when the class
  // opens again.
  task automatic case_admin_close();
    int unsigned id;
    longint taken;
    longint closed_at;
    logic [31:0] generation;
    case_begin("admin close of a held copy");
    set_lanes(0, 8'h00);
    gate_write(0, 8'h00, 32'h0, taken);
    gates[0].enable(1'b0, taken);
    gate_write(0, 8'h04, 32'hff, taken);
    gates[0].set_admin_gates(8'hff, taken);
    gate_write(0, 8'h00, 32'h1, taken);
    gates[0].enable(1'b1, taken);
    wait_ns(2_000);
    pause_until[0] = master_ns + 20_000;
    id = offer(0, 2, 1000);
    wait_lane(id, 5_000);
    check_saturated(id);
    wait_ns(2_000);
    generation = 32'(gate_generation[0]);
    gate_write(0, 8'h04, 32'hfb, taken);
    gates[0].set_admin_gates(8'hfb, taken);
    closed_at = taken;
    wait_until(pause_until[0] + 10_000);
    if (32'(gate_generation[0]) == generation)
      fail($sformatf("port 0: no generation advance for the admin close at %0d", closed_at));
    if (copies[id].state == COPY_DONE)
      fail($sformatf("copy %0d of class 2 sent after its class closed at %0d", id, closed_at));
    else if (copies[id].late_returns == 0)
      fail($sformatf("copy %0d, selected before the admin close, was not returned late", id));
    gate_write(0, 8'h04, 32'hff, taken);
    gates[0].set_admin_gates(8'hff, taken);
    wait_done(id, 50_000);
    if (copies[id].state != COPY_DONE)
      fail($sformatf("copy %0d not sent once class 2 opened again", id));
    quiet_ports();
    case_end("admin close of a held copy");
  endtask

  // COPY HELD PAST ITS LATEST START ACROSS SECONDS
  // Class 2 is open for the first 30 ms of a 4.03 s cycle, so a copy of it
  // carries the saturated bound. A pause holds it until the seconds of the
  // time are 3 ahead of those of its latest start, where the compare modulo 4
  // of MAC tx takes the latest start for one ahead. The time runs 50 us a
  // cycle meanwhile, with the gate checks off. The copy must come back late
  // by its generation and start only in the next window of class 2.
  task automatic case_stale_copy();
    gate_config_t list;
    int unsigned id;
    longint window_start;
    longint resume;
    logic [31:0] generation;
    case_begin("copy held past its latest start across seconds");
    // The other ports run no list, since no list engine keeps up with
    // short entries at that rate.
    for (int p = 1; p < N_LINE; p++) begin
      longint taken;
      gate_write(p, 8'h00, 32'h0, taken);
      gates[p].enable(1'b0, taken);
    end
    set_lanes(0, 8'h00);
    list = empty_list(0);
    add_entry(list, 8'hff, 30_000_000);
    add_entry(list, 8'hfb, 4_000_000_000);
    close_cycle(list);
    start_list(0, list);
    window_start = gates[0].cycle_start;
    wait_ns(20_000);
    pause_until[0] = NEVER;
    id = offer(0, 2, 1000);
    wait_lane(id, 5_000);
    check_saturated(id);
    generation = 32'(gate_generation[0]);
    resume = (copies[id].latest_ns / NS_PER_S + 3) * NS_PER_S + NS_PER_S / 2;
    checks_on = 1'b0;
    time_boost_ns = 50_000;
    wait_until(resume - 1_000_000);
    time_boost_ns = 0;
    if (32'(gate_generation[0]) == generation)
      fail($sformatf("port 0: no generation advance for copy %0d, %0d ns past its latest start", id,
                     master_ns - copies[id].latest_ns));
    time_boost_ns = 50_000;
    wait_until(resume);
    time_boost_ns = 0;
    pause_until[0] = master_ns;
    wait_ns(20_000);
    if (copies[id].state == COPY_DONE)
      fail($sformatf("copy %0d of class 2 sent at %0d with its class closed", id,
                     copies[id].start_ns));
    else if (copies[id].late_returns == 0)
      fail($sformatf("copy %0d held past its latest start was not returned late", id));
    time_boost_ns = 50_000;
    wait_until(window_start + list.cycle - 1_000_000);
    time_boost_ns = 0;
    wait_until(window_start + list.cycle + 1_000_000);
    if (copies[id].state != COPY_DONE) fail($sformatf("copy %0d not sent in the next window", id));
    else if (copies[id].start_ns < window_start + list.cycle)
      fail($sformatf("copy %0d started at %0d, before the next window", id, copies[id].start_ns));
    checks_on = 1'b1;
    quiet_ports();
    case_end("copy held past its latest start across seconds");
  endtask

  // TOO LONG WITH THE STATISTICS INPUT HELD
  // Class 2 is open 4 us a cycle, too short for a 1518-byte copy at 1 Gb/s.
  // With the statistics input not ready, two such copies are taken into the
  // drop path and a third waits at its head. A change to a list that opens
  // class 2 for 30 us is then requested, and the input is ready again once
  // windows_known has fallen. The two copies taken are dropped, and the
  // third must stay and be sent in the new list's window.
  task automatic case_too_long_held();
    gate_config_t list;
    gate_config_t next;
    int unsigned ids[3];
    longint change_at;
    longint written;
    case_begin("too-long copies with the statistics input held");
    set_lanes(0, 8'h00);
    list = empty_list(0);
    add_entry(list, 8'h04, 4_000);
    add_entry(list, 8'h00, 20_000);
    close_cycle(list);
    start_list(0, list);
    wait_ns(3_000);
    sev_ready <= 1'b0;
    for (int k = 0; k < 3; k++) begin
      ids[k] = offer(0, 2, 1518);
      wait_ns(500);
    end
    next = empty_list(0);
    add_entry(next, 8'h04, 30_000);
    add_entry(next, 8'h00, 10_000);
    close_cycle(next);
    next.base = master_ns + 30_000;
    written = change_write_cycle[0];
    fork
      program_list(0, next, 1'b1);
      begin
        while (change_write_cycle[0] == written) @(posedge clk);
        repeat (40) @(posedge clk);
        sev_ready <= 1'b1;
      end
    join
    change_at = gates[0].change_time;
    wait_until(change_at + 40_000);
    for (int k = 0; k < 2; k++) begin
      if (copies[ids[k]].dropped_cycle < 0)
        fail($sformatf("copy %0d, taken for the drop before the request, not dropped", ids[k]));
    end
    if (copies[ids[2]].dropped_cycle >= 0)
      fail($sformatf("copy %0d dropped although it was not taken before the request", ids[2]));
    else if (copies[ids[2]].state != COPY_DONE)
      fail($sformatf("copy %0d not sent in the new list's window", ids[2]));
    else if (copies[ids[2]].start_ns < change_at)
      fail($sformatf("copy %0d started at %0d, before the change at %0d", ids[2],
                     copies[ids[2]].start_ns, change_at));
    sev_ready <= 1'b1;
    quiet_ports();
    case_end("too-long copies with the statistics input held");
  endtask

  task automatic held_drop_run();
    quiet_ports();
    case_too_long_held();
    foreach (case_results[i]) $display("%s: case %s", NAME, case_results[i]);
  endtask

  task automatic rule_cases();
    quiet_ports();
    case_saturated();
    case_hold_remain();
    case_too_long();
    case_walk();
    case_returned_per_class();
    case_overrun();
    case_acceptance_order();
    case_admin_close();
    case_stale_copy();
    foreach (case_results[i]) $display("%s: case %s", NAME, case_results[i]);
  endtask
