// MAC hold and its time left across random gate list change acceptances.

`timescale 1ns / 1ps

module tb_gate_accept_random;
  import mtn_pkg::*;

  localparam realtime PERIOD = 2.7778ns;
  localparam int N = 2;
  localparam int SCRATCH = N;  // model slot for planning a round
  localparam int MAX_ENTRIES = 6;
  localparam longint BILLION = 1_000_000_000;
  localparam longint INF = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam longint MARGIN = 4096;
  localparam longint ACCEPT_NS = 1000;
  localparam longint ACCEPT_CYCLES = 300;
  localparam longint HOLD_EARLY = 6;
  localparam longint REMAIN_ALL = (1 << GATE_REMAIN_W) - 1;
  localparam longint NEW_LIST_BLANK = 8;  // cycles of a new list whose time left may read low
  localparam longint ADVANCE_SETTLE = 4;  // cycles until a written advance is in force
  localparam longint QUIET_NS = 100;  // hold unchanged by an advance write for this long
  localparam longint SHORTEST_CUT = 8;  // ns, old entries cut shorter than this are avoided
  localparam int LOOKAHEAD_SPAN = 7;  // entries that a hold advance must stay within
  localparam logic [31:0] INCR_FRAC = 32'hC71C71C7;

  `include "gate_regs.svh"

  int rounds = 200;  // changes per port
  longint trace_from = INF;
  longint trace_to = 0;

  `include "gate_bench_dut.svh"

  // TIME MASTER
  // The time unit at its reset increment, with no step and no rate change
  longint now_ns;
  logic [31:0] now_frac;
  longint cycle;

  always_comb begin
    bcast = '0;
    bcast.now.sec = SEC_W'(now_ns / BILLION);
    bcast.now.ns = NS_W'(now_ns % BILLION);
    bcast.now.frac = now_frac;
  end

  always @(posedge clk) begin
    logic [32:0] frac;
    frac = 33'(now_frac) + 33'(INCR_FRAC);
    now_frac <= frac[31:0];
    now_ns <= now_ns + 2 + longint'(frac[32]);
    cycle <= cycle + 1;
  end

  task automatic wait_until_ns(longint end_ns);
    while (now_ns < end_ns) @(posedge clk);
  endtask

  // BUS TASKS
  // Both ports share the register bus and the table interface, so each
  // access takes a lock. The cycle of a write's ready is sampled at the
  // falling edge, which gives t0 of a change request exactly.
  bit bus_busy;
  bit table_busy;

  task automatic bus_access(int port, int offset, bit write, logic [31:0] wdata,
                            output logic [31:0] rdata, output longint taken_ns,
                            output longint taken_cycle);
    while (bus_busy) @(posedge clk);
    bus_busy = 1'b1;
    @(posedge clk);
    reg_req <= '{
        valid: 1'b1,
        write: write,
        addr: 16'(port * 'h100 + offset),
        wdata: wdata,
        wstrb: 4'hf
    };
    do @(negedge clk); while (!reg_rsp.ready);
    taken_ns = now_ns;
    taken_cycle = cycle;
    rdata = reg_rsp.rdata;
    if (reg_rsp.error)
      $fatal(1, "testbench: access of port %0d offset 0x%0h answered an error", port, offset);
    @(posedge clk);
    reg_req <= '0;
    bus_busy = 1'b0;
  endtask

  task automatic reg_write(int port, int offset, logic [31:0] data);
    logic [31:0] unused;
    longint taken_ns;
    longint taken_cycle;
    bus_access(port, offset, 1'b1, data, unused, taken_ns, taken_cycle);
  endtask

  task automatic reg_read(int port, int offset, output logic [31:0] data);
    longint taken_ns;
    longint taken_cycle;
    bus_access(port, offset, 1'b0, '0, data, taken_ns, taken_cycle);
  endtask

  task automatic table_write(int port, int entry, logic [7:0] gates, gate_op_e op,
                             longint interval);
    while (table_busy) @(posedge clk);
    table_busy = 1'b1;
    @(posedge clk);
    tbl_req <= '{
        valid: 1'b1,
        table_id: TBL_GATE_LIST,
        op: TBL_OP_WRITE,
        index: 16'((port << 9) | entry),
        data: {214'd0, op, gates, 32'(interval)}
    };
    @(posedge clk);
    tbl_req <= '0;
    for (int n = 0; !tbl_rsp.done; n++) begin
      if (n == 2000) $fatal(1, "testbench: table write of port %0d never ends", port);
      @(posedge clk);
    end
    if (tbl_rsp.status != TBL_OK) $fatal(1, "testbench: table write of port %0d refused", port);
    table_busy = 1'b0;
  endtask

  // MODEL
  // Per port (and one planning slot) a running list and a pending one, each
  // in slot 0 or 1. The old list runs to Tc by the extension rule and the
  // new list runs on the grid of Tc from its entry 0.
  bit running[N+1];
  bit pending[N+1];
  int current[N+1];  // slot of the running list
  longint change_at[N+1];  // Tc
  longint accept_at[N+1];  // A
  longint earliest_at[N+1];  // t0 + MARGIN
  longint l_origin[N+1][2];
  longint l_cycle[N+1][2];
  longint l_extension[N+1][2];
  int l_length[N+1][2];
  int l_inside[N+1][2];
  longint l_offset[N+1][2][MAX_ENTRIES];
  longint l_interval[N+1][2][MAX_ENTRIES];
  logic [7:0] l_gates[N+1][2][MAX_ENTRIES];
  gate_op_e l_op[N+1][2][MAX_ENTRIES];
  bit l_level[N+1][2][MAX_ENTRIES];

  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b) != 0 && ((a < 0) != (b < 0))) q--;
    return q;
  endfunction

  // Offsets, entries inside the cycle and hold levels from the intervals
  // and operations. The entries before the first hold or release take the
  // level of the last one inside the cycle.
  function automatic void finish_list(int p, int slot);
    longint offset;
    bit level;
    offset = 0;
    l_inside[p][slot] = 0;
    for (int i = 0; i < l_length[p][slot]; i++) begin
      l_offset[p][slot][i] = offset;
      if (offset < l_cycle[p][slot]) l_inside[p][slot] = i + 1;
      offset += l_interval[p][slot][i];
    end
    level = 1'b0;
    for (int i = 0; i < l_inside[p][slot]; i++) begin
      if (l_op[p][slot][i] == GATE_OP_HOLD) level = 1'b1;
      if (l_op[p][slot][i] == GATE_OP_RELEASE) level = 1'b0;
    end
    for (int i = 0; i < l_inside[p][slot]; i++) begin
      if (l_op[p][slot][i] == GATE_OP_HOLD) level = 1'b1;
      if (l_op[p][slot][i] == GATE_OP_RELEASE) level = 1'b0;
      l_level[p][slot][i] = level;
    end
  endfunction

  // Every entry inside the cycle lasts 32 ns or more, the last one up to
  // the cycle end.
  function automatic bit list_valid(int p, int slot);
    for (int i = 0; i < l_inside[p][slot]; i++) begin
      longint span;
      span = (i + 1 < l_inside[p][slot]) ? l_interval[p][slot][i] :
          l_cycle[p][slot] - l_offset[p][slot][i];
      if (span < 32) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void copy_list(int to_port, int to_slot, int from_port, int from_slot);
    l_origin[to_port][to_slot] = l_origin[from_port][from_slot];
    l_cycle[to_port][to_slot] = l_cycle[from_port][from_slot];
    l_extension[to_port][to_slot] = l_extension[from_port][from_slot];
    l_length[to_port][to_slot] = l_length[from_port][from_slot];
    l_inside[to_port][to_slot] = l_inside[from_port][from_slot];
    for (int i = 0; i < MAX_ENTRIES; i++) begin
      l_offset[to_port][to_slot][i] = l_offset[from_port][from_slot][i];
      l_interval[to_port][to_slot][i] = l_interval[from_port][from_slot][i];
      l_gates[to_port][to_slot][i] = l_gates[from_port][from_slot][i];
      l_op[to_port][to_slot][i] = l_op[from_port][from_slot][i];
      l_level[to_port][to_slot][i] = l_level[from_port][from_slot][i];
    end
  endfunction

  // Entry of a list at t within the cycle from start to cycle_end
  function automatic void entry_in_cycle(int p, int slot, longint t, longint start,
                                         longint cycle_end, output int entry,
                                         output longint entry_end);
    entry = 0;
    for (int i = 0; i < l_inside[p][slot]; i++) if (start + l_offset[p][slot][i] <= t) entry = i;
    entry_end = cycle_end;
    if (entry + 1 < l_inside[p][slot] && start + l_offset[p][slot][entry+1] < cycle_end)
      entry_end = start + l_offset[p][slot][entry+1];
  endfunction

  // Slot, entry and end of the entry in force at t. Slot -1: no list runs.
  // The old cycle at S ends at Tc when Tc <= S + C + E for S at or after A,
  // and when Tc <= S + C for S before A. No old cycle starts after it.
  function automatic void locate(int p, longint t, output int slot, output int entry,
                                 output longint entry_end, output longint cycle_start);
    longint cycle_time;
    longint start;
    longint cycle_end;
    bit old;
    entry = 0;
    cycle_start = 0;
    old = pending[p] && t < change_at[p];
    if (pending[p] && !old) slot = 1 - current[p];
    else if (running[p]) slot = current[p];
    else begin
      slot = -1;
      entry_end = pending[p] ? change_at[p] : INF;
      return;
    end
    cycle_time = l_cycle[p][slot];
    start = l_origin[p][slot] + floor_div(t - l_origin[p][slot], cycle_time) * cycle_time;
    cycle_end = start + cycle_time;
    if (old) begin
      if (start - cycle_time >= accept_at[p] && change_at[p] <= start + l_extension[p][slot]) begin
        start -= cycle_time;
        cycle_end = change_at[p];
      end else if (change_at[p] <= start + cycle_time +
                   ((start >= accept_at[p]) ? l_extension[p][slot] : 0)) begin
        cycle_end = change_at[p];
      end
    end
    cycle_start = start;
    entry_in_cycle(p, slot, t, start, cycle_end, entry, entry_end);
  endfunction

  function automatic bit level_at(int p, longint t);
    int slot;
    int entry;
    longint entry_end;
    longint cycle_start;
    locate(p, t, slot, entry, entry_end, cycle_start);
    return (slot >= 0) ? l_level[p][slot][entry] : 1'b0;
  endfunction

  // All classes open while no list runs: the admin states are 0xFF.
  function automatic logic [7:0] gates_at(int p, longint t);
    int slot;
    int entry;
    longint entry_end;
    longint cycle_start;
    locate(p, t, slot, entry, entry_end, cycle_start);
    return (slot >= 0) ? l_gates[p][slot][entry] : 8'hff;
  endfunction

  function automatic longint next_start(int p, longint t);
    int slot;
    int entry;
    longint entry_end;
    longint cycle_start;
    locate(p, t, slot, entry, entry_end, cycle_start);
    return entry_end;
  endfunction

  // The rule: hold is high in the cycle of time t when the level is set at
  // some time in [t, t + reach]. Entries start on whole nanoseconds, so the
  // fraction of t does not matter.
  function automatic bit hold_rule(int p, longint t, longint reach);
    longint at;
    if (level_at(p, t)) return 1'b1;
    at = t;
    for (int n = 0; n < 64; n++) begin
      at = next_start(p, at);
      if (at > t + reach) return 1'b0;
      if (level_at(p, at)) return 1'b1;
    end
    $fatal(1, "testbench: port %0d hold advance %0d reaches past 64 entries", p, reach);
    return 1'b1;
  endfunction

  // Start of the next entry after t whose level is set, INF when none
  // comes within 40 entries
  function automatic longint next_hold_start(int p, longint t);
    longint at;
    at = t;
    for (int n = 0; n < 40; n++) begin
      at = next_start(p, at);
      if (at >= INF) return INF;
      if (level_at(p, at)) return at;
    end
    return INF;
  endfunction

  // Start of the next entry after t whose level is set on the regular grid
  // of the running list, as if no change were pending
  function automatic longint regular_hold_start(int p, longint t);
    int slot;
    longint start;
    if (!running[p]) return INF;
    slot = current[p];
    start = l_origin[p][slot] + floor_div(t - l_origin[p][slot], l_cycle[p][slot]) *
        l_cycle[p][slot];
    for (int k = 0; k < 3; k++) begin
      for (int i = 0; i < l_inside[p][slot]; i++) begin
        if (start + l_offset[p][slot][i] > t && l_level[p][slot][i])
          return start + l_offset[p][slot][i];
      end
      start += l_cycle[p][slot];
    end
    return INF;
  endfunction

  // Shortest time spanned by count consecutive entries that start in
  // [from, to), cut entries included
  function automatic longint shortest_span(int p, longint from, longint to, int count);
    longint starts[$];
    longint at;
    longint best;
    best = INF;
    at = next_start(p, from);
    while (at < to) begin
      starts.push_back(at);
      if (starts.size() > count) begin
        if (starts[count] - starts[0] < best) best = starts[count] - starts[0];
        void'(starts.pop_front());
      end
      at = next_start(p, at);
    end
    return best;
  endfunction

  // CHECKER
  // Sampled at the falling edge against the rule at the time that now shows
  // in that cycle. Hold may rise up to 6 ns early. From t0 to the
  // acceptance the hold follows the old list's regular cycles (a listed
  // departure), so those cycles are not checked. A run of wrong cycles of
  // one check counts as one failure.
  bit check_on;
  int errors;
  int hold_checks;
  int remain_checks;
  int gate_checks;
  int quiet_misses;  // advance writes with no quiet time, hold unchecked until the acceptance
  longint request_cycle[N];  // cycle of t0, or -INF
  longint advance[N];
  longint advance_cycle[N];  // first cycle with the written advance in force
  longint window_end[N];  // two new cycles after Tc
  longint new_list_cycle[N];  // first cycle of the new list
  int round_index[N];
  string round_text[N];
  int failures[string];  // runs of wrong cycles, by check
  int failed_cycles[string];
  string first_failure[string];
  string failing_before[string];  // name of the run, by port and check, in the cycle before
  string failing_now[string];
  bit round_failed[N];

  function automatic string phase_of(int p);
    longint since;
    since = cycle - request_cycle[p];
    if (pending[p] && since < ACCEPT_CYCLES + 8) return "AtAcceptance";
    if (pending[p]) return "BeforeTc";
    if (now_ns < window_end[p]) return "AfterTc";
    return "Steady";
  endfunction

  // A run of wrong cycles keeps the name of the phase in which it began.
  function automatic void fail(int p, string check, string phase, string text);
    string key;
    string name;
    key = $sformatf("%0d %s", p, check);
    if (failing_before.exists(key)) begin
      failing_now[key] = failing_before[key];
      failed_cycles[failing_now[key]]++;
      return;
    end
    name = {check, phase};
    failing_now[key] = name;
    errors++;
    if (!failures.exists(name)) begin
      failures[name] = 0;
      failed_cycles[name] = 0;
      first_failure[name] = $sformatf("%s\n    %s", text, round_text[p]);
    end
    failures[name]++;
    failed_cycles[name]++;
    if (!round_failed[p]) $display("%0t: round of port %0d: %s", $time, p, round_text[p]);
    round_failed[p] = 1'b1;
    if (failures[name] <= 5 || $test$plusargs("verbose")) $error("%s: %s", name, text);
  endfunction

  function automatic string where_text(int p);
    string text;
    text = $sformatf("port %0d at %0d ns, cycle %0d from t0", p, now_ns, cycle - request_cycle[p]);
    if (change_at[p] < INF)
      text = {text, $sformatf(", %0d ns from Tc", now_ns - change_at[p])};
    return text;
  endfunction

  function automatic string rise_text(int p);
    longint rise;
    string text;
    rise = next_hold_start(p, now_ns);
    text = (rise < INF) ? $sformatf("next hold entry at %0d", rise) : "no hold entry ahead";
    rise = regular_hold_start(p, now_ns);
    if (pending[p] && rise < INF)
      text = {text, $sformatf(", %0d on the old list's regular cycles", rise)};
    return text;
  endfunction

  // Time from t to the next hold rise, by the rule for hold_remain, or
  // with regular set by the old list's regular cycles
  function automatic longint hold_remain_rule(int p, bit frac_set, output bit limited,
                                              input bit regular = 1'b0);
    longint rise;
    longint value;
    rise = level_at(p, now_ns) ? now_ns : next_hold_start(p, now_ns);
    if (regular) rise = regular_hold_start(p, now_ns);
    if (pending[p]) begin
      longint bound;
      bound = (cycle - request_cycle[p] < ACCEPT_CYCLES + 4) ? earliest_at[p] : change_at[p];
      if (bound < rise) rise = bound;
    end
    limited = rise < INF;
    if (!limited) return REMAIN_ALL;
    value = rise - advance[p] - HOLD_EARLY - now_ns - longint'(frac_set);
    if (value < 0) value = 0;
    if (value > REMAIN_ALL) value = REMAIN_ALL;
    return value;
  endfunction

  always @(negedge clk) begin
    if (rst_n && check_on) begin
      failing_before = failing_now;
      failing_now.delete();
      for (int p = 0; p < N; p++) begin
        logic [7:0] want_gates;
        bit must;
        bit may;
        bit got;
        bit limited;
        bit blank;
        longint remain_want;
        longint remain_got;
        longint since;
        string phase;
        if (pending[p] && now_ns >= change_at[p]) begin
          current[p] = 1 - current[p];
          running[p] = 1'b1;
          pending[p] = 1'b0;
          new_list_cycle[p] = cycle;
        end
        phase = phase_of(p);
        since = cycle - request_cycle[p];

        if (now_ns >= trace_from && now_ns <= trace_to) begin
          bit trace_limited;
          $display("trace port %0d %0d ns frac %08h cycle %0d: open %02h/%02h hold %0b rule %0b/%0b level %0b, hold_remain %0d/%0d limited %0b, advance %0d from cycle %0d",
                   p, now_ns, now_frac, cycle, status[p].open, gates_at(p, now_ns), status[p].hold,
                   hold_rule(p, now_ns, advance[p]), hold_rule(p, now_ns, advance[p] + HOLD_EARLY),
                   level_at(p, now_ns), runs[p].hold_remain,
                   hold_remain_rule(p, now_frac != 0, trace_limited), runs[p].hold_limited,
                   advance[p], advance_cycle[p]);
        end
        want_gates = gates_at(p, now_ns);
        gate_checks++;
        if (status[p].open !== want_gates) begin
          fail(p, "GateState", "", $sformatf("%s: open %02h, the list gives %02h",
                                             where_text(p), status[p].open, want_gates));
        end

        if ((since < 0 || since >= ACCEPT_CYCLES) && cycle >= advance_cycle[p]) begin
          must = hold_rule(p, now_ns, advance[p]);
          may = hold_rule(p, now_ns, advance[p] + HOLD_EARLY);
          got = status[p].hold;
          hold_checks++;
          if (got !== must && !(got === 1'b1 && may)) begin
            fail(p, got ? "HoldHigh" : "HoldLow", phase, $sformatf(
                 "%s: hold %0b, the rule gives %0b (level %0b, %s)", where_text(p), got, must,
                 level_at(p, now_ns), rise_text(p)));
          end else begin
            remain_want = hold_remain_rule(p, now_frac != 0, limited);
            remain_got = longint'(runs[p].hold_remain);
            blank = !pending[p] && cycle - new_list_cycle[p] < NEW_LIST_BLANK;
            remain_checks++;
            if (got === 1'b1 && remain_got != 0) begin
              fail(p, "HoldRemainWhileHeld", phase, $sformatf(
                   "%s: hold_remain %0d while hold is high", where_text(p), remain_got));
            end else if (remain_got > remain_want) begin
              fail(p, "HoldRemainAbove", phase, $sformatf(
                   "%s: hold_remain %0d, the rule gives %0d (%s)", where_text(p), remain_got,
                   remain_want, rise_text(p)));
            end else if (remain_got < remain_want && !blank) begin
              bit unused;
              fail(p, "HoldRemainBelow", phase, $sformatf(
                   "%s: hold_remain %0d, the rule gives %0d (%s), and %0d by the old list's regular cycles",
                   where_text(p), remain_got, remain_want, rise_text(p),
                   hold_remain_rule(p, now_frac != 0, unused, 1'b1)));
            end else if (runs[p].hold_limited !== limited && !blank) begin
              fail(p, "HoldLimited", phase, $sformatf(
                   "%s: hold_limited %0b, the rule gives %0b", where_text(p),
                   runs[p].hold_limited, limited));
            end
          end
        end
      end
    end
  end

  // ROUND PLANNING
  // A random list of 1 to 6 entries with a cycle of 200 ns to 10 us, its
  // intervals short of, equal to or past the cycle, and random operations.
  function automatic void random_list(int p, int slot);
    int length;
    longint cycle_time;
    int shape;
    for (int tries = 0; tries < 1000; tries++) begin
      longint sum;
      length = $urandom_range(1, MAX_ENTRIES);
      cycle_time = longint'(200.0 * (50.0 ** ($urandom_range(0, 1000) / 1000.0)));
      if (cycle_time > 10_000) cycle_time = 10_000;
      shape = $urandom_range(0, 2);
      sum = 0;
      l_cycle[p][slot] = cycle_time;
      l_extension[p][slot] = longint'($urandom_range(0, 32'(cycle_time - 1)));
      if ($urandom_range(0, 4) == 0) l_extension[p][slot] = 0;
      l_length[p][slot] = length;
      for (int i = 0; i < length; i++) begin
        longint most;
        most = 2 * cycle_time / length;
        if (most < 32) most = 32;
        l_interval[p][slot][i] = 32 + longint'($urandom_range(0, 32'(most - 32)));
        l_gates[p][slot][i] = 8'($urandom);
        unique case ($urandom_range(0, 9))
          0, 1, 2, 3: l_op[p][slot][i] = GATE_OP_SET;
          4, 5, 6: l_op[p][slot][i] = GATE_OP_HOLD;
          default: l_op[p][slot][i] = GATE_OP_RELEASE;
        endcase
        sum += l_interval[p][slot][i];
      end
      // the last interval ends the cycle exactly
      if (shape == 0 && cycle_time - (sum - l_interval[p][slot][length-1]) >= 32)
        l_interval[p][slot][length-1] = cycle_time - (sum - l_interval[p][slot][length-1]);
      finish_list(p, slot);
      if (list_valid(p, slot)) return;
    end
    $fatal(1, "testbench: no valid random list");
  endfunction

  function automatic string list_text(int p, int slot);
    string text;
    text = $sformatf("cycle %0d extension %0d origin %0d entries", l_cycle[p][slot],
                     l_extension[p][slot], l_origin[p][slot]);
    for (int i = 0; i < l_length[p][slot]; i++)
      text = {text, $sformatf(" [%0s %0d %02h%0s]", l_op[p][slot][i].name(),
                              l_interval[p][slot][i], l_gates[p][slot][i],
                              (i < l_inside[p][slot]) ? (l_level[p][slot][i] ? " H" : "") : " out")};
    return text;
  endfunction

  // The planning slot with the port's running list and the new list
  // pending at change for a request at request_at.
  function automatic void plan_slot(int p, int new_slot, longint request_at, longint change);
    running[SCRATCH] = running[p];
    current[SCRATCH] = 0;
    if (running[p]) copy_list(SCRATCH, 0, p, current[p]);
    copy_list(SCRATCH, 1, p, new_slot);
    l_origin[SCRATCH][1] = change;
    pending[SCRATCH] = 1'b1;
    change_at[SCRATCH] = change;
    accept_at[SCRATCH] = request_at + ACCEPT_NS;
    earliest_at[SCRATCH] = request_at + MARGIN;
  endfunction

  // Largest advance that stays within the lookahead for the old list, the
  // new list and the change between them, for t0 a little off its target
  function automatic longint advance_limit(int p, int new_slot, longint request_at,
                                           longint change);
    longint limit;
    longint span;
    limit = 20_000;
    for (int k = -1; k <= 1; k++) begin
      plan_slot(p, new_slot, request_at + k * 60, change);
      span = shortest_span(SCRATCH, request_at - 10 * l_cycle[SCRATCH][0], change +
                           10 * l_cycle[SCRATCH][1], LOOKAHEAD_SPAN);
      if (span - 1 < limit) limit = span - 1;
    end
    return limit;
  endfunction

  // Old entries that Tc cuts to less than a few ns may be skipped, so the
  // change is moved off them.
  function automatic bit cut_ok(int p, int new_slot, longint request_at, longint change);
    for (int k = -1; k <= 1; k++) begin
      int slot;
      int entry;
      longint entry_end;
      longint cycle_start;
      longint start;
      plan_slot(p, new_slot, request_at + k * 60, change);
      locate(SCRATCH, change - 1, slot, entry, entry_end, cycle_start);
      if (slot < 0) continue;
      start = cycle_start + l_offset[SCRATCH][slot][entry];
      if (change - start < SHORTEST_CUT) return 1'b0;
    end
    return 1'b1;
  endfunction

  // First time from now on at which hold stays low for QUIET_NS under
  // either advance. INF when none comes in 40 us.
  function automatic longint quiet_time(int p, longint reach);
    longint at;
    at = now_ns + 100;
    while (at < now_ns + 40_000) begin
      if (!hold_rule(p, at, reach + HOLD_EARLY + QUIET_NS)) return at;
      at = next_start(p, at);
    end
    return INF;
  endfunction

  // Tc is placed against an old cycle start S: inside the extension, at its
  // end or just past it, at the regular end, or anywhere in two cycles. A
  // falls just before or just after S, or one or more old cycles before it,
  // as few as the margin of t0 to Tc allows and a few more at random.
  function automatic void plan_round(int p, int new_slot, longint old_cycle,
                                     longint old_extension, longint old_origin,
                                     output longint start, output longint request_target,
                                     output longint change, output longint base);
    int tc_mode;
    int a_mode;
    longint tc_from_s;
    longint a_before_s;
    tc_mode = $urandom_range(0, 5);
    a_mode = $urandom_range(0, 3);
    unique case (tc_mode)
      0: tc_from_s = old_cycle + 1 + longint'($urandom_range(0, 32'(old_extension)));
      1: tc_from_s = old_cycle + old_extension - longint'($urandom_range(0, 3));
      2: tc_from_s = old_cycle + old_extension + 1 + longint'($urandom_range(0, 3));
      3: tc_from_s = old_cycle;
      default: tc_from_s = longint'($urandom_range(0, 32'(2 * old_cycle - 1)));
    endcase
    unique case (a_mode)
      0: a_before_s = longint'($urandom_range(0, 3));
      1: a_before_s = -1 - longint'($urandom_range(0, 3));
      default: a_before_s = longint'($urandom_range(0, 32'(old_cycle - 1)));
    endcase
    while (tc_from_s + a_before_s + ACCEPT_NS < MARGIN) a_before_s += old_cycle;
    if ($urandom_range(0, 3) == 0)
      a_before_s += longint'($urandom_range(1, 3)) * old_cycle;

    // the first cycle start that leaves time for the writes
    start = old_origin + floor_div(now_ns + 2_000 + a_before_s + ACCEPT_NS - old_origin +
                                   old_cycle - 1, old_cycle) * old_cycle;
    if (!running[p]) start = now_ns + 2_000 + longint'($urandom_range(0, 3000)) +
        a_before_s + ACCEPT_NS;
    request_target = start - a_before_s - ACCEPT_NS;
    change = start + tc_from_s;
    for (int tries = 0; tries < 8 && !cut_ok(p, new_slot, request_target, change); tries++)
      change += SHORTEST_CUT;
    if (!cut_ok(p, new_slot, request_target, change))
      $fatal(1, "testbench: port %0d change at %0d cuts an old entry short", p, change);

    // A base in the past gives the same Tc when Tc is the first point of
    // the new grid at or after t0 plus the margin.
    base = change;
    if (change - request_target - MARGIN >= 30 &&
        change - request_target - MARGIN + 30 < l_cycle[p][new_slot] && $urandom_range(0, 2) == 0)
      base = change - longint'($urandom_range(1, 100_000)) * l_cycle[p][new_slot];
  endfunction

  // CASES REACHED
  // Each kind of round must come up a few times in a run, so that a pass
  // means something.
  localparam int MIN_CASES = 3;
  int cases[string];
  string case_names[] = '{"extended", "extended to its limit", "extension removes a hold entry",
                          "extended, A in the cycle before", "cut", "regular end",
                          "just past the extension", "extension refused for a cycle before A",
                          "A at most 3 ns before S"};

  function automatic void count_case(int p, longint last_start, longint old_cycle,
                                     longint old_extension);
    longint previous;
    longint regular_rise;
    previous = last_start - old_cycle;
    if (change_at[p] > last_start + old_cycle) begin
      cases["extended"]++;
      if (last_start + old_cycle + old_extension - change_at[p] <= 3) cases["extended to its limit"]++;
      regular_rise = regular_hold_start(p, last_start + old_cycle - 1);
      if (regular_rise < change_at[p]) cases["extension removes a hold entry"]++;
      if (last_start - accept_at[p] < old_cycle) cases["extended, A in the cycle before"]++;
    end else if (change_at[p] < last_start + old_cycle) begin
      cases["cut"]++;
    end else begin
      cases["regular end"]++;
    end
    if (previous >= accept_at[p] && change_at[p] > previous + old_cycle + old_extension &&
        change_at[p] <= previous + old_cycle + old_extension + 4)
      cases["just past the extension"]++;
    if (previous < accept_at[p] && change_at[p] > previous + old_cycle &&
        change_at[p] <= previous + old_cycle + old_extension)
      cases["extension refused for a cycle before A"]++;
    if (last_start - accept_at[p] >= 0 && last_start - accept_at[p] <= 3)
      cases["A at most 3 ns before S"]++;
  endfunction

  // CHANGE ROUNDS
  task automatic change_round(int p);
    int new_slot;
    longint old_cycle;
    longint old_extension;
    longint old_origin;
    longint start;
    longint request_target;
    longint change;
    longint base;
    longint limit;
    longint new_advance;
    longint write_at;
    bit loud_write;
    longint written_cycle;
    longint written_ns;
    longint request_taken;
    longint errors_before;
    logic [31:0] data;
    logic [31:0] unused;
    string text;

    new_slot = running[p] ? 1 - current[p] : current[p];
    if (running[p]) begin
      old_cycle = l_cycle[p][current[p]];
      old_extension = l_extension[p][current[p]];
      old_origin = l_origin[p][current[p]];
    end else begin
      old_cycle = 1000;
      old_extension = 0;
      old_origin = 0;
    end

    // A new advance is written where hold stays low under the old and the
    // new one for a while, because the design does not lower a hold that is
    // high when a smaller advance is written. Where the old list gives no
    // such place, the old advance is kept, and a new list is drawn while it
    // is past the new lookahead limit.
    loud_write = 1'b0;
    for (int tries = 0; tries < 100; tries++) begin
      random_list(p, new_slot);
      plan_round(p, new_slot, old_cycle, old_extension, old_origin, start, request_target,
                 change, base);
      limit = advance_limit(p, new_slot, request_target, change);
      unique case ($urandom_range(0, 9))
        0, 1: new_advance = 0;
        2, 3, 4, 5, 6: new_advance = longint'($urandom_range(0, 32'((limit < 400) ? limit : 400)));
        default: new_advance = longint'($urandom_range(0, 32'(limit)));
      endcase
      if (quiet_time(p, (new_advance > advance[p]) ? new_advance : advance[p]) < INF) break;
      if (advance[p] <= limit) begin
        new_advance = advance[p];
        break;
      end
      if (tries == 99) loud_write = 1'b1;
    end
    for (int i = 0; i < l_length[p][new_slot]; i++)
      table_write(p, i, l_gates[p][new_slot][i], l_op[p][new_slot][i],
                  l_interval[p][new_slot][i]);

    // The plan moves by whole old cycles when the place comes late.
    write_at = now_ns;
    if (new_advance != advance[p] && !loud_write) begin
      write_at = quiet_time(p, (new_advance > advance[p]) ? new_advance : advance[p]);
      if (write_at == INF) begin
        loud_write = 1'b1;
        write_at = now_ns;
      end
    end
    if (loud_write) quiet_misses++;
    if (write_at + 700 > request_target) begin
      longint shift;
      shift = running[p] ? (write_at + 700 - request_target + old_cycle - 1) / old_cycle * old_cycle :
          write_at + 700 - request_target;
      request_target += shift;
      start += shift;
      change += shift;
      base = change;
    end
    if (new_advance != advance[p]) begin
      longint taken_ns;
      longint taken_cycle;
      wait_until_ns(write_at);
      bus_access(p, HOLD_ADVANCE, 1'b1, 32'(new_advance), unused, taken_ns, taken_cycle);
      advance[p] = new_advance;
      advance_cycle[p] = loud_write ? INF : taken_cycle + ADVANCE_SETTLE;
      if ($test$plusargs("verbose"))
        $display("%0t: port %0d HOLD_ADVANCE %0d from cycle %0d", $time, p, advance[p],
                 advance_cycle[p]);
    end
    reg_write(p, ADMIN_BASE_NS, 32'(base % BILLION));
    reg_write(p, ADMIN_BASE_SEC_LO, 32'(base / BILLION));
    reg_write(p, ADMIN_BASE_SEC_HI, 32'((base / BILLION) >> 32));
    reg_write(p, ADMIN_CYCLE, 32'(l_cycle[p][new_slot]));
    reg_write(p, ADMIN_EXTENSION, 32'(l_extension[p][new_slot]));
    reg_write(p, ADMIN_LENGTH, 32'(l_length[p][new_slot]));
    reg_read(p, CHANGE_ERROR, data);
    errors_before = longint'(data);
    if (now_ns + 20 > request_target)
      $fatal(1, "testbench: port %0d request planned for %0d, now %0d", p, request_target, now_ns);

    // The hold checks pause from the request to its acceptance.
    while (now_ns + 8 < request_target) @(posedge clk);
    request_cycle[p] = cycle;
    bus_access(p, CONFIG_CHANGE, 1'b1, 1, unused, written_ns, written_cycle);
    request_cycle[p] = written_cycle;
    if (advance_cycle[p] == INF) advance_cycle[p] = 0;
    request_taken = written_ns;

    // the model of the change, from the t0 that was taken
    earliest_at[p] = request_taken + MARGIN;
    accept_at[p] = request_taken + ACCEPT_NS;
    if (base >= earliest_at[p]) change_at[p] = base;
    else
      change_at[p] = base + floor_div(earliest_at[p] - base + l_cycle[p][new_slot] - 1,
                                      l_cycle[p][new_slot]) * l_cycle[p][new_slot];
    l_origin[p][new_slot] = change_at[p];
    if (!running[p]) current[p] = 1 - new_slot;
    window_end[p] = change_at[p] + 2 * l_cycle[p][new_slot];
    round_index[p]++;
    round_failed[p] = 1'b0;
    pending[p] = 1'b1;
    if (running[p]) begin
      int slot;
      int entry;
      longint entry_end;
      longint last_start;
      // the old cycle that ends at Tc
      locate(p, change_at[p] - 1, slot, entry, entry_end, last_start);
      count_case(p, last_start, old_cycle, old_extension);
      text = $sformatf(
          "old cycle ending at Tc from S = A + %0d, Tc = S + C + %0d, old %s",
          last_start - accept_at[p], change_at[p] - last_start - old_cycle,
          list_text(p, current[p]));
    end else begin
      text = "no list running";
    end
    round_text[p] = $sformatf(
        "round %0d of port %0d: HOLD_ADVANCE %0d (limit %0d), t0 %0d, A %0d, base %0d, Tc %0d (Tc - t0 %0d), %s, new %s",
        round_index[p], p, advance[p], limit, request_taken, accept_at[p], base, change_at[p],
        change_at[p] - request_taken, text, list_text(p, new_slot));

    // t0 may have moved off its target
    if (advance[p] > advance_limit(p, new_slot, request_taken, change_at[p]))
      $fatal(1, "testbench: port %0d advance %0d past the lookahead for t0 %0d", p, advance[p],
             request_taken);

    // change time and no error, after the acceptance
    while (cycle < request_cycle[p] + ACCEPT_CYCLES + 8) @(posedge clk);
    begin
      logic [31:0] low;
      logic [31:0] high;
      longint seen;
      reg_read(p, CHANGE_NS, low);
      reg_read(p, CHANGE_SEC_LO, high);
      seen = longint'(high) * BILLION + longint'(low);
      if (seen != change_at[p]) begin
        fail(p, "ChangeTime", "", $sformatf("port %0d: CONFIG_CHANGE_TIME %0d, expected %0d", p,
                                        seen, change_at[p]));
      end
    end
    reg_read(p, CHANGE_ERROR, data);
    if (longint'(data) != errors_before) begin
      fail(p, "ChangeRefused", "", $sformatf("port %0d: CONFIG_CHANGE_ERROR went from %0d to %0d", p,
                                         errors_before, data));
    end
    if ($test$plusargs("verbose")) $display("%0t: %s", $time, round_text[p]);
    wait_until_ns(window_end[p] + longint'($urandom_range(0, 2000)));
  endtask

  initial begin
    errors = 0;
    hold_checks = 0;
    remain_checks = 0;
    gate_checks = 0;
    quiet_misses = 0;
    reg_req = '0;
    tbl_req = '0;
    bus_busy = 1'b0;
    table_busy = 1'b0;
    now_ns = 5 * BILLION + longint'($urandom_range(0, 1_000_000));
    now_frac = '0;
    cycle = 0;
    check_on = 1'b0;
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    fork
      begin
        #(rounds * 200us);
        $fatal(1, "watchdog");
      end
    join_none
    for (int p = 0; p <= N; p++) begin
      running[p] = 1'b0;
      pending[p] = 1'b0;
      current[p] = 0;
      change_at[p] = INF;
    end
    for (int p = 0; p < N; p++) begin
      request_cycle[p] = -INF;
      advance[p] = 0;
      advance_cycle[p] = 0;
      window_end[p] = 0;
      new_list_cycle[p] = -INF;
      round_index[p] = 0;
      round_text[p] = "before the first change";
      round_failed[p] = 1'b0;
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (init_done);
    @(posedge clk);
    for (int p = 0; p < N; p++) begin
      reg_write(p, ADMIN_GATES, 8'hff);
      reg_write(p, CONTROL, 1);
    end
    check_on = 1'b1;

    fork
      for (int r = 0; r < rounds; r++) change_round(0);
      for (int r = 0; r < rounds; r++) change_round(1);
    join

    check_on = 1'b0;
    $display("checks: %0d gate, %0d hold, %0d hold_remain, over %0d rounds a port", gate_checks,
             hold_checks, remain_checks, rounds);
    $display("advance writes with no quiet time: %0d", quiet_misses);
    foreach (case_names[i]) begin
      int count;
      count = cases.exists(case_names[i]) ? cases[case_names[i]] : 0;
      $display("rounds %s: %0d", case_names[i], count);
      if (count < MIN_CASES) begin
        errors++;
        $error("CaseMissed: %0d rounds %s, fewer than %0d", count, case_names[i], MIN_CASES);
      end
    end
    if (hold_checks < 1000 || remain_checks < 1000) begin
      errors++;
      $error("too few hold checks");
    end
    if (failures.num() != 0) begin
      $display("failing checks (failures, wrong cycles, first failure):");
      foreach (failures[name])
        $display("  %s: %0d, %0d cycles, first: %s", name, failures[name], failed_cycles[name],
                 first_failure[name]);
    end
    if (errors == 0) $display("PASS tb_gate_accept_random");
    else $display("FAIL tb_gate_accept_random: %0d errors", errors);
    $finish;
  end

endmodule
