// Gate timeline of one port as the scheduler testbench predicts it.

package sched_model_pkg;

  import mtn_pkg::*;

  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;
  localparam longint NS_PER_S = 1_000_000_000;
  localparam int unsigned LIST_SIZE = 256;

  typedef struct packed {
    logic [NUM_CLASSES-1:0] states;
    logic [31:0]            interval;  // ns
    gate_op_e               op;
  } gate_entry_t;

  typedef struct {
    longint                 base;                // ns since the epoch of PTP time
    longint                 cycle;               // ns
    longint                 extension;           // ns
    int unsigned            length;
    logic [NUM_CLASSES-1:0] gate_states;
    gate_entry_t            entries[LIST_SIZE];
  } gate_config_t;

  typedef struct {
    longint                 at;
    logic [NUM_CLASSES-1:0] gates;
    logic                   hold;           // hold or release op in force
    logic                   config_change;
    logic                   step;
  } gate_change_t;

  function automatic longint ns_of(ptp_time_t t);
    return longint'(t.sec) * NS_PER_S + longint'(t.ns);
  endfunction

  // First base + N * cycle (N >= 0) at or after t
  function automatic longint boundary_at_or_after(longint base, longint cycle, longint t);
    longint cycles;
    if (t <= base) return base;
    cycles = (t - base + cycle - 1) / cycle;
    return base + cycles * cycle;
  endfunction

  // Start of the cycle of a grid at origin + k x cycle that holds t
  function automatic longint cycle_start_of(longint origin, longint cycle, longint t);
    longint offset;
    offset = (t - origin) % cycle;
    if (offset < 0) offset += cycle;
    return t - offset;
  endfunction

  // Entries that start inside the cycle
  function automatic int unsigned entries_inside(gate_config_t list);
    longint offset;
    offset = 0;
    for (int unsigned i = 0; i < list.length; i++) begin
      if (offset >= list.cycle) return i;
      offset += longint'(list.entries[i].interval);
    end
    return list.length;
  endfunction

  // Entry in force at a position of a cycle. Entries that start at or past
  // the cycle time do not run, and the last one inside holds to the end.
  function automatic int unsigned entry_at(gate_config_t list, longint position);
    longint offset;
    int unsigned inside_count;
    inside_count = entries_inside(list);
    offset = 0;
    for (int unsigned i = 0; i + 1 < inside_count; i++) begin
      offset += longint'(list.entries[i].interval);
      if (position < offset) return i;
    end
    return inside_count - 1;
  endfunction

  // Hold level that wraps into a cycle: that of the last hold or release
  // entry inside the cycle, 0 when there is none
  function automatic logic wrap_level(gate_config_t list);
    logic level;
    level = 1'b0;
    for (int unsigned i = 0; i < entries_inside(list); i++) begin
      if (list.entries[i].op == GATE_OP_HOLD) level = 1'b1;
      else if (list.entries[i].op == GATE_OP_RELEASE) level = 1'b0;
    end
    return level;
  endfunction

  function automatic logic level_at(gate_config_t list, int unsigned index);
    logic level;
    level = wrap_level(list);
    for (int unsigned i = 0; i <= index; i++) begin
      if (list.entries[i].op == GATE_OP_HOLD) level = 1'b1;
      else if (list.entries[i].op == GATE_OP_RELEASE) level = 1'b0;
    end
    return level;
  endfunction

  // Entries shorter than 32 ns inside the cycle make a list invalid.
  function automatic bit list_valid(gate_config_t list);
    longint offset;
    int unsigned inside_count;
    if (list.length == 0 || list.length > LIST_SIZE || list.cycle < 32 ||
        list.extension >= list.cycle)
      return 1'b0;
    inside_count = entries_inside(list);
    offset = 0;
    for (int unsigned i = 0; i < inside_count; i++) begin
      longint length;
      length = longint'(list.entries[i].interval);
      if (i + 1 == inside_count) length = list.cycle - offset;
      if (length < 32) return 1'b0;
      offset += longint'(list.entries[i].interval);
    end
    return 1'b1;
  endfunction

  // Gate states of a list that took effect at its base and has run since
  function automatic logic [NUM_CLASSES-1:0] closed_form_gates(gate_config_t list, longint t);
    if (t < list.base) return list.gate_states;
    return list.entries[entry_at(list, t-cycle_start_of(list.base, list.cycle, t))].states;
  endfunction

  // LIST ENGINE
  // Runs a gate list on event times as the gates document specifies it
  // (IEEE 802.1Q clause 8.6.9 with the project's change and step rules).
  class gate_model;
    gate_config_t admin;
    gate_config_t oper;  // base holds the origin of the running list
    gate_config_t next;  // admin values taken by the pending change
    bit enabled = 1'b0;
    bit running = 1'b0;
    bit pending = 1'b0;
    longint change_time = 0;
    longint accept_time = 0;  // cycles from here on may be extended
    longint now_ns = 0;
    longint cycle_start = 0;
    longint next_start = NEVER;
    longint entry_end = NEVER;
    int unsigned pointer = 0;
    int unsigned inside_count = 0;  // entries that start inside the cycle
    longint offsets[LIST_SIZE+1];  // start of each oper entry in its cycle
    logic wrap = 1'b0;  // hold level that wraps into a cycle
    logic [NUM_CLASSES-1:0] gates = '1;
    logic hold = 1'b0;  // hold level, not advanced
    longint last_close[NUM_CLASSES];
    longint last_open[NUM_CLASSES];
    int unsigned changes = 0;
    int unsigned errors = 0;
    longint setup_margin = 4096;
    longint accept_delay = 1000;
    gate_change_t log[$];
    gate_change_t hold_log[$];  // every change of the hold level
    bit logging = 1'b1;
    // Admin closes: classes closed by a write while no list runs stay open
    // until the engine's own generation advance and 363 cycles after it.
    logic [NUM_CLASSES-1:0] admin_waiting = '0;
    logic [NUM_CLASSES-1:0] admin_closing = '0;
    longint admin_advance_ns = NEVER;  // cycle of the advance for the waiting classes
    longint admin_close_ns = NEVER;
    longint admin_quiet_ns = -NEVER;  // no advance before this, after requests and advances
    longint admin_started_ns = -NEVER;  // cycle of the last admin advance

    function new();
      foreach (last_close[c]) begin
        last_close[c] = -NEVER;
        last_open[c]  = -NEVER;
      end
      admin.length = 0;
      oper.length  = 0;
    endfunction

    function gate_model copy();
      gate_model other;
      other = new this;
      other.log.delete();
      other.hold_log.delete();
      other.logging = 1'b0;
      return other;
    endfunction

    function void set_gates(logic [NUM_CLASSES-1:0] value, longint at, bit config_change = 1'b0,
                            bit step = 1'b0);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (gates[c] && !value[c]) last_close[c] = at;
        if (!gates[c] && value[c]) last_open[c] = at;
      end
      if (logging && (value != gates || config_change || step))
        log.push_back('{at: at, gates: value, hold: hold, config_change: config_change,
                      step: step});
      gates = value;
    endfunction

    function void set_hold(logic value, longint at);
      if (logging && value != hold)
        hold_log.push_back('{at: at, gates: gates, hold: value, config_change: 1'b0, step: 1'b0
                           });
      hold = value;
    endfunction

    function void execute(int unsigned index, longint at, bit config_change = 1'b0);
      gate_entry_t entry;
      entry = oper.entries[index];
      pointer = index;
      entry_end = (index + 1 < inside_count) ? cycle_start + offsets[index+1] : NEVER;
      if (entry.op == GATE_OP_HOLD) set_hold(1'b1, at);
      else if (entry.op == GATE_OP_RELEASE) set_hold(1'b0, at);
      set_gates(entry.states, at, config_change);
    endfunction

    function longint cycle_end_after(longint start);
      longint extension;
      if (pending) begin
        extension = (start >= accept_time) ? oper.extension : 0;
        if (change_time <= start + oper.cycle + extension) return change_time;
      end
      return start + oper.cycle;
    endfunction

    function void start_cycle(longint at, bit config_change = 1'b0);
      cycle_start = at;
      next_start  = cycle_end_after(at);
      set_hold(wrap, at);
      execute(0, at, config_change);
    endfunction

    function void install(longint origin);
      oper = next;
      oper.base = origin;
      inside_count = entries_inside(oper);
      wrap = wrap_level(oper);
      offsets[0] = 0;
      for (int unsigned i = 0; i < oper.length; i++)
      offsets[i+1] = offsets[i] + longint'(oper.entries[i].interval);
      pending = 1'b0;
      running = 1'b1;
      admin_drop();
      changes++;
    endfunction

    function longint core_cycles(int unsigned count);
      return longint'(real'(count) * 1000.0 / 360.0 + 0.5);
    endfunction

    function logic [NUM_CLASSES-1:0] admin_shown();
      return admin.gate_states | admin_waiting | admin_closing;
    endfunction

    function longint next_admin_event();
      longint at;
      at = NEVER;
      if (admin_waiting != '0 && admin_closing == '0) at = admin_advance_ns;
      if (admin_closing != '0 && admin_close_ns < at) at = admin_close_ns;
      return at;
    endfunction

    function void process_admin_event(longint at);
      if (admin_closing != '0 && at >= admin_close_ns) begin
        admin_closing = '0;
        admin_close_ns = NEVER;
        if (enabled && !running) set_gates(admin_shown(), at);
      end else begin
        admin_closing = admin_waiting;
        admin_waiting = '0;
        admin_close_ns = at + core_cycles(363);
        admin_started_ns = at;
        if (at + core_cycles(303) > admin_quiet_ns) admin_quiet_ns = at + core_cycles(303);
        admin_advance_ns = NEVER;
      end
    endfunction

    // Classes that a write closes wait for the advance
    function void admin_closes(logic [NUM_CLASSES-1:0] closed, logic [NUM_CLASSES-1:0] value,
                               longint t);
      admin_closing &= ~value;
      if (admin_waiting == '0 && closed != '0) begin
        admin_advance_ns = t;
        if (admin_quiet_ns > admin_advance_ns) admin_advance_ns = admin_quiet_ns;
        if (admin_closing != '0 && admin_close_ns - core_cycles(1) > admin_advance_ns)
          admin_advance_ns = admin_close_ns - core_cycles(1);
      end
      admin_waiting = (admin_waiting & ~value) | closed;
    endfunction

    function void admin_drop();
      admin_waiting = '0;
      admin_closing = '0;
      admin_advance_ns = NEVER;
      admin_close_ns = NEVER;
    endfunction

    function longint next_event();
      longint event_time;
      if (!enabled) return NEVER;
      event_time = NEVER;
      if (!running) begin
        if (pending) event_time = change_time;
      end else begin
        event_time = next_start;
        if (entry_end < event_time) event_time = entry_end;
      end
      return event_time;
    endfunction

    function void process_event(longint at);
      if (!running || at == next_start) begin
        if (pending && at >= change_time) begin
          install(at);
          start_cycle(at, 1'b1);
        end else begin
          start_cycle(at);
        end
      end else begin
        execute(pointer + 1, at);
      end
    endfunction

    function void advance(longint t);
      forever begin
        longint at;
        longint admin_at;
        at = next_event();
        admin_at = (enabled && !running) ? next_admin_event() : NEVER;
        if (at > t && admin_at > t) break;
        if (admin_at < at) begin
          process_admin_event(admin_at);
        end else begin
          process_event(at);
        end
      end
      if (t > now_ns) now_ns = t;
    endfunction

    // GATE_CONTROL.ENABLE. Disabled gates are all open with no hold, and a
    // pending change is dropped.
    function void enable(bit on, longint t);
      advance(t);
      if (on && !enabled) begin
        enabled = 1'b1;
        running = 1'b0;
        admin_drop();
        admin_closes(~admin.gate_states, admin.gate_states, t);
        set_gates(admin_shown(), t);
      end else if (!on && enabled) begin
        enabled = 1'b0;
        running = 1'b0;
        pending = 1'b0;
        admin_drop();
        set_hold(1'b0, t);
        set_gates('1, t);
      end
    endfunction

    // ADMIN_GATE_STATES, shown while no list has taken effect
    function void set_admin_gates(logic [NUM_CLASSES-1:0] value, longint t);
      advance(t);
      if (enabled && !running) admin_closes(admin.gate_states & ~value, value, t);
      admin.gate_states = value;
      if (enabled && !running) set_gates(admin_shown(), t);
    endfunction

    // CONFIG_CHANGE taken at time t. Returns 0 when the change is refused.
    function bit request_change(longint t);
      bit refused;
      advance(t);
      refused = !enabled || pending || !list_valid(admin);
      // The request and, 299 cycles on, its acceptance keep admin advances
      // 300 cycles away.
      if (t + core_cycles(301) > admin_quiet_ns) admin_quiet_ns = t + core_cycles(301);
      if (!refused && t + core_cycles(600) > admin_quiet_ns) admin_quiet_ns = t + core_cycles(600);
      if (admin_waiting != '0 && admin_advance_ns >= t && admin_advance_ns < admin_quiet_ns)
        admin_advance_ns = admin_quiet_ns;
      if (refused) begin
        errors++;
        return 1'b0;
      end
      pending = 1'b1;
      next = admin;
      accept_time = t + accept_delay;
      change_time = boundary_at_or_after(admin.base, admin.cycle, t + setup_margin);
      if (running && change_time < next_start) next_start = change_time;
      return 1'b1;
    endfunction

    // Position of the running list at time t from its origin and cycle
    function void place(longint t, bit config_change);
      longint start;
      int unsigned index;
      start = cycle_start_of(oper.base, oper.cycle, t);
      // inside the extension of the cycle before a pending change
      if (pending && change_time > t && change_time <= start + oper.extension)
        start = start - oper.cycle;
      cycle_start = start;
      next_start = cycle_end_after(start);
      index = entry_at(oper, t - start);
      pointer = index;
      entry_end = (index + 1 < inside_count) ? start + offsets[index+1] : NEVER;
      set_hold(level_at(oper, index), t);
      set_gates(oper.entries[index].states, t, config_change, 1'b1);
    endfunction

    // The time steps from t_old (reached by counting) to t_new.
    function void step(longint t_old, longint t_new);
      bit config_change;
      advance(t_old);
      now_ns = t_new;
      // The engine counts the admin closes in cycles, which a step leaves.
      if (admin_advance_ns != NEVER) admin_advance_ns += t_new - t_old;
      if (admin_close_ns != NEVER) admin_close_ns += t_new - t_old;
      if (admin_quiet_ns != -NEVER) admin_quiet_ns += t_new - t_old;
      if (admin_started_ns != -NEVER) admin_started_ns += t_new - t_old;
      // A step back leaves closes and opens of the old time ahead of the
      // new one. They are taken to the step, so that a copy started after
      // it is never judged by a close that the step undid.
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (last_close[c] > t_new) last_close[c] = t_new;
        if (last_open[c] > t_new) last_open[c] = t_new;
      end
      if (!enabled) return;
      accept_time   = -NEVER;
      config_change = 1'b0;
      if (pending && t_new >= change_time) begin
        install(change_time);
        config_change = 1'b1;
      end
      if (running) place(t_new, config_change);
    endfunction

    // First time at or after t at which class c is closed, looking no
    // further than horizon. NEVER when it stays open.
    // entries_ahead counts the entries that start up to the close.
    function longint next_close(int c, longint t, longint horizon);
      gate_model ahead;
      entries_ahead = 0;
      if (!gates[c]) return t;
      // remain counts an admin close from the second cycle after its advance
      if (enabled && !running && admin_closing[c] && t >= admin_started_ns + core_cycles(2) - 1)
        return (admin_close_ns > t + horizon) ? NEVER : admin_close_ns;
      ahead = copy();
      forever begin
        longint at;
        at = ahead.next_event();
        if (at > t + horizon) return NEVER;
        ahead.process_event(at);
        entries_ahead++;
        if (!ahead.gates[c]) return at;
      end
    endfunction

    int unsigned entries_ahead = 0;

    // Longest open time of a class in the steady run of the oper list
    function longint longest_window(int c);
      if (!running) return (enabled && !gates[c]) ? 0 : NEVER;
      return longest_open(oper, c);
    endfunction

    // Longest time a class is open with no hold in effect in the steady run
    // of the oper list. The hold rises advance ns ahead of a hold entry.
    function longint longest_free_window(int c, longint advance);
      if (!enabled) return NEVER;
      if (!running) return gates[c] ? NEVER : 0;
      return longest_free(oper, c, advance);
    endfunction
  endclass

  // WINDOWS OF A LIST
  // Length of each entry inside the cycle, the last one cut or stretched to
  // the cycle end
  function automatic longint inside_length(gate_config_t list, int unsigned index);
    longint offset;
    offset = 0;
    for (int unsigned i = 0; i < index; i++) offset += longint'(list.entries[i].interval);
    if (index + 1 == entries_inside(list)) return list.cycle - offset;
    return longint'(list.entries[index].interval);
  endfunction

  // Longest time class c stays open in the steady run of a list, runs that
  // wrap across the cycle end included. NEVER when it never closes.
  function automatic longint longest_open(gate_config_t list, int c);
    longint longest;
    longint run;
    longint head;
    longint offset;
    bit closed_somewhere;
    bit in_head;
    int unsigned inside_count;
    longest = 0;
    run = 0;
    head = 0;
    offset = 0;
    closed_somewhere = 1'b0;
    in_head = 1'b1;
    inside_count = entries_inside(list);
    for (int unsigned i = 0; i < inside_count; i++) begin
      longint length;
      length = longint'(list.entries[i].interval);
      if (i + 1 == inside_count) length = list.cycle - offset;
      offset += length;
      if (list.entries[i].states[c]) begin
        run += length;
        if (in_head) head += length;
      end else begin
        closed_somewhere = 1'b1;
        in_head = 1'b0;
        if (run > longest) longest = run;
        run = 0;
      end
    end
    if (!closed_somewhere) return NEVER;
    if (run + head > longest) longest = run + head;
    return longest;
  endfunction

  // Longest time class c is open with no hold in effect in the steady run of
  // a list, the hold rising advance ns ahead of each hold entry. 0 when it
  // has no such time, NEVER when it is never closed nor held.
  function automatic longint longest_free(gate_config_t list, int c, longint advance);
    longint points[$];
    longint rises[$];
    longint offsets[LIST_SIZE+1];
    logic level[LIST_SIZE];
    longint longest;
    longint run;
    bit bounded;
    int unsigned inside_count;
    inside_count = entries_inside(list);
    offsets[0] = 0;
    for (int unsigned i = 0; i < inside_count; i++) begin
      level[i] = level_at(list, i);
      offsets[i+1] = offsets[i] + longint'(list.entries[i].interval);
    end
    for (int k = 0; k < 5; k++) begin
      for (int unsigned i = 0; i < inside_count; i++) begin
        longint start;
        start = longint'(k) * list.cycle + offsets[i];
        if (k < 4) points.push_back(start);
        if (level[i] && !level[(i == 0) ? inside_count - 1 : i - 1]) begin
          rises.push_back(start);
          points.push_back(start - advance);
        end
      end
    end
    points.push_back(3 * list.cycle);
    points = points.find(x) with (x >= 0 && x <= 3 * list.cycle);
    points.sort();
    longest = 0;
    run = 0;
    bounded = 1'b0;
    for (int j = 0; j + 1 < points.size(); j++) begin
      longint middle;
      bit free;
      int unsigned index;
      if (points[j+1] == points[j]) continue;
      middle = (points[j] + points[j+1]) / 2;
      index = entry_at(list, middle % list.cycle);
      free = list.entries[index].states[c] && !level[index];
      foreach (rises[r]) if (rises[r] > middle && rises[r] - advance <= middle) free = 1'b0;
      if (free) begin
        run += points[j+1] - points[j];
        if (run > longest) longest = run;
      end else begin
        bounded = 1'b1;
        run = 0;
      end
    end
    return bounded ? longest : NEVER;
  endfunction

  // RANDOM LISTS
  function automatic gate_config_t random_list(longint cycle, int unsigned length,
                                               longint min_interval, bit overrun);
    gate_config_t list;
    for (int attempt = 0; attempt < 20; attempt++) begin
      list = random_list_once(cycle, length, min_interval, overrun);
      if (list_valid(list)) return list;
    end
    return random_list_once(cycle, length, min_interval, 1'b0);
  endfunction

  function automatic gate_config_t random_list_once(longint cycle, int unsigned length,
                                                    longint min_interval, bit overrun);
    gate_config_t list;
    longint left;
    list.cycle = cycle;
    list.extension = 0;
    list.base = 0;
    list.length = length;
    list.gate_states = NUM_CLASSES'($urandom);
    left = cycle;
    for (int unsigned i = 0; i < LIST_SIZE; i++) list.entries[i] = '0;
    for (int unsigned i = 0; i < length; i++) begin
      longint share;
      longint interval;
      share = left / longint'(length - i);
      if (share < min_interval) share = min_interval;
      interval = min_interval + longint'($urandom) % (2 * share - min_interval + 1);
      if (interval > 64'h0_ffff_ffff) interval = 64'h0_ffff_ffff;
      list.entries[i].interval = 32'(interval);
      list.entries[i].states   = NUM_CLASSES'($urandom);
      case ($urandom_range(
          0, 9
      ))
        0: list.entries[i].op = GATE_OP_HOLD;
        1: list.entries[i].op = GATE_OP_RELEASE;
        default: list.entries[i].op = GATE_OP_SET;
      endcase
      left -= interval;
      if (left < 0) left = 0;
    end
    // every hold is released within the cycle
    for (int unsigned i = 0; i < length; i++) begin
      if (list.entries[i].op == GATE_OP_HOLD) list.entries[length-1].op = GATE_OP_RELEASE;
    end
    // most lists fit their cycle; the rest run over and are cut at its end
    if (!overrun) begin
      longint sum;
      sum = 0;
      for (int unsigned i = 0; i < length; i++) sum += longint'(list.entries[i].interval);
      if (sum > cycle) begin
        for (int unsigned i = 0; i < length; i++) begin
          longint scaled;
          scaled = longint'(list.entries[i].interval) * cycle / sum;
          if (scaled < min_interval) scaled = min_interval;
          list.entries[i].interval = 32'(scaled);
        end
      end
    end
    return list;
  endfunction

endpackage
