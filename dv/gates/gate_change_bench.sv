// MAC hold of the port gate engines across changes and steps, and refused change requests.

`timescale 1ns / 1ps

module gate_change_bench #(
    parameter string NAME = "tb_gate_hold_change",
    parameter int unsigned SCENARIO = 0
);
  import mtn_pkg::*;

  localparam int unsigned SCENARIO_HOLD_CHANGE = 0;
  localparam int unsigned SCENARIO_HOLD_STEP = 1;
  localparam int unsigned SCENARIO_CHANGE_REFUSED = 2;
  localparam int unsigned SCENARIO_HOLD_STEP_PENDING = 3;
  localparam int unsigned SCENARIO_HOLD_ACCEPT_EXTENSION = 4;

  localparam realtime PERIOD = 2.7778ns;
  localparam int N = 2;
  localparam int MAX_LISTS = 64;
  localparam int MAX_ENTRIES = 16;
  localparam longint BILLION = 1_000_000_000;
  localparam longint INF = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam longint MARGIN = 4096;
  localparam longint HOLD_EARLY = 6;
  localparam longint ADVANCE = 400;
  localparam longint CYCLE_NS = 3;  // one core cycle, rounded up
  localparam logic [31:0] INCR_FRAC = 32'hC71C71C7;
  localparam longint STEP_LEAD = 1000;
  localparam longint ACCEPT_CYCLES = 300;
  localparam longint ACCEPT_DELAY_NS = (ACCEPT_CYCLES * 25 + 4) / 9;  // cycles of 25/9 ns
  localparam longint NEAR_CYCLES = 100;  // hold checks this soon after an acceptance or step
  localparam int MAX_REPORTS = 100;

  `include "gate_regs.svh"

  localparam int STATUS_PENDING = 0;
  localparam int STATUS_RUNNING = 1;

  `include "gate_bench_dut.svh"

  // TIME MASTER
  // The time unit at its reset increment. A step is applied at the first
  // edge whose time reaches step_at.
  longint now_ns;
  logic [31:0] now_frac;
  logic [15:0] epoch;
  logic step_pending;
  longint step_at;
  longint step_offset;
  int step_requests;
  int step_served;
  longint cycle;  // index of the core cycle

  always_comb begin
    bcast = '0;
    bcast.now.epoch = epoch;
    bcast.now.sec = SEC_W'(now_ns / BILLION);
    bcast.now.ns = NS_W'(now_ns % BILLION);
    bcast.now.frac = now_frac;
    bcast.step_pending = step_pending;
    bcast.step_at_sec = SEC_W'(step_at / BILLION);
    bcast.step_at_ns = NS_W'(step_at % BILLION);
    bcast.step_negative = step_offset < 0;
    bcast.step_sec = SEC_W'((step_offset < 0 ? -step_offset : step_offset) / BILLION);
    bcast.step_ns = NS_W'((step_offset < 0 ? -step_offset : step_offset) % BILLION);
  end

  always @(posedge clk) begin
    longint next_ns;
    logic [32:0] frac;
    cycle <= cycle + 1;
    if (step_requests != step_served && !step_pending) begin
      step_pending <= 1'b1;
      step_served  <= step_requests;
    end
    frac = 33'(now_frac) + 33'(INCR_FRAC);
    next_ns = now_ns + 2 + longint'(frac[32]);
    now_frac <= frac[31:0];
    if (step_pending && next_ns >= step_at) begin
      next_ns = next_ns + step_offset;
      epoch <= epoch + 1'b1;
      step_pending <= 1'b0;
    end
    now_ns <= next_ns;
  end

  // The first cycle after the step shows a time at or just past target.
  task automatic step_to(longint target);
    @(posedge clk);
    step_at <= now_ns + STEP_LEAD;
    step_offset <= target - (now_ns + STEP_LEAD);
    repeat (3) @(posedge clk);
    step_requests++;
    wait (step_pending);
    wait (!step_pending);
    @(posedge clk);
    $display("%0t: stepped to %0d ns (target %0d)", $time, now_ns, target);
  endtask

  task automatic wait_ns(longint span);
    longint end_ns;
    end_ns = now_ns + span;
    while (now_ns < end_ns) @(posedge clk);
  endtask

  task automatic wait_until_ns(longint end_ns);
    while (now_ns < end_ns) @(posedge clk);
  endtask

  // BUS TASKS
  // Every task returns right after a clock edge. With ready_at given, the
  // access is placed so that its ready comes in exactly that cycle.
  longint bus_latency = 1;  // cycles from valid to ready
  longint ready_cycle;
  longint ready_ns;

  task automatic bus_access(int port, int offset, bit write, logic [31:0] wdata,
                            output logic [31:0] rdata, input longint ready_at = -1);
    longint valid_cycle;
    if (ready_at >= 0) begin
      if (cycle > ready_at - bus_latency - 1)
        $fatal(1, "testbench: access for cycle %0d placed too late (cycle %0d)", ready_at, cycle);
      while (cycle < ready_at - bus_latency - 1) @(posedge clk);
    end else begin
      @(posedge clk);
    end
    valid_cycle = cycle + 1;
    reg_req <= '{
        valid: 1'b1,
        write: write,
        addr: 16'(port * 'h100 + offset),
        wdata: wdata,
        wstrb: 4'hf
    };
    do @(posedge clk); while (!reg_rsp.ready);
    reg_req <= '0;
    ready_cycle = cycle;
    ready_ns = now_ns;
    rdata = reg_rsp.rdata;
    if (reg_rsp.error)
      $fatal(1, "testbench: access of port %0d offset 0x%0h answered an error", port, offset);
    if (ready_at >= 0 && ready_cycle != ready_at)
      $fatal(1, "testbench: ready in cycle %0d, not %0d", ready_cycle, ready_at);
    if (ready_at < 0) bus_latency = ready_cycle - valid_cycle;
  endtask

  task automatic reg_write(int port, int offset, logic [31:0] data, input longint ready_at = -1);
    logic [31:0] unused;
    bus_access(port, offset, 1'b1, data, unused, ready_at);
  endtask

  task automatic reg_read(int port, int offset, output logic [31:0] data,
                          input longint ready_at = -1);
    bus_access(port, offset, 1'b0, '0, data, ready_at);
  endtask

  // Read with the access taken in cycle taken_at or later
  task automatic reg_read_from(int port, int offset, longint taken_at, output logic [31:0] data);
    longint ready_at;
    ready_at = taken_at + bus_latency;
    if (ready_at < cycle + bus_latency + 1) ready_at = cycle + bus_latency + 1;
    reg_read(port, offset, data, ready_at);
  endtask

  task automatic table_write(int port, int entry, logic [7:0] gates, gate_op_e op,
                             longint interval);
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
  endtask

  // MODEL
  // One list runs per port, and an accepted change waits for its change
  // time. A list repeats on the grid of its origin in both directions.
  int list_count[N];
  int running[N];  // -1 before the first list
  int pending[N];  // -1 when no change is pending
  longint l_origin[N][MAX_LISTS];
  longint l_cycle[N][MAX_LISTS];
  int l_length[N][MAX_LISTS];
  longint l_offset[N][MAX_LISTS][MAX_ENTRIES];
  bit l_level[N][MAX_LISTS][MAX_ENTRIES];
  longint l_hold_offset[N][MAX_LISTS];  // start of the entry that sets the hold

  // admin list as written
  logic [7:0] a_gates[N][MAX_ENTRIES];
  gate_op_e a_op[N][MAX_ENTRIES];
  longint a_interval[N][MAX_ENTRIES];
  int a_length[N];
  longint a_cycle[N];
  int a_shape[N];

  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b) != 0 && ((a < 0) != (b < 0))) q--;
    return q;
  endfunction

  function automatic longint floor_mod(longint a, longint b);
    return a - floor_div(a, b) * b;
  endfunction

  // The admin list as a new list of the model. The entries before the first
  // hold or release take the level at the end of the cycle.
  function automatic int new_list(int p, longint origin);
    int id;
    longint offset;
    bit level;
    id = list_count[p]++;
    if (id >= MAX_LISTS) $fatal(1, "testbench: too many lists");
    l_origin[p][id] = origin;
    l_cycle[p][id] = a_cycle[p];
    l_length[p][id] = a_length[p];
    l_hold_offset[p][id] = INF;
    level = 1'b0;
    for (int i = 0; i < a_length[p]; i++) begin
      if (a_op[p][i] == GATE_OP_HOLD) level = 1'b1;
      if (a_op[p][i] == GATE_OP_RELEASE) level = 1'b0;
    end
    offset = 0;
    for (int i = 0; i < a_length[p]; i++) begin
      if (a_op[p][i] == GATE_OP_HOLD) level = 1'b1;
      if (a_op[p][i] == GATE_OP_RELEASE) level = 1'b0;
      l_offset[p][id][i] = offset;
      l_level[p][id][i]  = level;
      if (a_op[p][i] == GATE_OP_HOLD && l_hold_offset[p][id] == INF) l_hold_offset[p][id] = offset;
      offset += a_interval[p][i];
    end
    return id;
  endfunction

  function automatic int list_at(int p, longint t);
    if (pending[p] >= 0 && t >= l_origin[p][pending[p]]) return pending[p];
    return running[p];
  endfunction

  function automatic int entry_at(int p, int id, longint t);
    longint phase;
    int entry;
    phase = floor_mod(t - l_origin[p][id], l_cycle[p][id]);
    entry = 0;
    for (int i = 0; i < l_length[p][id]; i++) if (l_offset[p][id][i] <= phase) entry = i;
    return entry;
  endfunction

  function automatic bit level_at(int p, longint t);
    int id;
    id = list_at(p, t);
    if (id < 0) return 1'b0;
    return l_level[p][id][entry_at(p, id, t)];
  endfunction

  // First entry start after t
  function automatic longint next_start(int p, longint t);
    int id;
    int entry;
    longint start;
    longint next;
    id = list_at(p, t);
    if (id < 0) return (pending[p] >= 0) ? l_origin[p][pending[p]] : INF;
    start = t - floor_mod(t - l_origin[p][id], l_cycle[p][id]);
    entry = entry_at(p, id, t);
    next = (entry + 1 < l_length[p][id]) ? start + l_offset[p][id][entry+1] :
        start + l_cycle[p][id];
    if (pending[p] >= 0 && id != pending[p] && l_origin[p][pending[p]] > t &&
        l_origin[p][pending[p]] < next)
      next = l_origin[p][pending[p]];
    return next;
  endfunction

  // The rule: hold is high at t when the level is set at some time in
  // [t, t + advance].
  function automatic bit hold_at(int p, longint t, longint advance);
    longint at;
    if (level_at(p, t)) return 1'b1;
    at = t;
    for (int n = 0; n < 4 * MAX_ENTRIES; n++) begin
      at = next_start(p, at);
      if (at > t + advance) return 1'b0;
      if (level_at(p, at)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The hold is high by the advance alone and the next entry does not set
  // the level, so it rests on an entry past the first of the lookahead.
  function automatic bit hold_deep(int p, longint t);
    longint next;
    if (level_at(p, t) || !hold_at(p, t, ADVANCE)) return 1'b0;
    next = next_start(p, t);
    return !level_at(p, next);
  endfunction

  // First time at or after t at which the running list's hold rises
  function automatic longint next_rise(int p, longint t);
    int id;
    longint k;
    id = running[p];
    k = floor_div(t - l_origin[p][id] - l_hold_offset[p][id] + ADVANCE + l_cycle[p][id] - 1,
                  l_cycle[p][id]);
    return l_origin[p][id] + k * l_cycle[p][id] + l_hold_offset[p][id] - ADVANCE;
  endfunction

  // LIST SHAPES
  // Shape 0 holds in entry 5 after four 40 ns entries, with every class
  // open. Shape 1 holds in entry 5 after four entries of 32 to 64 ns and
  // keeps the hold over one more entry. The last entry releases. Port 0
  // has the lengths of a 1 Gb/s port, port 1 of a 10 Gb/s port.
  task automatic write_shape(int p, int shape);
    logic [7:0] gates[2][8] = '{
        '{8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff},
        '{8'h7f, 8'hff, 8'h3f, 8'hff, 8'h80, 8'h80, 8'hff, 8'hff}
    };
    longint intervals[2][2][8] = '{
        '{'{9000, 40, 40, 40, 40, 4000, 4000, 0}, '{5000, 40, 40, 40, 40, 1500, 1500, 0}},
        '{'{6000, 32, 48, 64, 56, 3000, 500, 2500}, '{4000, 32, 48, 64, 56, 1200, 300, 1000}}
    };
    a_shape[p]  = shape;
    a_length[p] = (shape == 0) ? 7 : 8;
    a_cycle[p]  = 0;
    for (int i = 0; i < a_length[p]; i++) begin
      a_gates[p][i] = gates[shape][i];
      a_op[p][i] = (i == 5) ? GATE_OP_HOLD : (i == a_length[p] - 1) ? GATE_OP_RELEASE : GATE_OP_SET;
      a_interval[p][i] = intervals[shape][p][i];
      a_cycle[p] += a_interval[p][i];
      table_write(p, i, a_gates[p][i], a_op[p][i], a_interval[p][i]);
    end
  endtask

  task automatic program_admin(int p, longint base);
    reg_write(p, ADMIN_BASE_NS, 32'(base % BILLION));
    reg_write(p, ADMIN_BASE_SEC_LO, 32'(base / BILLION));
    reg_write(p, ADMIN_BASE_SEC_HI, 32'((base / BILLION) >> 32));
    reg_write(p, ADMIN_CYCLE, 32'(a_cycle[p]));
    reg_write(p, ADMIN_EXTENSION, 0);
    reg_write(p, ADMIN_LENGTH, 32'(a_length[p]));
  endtask

  // Change time of a request taken at t0. It is the base when that is at or
  // after t0 plus the margin, else the first later point of the base's grid.
  function automatic longint change_time(longint base, longint cycle_time, longint t0);
    longint floor_time;
    floor_time = t0 + MARGIN;
    if (base >= floor_time) return base;
    return base + floor_div(floor_time - base + cycle_time - 1, cycle_time) * cycle_time;
  endfunction

  task automatic read_change_time(int p, output longint change);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(p, CHANGE_NS, low);
    reg_read(p, CHANGE_SEC_LO, high);
    change = longint'(high) * BILLION + longint'(low);
  endtask

  // HOLD CHECKER
  // Sampled in the middle of each cycle against the rule at the time that
  // now shows in that cycle. A change may land one core cycle early or late,
  // and the hold may rise up to 6 ns early. A run of wrong cycles counts as
  // one error, named after the event it follows: HoldAfterStep within 100
  // cycles after a step, HoldAtChange within 100 cycles of an acceptance,
  // HoldRule elsewhere.
  bit check_on;
  int errors;
  int hold_checks;
  int wrong_cycles;
  int change_errors;
  int step_errors;
  int rule_errors;
  int rise_errors;
  int refusal_errors;
  int deep_change_checks;  // hold resting past the first entry near an acceptance
  int deep_step_checks;  // the same after a step
  int ahead_pending_checks;  // hold ahead of a clear level after a step with a change pending
  bit change_at_step[N];  // a change was pending at the last step
  longint accept_cycle[N];  // acceptance of the last change request
  longint step_cycle;  // first cycle after the last step
  logic [15:0] epoch_seen;
  bit model_last[N];
  bit hold_last[N];
  int model_rises[N];
  int hold_rises[N];
  int model_rises_seen[N];
  int hold_rises_seen[N];
  int quiet_cycles[N];  // cycles for which model and hold have both been low
  int miss_cycles[N];  // length of the run of wrong cycles
  string miss_rule[N];
  string miss_text[N];

  function automatic void report(string rule, string text);
    errors++;
    if (errors <= MAX_REPORTS) $error("%s: %s", rule, text);
  endfunction

  function automatic void close_miss(int p);
    if (miss_cycles[p] == 0) return;
    unique case (miss_rule[p])
      "HoldAfterStep": step_errors++;
      "HoldAtChange": change_errors++;
      default: rule_errors++;
    endcase
    report(miss_rule[p], $sformatf("%s, for %0d cycles", miss_text[p], miss_cycles[p]));
    miss_cycles[p] = 0;
  endfunction

  always @(negedge clk) begin
    if (rst_n && check_on) begin
      if (epoch !== epoch_seen) begin
        epoch_seen = epoch;
        step_cycle = cycle;
      end
      for (int p = 0; p < N; p++) begin
        bit want;
        bit got;
        bit ok;
        bit ahead;
        longint since_step;
        longint since_accept;
        if (pending[p] >= 0 && now_ns >= l_origin[p][pending[p]]) begin
          running[p] = pending[p];
          pending[p] = -1;
        end
        want = hold_at(p, now_ns, ADVANCE);
        got = status[p].hold;
        since_step = cycle - step_cycle;
        since_accept = cycle - accept_cycle[p];
        hold_checks++;
        ahead = want && !level_at(p, now_ns);
        if (change_at_step[p] && since_step >= 0 && since_step < NEAR_CYCLES && ahead)
          ahead_pending_checks++;

        // one cycle early or late
        ok = (got === want) || (got === model_last[p]) ||
            (got === 1'b1 && hold_at(p, now_ns + CYCLE_NS, ADVANCE + HOLD_EARLY)) ||
            (got === 1'b0 && !hold_at(p, now_ns + CYCLE_NS, ADVANCE));
        if (hold_deep(p, now_ns)) begin
          if (since_step >= 0 && since_step < NEAR_CYCLES) deep_step_checks++;
          if (since_accept >= 0 && since_accept < NEAR_CYCLES) deep_change_checks++;
        end
        if (!ok) begin
          wrong_cycles++;
          if (miss_cycles[p] == 0) begin
            miss_text[p] = $sformatf(
                "port %0d from %0d ns: hold %0b where the rule (level set in [t, t + HOLD_ADVANCE]) gives %0b",
                p,
                now_ns,
                got,
                want
            );
            if (since_step >= 0 && since_step < NEAR_CYCLES) begin
              miss_rule[p] = "HoldAfterStep";
              miss_text[p] = {miss_text[p], $sformatf(", from cycle %0d after a step", since_step)};
            end else if (since_accept >= -NEAR_CYCLES && since_accept < NEAR_CYCLES) begin
              miss_rule[p] = "HoldAtChange";
              miss_text[p] = {
                miss_text[p],
                $sformatf(", from cycle %0d after the acceptance of a change", since_accept)
              };
            end else begin
              miss_rule[p] = "HoldRule";
            end
          end
          miss_cycles[p]++;
        end else begin
          close_miss(p);
        end

        if (want && !model_last[p]) model_rises[p]++;
        if (got === 1'b1 && hold_last[p] !== 1'b1) hold_rises[p]++;
        quiet_cycles[p] = (!want && got === 1'b0) ? quiet_cycles[p] + 1 : 0;
        model_last[p] = want;
        hold_last[p] = got;
      end
    end
  end

  // The rises since the last comparison, compared only while model and hold
  // have both been low for a while, so that a rise one cycle off stays on
  // its side of the comparison.
  task automatic compare_rises(string context_text, bit final_check = 1'b0);
    for (int p = 0; p < N; p++) begin
      int model_count;
      int hold_count;
      if (quiet_cycles[p] < 20) begin
        if (final_check) begin
          rise_errors++;
          report("HoldRises", $sformatf(
                 "port %0d: no quiet time to count the rises %s", p, context_text));
        end
        continue;
      end
      model_count = model_rises[p] - model_rises_seen[p];
      hold_count  = hold_rises[p] - hold_rises_seen[p];
      if (model_count != hold_count) begin
        rise_errors++;
        report("HoldRises", $sformatf(
               "port %0d: hold rose %0d times since the last count (%s), the rule gives %0d",
               p,
               hold_count,
               context_text,
               model_count
               ));
      end
      model_rises_seen[p] = model_rises[p];
      hold_rises_seen[p]  = hold_rises[p];
    end
  endtask

  // Until both ports are quiet, for at most span ns
  task automatic wait_quiet(longint span);
    longint end_ns;
    end_ns = now_ns + span;
    while ((quiet_cycles[0] < 20 || quiet_cycles[1] < 20) && now_ns < end_ns) @(posedge clk);
  endtask

  // START OF A RUN
  // Both ports enabled with every class open, the hold advance set and the
  // shape-0 list taking effect at a base ahead.
  task automatic start_lists();
    longint base[N];
    for (int p = 0; p < N; p++) begin
      reg_write(p, ADMIN_GATES, 8'hff);
      reg_write(p, HOLD_ADVANCE, 32'(ADVANCE));
      reg_write(p, CONTROL, 1);
      write_shape(p, 0);
      base[p] = now_ns + 8_000 + longint'($urandom_range(0, 5000));
      program_admin(p, base[p]);
      reg_write(p, CONFIG_CHANGE, 1);
      accept_cycle[p] = ready_cycle + ACCEPT_CYCLES;
      pending[p] = new_list(p, base[p]);
    end
    for (int p = 0; p < N; p++) begin
      longint change;
      wait (cycle >= accept_cycle[p] + 8);
      @(posedge clk);
      read_change_time(p, change);
      if (change != base[p])
        $fatal(1, "testbench: first change of port %0d at %0d, not %0d", p, change, base[p]);
    end
    wait_until_ns((base[0] > base[1] ? base[0] : base[1]) + 200);
  endtask

  // HOLD ACROSS ACCEPTANCES
  // Each round requests a change whose acceptance comes offset ns after a
  // hold rise of the running list: the same list on its running origin, or
  // the other shape from a cycle start of the running list on.
  task automatic change_round(int p, longint offset, bit other);
    longint rise;
    longint t0_target;
    longint t0;
    longint base;
    longint low;
    longint high;
    longint change;
    logic [31:0] data;
    int id;
    if (other) write_shape(p, 1 - a_shape[p]);
    id = running[p];
    rise = next_rise(p, now_ns + 1500 - offset);
    t0_target = rise + offset - ACCEPT_DELAY_NS;
    if (other) begin
      longint from;
      from = t0_target + MARGIN + 100;
      base = l_origin[p][id] +
          floor_div(from - l_origin[p][id] + l_cycle[p][id] - 1, l_cycle[p][id]) * l_cycle[p][id];
    end else begin
      base = l_origin[p][id];
    end
    program_admin(p, base);
    while (now_ns + 2 * CYCLE_NS < t0_target) @(posedge clk);
    reg_write(p, CONFIG_CHANGE, 1);
    t0 = ready_ns;
    accept_cycle[p] = ready_cycle + ACCEPT_CYCLES;
    low = change_time(base, a_cycle[p], t0);
    high = change_time(base, a_cycle[p], t0 + 1);
    pending[p] = new_list(p, low);
    wait (cycle >= accept_cycle[p] + 8);
    @(posedge clk);
    read_change_time(p, change);
    if (change != low && change != high) begin
      report("ChangeTime", $sformatf("port %0d: change time %0d, expected %0d", p, change, low));
    end
    l_origin[p][pending[p]] = change;
    reg_read(p, CHANGE_ERROR, data);
    if (data != 0)
      report("ChangeTime", $sformatf("port %0d: change refused (%0d errors)", p, data));
    $display(
        "%0t: port %0d %s list requested at %0d, acceptance %0d ns from the hold rise at %0d, change at %0d",
        $time, p, other ? "other" : "same", t0, t0 + ACCEPT_DELAY_NS - rise, rise, change);
    wait_until_ns(change + 200);
    compare_rises($sformatf(
                  "%s list accepted %0d ns from a rise of port %0d",
                  other ? "other" : "same",
                  t0 + ACCEPT_DELAY_NS - rise,
                  p
                  ));
  endtask

  task automatic hold_change_case();
    longint offsets[11] = '{-80, -20, 30, 60, 100, 150, 200, 280, 340, 380, 700};
    int first_port;
    first_port = $urandom_range(0, 1);
    for (int k = 0; k < N; k++) begin
      int p;
      p = (first_port + k) % N;
      for (int i = 10; i > 0; i--) begin
        int j;
        longint swap;
        j = $urandom_range(0, i);
        swap = offsets[i];
        offsets[i] = offsets[j];
        offsets[j] = swap;
      end
      for (int i = 0; i < 11; i++) begin
        change_round(p, offsets[i] + longint'($urandom_range(0, 8)) - 4, i % 2);
      end
    end
    if (deep_change_checks < 300) begin
      report("HoldAtChange", $sformatf(
             "only %0d checks of a hold resting past the first entry near an acceptance",
             deep_change_checks
             ));
    end
  endtask

  // HOLD ACROSS STEPS
  // Each step places the time offset ns from a hold rise of one port's
  // list, some cycles of that list ahead of or behind the step point.
  function automatic longint hold_length(int p, int id);
    longint length;
    length = 0;
    for (int i = 0; i < l_length[p][id]; i++) begin
      if (l_level[p][id][i]) begin
        length += (i + 1 < l_length[p][id]) ? l_offset[p][id][i+1] - l_offset[p][id][i] :
            l_cycle[p][id] - l_offset[p][id][i];
      end
    end
    return length;
  endfunction

  task automatic step_round(int p, longint offset, longint cycles_away);
    int id;
    longint start;
    longint target;
    longint rise;
    id = running[p];
    start = now_ns + STEP_LEAD;
    rise = l_origin[p][id] + (floor_div(start - l_origin[p][id], l_cycle[p][id]) + cycles_away) *
        l_cycle[p][id] + l_hold_offset[p][id] - ADVANCE;
    target = rise + offset;
    step_to(target);
    // past the release of that cycle, and on
    wait_until_ns(rise + ADVANCE + hold_length(p, id) + 300);
    wait_ns(longint'($urandom_range(0, 3000)));
    wait_quiet(20_000);
    compare_rises($sformatf("step to %0d ns from a rise of port %0d", offset, p));
  endtask

  // Step points from a hold rise, in ns. Each lies at least 31 ns before
  // the next entry start, because the specification lets that entry land
  // late after a step. The last one is replaced by the middle of the hold.
  longint step_offsets[2][15] = '{
      '{-5000, -300, -100, -40, 5, 40, 100, 150, 200, 243, 283, 323, 363, 405, 0},
      '{-5000, -300, -100, -40, 5, 40, 100, 120, 160, 235, 285, 300, 350, 405, 0}
  };

  task automatic hold_step_case();
    longint away[8] = '{1, 2, 5, -1, -2, -4, 300, -300};
    for (int shape = 0; shape < 2; shape++) begin
      if (shape == 1) begin
        // Taken well before a hold rise, where no check depends on the
        // acceptance.
        for (int p = 0; p < N; p++) change_round(p, -3000, 1'b1);
      end
      for (int p = 0; p < N; p++) begin
        longint offsets[15];
        offsets = step_offsets[shape];
        offsets[14] = ADVANCE + hold_length(p, running[p]) / 2;
        for (int i = 14; i > 0; i--) begin
          int j;
          longint swap;
          j = $urandom_range(0, i);
          swap = offsets[i];
          offsets[i] = offsets[j];
          offsets[j] = swap;
        end
        for (int i = 0; i < 15; i++) step_round(p, offsets[i], away[$urandom_range(0, 7)]);
      end
    end
    if (deep_step_checks < 600) begin
      report("HoldAfterStep", $sformatf(
             "only %0d checks of a hold resting past the first entry after a step", deep_step_checks
             ));
    end
  endtask

  // HOLD ACROSS STEPS WITH A CHANGE PENDING
  // Both ports run the same list on one grid. A round requests a change on
  // one port 12 to 14 gate cycles ahead on that grid and steps the time once
  // the change is accepted. The point lies before a hold entry of a later
  // cycle of the old list, or before Tc, or no change is requested. The
  // other port has no change pending and steps to the same point of the same
  // list.
  localparam longint PENDING_CYCLE = 6500;
  localparam int SHAPE_RUNNING = 2;  // hold 3,000 ns, release 500 ns, set 3,000 ns
  localparam int SHAPE_HOLD_SECOND = 3;  // hold after a first entry of 32 to 300 ns
  localparam int SHAPE_HOLD_LATE = 4;  // hold 1,500 ns into the cycle
  localparam int ROUND_OLD = 0;
  localparam int ROUND_CHANGE = 1;
  localparam int ROUND_NONE = 2;
  localparam int N_ROUNDS = 22;

  longint grid_origin;

  // First start of a gate cycle of the shared grid at or after t
  function automatic longint grid_after(longint t);
    return grid_origin +
        floor_div(t - grid_origin + PENDING_CYCLE - 1, PENDING_CYCLE) * PENDING_CYCLE;
  endfunction

  // Every shape has the cycle time of the running list, every class open
  // and a release before the end, so the first entry of shapes 3 and 4
  // wraps to a clear level.
  task automatic write_pending_shape(int p, int shape, longint first);
    gate_op_e ops[4];
    longint intervals[4];
    a_shape[p] = shape;
    if (shape == SHAPE_RUNNING) begin
      a_length[p] = 3;
      ops = '{GATE_OP_HOLD, GATE_OP_RELEASE, GATE_OP_SET, GATE_OP_SET};
      intervals = '{3000, 500, 3000, 0};
    end else begin
      a_length[p] = 4;
      ops = '{GATE_OP_SET, GATE_OP_HOLD, GATE_OP_RELEASE, GATE_OP_SET};
      intervals[0] = (shape == SHAPE_HOLD_SECOND) ? first : 1500;
      intervals[1] = 2000;
      intervals[2] = 1000;
      intervals[3] = PENDING_CYCLE - intervals[0] - 3000;
    end
    a_cycle[p] = 0;
    for (int i = 0; i < a_length[p]; i++) begin
      a_gates[p][i] = 8'hff;
      a_op[p][i] = ops[i];
      a_interval[p][i] = intervals[i];
      a_cycle[p] += intervals[i];
      table_write(p, i, 8'hff, ops[i], intervals[i]);
    end
  endtask

  // Offset of the first hold entry of a shape
  function automatic longint shape_hold(int shape, longint first);
    if (shape == SHAPE_RUNNING) return 0;
    if (shape == SHAPE_HOLD_SECOND) return first;
    return 1500;
  endfunction

  task automatic start_pending_lists();
    grid_origin = now_ns + 9_000 + longint'($urandom_range(0, 5000));
    for (int p = 0; p < N; p++) begin
      reg_write(p, ADMIN_GATES, 8'hff);
      reg_write(p, HOLD_ADVANCE, 32'(ADVANCE));
      reg_write(p, CONTROL, 1);
      write_pending_shape(p, SHAPE_RUNNING, 0);
      program_admin(p, grid_origin);
      reg_write(p, CONFIG_CHANGE, 1);
      accept_cycle[p] = ready_cycle + ACCEPT_CYCLES;
      pending[p] = new_list(p, grid_origin);
    end
    for (int p = 0; p < N; p++) begin
      longint change;
      wait (cycle >= accept_cycle[p] + 8);
      @(posedge clk);
      read_change_time(p, change);
      if (change != grid_origin)
        $fatal(1, "testbench: first change of port %0d at %0d, not %0d", p, change, grid_origin);
    end
    wait_until_ns(grid_origin + 200);
  endtask

  // The admin list of port p requested on base, and its change time once
  // accepted. The change must be pending with no error counted.
  task automatic request_pending(int p, longint base, output longint change);
    longint low;
    longint high;
    logic [31:0] count_before;
    logic [31:0] count;
    logic [31:0] state;
    reg_read(p, CHANGE_ERROR, count_before);
    program_admin(p, base);
    reg_write(p, CONFIG_CHANGE, 1);
    accept_cycle[p] = ready_cycle + ACCEPT_CYCLES;
    low = change_time(base, a_cycle[p], ready_ns);
    high = change_time(base, a_cycle[p], ready_ns + 1);
    pending[p] = new_list(p, low);
    wait (cycle >= accept_cycle[p] + 8);
    @(posedge clk);
    read_change_time(p, change);
    reg_read(p, STATUS, state);
    reg_read(p, CHANGE_ERROR, count);
    if ((change != low && change != high) || !state[STATUS_PENDING] || count != count_before) begin
      report("ChangeTime", $sformatf(
             "port %0d: change time %0d (expected %0d), CONFIG_PENDING %0b, %0d errors counted",
             p,
             change,
             low,
             state[STATUS_PENDING],
             count - count_before
             ));
      change = low;
    end
    l_origin[p][pending[p]] = change;
  endtask

  task automatic pending_step_round(int p, int kind, int shape, longint first, longint distance,
                                    longint cycles_away, bit in_hold);
    longint base;
    longint change;
    longint command;
    longint hold_start;
    longint point;
    logic [31:0] state;
    string change_text;
    string point_text;
    string round_text;
    change = INF;
    if (kind != ROUND_NONE) begin
      write_pending_shape(p, shape, first);
      base = grid_after(now_ns + 12 * PENDING_CYCLE);
      base += longint'($urandom_range(0, 2)) * PENDING_CYCLE;
      request_pending(p, base, change);
    end

    // command in a hold entry, as in the filed case, or anywhere in a cycle
    command = grid_after(now_ns + 100);
    if (in_hold) command += longint'($urandom_range(300, 600));
    else command += longint'($urandom_range(0, PENDING_CYCLE - 1));
    wait_until_ns(command);

    if (kind == ROUND_CHANGE) begin
      hold_start = change + shape_hold(shape, first);
      point = change - distance;
    end else begin
      hold_start = grid_after(now_ns + STEP_LEAD + 10) + cycles_away * PENDING_CYCLE;
      point = hold_start - distance;
      if (hold_start > change - PENDING_CYCLE)
        $fatal(1, "testbench: step point %0d past the last old cycle before %0d", point, change);
    end
    change_text = "no change pending";
    if (kind != ROUND_NONE) change_text = $sformatf("change to shape %0d at %0d", shape, change);
    point_text = "Tc";
    if (kind != ROUND_CHANGE) point_text = $sformatf("a hold entry %0d cycles on", cycles_away);
    round_text = $sformatf(
        "port %0d, %s, step of %0d ns to %0d ns before %s",
        p,
        change_text,
        point - (now_ns + STEP_LEAD),
        distance,
        point_text
    );
    $display("%0t: %s", $time, round_text);
    change_at_step[p] = kind != ROUND_NONE;
    step_to(point);
    wait_until_ns(hold_start + 3300);
    change_at_step[p] = 1'b0;
    wait_quiet(20_000);
    compare_rises(round_text);

    if (kind != ROUND_NONE) begin
      wait_until_ns(change + 200);
      reg_read(p, STATUS, state);
      if (state[STATUS_PENDING] || !state[STATUS_RUNNING])
        report("ChangeTime", $sformatf(
               "%s: CONFIG_PENDING %0b and RUNNING %0b after Tc",
               round_text,
               state[STATUS_PENDING],
               state[STATUS_RUNNING]
               ));
    end
    if (a_shape[p] != SHAPE_RUNNING) begin
      write_pending_shape(p, SHAPE_RUNNING, 0);
      request_pending(p, grid_after(now_ns + MARGIN + 1000), change);
      wait_until_ns(change + 200);
      wait_quiet(20_000);
      compare_rises($sformatf("port %0d back to shape %0d", p, SHAPE_RUNNING));
    end
  endtask

  // The filed case (a step edge about 1,420 ns into a hold entry, the point
  // 147 to 295 ns before the hold entry 0 to 2 cycles on), random points
  // before a later old cycle, points before Tc with each new shape, and
  // steps with no change pending.
  task automatic hold_step_pending_case();
    int kind[N_ROUNDS];
    int shape[N_ROUNDS];
    longint first[N_ROUNDS];
    longint distance[N_ROUNDS];
    longint away[N_ROUNDS];
    bit in_hold[N_ROUNDS];
    int order[N_ROUNDS];
    for (int i = 0; i < N_ROUNDS; i++) begin
      kind[i] = (i < 10) ? ROUND_OLD : (i < 19) ? ROUND_CHANGE : ROUND_NONE;
      shape[i] = SHAPE_RUNNING;
      first[i] = 0;
      distance[i] = longint'($urandom_range(31, 400));
      away[i] = longint'($urandom_range(0, 2));
      in_hold[i] = 1'b1;
      if (i < 3) begin
        distance[i] = longint'($urandom_range(147, 295));
        away[i] = i;
      end else if (i < 10) begin
        away[i] = longint'($urandom_range(0, 11)) - 2;
        in_hold[i] = $urandom_range(0, 1);
        if (i == 9) distance[i] = longint'($urandom_range(401, 1500));
      end else if (i < 19) begin
        shape[i]   = SHAPE_RUNNING + (i - 10) / 3;
        in_hold[i] = $urandom_range(0, 1);
        if (shape[i] == SHAPE_HOLD_SECOND) begin
          first[i] = longint'($urandom_range(32, 300));
          distance[i] = longint'($urandom_range(31, 400 - first[i] > 31 ? 400 - first[i] : 31));
          if (i == 15) distance[i] = 400 - first[i] + longint'($urandom_range(40, 300));
        end
      end
      order[i] = i;
    end
    for (int i = N_ROUNDS - 1; i > 0; i--) begin
      int j;
      int swap;
      j = $urandom_range(0, i);
      swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
    start_pending_lists();
    foreach (order[i]) begin
      int k;
      k = order[i];
      pending_step_round($urandom_range(0, 1), kind[k], shape[k], first[k], distance[k], away[k],
                         in_hold[k]);
    end
    if (ahead_pending_checks < 100) begin
      report("HoldAfterStep", $sformatf(
             "only %0d checks of a hold ahead of a clear level after a step with a change pending",
             ahead_pending_checks
             ));
    end
  endtask

  // REFUSED REQUESTS
  // A request while a change is pending (from its own request on) is refused
  // and counted within two cycles, and changes nothing else. Each round takes
  // a first request in cycle r0 and one or two more requests in r0 + later
  // cycles. With invalid set the list has an entry under 32 ns, so that the
  // engine counts its own error at the acceptance, 300 cycles after r0.
  localparam longint REFUSAL_CYCLE = 1000;  // cycle time of the lists here

  task automatic refusal_round(int p, longint later, longint third, bit invalid);
    longint r0;
    longint low;
    longint high;
    longint last;
    longint change;
    longint count_at;
    int q;
    int requests;
    int expected;
    logic [31:0] count_before;
    logic [31:0] other_count;
    logic [31:0] data;
    logic [31:0] state;
    string round_text;
    q = 1 - p;
    requests = (third > 0) ? 2 : 1;
    round_text = (third > 0) ?
        $sformatf("port %0d, requests at r0 + %0d and r0 + %0d", p, later, third) :
        $sformatf("port %0d, request at r0 + %0d", p, later);
    if (invalid) round_text = {round_text, " after an invalid list"};

    table_write(p, 0, 8'h0f, GATE_OP_SET, invalid ? 10 : 500);
    table_write(p, 1, 8'hf0, GATE_OP_SET, invalid ? 990 : 500);
    reg_write(p, ADMIN_BASE_NS, 0);
    reg_write(p, ADMIN_BASE_SEC_LO, 0);
    reg_write(p, ADMIN_BASE_SEC_HI, 0);
    reg_write(p, ADMIN_CYCLE, 32'(REFUSAL_CYCLE));
    reg_write(p, ADMIN_EXTENSION, 0);
    reg_write(p, ADMIN_LENGTH, 2);
    reg_read(p, STATUS, state);
    if (state[STATUS_PENDING]) $fatal(1, "testbench: a change of port %0d is still pending", p);
    reg_read(p, CHANGE_ERROR, count_before);
    reg_read(q, CHANGE_ERROR, other_count);

    // first request, then another base that a wrongly taken request would show
    reg_write(p, CONFIG_CHANGE, 1);
    r0   = ready_cycle;
    low  = change_time(0, REFUSAL_CYCLE, ready_ns);
    high = change_time(0, REFUSAL_CYCLE, ready_ns + 1);
    if (later >= 5) reg_write(p, ADMIN_BASE_NS, 500);
    reg_write(p, CONFIG_CHANGE, 1, r0 + later);
    if (third > 0) reg_write(p, CONFIG_CHANGE, 1, r0 + third);
    last = (third > 0) ? r0 + third : r0 + later;

    // counted within two cycles of the last request, and of the acceptance
    // when the engine refuses the list itself
    count_at = last + 3;
    if (invalid && count_at < r0 + ACCEPT_CYCLES + 3) count_at = r0 + ACCEPT_CYCLES + 3;
    reg_read_from(p, CHANGE_ERROR, count_at, data);
    reg_read(p, STATUS, state);
    expected = int'(count_before) + requests + int'(invalid);
    if (!invalid) begin
      if (data != expected || !state[STATUS_PENDING]) begin
        refusal_errors++;
        report("ChangeRefused", $sformatf(
               "%s: CONFIG_CHANGE_ERROR %0d and CONFIG_PENDING %0b within two cycles, expected %0d and 1 (a change is pending)",
               round_text,
               data,
               state[STATUS_PENDING],
               expected
               ));
      end
    end else if (last - r0 < ACCEPT_CYCLES - 1 || !state[STATUS_PENDING]) begin
      // Refused before the acceptance or in its cycle. A request from r0 +
      // 299 on may come after the acceptance has cleared the first change,
      // because the specification places the acceptance both 300 cycles
      // after t0 and 299 cycles after change_i, and is then taken.
      if (data != expected || state[STATUS_PENDING]) begin
        refusal_errors++;
        report("ChangeRefused", $sformatf(
               "%s: CONFIG_CHANGE_ERROR %0d and CONFIG_PENDING %0b after the acceptance, expected %0d and 0",
               round_text,
               data,
               state[STATUS_PENDING],
               expected
               ));
      end
    end else begin
      // The last request was taken, and its invalid list is counted at its
      // own acceptance.
      if (data != expected - 1) begin
        refusal_errors++;
        report("ChangeRefused", $sformatf(
               "%s: CONFIG_CHANGE_ERROR %0d with the last request taken, expected %0d",
               round_text,
               data,
               expected - 1
               ));
      end
      wait (cycle >= last + ACCEPT_CYCLES + 8);
      @(posedge clk);
      reg_read(p, STATUS, state);
      if (state[STATUS_PENDING]) begin
        refusal_errors++;
        report("ChangeRefused", $sformatf(
               "%s: CONFIG_PENDING after the second acceptance", round_text));
      end
    end

    if (!invalid) begin
      // the pending change is the first request's
      wait (cycle >= r0 + ACCEPT_CYCLES + 10);
      @(posedge clk);
      read_change_time(p, change);
      if (change != low && change != high) begin
        refusal_errors++;
        report("ChangeRefused", $sformatf(
               "%s: change time %0d, the first request gives %0d", round_text, change, low));
        change = low;
      end
      wait_until_ns(change + 300);
      reg_read(p, STATUS, state);
      reg_read(p, OPER_BASE_NS, data);
      if (!state[STATUS_RUNNING] || state[STATUS_PENDING] || data != 0) begin
        refusal_errors++;
        report("ChangeRefused", $sformatf(
               "%s: after the change time RUNNING %0b, CONFIG_PENDING %0b, OPER_BASE_NS %0d",
               round_text,
               state[STATUS_RUNNING],
               state[STATUS_PENDING],
               data
               ));
      end
    end else begin
      // The remainder unit may stay busy for 120 cycles after a list that
      // the acceptance refused.
      wait (cycle >= last + 2 * ACCEPT_CYCLES);
      @(posedge clk);
    end

    // nothing else counted, on either port
    reg_read(p, CHANGE_ERROR, data);
    $display("%0t: %s: %0d errors counted, %0d expected", $time, round_text,
             int'(data) - int'(count_before), expected - int'(count_before));
    if (data != expected) begin
      refusal_errors++;
      report("ChangeRefused", $sformatf(
             "%s: CONFIG_CHANGE_ERROR %0d at the end, expected %0d", round_text, data, expected));
    end
    reg_read(q, CHANGE_ERROR, data);
    if (data != other_count) begin
      refusal_errors++;
      report("ChangeRefused", $sformatf(
             "%s: CONFIG_CHANGE_ERROR of port %0d moved to %0d", round_text, q, data));
    end
  endtask

  // Offsets of the refused requests: one request, two requests two cycles
  // apart (the closest the bus allows), and one request around the
  // acceptance of an invalid list.
  task automatic change_refused_case();
    localparam int N_CASES = 30 + 6 + 10;
    longint later[N_CASES];
    longint third[N_CASES];
    bit invalid[N_CASES];
    int order[N_CASES];
    longint singles[3][10] = '{
        '{2, 3, 4, 5, 6, 7, 9, 12, 16, 25},
        '{40, 64, 100, 128, 150, 200, 250, 270, 280, 290},
        '{295, 297, 298, 299, 300, 301, 302, 305, 310, 320}
    };
    longint pairs[6] = '{2, 100, 296, 297, 298, 299};
    longint at_acceptance[10] = '{2, 150, 290, 296, 297, 298, 299, 300, 301, 297};
    foreach (singles[i, j]) begin
      later[10*i+j]   = singles[i][j];
      third[10*i+j]   = -1;
      invalid[10*i+j] = 1'b0;
    end
    foreach (pairs[i]) begin
      later[30+i]   = pairs[i];
      third[30+i]   = pairs[i] + 2;
      invalid[30+i] = 1'b0;
    end
    foreach (at_acceptance[i]) begin
      later[36+i]   = at_acceptance[i];
      third[36+i]   = (i == 9) ? 299 : -1;  // the last one with a second refusal
      invalid[36+i] = 1'b1;
    end
    foreach (order[i]) order[i] = i;
    for (int i = N_CASES - 1; i > 0; i--) begin
      int j;
      int swap;
      j = $urandom_range(0, i);
      swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
    for (int p = 0; p < N; p++) begin
      reg_write(p, ADMIN_GATES, 8'hff);
      reg_write(p, CONTROL, 1);
    end
    foreach (order[i]) begin
      int k;
      k = order[i];
      refusal_round($urandom_range(0, 1), later[k], third[k], invalid[k]);
    end
  endtask

  // HOLD ACROSS AN ACCEPTANCE THAT EXTENDS THE OLD CYCLE
  // Both engines run an old list on one grid from a fresh enable, and each
  // takes a change whose Tc extends the old cycle from S1, so that the old
  // cycle after it never starts. The rule is kept as a timeline of entry
  // starts and hold levels, built from the change rule, and hold is checked
  // against it in every cycle. Its rises are counted from the acceptance to
  // a point past the release of the cycle from S1, from there to Tc + 300 ns
  // and on to Tc + 1,250 ns.
  localparam int KIND_EXTENSION = 0;  // hold 500, release 500, set 2,000 of 3,000 ns
  localparam int KIND_LONG_ADVANCE = 1;  // the same, removed hold in reach at the acceptance
  localparam int KIND_SHORT_CYCLE = 2;  // hold 100, release 100, set 800 of 1,000 ns
  localparam int KIND_WRAPPED_LEVEL = 3;  // set entries with the level of a hold at the end
  localparam int OLD_LIST = 0;
  localparam int NEW_LIST = 1;
  localparam int MAX_SEGMENTS = 200;
  localparam longint LONG_ADVANCE = 4000;
  localparam int N_REGIONS = 5;
  localparam int REGION_SETUP = 0;
  localparam int REGION_PENDING = 1;
  localparam int REGION_CYCLE = 2;
  localparam int REGION_EXTENSION = 3;
  localparam int REGION_NEW_LIST = 4;
  localparam int N_WINDOWS = 3;

  string region_name[N_REGIONS] = '{
      "HoldSetup",
      "HoldBeforeAcceptance",
      "HoldCycleS1",
      "HoldExtension",
      "HoldNewList"
  };
  string window_name[N_WINDOWS] = '{"RisesCycleS1", "RisesExtension", "RisesNewHold"};

  gate_op_e case_op[2][4];
  longint case_interval[2][4];
  int case_length[2];
  longint case_cycle_time[2];
  longint case_extension[2];
  longint case_advance;
  longint case_s1;
  longint case_tc;
  longint case_split;  // end of the first rise count
  string case_text;
  bit case_check[N] = '{default: 1'b0};
  longint case_request_cycle[N];
  longint case_accept_cycle[N];
  longint timeline_start[N][MAX_SEGMENTS];
  bit timeline_level[N][MAX_SEGMENTS];
  int timeline_length[N];
  bit case_model_last[N];
  logic case_hold_last[N];
  int case_run_cycles[N];
  int case_run_region[N];
  string case_run_text[N];
  int window_model_rises[N][N_WINDOWS];
  int window_hold_rises[N][N_WINDOWS];
  int region_cycles[N_REGIONS];
  int region_runs[N_REGIONS];
  int window_counts[N_WINDOWS];
  int window_errors[N_WINDOWS];
  int change_time_errors;
  int case_rounds;

  function automatic longint case_offset(int id, int entry);
    longint offset;
    offset = 0;
    for (int i = 0; i < entry; i++) offset += case_interval[id][i];
    return offset;
  endfunction

  // Set entries keep the level before them, which wraps from the last hold
  // or release entry of the cycle.
  function automatic bit case_level(int id, int entry);
    bit level;
    level = 1'b0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < case_length[id]; i++) begin
        if (case_op[id][i] == GATE_OP_HOLD) level = 1'b1;
        if (case_op[id][i] == GATE_OP_RELEASE) level = 1'b0;
        if (pass == 1 && i == entry) return level;
      end
    end
    return level;
  endfunction

  function automatic void add_segment(int p, longint start, bit level);
    if (timeline_length[p] >= MAX_SEGMENTS)
      $fatal(1, "testbench: timeline of port %0d too long", p);
    timeline_start[p][timeline_length[p]] = start;
    timeline_level[p][timeline_length[p]] = level;
    timeline_length[p]++;
  endfunction

  // The old list from origin, and with a change time below INF the new list
  // from it. An old cycle from S ends at the change time if that lies within
  // its cycle time, or within its cycle time and extension when S is at or
  // after the acceptance time, and no old cycle follows it.
  function automatic void build_timeline(int p, longint origin, longint change,
                                         longint accept_time);
    longint start;
    bit last;
    timeline_length[p] = 0;
    add_segment(p, -INF, 1'b0);
    start = origin;
    last  = 1'b0;
    for (int k = 0; k < 30 && !last; k++) begin
      longint cycle_end;
      if (change != INF) begin
        if (start >= accept_time)
          last = change <= start + case_cycle_time[OLD_LIST] + case_extension[OLD_LIST];
        else last = change <= start + case_cycle_time[OLD_LIST];
      end
      cycle_end = last ? change : start + case_cycle_time[OLD_LIST];
      for (int i = 0; i < case_length[OLD_LIST]; i++) begin
        if (start + case_offset(OLD_LIST, i) < cycle_end)
          add_segment(p, start + case_offset(OLD_LIST, i), case_level(OLD_LIST, i));
      end
      start += case_cycle_time[OLD_LIST];
    end
    if (change == INF) return;
    if (!last) $fatal(1, "testbench: no old cycle of port %0d ends at %0d", p, change);
    for (int k = 0; k < 4; k++) begin
      for (int i = 0; i < case_length[NEW_LIST]; i++) begin
        add_segment(p, change + k * case_cycle_time[NEW_LIST] + case_offset(NEW_LIST, i),
                    case_level(NEW_LIST, i));
      end
    end
  endfunction

  // The level is set somewhere in [t, t + span]
  function automatic bit timeline_hold(int p, longint t, longint span);
    for (int i = 0; i < timeline_length[p]; i++) begin
      longint next;
      next = (i + 1 < timeline_length[p]) ? timeline_start[p][i+1] : INF;
      if (timeline_level[p][i] && timeline_start[p][i] <= t + span && next > t) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Until a change is accepted, the lookahead that drives hold may follow
  // the old list's regular cycles (a departure in the known issues), so
  // the cycles from the request to the acceptance are only reported.
  function automatic int case_region(int p);
    if (cycle < case_request_cycle[p]) return REGION_SETUP;
    if (cycle < case_accept_cycle[p]) return REGION_PENDING;
    if (now_ns < case_split) return REGION_CYCLE;
    if (now_ns < case_tc) return REGION_EXTENSION;
    return REGION_NEW_LIST;
  endfunction

  function automatic int rise_window(int p);
    if (cycle < case_accept_cycle[p]) return -1;
    if (now_ns < case_split) return 0;
    if (now_ns < case_tc + 300) return 1;
    if (now_ns < case_tc + 1250) return 2;
    return -1;
  endfunction

  function automatic string case_time_text(longint t);
    return $sformatf(
        "S1%s%0d ns (Tc%s%0d ns)",
        t >= case_s1 ? "+" : "",
        t - case_s1,
        t >= case_tc ? "+" : "",
        t - case_tc
    );
  endfunction

  function automatic void close_case_run(int p);
    string text;
    if (case_run_cycles[p] == 0) return;
    text = $sformatf("%s, for %0d cycles", case_run_text[p], case_run_cycles[p]);
    region_runs[case_run_region[p]]++;
    if (case_run_region[p] == REGION_PENDING)
      $display("info %s: %s", region_name[REGION_PENDING], text);
    else report(region_name[case_run_region[p]], text);
    case_run_cycles[p] = 0;
  endfunction

  // High is allowed while the level is set within the advance plus the 6 ns
  // of an early rise, and low while it is not set within the advance.
  function automatic void check_case_cycle(int p);
    bit    must;
    bit    may;
    logic  got;
    int    region;
    int    window;
    string time_text;
    must = timeline_hold(p, now_ns, case_advance);
    may = timeline_hold(p, now_ns, case_advance + HOLD_EARLY);
    got = status[p].hold;
    region = case_region(p);
    window = rise_window(p);
    hold_checks++;
    region_cycles[region]++;
    if (case_run_cycles[p] > 0 && case_run_region[p] != region) close_case_run(p);
    if ((got === 1'b1 && may) || (got === 1'b0 && !must)) begin
      close_case_run(p);
    end else begin
      if (region != REGION_PENDING) wrong_cycles++;
      if (case_run_cycles[p] == 0) begin
        time_text = case_time_text(now_ns);
        case_run_region[p] = region;
        case_run_text[p] = $sformatf(
            "%s, port %0d from %s: hold %0b where the rule (level set in [t, t + HOLD_ADVANCE]) gives %0b",
            case_text,
            p,
            time_text,
            got,
            must
        );
      end
      case_run_cycles[p]++;
    end

    // rises
    if (must && !case_model_last[p]) begin
      model_rises[p]++;
      if (window >= 0) window_model_rises[p][window]++;
    end
    if (got === 1'b1 && case_hold_last[p] !== 1'b1) begin
      hold_rises[p]++;
      if (window >= 0) window_hold_rises[p][window]++;
    end
    case_model_last[p] = must;
    case_hold_last[p]  = got;
  endfunction

  task automatic set_case_lists(int kind);
    unique case (kind)
      KIND_SHORT_CYCLE: begin
        case_length[OLD_LIST] = 3;
        case_op[OLD_LIST] = '{GATE_OP_HOLD, GATE_OP_RELEASE, GATE_OP_SET, GATE_OP_SET};
        case_interval[OLD_LIST] = '{100, 100, 800, 0};
        case_extension[OLD_LIST] = 900;
      end
      KIND_WRAPPED_LEVEL: begin
        case_length[OLD_LIST] = 4;
        case_op[OLD_LIST] = '{GATE_OP_SET, GATE_OP_RELEASE, GATE_OP_SET, GATE_OP_HOLD};
        case_interval[OLD_LIST] = '{1500, 500, 500, 500};
        case_extension[OLD_LIST] = 2000;
      end
      default: begin
        case_length[OLD_LIST] = 3;
        case_op[OLD_LIST] = '{GATE_OP_HOLD, GATE_OP_RELEASE, GATE_OP_SET, GATE_OP_SET};
        case_interval[OLD_LIST] = '{500, 500, 2000, 0};
        case_extension[OLD_LIST] = 2000;
      end
    endcase
    case_length[NEW_LIST] = 3;
    case_op[NEW_LIST] = '{GATE_OP_RELEASE, GATE_OP_HOLD, GATE_OP_SET, GATE_OP_SET};
    case_interval[NEW_LIST] = '{1000, 500, 1500, 0};
    case_extension[NEW_LIST] = 0;
    for (int id = 0; id < 2; id++) case_cycle_time[id] = case_offset(id, case_length[id]);
  endtask

  task automatic write_case_list(int p, int id, longint base);
    for (int i = 0; i < case_length[id]; i++)
      table_write(p, i, 8'hff, case_op[id][i], case_interval[id][i]);
    reg_write(p, ADMIN_BASE_NS, 32'(base % BILLION));
    reg_write(p, ADMIN_BASE_SEC_LO, 32'(base / BILLION));
    reg_write(p, ADMIN_BASE_SEC_HI, 32'((base / BILLION) >> 32));
    reg_write(p, ADMIN_CYCLE, 32'(case_cycle_time[id]));
    reg_write(p, ADMIN_EXTENSION, 32'(case_extension[id]));
    reg_write(p, ADMIN_LENGTH, 32'(case_length[id]));
  endtask

  // One round on both ports. With the short cycle, reach is the old cycle
  // after the acceptance (2 or 3) that Tc extends.
  task automatic extension_round(int kind, int reach, longint advance);
    longint origin;
    longint request_low;
    longint request_high;
    longint change;
    logic [31:0] errors_before[N];
    logic [31:0] count;
    int first_port;

    set_case_lists(kind);
    case_advance = advance;
    case_rounds++;
    unique case (kind)
      KIND_EXTENSION: case_text = "extended old cycle";
      KIND_LONG_ADVANCE: case_text = "extended old cycle, removed hold in reach at the acceptance";
      KIND_SHORT_CYCLE:
      case_text = $sformatf("short old cycle, Tc in old cycle %0d after the acceptance", reach);
      default: case_text = "extended old cycle with a wrapped hold level";
    endcase
    case_text = $sformatf("%s, HOLD_ADVANCE %0d ns", case_text, advance);

    // OLD LIST FROM A FRESH ENABLE
    for (int p = 0; p < N; p++) begin
      close_case_run(p);
      case_check[p] = 1'b0;
    end
    for (int p = 0; p < N; p++) begin
      reg_write(p, CONTROL, 0);
      reg_write(p, HOLD_ADVANCE, 32'(advance));
      reg_write(p, CONTROL, 1);
    end
    origin = now_ns + 9000 + longint'($urandom_range(0, 3000));
    if (kind == KIND_SHORT_CYCLE) begin
      case_s1 = origin + 6 * case_cycle_time[OLD_LIST];
      case_tc = case_s1 + 1000 +
          longint'((reach == 2) ? $urandom_range(800, 900) : $urandom_range(450, 900));
      case_split = case_s1 + 300;
      request_low = (reach == 2) ? -2800 : -3800;
      request_high = request_low + 400;
    end else begin
      case_s1 = origin + 2 * case_cycle_time[OLD_LIST];
      case_tc = case_s1 + 4000;
      case_split = case_s1 + ((kind == KIND_WRAPPED_LEVEL) ? 1700 : 1500);
      request_low = (kind == KIND_WRAPPED_LEVEL) ? -2200 : -1600;
      request_high = request_low + 200;
    end
    for (int p = 0; p < N; p++) begin
      write_case_list(p, OLD_LIST, origin);
      reg_write(p, CONFIG_CHANGE, 1);
      case_request_cycle[p] = INF;
      case_accept_cycle[p]  = INF;
      build_timeline(p, origin, INF, 0);
      case_model_last[p] = 1'b0;
      case_hold_last[p]  = status[p].hold;
      for (int w = 0; w < N_WINDOWS; w++) begin
        window_model_rises[p][w] = 0;
        window_hold_rises[p][w]  = 0;
      end
      case_check[p] = 1'b1;
    end
    wait (cycle >= ready_cycle + ACCEPT_CYCLES + 8);
    @(posedge clk);
    for (int p = 0; p < N; p++) begin
      read_change_time(p, change);
      if (change != origin)
        $fatal(1, "testbench: old list of port %0d at %0d, not %0d", p, change, origin);
    end

    // NEW LIST AND THE REQUESTS
    wait_until_ns(origin + 200);
    for (int p = 0; p < N; p++) begin
      write_case_list(p, NEW_LIST, case_tc);
      reg_read(p, CHANGE_ERROR, errors_before[p]);
    end
    first_port = $urandom_range(0, 1);
    for (int k = 0; k < N; k++) begin
      int p;
      longint half;
      longint target;
      p = (first_port + k) % N;
      half = (request_high - request_low) / 2;
      target = case_s1 + request_low + k * half + longint'($urandom_range(5, half - 25));
      while (now_ns + 2 * CYCLE_NS < target) @(posedge clk);
      reg_write(p, CONFIG_CHANGE, 1);
      if (ready_ns < case_s1 + request_low || ready_ns > case_s1 + request_high)
        $fatal(1, "testbench: request of port %0d at %s", p, case_time_text(ready_ns));
      case_request_cycle[p] = ready_cycle;
      case_accept_cycle[p]  = ready_cycle + ACCEPT_CYCLES;
      build_timeline(p, origin, case_tc, ready_ns + 1000);
      $display("%0t: %s, port %0d: S1 %0d, t0 S1%0d ns, acceptance about S1%0d ns, Tc S1+%0d ns",
               $time, case_text, p, case_s1, ready_ns - case_s1,
               ready_ns + ACCEPT_DELAY_NS - case_s1, case_tc - case_s1);
    end

    // CHANGE TIME
    wait (cycle >= case_accept_cycle[0] + 8 && cycle >= case_accept_cycle[1] + 8);
    @(posedge clk);
    for (int p = 0; p < N; p++) begin
      read_change_time(p, change);
      reg_read(p, CHANGE_ERROR, count);
      if (change != case_tc || count != errors_before[p]) begin
        change_time_errors++;
        report("ChangeTime", $sformatf(
               "%s, port %0d: change time %0d (expected %0d), %0d errors counted",
               case_text,
               p,
               change,
               case_tc,
               count - errors_before[p]
               ));
      end
    end

    // RISES
    wait_until_ns(case_tc + 3500);
    for (int p = 0; p < N; p++) begin
      close_case_run(p);
      case_check[p] = 1'b0;
      for (int w = 0; w < N_WINDOWS; w++) begin
        window_counts[w]++;
        if (window_hold_rises[p][w] != window_model_rises[p][w]) begin
          window_errors[w]++;
          report(window_name[w], $sformatf(
                 "%s, port %0d: hold rose %0d times, the rule gives %0d",
                 case_text,
                 p,
                 window_hold_rises[p][w],
                 window_model_rises[p][w]
                 ));
        end
      end
      $display(
          "%0t: %s, port %0d: rises to S1+%0d ns %0d (rule %0d), to Tc+300 ns %0d (rule %0d), to Tc+1250 ns %0d (rule %0d)",
          $time, case_text, p, case_split - case_s1, window_hold_rises[p][0],
          window_model_rises[p][0], window_hold_rises[p][1], window_model_rises[p][1],
          window_hold_rises[p][2], window_model_rises[p][2]);
    end
  endtask

  task automatic hold_accept_extension_case();
    longint advances[3] = '{0, 200, 400};
    for (int p = 0; p < N; p++) begin
      case_check[p] = 1'b0;
      case_run_cycles[p] = 0;
    end
    for (int r = 0; r < N_REGIONS; r++) begin
      region_cycles[r] = 0;
      region_runs[r]   = 0;
    end
    for (int w = 0; w < N_WINDOWS; w++) begin
      window_counts[w] = 0;
      window_errors[w] = 0;
    end
    change_time_errors = 0;
    case_rounds = 0;

    foreach (advances[i]) extension_round(KIND_EXTENSION, 0, advances[i]);
    extension_round(KIND_LONG_ADVANCE, 0, LONG_ADVANCE);
    for (int reach = 2; reach <= 3; reach++)
      foreach (advances[i]) extension_round(KIND_SHORT_CYCLE, reach, advances[i]);
    foreach (advances[i]) extension_round(KIND_WRAPPED_LEVEL, 0, advances[i]);

    for (int r = 0; r < N_REGIONS; r++) begin
      $display("check %s: %0d cycles, %0d wrong runs%s", region_name[r], region_cycles[r],
               region_runs[r], (r == REGION_PENDING) ? " (reported only)" : "");
      if (region_cycles[r] < 5000)
        report(region_name[r], $sformatf("only %0d cycles checked", region_cycles[r]));
    end
    for (int w = 0; w < N_WINDOWS; w++) begin
      $display("check %s: %0d counts, %0d wrong", window_name[w], window_counts[w],
               window_errors[w]);
    end
    $display("check ChangeTime: %0d changes, %0d wrong", N * case_rounds, change_time_errors);
  endtask

  initial begin
    errors = 0;
    hold_checks = 0;
    wrong_cycles = 0;
    change_errors = 0;
    step_errors = 0;
    rule_errors = 0;
    rise_errors = 0;
    refusal_errors = 0;
    deep_change_checks = 0;
    deep_step_checks = 0;
    ahead_pending_checks = 0;
    reg_req = '0;
    tbl_req = '0;
    now_ns = 5 * BILLION + longint'($urandom_range(0, 1_000_000));
    now_frac = '0;
    epoch = '0;
    epoch_seen = '0;
    step_pending = 1'b0;
    step_at = 0;
    step_offset = 0;
    step_requests = 0;
    step_served = 0;
    step_cycle = -INF;
    cycle = 0;
    check_on = 1'b0;
    for (int p = 0; p < N; p++) begin
      list_count[p] = 0;
      running[p] = -1;
      pending[p] = -1;
      accept_cycle[p] = -INF;
      model_last[p] = 1'b0;
      miss_cycles[p] = 0;
      hold_last[p] = 1'b0;
      model_rises[p] = 0;
      hold_rises[p] = 0;
      model_rises_seen[p] = 0;
      hold_rises_seen[p] = 0;
      quiet_cycles[p] = 0;
      change_at_step[p] = 1'b0;
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (init_done);
    @(posedge clk);
    check_on = SCENARIO != SCENARIO_HOLD_ACCEPT_EXTENSION;

    unique case (SCENARIO)
      SCENARIO_HOLD_CHANGE: begin
        start_lists();
        hold_change_case();
      end
      SCENARIO_HOLD_STEP: begin
        start_lists();
        hold_step_case();
      end
      SCENARIO_HOLD_STEP_PENDING: hold_step_pending_case();
      SCENARIO_HOLD_ACCEPT_EXTENSION: hold_accept_extension_case();
      default: change_refused_case();
    endcase

    if (SCENARIO != SCENARIO_CHANGE_REFUSED && SCENARIO != SCENARIO_HOLD_ACCEPT_EXTENSION) begin
      wait_quiet(40_000);
      compare_rises("at the end", 1'b1);
    end
    check_on = 1'b0;
    for (int p = 0; p < N; p++) close_miss(p);
    $display(
        "hold checks %0d (%0d wrong), near an acceptance %0d and after a step %0d past the first entry",
        hold_checks, wrong_cycles, deep_change_checks, deep_step_checks);
    if (SCENARIO == SCENARIO_HOLD_STEP_PENDING)
      $display(
          "hold checks ahead of a clear level after a step with a change pending %0d",
          ahead_pending_checks
      );
    $display("hold rises %0d and %0d, the rule gives %0d and %0d", hold_rises[0], hold_rises[1],
             model_rises[0], model_rises[1]);
    $display(
        "errors: HoldAtChange %0d, HoldAfterStep %0d, HoldRule %0d, HoldRises %0d, ChangeRefused %0d",
        change_errors, step_errors, rule_errors, rise_errors, refusal_errors);
    if (hold_checks < 10_000) report("HoldRule", "too few hold checks");
    if (errors == 0) $display("PASS %s", NAME);
    else $display("FAIL %s: %0d errors", NAME, errors);
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "watchdog");
  end

  // Built only for its own scenario, so that the processes of the others,
  // and with them their random streams, stay as they were.
  if (SCENARIO == SCENARIO_HOLD_ACCEPT_EXTENSION) begin : g_extension_check
    always @(negedge clk) begin
      if (rst_n) begin
        for (int p = 0; p < N; p++) if (case_check[p]) check_case_cycle(p);
      end
    end
  end

endmodule
