  // HEAD COPIES AGAINST THEIR USABLE WINDOWS
  // A head copy that fits no usable window of its class, in the oper list
  // or a pending list, must be dropped within DROP_CYCLES. Where nothing
  // else competes on a port, a head copy that fits a window of the oper list
  // must leave within two gate cycles.
  // The flag is current 7 cycles after a dequeue, and a drop then waits
  // for a cycle in which no lane selects, behind the drops of lower ports
  // and classes, each with its release and event, 2 cycles for each of at
  // most 16 heads, and 4 cycles for its own event.
  localparam longint DROP_CYCLES = 7 + 2 * 16 + 4;
  localparam longint JUDGE_LAG_CYCLES = 120;  // a drop decided this early still holds
  localparam longint DROP_MARGIN = 4;  // ns the too-long rule adds to admission's need
  // A list refused for its entries is pending in the design, with its run
  // table, until its acceptance 300 cycles after the request, while the
  // model refuses it at once
  localparam longint REFUSAL_CYCLES = 310;

  int unsigned head_id[MAX_LINE][NUM_CLASSES];
  longint head_since[MAX_LINE][NUM_CLASSES];
  bit head_reported[MAX_LINE][NUM_CLASSES];
  bit service_exact[MAX_LINE];  // no other class competes for the port
  longint windows_changed[MAX_LINE];  // cycle of the last change of the usable windows
  int unsigned window_changes[MAX_LINE];
  bit window_pending[MAX_LINE];
  logic window_preempt[MAX_LINE];
  longint window_advance[MAX_LINE];
  longint oper_advance[MAX_LINE];  // hold advance when the run table of each list was built
  longint next_advance[MAX_LINE];
  int unsigned drops_judged = 0;
  int unsigned drops_unjudged = 0;
  int unsigned heads_checked = 0;

  // Usable windows per port, class and kind (0 whole run, 1 hold-free run),
  // for the oper list and the pending list
  longint oper_window[MAX_LINE][NUM_CLASSES][2];
  longint next_window[MAX_LINE][NUM_CLASSES][2];
  bit window_valid[MAX_LINE];

  function automatic void refresh_windows(int p);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int kind = 0; kind < 2; kind++) begin
        // without a running list only a pending list gives figures
        if (!gates[p].enabled || !gates[p].running) oper_window[p][c][kind] = -NEVER;
        else
          oper_window[p][c][kind] = list_window(gates[p].oper, p, c, kind[0], kind[0],
                                                oper_advance[p]);
        next_window[p][c][kind] = gates[p].pending ?
            list_window(gates[p].next, p, c, kind[0], kind[0], next_advance[p]) : -NEVER;
      end
    end
    window_valid[p] = 1'b1;
  endfunction

  // Slack of a copy in its best usable window, NEVER when its class never
  // closes
  function automatic longint copy_slack(int unsigned id, bit with_pending);
    int unsigned p;
    int unsigned c;
    int kind;
    longint need;
    longint best;
    p = copies[id].port;
    c = copies[id].tclass;
    if (!window_valid[p]) refresh_windows(p);
    kind = (copies[id].preempt && preempt_active[p]) ? 1 : 0;
    need = admission_ns(p, copies[id].wire_length, copies[id].preempt, preempt_active[p]) +
        DROP_MARGIN;
    // without a running list the gates follow the admin states and no copy
    // is judged
    if (!gates[p].enabled || !gates[p].running) return NEVER;
    best = oper_window[p][c][kind];
    if (best == NEVER) return NEVER;
    if (best != -NEVER) best -= need;
    if (with_pending && gates[p].pending) begin
      if (next_window[p][c][kind] == NEVER) return NEVER;
      if (next_window[p][c][kind] - need > best) best = next_window[p][c][kind] - need;
    end
    return (best == -NEVER) ? NEVER : best;
  endfunction

  function automatic bit windows_settled(int p, longint cycles);
    return cycle > windows_changed[p] + cycles && cycle > step_cycle + cycles && !step_window;
  endfunction

  // A copy dropped as too long must fit no usable window, the pending list
  // counting once its walk is done
  function automatic void judge_drop(int unsigned id);
    int unsigned p;
    longint slack;
    p = copies[id].port;
    // while the walk of a pending list may be running, its figures may or
    // may not count yet
    if (!windows_settled(p, JUDGE_LAG_CYCLES) || preempt_toggled[p] ||
        cycle <= change_write_cycle[p] + REFUSAL_CYCLES + JUDGE_LAG_CYCLES ||
        (gates[p].pending && cycle <= last_request_cycle[p] + WALK_CYCLES + JUDGE_LAG_CYCLES)) begin
      drops_unjudged++;
      return;
    end
    drops_judged++;
    slack = copy_slack(id, 1'b1);
    if (slack == NEVER || slack >= 0) begin
      fail($sformatf(
           "copy %0d port %0d class %0d (%0d bytes, lane %0d) dropped as too long, %0d ns to spare in its best window",
           id, p, copies[id].tclass, copies[id].wire_length, copies[id].preempt, slack));
      if (too_long_failures++ == 0) dump_model(p);
    end
  endfunction

  function automatic void check_head(int p, int c);
    int unsigned id;
    longint since;
    longint slack;
    if (order[p][c].size() == 0 || copies[order[p][c][0]].state != COPY_QUEUED ||
        copies[order[p][c][0]].selected) begin
      head_id[p][c] = 0;
      return;
    end
    id = order[p][c][0];
    if (id != head_id[p][c]) begin
      head_id[p][c] = id;
      head_since[p][c] = cycle;
      head_reported[p][c] = 1'b0;
      return;
    end
    if (head_reported[p][c] || preempt_toggled[p]) return;
    // a head waits for the outcome of the copies of its queue in flight
    if (in_flight[p][c] != 0) head_since[p][c] = cycle;
    since = head_since[p][c];
    if (windows_changed[p] > since) since = windows_changed[p];
    if (step_cycle > since) since = step_cycle;
    // a drop waits for the statistics input
    if (sev_held_cycle > since) since = sev_held_cycle;
    if (step_window) return;
    heads_checked++;

    // too long for every window: dropped at once
    if (cycle > since + DROP_CYCLES && cycle > last_request_cycle[p] + WALK_CYCLES + DROP_CYCLES &&
        cycle > change_write_cycle[p] + REFUSAL_CYCLES + DROP_CYCLES) begin
      slack = copy_slack(id, 1'b1);
      if (slack != NEVER && slack < 0) begin
        head_reported[p][c] = 1'b1;
        fail($sformatf(
             "port %0d class %0d: copy %0d (%0d bytes, lane %0d) fits no window, %0d ns short, and waits %0d cycles",
             p, c, id, copies[id].wire_length, copies[id].preempt, -slack, cycle - since));
        return;
      end
    end

    // fits the oper list: leaves within two gate cycles
    if (service_exact[p] && gates[p].running && !gates[p].pending) begin
      longint limit;
      limit = longint'(real'(2 * gates[p].oper.cycle + 20_000) / CORE_PERIOD_NS);
      slack = copy_slack(id, 1'b0);
      if (cycle > since + limit && (slack == NEVER || slack >= 0)) begin
        head_reported[p][c] = 1'b1;
        fail($sformatf(
             "port %0d class %0d: copy %0d (%0d bytes, lane %0d) fits with %0d ns to spare but waited %0d cycles",
             p, c, id, copies[id].wire_length, copies[id].preempt, slack, cycle - since));
        if (too_long_failures++ == 0) dump_model(p);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && checks_on) begin
      for (int p = 0; p < N_LINE; p++) begin
        if (gates[p].pending && !window_pending[p]) next_advance[p] = hold_advance[p];
        if (gates[p].changes != window_changes[p]) oper_advance[p] = next_advance[p];
        if (gates[p].changes != window_changes[p] || gates[p].pending != window_pending[p] ||
            preempt_active[p] != window_preempt[p] || hold_advance[p] != window_advance[p]) begin
          window_changes[p] = gates[p].changes;
          window_pending[p] = gates[p].pending;
          window_preempt[p] = preempt_active[p];
          window_advance[p] = hold_advance[p];
          windows_changed[p] = cycle;
          window_valid[p] = 1'b0;
        end
        for (int c = 0; c < NUM_CLASSES; c++) check_head(p, c);
      end
    end
  end

  // DIRECTED LISTS
  function automatic gate_config_t empty_list(longint cycle_ns);
    gate_config_t list;
    list.base = 0;
    list.cycle = cycle_ns;
    list.extension = 0;
    list.length = 0;
    list.gate_states = '1;
    for (int unsigned i = 0; i < LIST_SIZE; i++) list.entries[i] = '0;
    return list;
  endfunction

  function automatic void add_entry(ref gate_config_t list, input logic [7:0] states,
                                    input longint interval, input gate_op_e op = GATE_OP_SET);
    list.entries[list.length] = '{states: states, interval: 32'(interval), op: op};
    list.length++;
  endfunction

  // Sets the cycle time to the sum of the intervals
  function automatic void close_cycle(ref gate_config_t list);
    longint sum;
    sum = 0;
    for (int unsigned i = 0; i < list.length; i++) sum += longint'(list.entries[i].interval);
    list.cycle = sum;
  endfunction

  task automatic set_frag(int unsigned port, int unsigned k);
    frag_k[port] = k;
    set_admit(port, gates[port].oper);
  endtask

  // Keeps one copy of the given length queued in a class until the run ends
  task automatic keep_offered(int unsigned port, int unsigned tclass, int unsigned length,
                              longint duration);
    longint finish;
    finish = master_ns + duration;
    while (master_ns < finish) begin
      if (order[port][tclass].size() == 0) void'(offer(port, tclass, length));
      wait_ns(300);
    end
  endtask

  // Waits for the pending change of every port to take effect
  task automatic wait_changes();
    for (int p = 0; p < N_LINE; p++) while (gates[p].pending) @(posedge clk);
    wait_ns(2_000);
  endtask

  // WINDOWS RUN
  // Class windows that span 9 to 256 entries, classes always and never
  // open, one-entry lists, interval sums shorter and longer than the cycle,
  // windows just above and below each usable bound, and holds with every
  // addFragSize. The checks above judge every copy.
  task automatic long_windows(int unsigned spanned);
    for (int p = 0; p < N_LINE; p++) begin
      gate_config_t list;
      longint interval;
      longint need;
      int unsigned length;
      // class 3 open over spanned entries, long enough for a 1,518-byte copy
      need = admission_ns(p, 1518, 1'b0, 1'b0) + 200;
      interval = (need + spanned - 1) / spanned;
      if (interval < 40) interval = 40;
      list = empty_list(0);
      length = (spanned + 8 > LIST_SIZE) ? LIST_SIZE : spanned + 8;
      for (int unsigned i = 0; i < length; i++) begin
        logic [7:0] states;
        states = 8'b0010_0000;  // class 5 always open, class 6 never
        if (i < spanned) states[3] = 1'b1;
        else states[1] = 1'b1;
        if (i == length - 1) states[3] = 1'b0;
        add_entry(list, states, (i < spanned) ? interval : 1_000);
      end
      close_cycle(list);
      list.base = master_ns;
      program_list(p, list, 1'b1);
    end
    wait_changes();
    fork
      for (int p = 0; p < N_LINE; p++) begin
        fork
          automatic int unsigned port = p;
          begin
            keep_offered(port, 3, 1518, 4 * gates[port].oper.cycle + 20_000);
          end
          begin
            // a few copies of the class always open, which would starve class 3
            // if kept loaded
            repeat (3) void'(offer(port, 5, $urandom_range(60, 1518)));
            void'(offer(port, 6, $urandom_range(60, 300)));
            wait_ns(5_000);
            void'(offer(port, 6, 60));
          end
        join_none
      end
    join
    wait fork;
    wait_drained(400_000);
  endtask

  // Window of every class c in 0 to 6 in entry 2c + 1, need + delta[c] ns
  // long, behind a closed gap so that no earlier copy is still in the
  // projection
  int unsigned bound_length[MAX_LINE][7];

  task automatic bound_windows(int unsigned p, longint delta[7], int unsigned lengths[7],
                               bit preempt_classes);
    gate_config_t list;
    list = empty_list(0);
    for (int c = 0; c < 7; c++) begin
      longint need;
      need = admission_ns(p, lengths[c], preempt_classes && c < 4, preempt_active[p]) + DROP_MARGIN;
      // the gap outlasts a preemptable copy that goes on after its close
      add_entry(list, 8'h00, preempt_classes ? 16_000 : 4_000);
      add_entry(list, 8'(1 << c), need + delta[c]);
      bound_length[p][c] = lengths[c];
    end
    close_cycle(list);
    list.base = master_ns;
    program_list(p, list, 1'b1);
  endtask

  task automatic bounds_round(longint magnitude, bit preempt_classes);
    for (int p = 0; p < N_LINE; p++) begin
      longint delta[7];
      int unsigned lengths[7];
      for (int c = 0; c < 7; c++) begin
        delta[c] = (c % 2 == 0) ? magnitude : -magnitude;
        if ($urandom_range(0, 1)) delta[c] = -delta[c];
        // class 6 gets exactly the window the rule asks for
        if (c == 6) delta[c] = 0;
        lengths[c] = (c % 3 == 0) ? 1518 : $urandom_range(60, 1518);
      end
      set_lanes(p, preempt_classes ? 8'h0f : 8'h00);
      bound_windows(p, delta, lengths, preempt_classes);
    end
    wait_changes();
    fork
      for (int p = 0; p < N_LINE; p++) begin
        for (int c = 0; c < 7; c++) begin
          fork
            automatic int unsigned port = p;
            automatic int unsigned tclass = c;
            begin
              repeat (2) begin
                void'(offer(port, tclass, bound_length[port][tclass]));
                wait_ns(gates[port].oper.cycle + 1_000);
              end
            end
          join_none
        end
      end
    join
    wait fork;
    wait_drained(300_000);
  endtask

  // Preemptable classes between holds with the hold advance and every
  // addFragSize. Two preemptable classes share the lane, and a copy that a
  // hold cuts stays in the lane's projection into the next window, so only
  // the drop and completion checks apply.
  task automatic hold_windows(int unsigned k);
    for (int p = 0; p < N_LINE; p++) service_exact[p] = 1'b0;
    for (int p = 0; p < N_LINE; p++) begin
      gate_config_t list;
      longint need;
      set_frag(p, k);
      set_lanes(p, 8'h0f);
      preempt_active[p] = 1'b1;
      set_hold_advance(p, longint'($urandom_range(100, 900)));
      need = admission_ns(p, 1518, 1'b1, 1'b1) + DROP_MARGIN;
      list = empty_list(0);
      // class 2 open over the first three entries, free only between the
      // holds and just above or below its bound; class 1 free with room
      add_entry(list, 8'h84, 3_000, GATE_OP_HOLD);
      add_entry(list, 8'h04,
                need + hold_advance[p] + HOLD_EARLY + (k[0] ? 0 : -1),
                GATE_OP_RELEASE);
      add_entry(list, 8'h84, 2_000, GATE_OP_HOLD);
      add_entry(list, 8'h02, need + hold_advance[p] + 300, GATE_OP_RELEASE);
      // class 0 open only under hold
      add_entry(list, 8'h81, 3_000, GATE_OP_HOLD);
      add_entry(list, 8'h80, 1_000, GATE_OP_RELEASE);
      close_cycle(list);
      list.base = master_ns;
      program_list(p, list, 1'b1);
    end
    wait_changes();
    fork
      for (int p = 0; p < N_LINE; p++) begin
        fork
          automatic int unsigned port = p;
          keep_offered(port, 2, $urandom_range(60, 1518), 3 * gates[port].oper.cycle);
          keep_offered(port, 1, $urandom_range(60, 1518), 3 * gates[port].oper.cycle);
          keep_offered(port, 7, $urandom_range(60, 200), 3 * gates[port].oper.cycle);
          void'(offer(port, 0, $urandom_range(60, 1518)));
        join_none
      end
    join
    wait fork;
    wait_drained(300_000);
    for (int p = 0; p < N_LINE; p++) service_exact[p] = 1'b1;
  endtask

  task automatic one_entry_lists();
    for (int p = 0; p < N_LINE; p++) begin
      gate_config_t list;
      list = empty_list(0);
      // interval above the cycle: the entry is cut at the cycle end
      add_entry(list, 8'b1010_1010, 70_000);
      list.cycle = $urandom_range(0, 1) ? 50_000 : 90_000;
      list.base = master_ns;
      set_lanes(p, 8'h00);
      program_list(p, list, 1'b1);
    end
    wait_changes();
    for (int p = 0; p < N_LINE; p++)
      for (int c = 0; c < NUM_CLASSES; c++) void'(offer(p, c, $urandom_range(60, 1518)));
    wait_drained(200_000);
  endtask

  // Every class stays loaded, so lower classes wait behind higher ones and
  // only the drop and completion checks apply
  task automatic short_and_long_sums();
    for (int p = 0; p < N_LINE; p++) service_exact[p] = 1'b0;
    for (int p = 0; p < N_LINE; p++) begin
      gate_config_t list;
      list = empty_list(0);
      add_entry(list, 8'h0f, 6_000);
      add_entry(list, 8'hf0, 16_000);
      add_entry(list, 8'h3c, 9_000);
      // sum 31 us: the last entry holds to the end of a 40 us cycle, or is
      // cut by a 20 us one, which ends class 4 to 7 early
      list.cycle = (p == 0) ? 40_000 : 20_000;
      list.base = master_ns;
      set_lanes(p, 8'h00);
      program_list(p, list, 1'b1);
    end
    wait_changes();
    fork
      for (int p = 0; p < N_LINE; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          fork
            automatic int unsigned port = p;
            automatic int unsigned tclass = c;
            keep_offered(port, tclass, $urandom_range(60, 1518), 150_000);
          join_none
        end
      end
    join
    wait fork;
    wait_drained(300_000);
    for (int p = 0; p < N_LINE; p++) service_exact[p] = 1'b1;
  endtask

  int unsigned spans[5] = '{9, 20, 64, 200, 248};

  task automatic windows_run();
    for (int p = 0; p < N_LINE; p++) begin
      service_exact[p] = 1'b1;
      set_lanes(p, 8'h00);
      frag_k[p] = 0;
    end
    foreach (spans[i]) long_windows(spans[i]);
    one_entry_lists();
    short_and_long_sums();
    bounds_round(40, 1'b0);
    bounds_round(1, 1'b0);
    for (int p = 0; p < N_LINE; p++) preempt_active[p] = 1'b1;
    bounds_round(40, 1'b1);
    bounds_round(1, 1'b1);
    for (int unsigned k = 0; k < 4; k++) hold_windows(k);
    for (int p = 0; p < N_LINE; p++) service_exact[p] = 1'b0;
    drain_open(1_000_000);
  endtask

  // CHANGE RUN
  // Changes requested the shortest allowed time before Tc with long frames
  // offered, changes that keep a class open across Tc and ones that close
  // it, and steps forward and back, each with long frames in the classes
  // concerned.
  task automatic change_soon(int unsigned p, bit keep_open);
    gate_config_t list;
    longint base;
    list = empty_list(0);
    if (keep_open) begin
      add_entry(list, 8'h0f, 14_000);
      add_entry(list, 8'hf0, 14_000);
    end else begin
      add_entry(list, 8'hf0, 14_000);
      add_entry(list, 8'h0f, 14_000);
    end
    close_cycle(list);
    request_soon(p, list);
  endtask

  // Writes a list and requests its change with the base time just past the
  // setup margin of the request, or in the past on odd calls
  int unsigned soon_calls = 0;

  task automatic request_soon(int unsigned p, gate_config_t list);
    longint taken;
    while (gates[p].pending || step_pending) @(posedge clk);
    for (int unsigned i = 0; i < list.length; i++) write_entry(p, i, list.entries[i]);
    gate_write(p, 8'h08, 32'(list.length), taken);
    gate_write(p, 8'h18, 32'(list.cycle), taken);
    gate_write(p, 8'h1C, 32'(list.extension), taken);
    gate_write(p, 8'h04, 32'(list.gate_states), taken);
    gates[p].set_admin_gates(list.gate_states, taken);
    soon_calls++;
    if (soon_calls % 2 == 0) list.base = master_ns + 4096 + 140;
    else list.base = master_ns - longint'($urandom_range(0, 2 * list.cycle));
    if (list.base < 0) list.base = 0;
    write_time(p, 8'h0C, list.base);
    gate_write(p, 8'h24, 32'h1, taken);
    gates[p].admin = list;
    cache_dirty[p] = 1'b1;
    if (gates[p].request_change(taken)) begin
      last_request_cycle[p] = cycle;
      $display("%s: port %0d change requested at %0d for %0d, %0d ns ahead", NAME, p, taken,
               gates[p].change_time, gates[p].change_time - taken);
    end else begin
      fail($sformatf("port %0d: change at %0d refused", p, taken));
    end
  endtask

  task automatic change_run();
    for (int p = 0; p < N_LINE; p++) begin
      gate_config_t list;
      set_lanes(p, 8'h00);
      frag_k[p] = $urandom_range(0, 3);
      traffic[p] = 8'hff;
      list = empty_list(0);
      add_entry(list, 8'h0f, 15_000);
      add_entry(list, 8'hff, 10_000);
      close_cycle(list);
      list.base = master_ns;
      program_list(p, list, 1'b1);
    end
    max_length = 1518;
    backlog = 2;
    source_on = 1'b1;
    wait_changes();
    for (int round = 0; round < 16; round++) begin
      int unsigned p;
      p = round % N_LINE;
      fork
        change_soon(p, round % 4 < 2);
        begin
          // long frames of the classes open in the old list's last entry
          for (int k = 0; k < 6; k++) begin
            void'(offer(p, $urandom_range(0, 3), $urandom_range(1000, 1518)));
            wait_ns(700);
          end
        end
      join
      wait_ns(longint'($urandom_range(20_000, 60_000)));
      case (round % 4)
        1: step_time(longint'($urandom_range(1_000, 40_000)));
        3: step_time(-longint'($urandom_range(1_000, 40_000)));
        default: ;
      endcase
    end
    drain_open(1_000_000);
  endtask

  // HOLD ACCEPT RUN
  // The running list is requested again on its own origin, timed so that
  // the acceptance comes 60 to 200 ns after hold has risen for a hold entry
  // that is still four entries past the next one. Preemptable and express
  // traffic run throughout, and the hold checks above judge every cycle.
  // The first request of each port is followed by a second one while it is
  // prepared, which must be refused and counted.
  localparam longint ACCEPT_AFTER_REQUEST_NS = 833;  // 300 cycles

  function automatic gate_config_t hold_accept_list(int unsigned p);
    gate_config_t list;
    longint held;
    held = (p < N_GMII) ? 4_000 : 1_500;
    list = empty_list(0);
    add_entry(list, 8'hff, (p < N_GMII) ? 9_000 : 5_000);
    for (int i = 0; i < 4; i++) add_entry(list, 8'hff, 40);
    add_entry(list, 8'hff, held, GATE_OP_HOLD);
    add_entry(list, 8'hff, held, GATE_OP_RELEASE);
    close_cycle(list);
    return list;
  endfunction

  task automatic hold_accept_run();
    for (int p = 0; p < N_LINE; p++) begin
      gate_config_t list;
      set_lanes(p, 8'h0f);
      preempt_active[p] = 1'b1;
      frag_k[p] = $urandom_range(0, 3);
      traffic[p] = 8'hff;
      set_hold_advance(p, 400);
      list = hold_accept_list(p);
      list.base = master_ns + 10_000;
      program_list(p, list, 1'b1);
    end
    source_on = 1'b1;
    wait_changes();
    for (int round = 0; round < 4 * N_LINE; round++) begin
      int unsigned p;
      gate_config_t list;
      longint origin;
      longint rise;
      longint accept_at;
      longint taken;
      p = round % N_LINE;
      list = hold_accept_list(p);
      origin = gates[p].oper.base;
      list.base = origin;
      program_list(p, list, 1'b0);

      // first hold rise that leaves room for the request
      rise = origin + longint'(list.entries[0].interval) + 160 - hold_advance[p];
      rise += ((master_ns + 2_000 - rise) / list.cycle + 1) * list.cycle;
      accept_at = rise + 70 + 40 * longint'(round / N_LINE);
      wait_until(accept_at - ACCEPT_AFTER_REQUEST_NS - 4);
      gate_write(p, 8'h24, 32'h1, taken);
      gates[p].admin = list;
      cache_dirty[p] = 1'b1;
      if (gates[p].request_change(taken)) begin
        last_request_cycle[p] = cycle;
      end else begin
        fail($sformatf("port %0d: change at %0d refused", p, taken));
      end
      accept_at = taken + ACCEPT_AFTER_REQUEST_NS;
      if (accept_at < rise + 60 || accept_at > rise + 200)
        fail($sformatf("port %0d: acceptance at %0d, %0d ns after the hold rise", p, accept_at,
                       accept_at - rise));
      $display("%s: port %0d change requested at %0d, accepted %0d ns after the hold rise", NAME,
               p, taken, accept_at - rise);

      // a second request while the first is prepared is refused and counted
      if (round < N_LINE) begin
        logic [31:0] value;
        repeat (100 + 40 * round) @(posedge clk);
        gate_write(p, 8'h24, 32'h1, taken);
        if (gates[p].request_change(taken)) fail($sformatf("port %0d: second change taken", p));
        repeat (2) @(posedge clk);
        gate_read(p, 8'h38, value);
        if (value != gates[p].errors)
          fail($sformatf("port %0d: CONFIG_CHANGE_ERROR %0d during a preparation, model %0d", p,
                         value, gates[p].errors));
      end
      while (gates[p].pending) @(posedge clk);
      wait_ns(2_000);
    end
    drain_open(1_000_000);
  endtask

  // HOLD STEP RUN
  // Steps forward and back that land 20 to 600 ns before a hold entry, so
  // that hold must be high from the first cycle after the step or rise
  // within the first cycles, both inside the cycle of the point and with
  // the hold entry first in the next cycle. Hold is checked after each step.
  function automatic gate_config_t hold_step_list(int unsigned p, bit hold_first);
    gate_config_t list;
    longint held;
    held = (p < N_GMII) ? 4_000 : 1_500;
    list = empty_list(0);
    if (hold_first) begin
      add_entry(list, 8'hff, held, GATE_OP_HOLD);
      add_entry(list, 8'hff, held, GATE_OP_RELEASE);
      add_entry(list, 8'hff, (p < N_GMII) ? 9_000 : 5_000);
    end else begin
      list = hold_accept_list(p);
    end
    close_cycle(list);
    return list;
  endfunction

  // start of the hold entry in its cycle
  function automatic longint hold_offset(gate_config_t list);
    longint offset;
    offset = 0;
    for (int unsigned i = 0; i < list.length; i++) begin
      if (list.entries[i].op == GATE_OP_HOLD) return offset;
      offset += longint'(list.entries[i].interval);
    end
    return offset;
  endfunction

  task automatic hold_step_run();
    longint lead[6] = '{20, 100, 250, 390, 410, 600};
    for (int p = 0; p < N_LINE; p++) begin
      set_lanes(p, 8'h0f);
      preempt_active[p] = 1'b1;
      frag_k[p] = $urandom_range(0, 3);
      traffic[p] = 8'hff;
      set_hold_advance(p, 400);
    end
    for (int layout = 0; layout < 2; layout++) begin
      for (int p = 0; p < N_LINE; p++) begin
        gate_config_t list;
        list = hold_step_list(p, layout == 1);
        list.base = master_ns + 10_000;
        program_list(p, list, 1'b1);
      end
      wait_changes();
      source_on = 1'b1;
      for (int round = 0; round < 12; round++) begin
        int unsigned p;
        gate_config_t list;
        longint point;
        longint cycles;
        p = round % N_LINE;
        list = gates[p].oper;
        // a cycle three ahead of the step, or two behind it
        cycles = (round % 4 < 2) ? 3 : -2;
        point = master_ns + STEP_LEAD + cycles * list.cycle;
        point -= (point - list.base) % list.cycle;
        point += hold_offset(list) - lead[round % 6];
        step_time(point, 1'b1);
        $display("%s: port %0d stepped to %0d, %0d ns before its hold entry", NAME, p, point,
                 lead[round % 6]);
        wait_ns(longint'($urandom_range(3_000, 12_000)));
      end
    end
    drain_open(1_000_000);
  endtask

  // HOLD STEP CHANGE RUN
  // Forward steps into the old list of a pending change, each commanded
  // 400 ns into a hold entry and landing 150 to 380 ns before the next time
  // the hold level is set, so hold must stay high through the step. That
  // level is set by a hold entry of a later old cycle well before Tc, or by
  // the new list at Tc: with Tc on an old cycle start, inside an old cycle
  // so that the old entry after the point is cut, inside the extension of
  // the last old cycle, and on an old cycle start with a new list whose
  // first entry takes the wrapped level. Besides the hold checks of every
  // cycle, hold must not rise again between the command and that level.
  localparam longint STEP_CHANGE_EXTENSION = 2_000;

  logic [N_LINE-1:0] hold_last = '0;
  int unsigned hold_rises[N_LINE];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < N_LINE; p++) if (mm_hold[p] && !hold_last[p]) hold_rises[p]++;
      hold_last <= mm_hold;
    end
  end

  function automatic gate_config_t step_change_list(bit wrapped);
    gate_config_t list;
    list = empty_list(0);
    if (wrapped) begin
      add_entry(list, 8'hff, 500);
      add_entry(list, 8'hff, 500, GATE_OP_RELEASE);
      add_entry(list, 8'hff, 5_500, GATE_OP_HOLD);
    end else begin
      add_entry(list, 8'hff, 3_000, GATE_OP_HOLD);
      add_entry(list, 8'hff, 500, GATE_OP_RELEASE);
      add_entry(list, 8'hff, 3_000);
    end
    close_cycle(list);
    list.extension = STEP_CHANGE_EXTENSION;
    return list;
  endfunction

  // end of the release entry in its cycle
  function automatic longint release_end(gate_config_t list);
    longint offset;
    offset = 0;
    for (int unsigned i = 0; i < list.length; i++) begin
      offset += longint'(list.entries[i].interval);
      if (list.entries[i].op == GATE_OP_RELEASE) return offset;
    end
    return offset;
  endfunction

  // kind 0: the next old cycle, 1: Tc on an old cycle start, 2: an old
  // entry cut, 3: Tc in the extension, 4: the wrapped level at Tc
  task automatic hold_step_change_round(int unsigned p, int unsigned kind, longint lead);
    gate_config_t old_list;
    gate_config_t new_list;
    longint cycle_ns;
    longint start;
    longint change_at;
    longint command_at;
    longint level_at;
    longint point;
    int unsigned rises;
    old_list = gates[p].oper;
    cycle_ns = old_list.cycle;
    new_list = step_change_list(kind == 4);
    // an old cycle start far enough ahead for the request and the lead
    start = old_list.base + ((master_ns + 26_000 - old_list.base) / cycle_ns + 1) * cycle_ns;
    case (kind)
      0: change_at = start + longint'($urandom_range(9, 11)) * cycle_ns;
      2: change_at = start + release_end(old_list) - 50;
      3: change_at = start + 1_000;
      default: change_at = start;
    endcase
    new_list.base = change_at;
    program_list(p, new_list, 1'b1);
    if (gates[p].change_time != change_at)
      fail($sformatf("port %0d: change time %0d, asked for %0d", p, gates[p].change_time,
                     change_at));
    command_at = start - 2 * cycle_ns + hold_offset(old_list) + 400;
    if (kind == 0) level_at = command_at - 400 + longint'($urandom_range(1, 3)) * cycle_ns;
    else level_at = change_at;
    point = level_at - lead;
    if (master_ns >= command_at)
      fail($sformatf("port %0d: step command due at %0d, now %0d", p, command_at, master_ns));
    wait_until(command_at);
    if (!mm_hold[p]) fail($sformatf("port %0d: hold low 400 ns into a hold entry", p));
    rises = hold_rises[p];
    step_time(point, 1'b1);
    $display("%s: port %0d stepped to %0d, %0d ns before a hold level, kind %0d, Tc %0d", NAME,
             p, point, lead, kind, change_at);
    wait_until(level_at + 250);
    if (!mm_hold[p] || hold_rises[p] != rises)
      fail($sformatf(
           "port %0d: hold %0b at %0d with %0d rises after the step, kind %0d",
           p,
           mm_hold[p],
           master_ns,
           hold_rises[p] - rises,
           kind
           ));
    while (gates[p].pending) @(posedge clk);
    wait_ns(2_000);
  endtask

  task automatic hold_step_change_run();
    longint lead[4] = '{150, 220, 295, 380};
    for (int p = 0; p < N_LINE; p++) begin
      gate_config_t list;
      set_lanes(p, 8'h0f);
      preempt_active[p] = 1'b1;
      frag_k[p] = $urandom_range(0, 3);
      traffic[p] = 8'hff;
      set_hold_advance(p, 400);
      list = step_change_list(1'b0);
      list.base = master_ns + 10_000;
      program_list(p, list, 1'b1);
    end
    wait_changes();
    source_on = 1'b1;
    for (int pass = 0; pass < 2; pass++) begin
      for (int unsigned kind = 0; kind < 5; kind++) begin
        for (int p = 0; p < N_LINE; p++) begin
          hold_step_change_round(p, kind, lead[(2 * pass + kind + p) % 4]);
        end
      end
      // back to the list that the old-list kinds start from, on an old
      // cycle start, and with no extension before the drain
      for (int p = 0; p < N_LINE; p++) begin
        gate_config_t old_list;
        gate_config_t list;
        old_list = gates[p].oper;
        list = step_change_list(1'b0);
        if (pass == 1) list.extension = 0;
        list.base = old_list.base +
            ((master_ns + 10_000 - old_list.base) / old_list.cycle + 1) * old_list.cycle;
        program_list(p, list, 1'b1);
      end
      wait_changes();
    end
    drain_open(1_000_000);
  endtask

  // HOLD ACCEPT EXTENSION RUN
  // A list of a hold, a release and a long SetGateStates entry, with a
  // cycle extension of 2 us, is changed to a list that starts with a
  // release, with Tc 4 us after an old cycle start S1 and the request 1,400
  // to 1,600 ns before S1. The cycle from S1 starts after A and is extended
  // to Tc, so the old cycle at S1 + 3 us with its hold entry never starts.
  // Hold must follow the rule in every cycle from the release before S1 to
  // past the new list's hold entry, for advances of 0, 200 and 400 ns, and
  // rise once at S1 and once for the new list's hold entry. A last round
  // with an advance of 3,800 ns has passed the removed hold entry at the
  // acceptance, and hold must still fall between S1 + 500 and S1 + 1,200.
  localparam longint EXTENSION_CYCLE = 3_000;
  localparam longint EXTENSION_TC = 4_000;  // Tc after S1

  int unsigned extension_failures = 0;
  int unsigned extension_samples = 0;

  function automatic gate_config_t extension_old_list();
    gate_config_t list;
    list = empty_list(0);
    add_entry(list, 8'hff, 500, GATE_OP_HOLD);
    add_entry(list, 8'hff, 500, GATE_OP_RELEASE);
    add_entry(list, 8'hff, 2_000);
    list.cycle = EXTENSION_CYCLE;
    list.extension = 2_000;
    return list;
  endfunction

  function automatic gate_config_t extension_new_list();
    gate_config_t list;
    list = empty_list(0);
    add_entry(list, 8'hff, 1_000, GATE_OP_RELEASE);
    add_entry(list, 8'hff, 500, GATE_OP_HOLD);
    add_entry(list, 8'hff, 1_500);
    list.cycle = EXTENSION_CYCLE;
    return list;
  endfunction

  // Hold level of the case at time t: the old list up to the end of its
  // hold entry at S1, nothing in the extended cycle, then the new list
  // from Tc, whose SetGateStates entry keeps the level of its hold entry
  function automatic logic extension_level(longint s1, longint t);
    longint change_at;
    longint phase;
    change_at = s1 + EXTENSION_TC;
    if (t >= change_at) return ((t - change_at) % EXTENSION_CYCLE) >= 1_000;
    if (t >= s1) return t < s1 + 500;
    phase = (t - s1) % EXTENSION_CYCLE;
    if (phase < 0) phase += EXTENSION_CYCLE;
    return phase < 500;
  endfunction

  // First rise of the level after t
  function automatic longint extension_rise(longint s1, longint t);
    longint change_at;
    change_at = s1 + EXTENSION_TC;
    if (t < s1) return s1 - ((s1 - t - 1) / EXTENSION_CYCLE) * EXTENSION_CYCLE;
    if (t < change_at + 1_000) return change_at + 1_000;
    return change_at + 1_000 + ((t - change_at - 1_000) / EXTENSION_CYCLE + 1) * EXTENSION_CYCLE;
  endfunction

  // Hold when the level is set at some time in [t, t + window]
  function automatic logic extension_hold(longint s1, longint t, longint window);
    return extension_level(s1, t) || extension_rise(s1, t) <= t + window;
  endfunction

  // Rises of hold by the rule in (first, last]
  function automatic int unsigned extension_rises(longint s1, longint first, longint last,
                                                  longint window);
    int unsigned count;
    count = 0;
    for (longint t = first + 1; t <= last; t++)
      if (extension_hold(s1, t, window) && !extension_hold(s1, t - 1, window)) count++;
    return count;
  endfunction

  // Every cycle from first to last: hold high where the rule asks for it,
  // and low where it is not allowed even 6 ns early
  task automatic extension_watch(int unsigned p, longint s1, longint first, longint last);
    while (dut_ns < first) @(negedge clk);
    while (dut_ns <= last) begin
      logic must;
      logic may;
      extension_samples++;
      must = extension_hold(s1, dut_ns, hold_advance[p]);
      may  = extension_hold(s1, dut_ns, hold_advance[p] + HOLD_EARLY);
      if ((mm_hold[p] && !may) || (!mm_hold[p] && must)) begin
        extension_failures++;
        if (extension_failures <= 20)
          fail($sformatf("port %0d: hold %0b at %0d (S1 + %0d) with advance %0d, rule %0b",
                         p, mm_hold[p], dut_ns, dut_ns - s1, hold_advance[p], must));
      end
      @(negedge clk);
    end
  endtask

  task automatic extension_round(int unsigned p, longint advance);
    gate_config_t list;
    longint origin;
    longint s1;
    longint change_at;
    longint taken;
    int unsigned rises[4];
    longint read_at[4];
    set_hold_advance(p, advance);
    list = extension_old_list();
    list.base = master_ns + 10_000;
    program_list(p, list, 1'b1);
    while (gates[p].pending) @(posedge clk);
    origin = gates[p].oper.base;
    s1 = origin + ((master_ns + 12_000 - origin) / EXTENSION_CYCLE + 1) * EXTENSION_CYCLE;
    change_at = s1 + EXTENSION_TC;
    list = extension_new_list();
    list.base = change_at;
    program_list(p, list, 1'b0);
    fork
      extension_watch(p, s1, s1 - 2_400, change_at + 2_500);
    join_none

    wait_until(s1 - 2_400);
    rises[0] = hold_rises[p];
    wait_until(s1 - 1_420 - longint'($urandom_range(0, 160)));
    gate_write(p, 8'h24, 32'h1, taken);
    gates[p].admin = list;
    cache_dirty[p] = 1'b1;
    if (gates[p].request_change(taken)) last_request_cycle[p] = cycle;
    else fail($sformatf("port %0d: change at %0d refused", p, taken));
    if (taken < s1 - 1_600 || taken > s1 - 1_400)
      fail($sformatf("port %0d: request at S1 - %0d", p, s1 - taken));
    if (gates[p].change_time != change_at)
      fail($sformatf("port %0d: change time %0d, asked for %0d", p, gates[p].change_time,
                     change_at));
    $display("%s: port %0d change requested at S1 - %0d, S1 %0d, Tc %0d, advance %0d", NAME, p,
             s1 - taken, s1, change_at, advance);

    // The rises where the MAC's TX_MM_HOLDS would be read: one for S1 and
    // one for the new list's hold entry, with none between, at the smaller
    // advances
    read_at[0] = s1 - 2_400;
    read_at[1] = s1 + 1_500;
    read_at[2] = change_at + 300;
    read_at[3] = change_at + 1_250;
    for (int k = 1; k < 4; k++) begin
      int unsigned expected;
      wait_until(read_at[k]);
      rises[k] = hold_rises[p];
      expected = extension_rises(s1, read_at[k-1], read_at[k], advance);
      if (rises[k] - rises[k-1] != expected)
        fail($sformatf("port %0d: %0d hold rises from S1 + %0d to S1 + %0d, rule %0d, advance %0d",
                       p, rises[k] - rises[k-1], read_at[k-1] - s1, read_at[k] - s1, expected,
                       advance));
    end
    wait fork;
  endtask

  task automatic hold_extension_run();
    longint advance[4] = '{0, 200, 400, 3_800};
    set_lanes(0, 8'h0f);
    preempt_active[0] = 1'b1;
    set_frag(0, 0);
    foreach (advance[i]) extension_round(0, advance[i]);
    // each round watches about 3,200 cycles
    if (extension_samples < 12_000)
      fail($sformatf("hold watched in %0d cycles only", extension_samples));
    $display("%s: hold checked by the rule in %0d cycles, %0d broke it", NAME, extension_samples,
             extension_failures);
  endtask

  // A copy that comes back late again and again waits for a window it
  // cannot use. Forced returns and returns near a step or a change request
  // do not count, and only the windows run, with light express load, is
  // checked.
  localparam int unsigned LATE_LOOP = 3;

  function automatic void check_late_loops();
    foreach (loop_returns[id]) begin
      int unsigned real_returns;
      real_returns = loop_returns[id];
      if (real_returns > LATE_LOOP && !preempt_toggled[copies[id].port])
        fail($sformatf(
             "copy %0d of port %0d class %0d (%0d bytes, lane %0d) returned late %0d times",
             id, copies[id].port, copies[id].tclass, copies[id].wire_length, copies[id].preempt,
             real_returns));
    end
  endfunction

  // RUN FIGURES OF THE GATE ENGINES
  // The window figures against the model's usable windows of the running
  // list and of a pending list whose walk is done, and hold_remain against
  // the model's next hold rise less the advance and the 6 ns of early rise.
  localparam longint RUN_MAX = (1 << GATE_RUN_W) - 1;

  int unsigned run_checks = 0;
  int unsigned run_failures = 0;

  function automatic longint expected_figure(int p, int c, int kind);
    longint value;
    value = oper_window[p][c][kind];
    if (value == -NEVER) value = 0;
    if (gates[p].pending && cycle > last_request_cycle[p] + WALK_CYCLES &&
        next_window[p][c][kind] > value)
      value = next_window[p][c][kind];
    return (value == NEVER || value > RUN_MAX) ? RUN_MAX : value;
  endfunction

  // Time of the next rise of the hold level at or after now, NEVER for none
  // within the horizon
  function automatic longint next_hold_rise(int p, longint horizon);
    gate_model ahead;
    if (gates[p].hold) return master_ns;
    ahead = gates[p].copy();
    forever begin
      longint at;
      at = ahead.next_event();
      if (at > master_ns + horizon) return NEVER;
      ahead.process_event(at);
      if (ahead.hold) return at;
    end
  endfunction

  // Called from the cycle's checks, before the model moves on to the next
  // cycle, so that the figures of the cycle meet the model at the same time
  function automatic void check_runs();
    for (int p = 0; p < N_LINE; p++) begin
      bit settled;
      gate_runs_t figures;
      figures = observed_runs[p];
      settled = windows_settled(p, EXACT_CYCLES) && !step_pending && gates[p].enabled &&
          gates[p].changes == window_changes[p] && gates[p].pending == window_pending[p] &&
          cycle > change_write_cycle[p] + REFUSAL_CYCLES &&
          (cycle > last_request_cycle[p] + WALK_CYCLES || !gates[p].pending) &&
          cycle > last_request_cycle[p] + SETTLE_CYCLES;
      if (!settled) continue;
      if (!window_valid[p]) refresh_windows(p);
      run_checks++;
      if (figures.windows_known != gates[p].running) begin
        run_failures++;
        fail($sformatf("port %0d: windows_known %0b at %0d, running %0b pending %0b", p,
                       figures.windows_known, master_ns, gates[p].running, gates[p].pending));
      end
      if (!figures.windows_known) continue;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        longint window;
        longint free_window;
        window = expected_figure(p, c, 0);
        free_window = expected_figure(p, c, 1);
        if (longint'(figures.window[c]) != window ||
            longint'(figures.free_window[c]) != free_window) begin
          run_failures++;
          if (run_failures <= 20)
            fail($sformatf(
                 "port %0d class %0d: window %0d free window %0d at %0d, model %0d and %0d",
                 p, c, figures.window[c], figures.free_window[c], master_ns, window,
                 free_window));
          if (run_failures == 1) dump_model(p);
        end
      end
      check_hold_remain(p, figures);
    end
  endfunction

  // How far the next hold rise can be: within two cycles of the list that
  // holds, none without a hold entry
  function automatic bit holds_in(gate_config_t list);
    for (int unsigned i = 0; i < entries_inside(list); i++)
      if (list.entries[i].op == GATE_OP_HOLD) return 1'b1;
    return 1'b0;
  endfunction

  function automatic longint hold_horizon(int p);
    longint horizon;
    horizon = 0;
    if (gates[p].running && holds_in(gates[p].oper)) horizon = 2 * gates[p].oper.cycle + 1;
    if (gates[p].pending && holds_in(gates[p].next))
      horizon = gates[p].change_time - master_ns + 2 * gates[p].next.cycle + 1;
    else if (gates[p].pending && horizon != 0) horizon = gates[p].change_time - master_ns + 1;
    if (horizon > longint'(1 << GATE_REMAIN_W)) horizon = longint'(1 << GATE_REMAIN_W);
    return horizon;
  endfunction

  function automatic void check_hold_remain(int p, gate_runs_t figures);
    longint rise;
    longint expected;
    bit exact;
    rise = next_hold_rise(p, hold_horizon(p));
    if (rise == NEVER) expected = NEVER;
    else begin
      expected = rise - hold_advance[p] - 6 - master_ns;
      if (expected < 0) expected = 0;
    end
    // a pending change bounds it at Tc, or at the request's earliest time,
    // and the figure may lag a fall of the hold by a few cycles
    exact = !gates[p].pending;
    foreach (levels[p][i]) if (levels[p][i].at > master_ns - 20) exact = 1'b0;
    if (!figures.hold_limited) begin
      if (expected != NEVER && expected < longint'(1 << GATE_REMAIN_W) - 1 - 10 && exact) begin
        run_failures++;
        fail($sformatf("port %0d: hold not limited at %0d, hold rises at %0d", p, master_ns, rise));
      end
      return;
    end
    if (expected != NEVER && longint'(figures.hold_remain) > expected + 4) begin
      run_failures++;
      fail($sformatf("port %0d: hold_remain %0d at %0d, hold may rise in %0d ns", p,
                     figures.hold_remain, master_ns, expected));
    end else if (exact && expected != NEVER && expected < longint'(1 << GATE_REMAIN_W) - 1 - 10 &&
                 longint'(figures.hold_remain) + 4 < expected) begin
      run_failures++;
      fail($sformatf("port %0d: hold_remain %0d at %0d, hold rises %0d ns on", p,
                     figures.hold_remain, master_ns, expected));
    end
  endfunction
