// Time left to each gate close and to the MAC hold, cycle by cycle.

`timescale 1ns / 1ps

module tb_gate_remain_cycles;
  import mtn_pkg::*;

  localparam realtime PERIOD = 2.7778ns;
  localparam int N = 2;
  localparam int MAX_LISTS = 8;
  localparam int MAX_ENTRIES = 16;
  localparam longint BILLION = 1_000_000_000;
  localparam longint INF = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam longint MARGIN = 4096;
  localparam longint REMAIN_ALL = (1 << GATE_REMAIN_W) - 1;
  localparam longint RUN_MAX = (1 << GATE_RUN_W) - 1;
  localparam longint HOLD_EARLY = 6;
  localparam longint ADVANCE = 100;
  localparam logic [31:0] INCR_FRAC = 32'hC71C71C7;
  localparam longint STEP_LEAD = 1000;

  // Cycles counted from the request (t0) and from a new list or step
  localparam longint PREPARE_FIRST = 3;
  localparam longint PREPARE_HOLD_FIRST = 4;
  localparam longint PREPARE_LAST = 303;
  localparam longint PENDING_FIRST = 304;
  localparam longint ACCEPT_SHOWN = 300;  // generation of an accepted change
  localparam longint WALK_LAST = 2 * 256 + 16;  // run table of a pending list valid after this
  localparam longint BLANK_CYCLES = 8;  // remain may read 0 while the run table read settles
  localparam longint STEP_BOUND_FIRST = 2;
  localparam longint ADMIN_CLOSE_CYCLES = 363;
  localparam longint ADMIN_SHOWN = 3;

  `include "gate_regs.svh"

  // Kinds of check, each with a minimum count
  typedef enum int {
    K_DISABLED,       // gates disabled, all ones
    K_NO_LIST,        // no list and nothing pending, all ones
    K_OPEN_ALWAYS,    // open in every entry, all ones
    K_CLOSED,         // closed, 0
    K_OWN,            // close of the running list
    K_PREPARE,        // earliest change time, remain
    K_PREPARE_HOLD,   // earliest change time, hold_remain
    K_CHANGE,         // Tc
    K_CHANGE_RUN,     // Tc plus the run of the new first entry
    K_STEP,           // step_at, remain
    K_STEP_HOLD,      // step_at, hold_remain
    K_SETTLED,        // the ninth to sixteenth cycle of a new list or after a step
    K_ADMIN,          // admin close count-down
    K_CAP,            // capped at 2^24 - 1
    K_RUN_SATURATED,  // run saturated past the current entry
    K_HOLD_OWN,       // hold_remain from the running list, above 0
    K_HOLD_HIGH,      // hold high, hold_remain 0
    K_HOLD_NONE,      // hold_limited clear
    K_EDGE,           // the first and last cycle of each bound
    K_KINDS
  } check_kind_e;

  localparam int MIN_CHECKS[K_KINDS] = '{
      200,
      200,
      500,
      1000,
      2000,
      300,
      300,
      1000,
      300,
      300,
      100,
      100,
      300,
      300,
      100,
      500,
      100,
      300,
      30
  };
  localparam string KIND_NAME[K_KINDS] = '{
      "disabled",
      "no list",
      "open always",
      "closed",
      "own close",
      "prepare",
      "prepare hold",
      "change time",
      "change run",
      "step",
      "step hold",
      "settled",
      "admin close",
      "cap",
      "run saturation",
      "hold own",
      "hold high",
      "hold none",
      "edges"
  };

  // Named checks, each counted on its own. The last two take the figures of
  // a run longer than 2^20 - 1 ns in the first cycles of its entry and of a
  // hold rise past the cap out of remain and the hold checks, so that the
  // summary names them apart.
  typedef enum int {
    C_OPEN,             // gate states of port 0
    C_DISABLED,         // all ones on a disabled port
    C_GENERATION,       // gate generation
    C_CHANGE,           // change accepted at the modelled Tc
    C_REMAIN,           // remain
    C_HOLD_LIMITED,     // hold_limited
    C_HOLD_REMAIN,      // hold_remain
    C_HOLD_HIGH,        // hold_remain 0 while hold is high
    C_PREPARE,          // earliest change time, remain and hold_remain
    C_COUNTS,           // minimum exact checks
    C_ENTRY_START_RUN,  // first cycles of an entry, run from its start past 2^20 - 1 ns
    C_FAR_HOLD,         // hold figures with the next rise past 2^24 - 1 ns
    C_CHECKS
  } check_e;

  localparam string CHECK_NAME[C_CHECKS] = '{
      "open",
      "disabled",
      "generation",
      "change_time",
      "remain",
      "hold_limited",
      "hold_remain",
      "hold_high",
      "prepare_bound",
      "min_counts",
      "entry_start_run",
      "far_hold_rise"
  };
  localparam int ENTRY_START_CYCLES = 5;  // cycles in which a long run ends 2^20 - 1 ns on

  localparam int SCENARIOS = 5;
  localparam int MIN_SCENARIO_CHECKS = 5000;
  localparam string SCENARIO_NAME[SCENARIOS] = '{
      "admin close",
      "first list",
      "second list and steps",
      "saturated runs",
      "capped values"
  };

  int errors;
  int check_count[C_CHECKS];
  int check_failures[C_CHECKS];
  int kind_checks[K_KINDS];
  int scenario;
  int scenario_checks[SCENARIOS];
  int either_checks;  // checks that accept more than one value
  int max_reports = 20;  // failures printed per check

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
  longint cycle;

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

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // BUS TASKS
  task automatic reg_access(int port, int offset, bit write, logic [31:0] wdata,
                            output logic [31:0] rdata);
    @(posedge clk);
    reg_req <= '{
        valid: 1'b1,
        write: write,
        addr: 16'(port * 'h100 + offset),
        wdata: wdata,
        wstrb: 4'hf
    };
    do @(posedge clk); while (!reg_rsp.ready);
    reg_req <= '0;
    rdata = reg_rsp.rdata;
    if (reg_rsp.error)
      $fatal(1, "testbench: access of port %0d offset 0x%0h answered an error", port, offset);
  endtask

  task automatic reg_write(int port, int offset, logic [31:0] data);
    logic [31:0] unused;
    reg_access(port, offset, 1'b1, data, unused);
  endtask

  task automatic reg_read(int port, int offset, output logic [31:0] data);
    reg_access(port, offset, 1'b0, '0, data);
  endtask

  // MODEL
  // Port 0 runs the scenarios and port 1 stays disabled. Lists repeat on the
  // grid of their origin, and the old list of a change is cut at Tc (no
  // extension is used).
  int list_count;
  longint l_origin[MAX_LISTS];
  longint l_cycle[MAX_LISTS];
  int l_inside[MAX_LISTS];
  longint l_offset[MAX_LISTS][MAX_ENTRIES];
  logic [7:0] l_gates[MAX_LISTS][MAX_ENTRIES];
  bit l_level[MAX_LISTS][MAX_ENTRIES];

  logic [7:0] a_gates[MAX_ENTRIES];
  gate_op_e a_op[MAX_ENTRIES];
  longint a_interval[MAX_ENTRIES];
  longint a_base;
  longint a_cycle;
  int a_length;

  bit enabled;
  int running;  // list in force, -1 before the first
  int pending;  // list of the change in progress, -1 when none
  longint request_cycle;  // cycle of t0
  longint prepare_ns;  // t0 + MARGIN, t0 in whole ns
  longint change_ns;  // Tc
  longint changed_cycle;  // first cycle of the running list
  longint step_rise_cycle;  // first cycle with step_pending high
  longint step_cycle;  // first cycle after the step
  bit step_waiting;
  longint blank_until;  // port 0 unchecked up to this cycle (enable writes)

  // Admin gates with no list running, and admin closes
  logic [7:0] admin_value;  // ADMIN_GATE_STATES
  logic [7:0] admin_shown;  // open while no list runs
  logic [7:0] opening;
  longint opening_cycle;
  logic [7:0] waiting;
  logic [7:0] closing;
  longint advance_cycle;  // cycle a of the last admin close
  longint quiet_from;  // no advance before this cycle
  gate_gen_t expected_generation;
  longint generation_cycle;  // cycle from which expected_generation shows

  function automatic longint floor_mod(longint a, longint b);
    longint r;
    r = a % b;
    if (r < 0) r += b;
    return r;
  endfunction

  // floor(at - now) in ns for a time at whole nanoseconds, or with fraction
  function automatic longint left_to(longint at_ns, logic [31:0] at_frac = '0);
    if (at_ns >= INF) return INF;
    return at_ns - now_ns - longint'(at_frac < now_frac);
  endfunction

  function automatic int new_list(longint origin);
    int id;
    longint offset;
    bit level;
    id = list_count++;
    if (id >= MAX_LISTS) $fatal(1, "testbench: too many lists");
    l_origin[id] = origin;
    l_cycle[id] = a_cycle;
    level = 1'b0;
    for (int i = 0; i < a_length; i++) begin
      if (a_op[i] == GATE_OP_HOLD) level = 1'b1;
      if (a_op[i] == GATE_OP_RELEASE) level = 1'b0;
    end
    offset = 0;
    l_inside[id] = 0;
    for (int i = 0; i < a_length && offset < a_cycle; i++) begin
      if (a_op[i] == GATE_OP_HOLD) level = 1'b1;
      if (a_op[i] == GATE_OP_RELEASE) level = 1'b0;
      l_offset[id][i] = offset;
      l_gates[id][i] = a_gates[i];
      l_level[id][i] = level;
      l_inside[id] = i + 1;
      offset += a_interval[i];
    end
    return id;
  endfunction

  // Cycle start, entry and entry end of list id at the time t
  function automatic void locate(int id, longint t, output longint start, output int entry,
                                 output longint entry_end);
    start = t - floor_mod(t - l_origin[id], l_cycle[id]);
    entry = 0;
    for (int i = 0; i < l_inside[id]; i++) if (l_offset[id][i] <= t - start) entry = i;
    entry_end = start + ((entry + 1 < l_inside[id]) ? l_offset[id][entry+1] : l_cycle[id]);
  endfunction

  // Start of the first entry after entry that closes gate g, INF when g is
  // open in every entry
  function automatic longint close_after(int id, longint start, int entry, int g);
    for (int n = 1; n <= l_inside[id]; n++) begin
      int k;
      k = (entry + n) % l_inside[id];
      if (!l_gates[id][k][g])
        return start + longint'((entry + n) / l_inside[id]) * l_cycle[id] + l_offset[id][k];
    end
    return INF;
  endfunction

  function automatic longint hold_after(int id, longint start, int entry);
    for (int n = 1; n <= l_inside[id]; n++) begin
      int k;
      k = (entry + n) % l_inside[id];
      if (l_level[id][k])
        return start + longint'((entry + n) / l_inside[id]) * l_cycle[id] + l_offset[id][k];
    end
    return INF;
  endfunction

  // The close of gate g that a pending change gives: Tc, or Tc plus the
  // run of g from the new first entry once the new run table is valid. A
  // run past 2^20 - 1 ns is cut there, counted from the end of the first
  // entry (whole_run clear) or from Tc (whole_run set).
  function automatic longint change_close(int g, bit valid, bit whole_run);
    longint entry_end;
    longint run_end;
    longint limit;
    if (!l_gates[pending][0][g] || !valid) return change_ns;
    entry_end = change_ns + ((l_inside[pending] > 1) ? l_offset[pending][1] : l_cycle[pending]);
    run_end = close_after(pending, change_ns, 0, g);
    limit = whole_run ? change_ns + RUN_MAX : entry_end + RUN_MAX;
    return (run_end > limit) ? limit : run_end;
  endfunction

  // CHECKER
  // Sampled in the middle of each cycle, where now and the registered gate
  // status and runs belong to the same cycle.
  typedef struct {
    longint value;
    longint other;  // further accepted values, -1 when the check is exact
    longint third;
    check_kind_e kind;
  } expect_t;

  logic [15:0] epoch_seen;
  bit step_seen;

  function automatic void count_kind(check_kind_e kind);
    kind_checks[kind]++;
    scenario_checks[scenario]++;
  endfunction

  // Count one check of id, and return 1 for a failure that is still to be
  // printed
  function automatic bit tally(check_e id, bit pass);
    check_count[id]++;
    if (pass) return 1'b0;
    errors++;
    check_failures[id]++;
    return check_failures[id] <= max_reports;
  endfunction

  function automatic void compare(string what, int p, longint got, expect_t want, check_e id);
    bit pass;
    if (want.other < 0 && want.third < 0) count_kind(want.kind);
    else either_checks++;
    pass = got == want.value || (want.other >= 0 && got == want.other) ||
        (want.third >= 0 && got == want.third);
    if (tally(id, pass))
      $error(
          "cycle %0d port %0d at %0d ns (frac %08h): %s %0d, expected %0d%s%s (%s, %s)",
          cycle,
          p,
          now_ns,
          now_frac,
          what,
          got,
          want.value,
          (want.other >= 0) ? $sformatf(
              " or %0d", want.other
          ) : "",
          (want.third >= 0) ? $sformatf(
              " or %0d", want.third
          ) : "",
          KIND_NAME[want.kind],
          CHECK_NAME[id]
      );
  endfunction

  // A candidate close, kept when it is the earliest so far
  function automatic void take(inout longint best, inout check_kind_e kind, input longint value,
                               input check_kind_e value_kind);
    if (value < best) begin
      best = value;
      kind = value_kind;
    end
  endfunction

  // Expected remain of gate g and hold_remain in this cycle. valid tells
  // whether the pending list's run table counts as built. entry_run[g] and
  // hold_entry_run mark a figure taken from the running list in the first
  // cycles of an entry, whose close or rise lies more than 2^20 - 1 ns after
  // the entry's start and so counts as lying there.
  function automatic void expected_port0(
      bit valid, bit whole_run, output logic [7:0] open, output longint remain[8],
      output check_kind_e kind[8], output bit entry_run[8], output bit limited,
      output longint hold_value, output check_kind_e hold_kind, output bit hold_entry_run);
    longint since;
    bit preparing;
    bit preparing_hold;
    bit is_pending;
    bit step_bound;
    longint start;
    longint entry_end;
    longint entry_start;
    int entry;
    bit early;
    bit hold_long;
    since = (request_cycle >= 0) ? cycle - request_cycle : -1;
    is_pending = pending >= 0 && since >= PENDING_FIRST && now_ns < change_ns;
    preparing = pending >= 0 && since >= PREPARE_FIRST && since <= PREPARE_LAST;
    preparing_hold = pending >= 0 && since >= PREPARE_HOLD_FIRST && since <= PREPARE_LAST;
    step_bound = step_waiting && cycle >= step_rise_cycle + STEP_BOUND_FIRST;
    early = 1'b0;
    if (running >= 0) begin
      locate(running, now_ns, start, entry, entry_end);
      open = l_gates[running][entry];
      entry_start = start + l_offset[running][entry];
      // The k-th cycle of an entry has a time below its start plus k periods.
      early = ((now_ns - entry_start) << 32) + longint'(now_frac) <
          ENTRY_START_CYCLES * ((longint'(2) << 32) + longint'(INCR_FRAC));
    end else begin
      open = admin_shown;
    end

    for (int g = 0; g < 8; g++) begin
      longint best;
      check_kind_e best_kind;
      bit long_run;
      best = INF;
      best_kind = K_NO_LIST;
      long_run = 1'b0;
      entry_run[g] = 1'b0;
      if (!open[g]) begin
        remain[g] = 0;
        kind[g]   = K_CLOSED;
        continue;
      end
      if (running >= 0) begin
        longint close;
        close = close_after(running, start, entry, g);
        best_kind = K_OPEN_ALWAYS;
        if (close != INF) begin
          best_kind = K_OWN;
          long_run  = close - entry_start > RUN_MAX;
          if (close > entry_end + RUN_MAX) begin
            close = entry_end + RUN_MAX;
            best_kind = K_RUN_SATURATED;
          end
          if (early && long_run) begin
            close = entry_start + RUN_MAX;
            best_kind = K_RUN_SATURATED;
          end
          best = left_to(close);
        end
        if (is_pending && close >= change_ns) begin
          best = INF;
          take(best, best_kind, left_to(change_close(g, valid, whole_run)),
               l_gates[pending][0][g] && valid ? K_CHANGE_RUN : K_CHANGE);
        end
      end else begin
        if (is_pending)
          take(best, best_kind, left_to(change_close(g, valid, whole_run)),
               l_gates[pending][0][g] && valid ? K_CHANGE_RUN : K_CHANGE);
        if (closing[g] && cycle >= advance_cycle + 2 && cycle < advance_cycle + ADMIN_CLOSE_CYCLES)
          take(best, best_kind, ((advance_cycle + ADMIN_CLOSE_CYCLES - cycle) * 711) / 256,
               K_ADMIN);
      end
      if (preparing) take(best, best_kind, left_to(prepare_ns), K_PREPARE);
      if (step_bound) take(best, best_kind, left_to(step_at), K_STEP);
      entry_run[g] = early && long_run && (best_kind == K_OWN || best_kind == K_RUN_SATURATED);
      if (best >= REMAIN_ALL) begin
        if (best != INF) best_kind = K_CAP;
        best = REMAIN_ALL;
      end
      remain[g] = best;
      kind[g]   = best_kind;
    end

    hold_value = INF;
    hold_kind  = K_HOLD_NONE;
    hold_long  = 1'b0;
    if (running >= 0) begin
      if (l_level[running][entry]) begin
        hold_value = 0;
        hold_kind  = K_HOLD_OWN;
      end else begin
        longint rise;
        rise = hold_after(running, start, entry);
        if (rise != INF) begin
          hold_kind = K_HOLD_OWN;
          hold_long = rise - entry_start > RUN_MAX;
          if (rise > entry_end + RUN_MAX) begin
            rise = entry_end + RUN_MAX;
            hold_kind = K_RUN_SATURATED;
          end
          if (early && hold_long) begin
            rise = entry_start + RUN_MAX;
            hold_kind = K_RUN_SATURATED;
          end
          hold_value = left_to(rise) - ADVANCE - HOLD_EARLY;
        end
      end
    end
    if (preparing_hold)
      take(hold_value, hold_kind, left_to(prepare_ns) - ADVANCE - HOLD_EARLY, K_PREPARE_HOLD);
    if (is_pending)
      take(hold_value, hold_kind, left_to(change_ns) - ADVANCE - HOLD_EARLY, K_CHANGE);
    if (step_bound) take(hold_value, hold_kind, left_to(step_at), K_STEP_HOLD);
    hold_entry_run = early && hold_long && (hold_kind == K_HOLD_OWN || hold_kind == K_RUN_SATURATED);
    limited = hold_value != INF;
    if (!limited) hold_value = REMAIN_ALL;
    else if (hold_value < 0) hold_value = 0;
    else if (hold_value >= REMAIN_ALL) begin
      hold_value = REMAIN_ALL;
      hold_kind  = K_CAP;
    end
  endfunction

  // The cycles on either side of the start and end of the request bounds
  function automatic bit edge_cycle(longint since);
    return since == PREPARE_FIRST - 1 || since == PREPARE_FIRST || since == PREPARE_HOLD_FIRST ||
        since == PREPARE_LAST || since == PENDING_FIRST;
  endfunction

  task automatic check_port0();
    logic [7:0] open;
    longint remain[3][8];  // run from the first entry's end, from Tc, table not built
    check_kind_e kind[3][8];
    bit entry_run[3][8];
    bit limited;
    longint hold_value;
    check_kind_e hold_kind;
    bit hold_entry_run;
    check_e hold_check;
    check_e limited_check;
    bit open_pass;
    bit limited_pass;
    bit blank;
    bit settled;
    bit walk_open;
    longint since;

    if (!enabled) begin
      check_all_ones(0);
      return;
    end
    expected_port0(1'b1, 1'b0, open, remain[0], kind[0], entry_run[0], limited, hold_value,
                   hold_kind, hold_entry_run);
    expected_port0(1'b1, 1'b1, open, remain[1], kind[1], entry_run[1], limited, hold_value,
                   hold_kind, hold_entry_run);
    expected_port0(1'b0, 1'b0, open, remain[2], kind[2], entry_run[2], limited, hold_value,
                   hold_kind, hold_entry_run);
    since = (request_cycle >= 0) ? cycle - request_cycle : -1;
    walk_open = pending >= 0 && since <= WALK_LAST;
    blank = (changed_cycle >= 0 && cycle - changed_cycle < BLANK_CYCLES) ||
        (step_cycle >= 0 && cycle - step_cycle < BLANK_CYCLES);
    settled = (changed_cycle >= 0 && cycle - changed_cycle >= BLANK_CYCLES &&
               cycle - changed_cycle < 2 * BLANK_CYCLES) ||
        (step_cycle >= 0 && cycle - step_cycle >= BLANK_CYCLES &&
         cycle - step_cycle < 2 * BLANK_CYCLES);

    open_pass = status[0].open === open;
    if (tally(C_OPEN, open_pass))
      $error("cycle %0d at %0d ns: open %02h, expected %02h", cycle, now_ns, status[0].open, open);
    if (!open_pass) return;

    for (int g = 0; g < 8; g++) begin
      expect_t want;
      check_e  id;
      id = C_REMAIN;
      if (kind[0][g] == K_PREPARE) id = C_PREPARE;
      else if (entry_run[0][g]) id = C_ENTRY_START_RUN;
      want = '{value: remain[0][g], other: -1, third: -1, kind: kind[0][g]};
      if (remain[1][g] != remain[0][g]) want.other = remain[1][g];
      if (walk_open && remain[2][g] != remain[0][g]) want.third = remain[2][g];
      if (blank) want.third = 0;
      else if (settled && want.other < 0 && want.third < 0) want.kind = K_SETTLED;
      if (want.other < 0 && want.third < 0 && edge_cycle(since)) count_kind(K_EDGE);
      compare($sformatf("remain[%0d]", g), 0, longint'(status[0].remain[g]), want, id);
    end

    // hold figures
    hold_check = C_HOLD_REMAIN;
    limited_check = C_HOLD_LIMITED;
    if (hold_kind == K_PREPARE_HOLD) hold_check = C_PREPARE;
    else if (hold_entry_run) hold_check = C_ENTRY_START_RUN;
    else if (hold_kind == K_CAP) hold_check = C_FAR_HOLD;
    if (hold_check != C_HOLD_REMAIN) limited_check = hold_check;

    // While the run table read settles, hold_remain may read 0 with the
    // limit set.
    if (blank && runs[0].hold_limited === 1'b1 && runs[0].hold_remain == '0) begin
      either_checks++;
    end else begin
      expect_t want;
      limited_pass = runs[0].hold_limited === limited;
      if (tally(limited_check, limited_pass))
        $error(
            "cycle %0d at %0d ns: hold_limited %0b, expected %0b (%s, %s)",
            cycle,
            now_ns,
            runs[0].hold_limited,
            limited,
            KIND_NAME[hold_kind],
            CHECK_NAME[limited_check]
        );
      if (!limited) want = '{value: REMAIN_ALL, other: -1, third: -1, kind: K_HOLD_NONE};
      else want = '{value: hold_value, other: -1, third: blank ? 0 : -1, kind: hold_kind};
      if (hold_value == 0 && want.kind == K_HOLD_OWN) want.kind = K_HOLD_HIGH;
      if (limited_pass) begin
        if (want.third < 0 && edge_cycle(since)) count_kind(K_EDGE);
        compare("hold_remain", 0, longint'(runs[0].hold_remain), want, hold_check);
      end
    end
    if (tally(C_HOLD_HIGH, !status[0].hold || runs[0].hold_remain == 0))
      $error(
          "cycle %0d at %0d ns: hold high with hold_remain %0d", cycle, now_ns, runs[0].hold_remain
      );
  endtask

  task automatic check_all_ones(int p);
    expect_t want;
    want = '{value: REMAIN_ALL, other: -1, third: -1, kind: K_DISABLED};
    if (tally(
            C_DISABLED,
            status[p].open === 8'hff && status[p].hold === 1'b0 && runs[p].hold_limited === 1'b0
        ))
      $error(
          "cycle %0d port %0d disabled: open %02h hold %0b limited %0b",
          cycle,
          p,
          status[p].open,
          status[p].hold,
          runs[p].hold_limited
      );
    for (int g = 0; g < 8; g++)
      compare($sformatf("remain[%0d]", g), p, longint'(status[p].remain[g]), want, C_DISABLED);
    compare("hold_remain", p, longint'(runs[p].hold_remain), want, C_DISABLED);
  endtask

  // A write counts from the cycle of its ready. Note that the register
  // section calls the cycle before it the one in which an access is taken,
  // which sets when an admin write opens or closes a class.
  function automatic bit taken(int offset);
    return reg_req.valid && reg_req.write && reg_rsp.ready && reg_req.addr == 16'(offset);
  endfunction

  always @(negedge clk) begin
    if (rst_n && init_done) begin
      // requests and writes of port 0
      if (taken(CONFIG_CHANGE) && reg_req.wdata[0]) begin
        request_cycle = cycle;
        prepare_ns = now_ns + MARGIN;
        change_ns = (a_base >= prepare_ns) ? a_base :
            a_base + ((prepare_ns - a_base + a_cycle - 1) / a_cycle) * a_cycle;
        pending = new_list(change_ns);
        quiet_from = cycle + 301;
        expected_generation++;
        generation_cycle = cycle + ACCEPT_SHOWN;
        $display("%0t: cycle %0d request, t0 %0d ns, list %0d at %0d", $time, cycle, now_ns,
                 pending, change_ns);
      end
      if (taken(ADMIN_GATES)) begin
        logic [7:0] value;
        value = reg_req.wdata[7:0];
        if (enabled && running < 0) begin
          opening = value & ~admin_value;
          opening_cycle = cycle + 1;
          waiting = (waiting & ~value) | (admin_value & ~value);
          closing &= ~value;
        end
        admin_value = value;
      end
      if (taken(CONTROL)) begin
        enabled = reg_req.wdata[0];
        blank_until = cycle + 3;
      end

      // admin gates
      if (opening != '0 && cycle >= opening_cycle) begin
        admin_shown |= opening;
        opening = '0;
      end
      if (closing != '0 && cycle >= advance_cycle + ADMIN_CLOSE_CYCLES) begin
        admin_shown &= ~closing;
        closing = '0;
      end
      if (waiting != '0 && closing == '0 && cycle >= quiet_from) begin
        advance_cycle = cycle;
        closing = waiting;
        waiting = '0;
        quiet_from = cycle + 301;
        expected_generation++;
        generation_cycle = cycle + ADMIN_SHOWN;
        $display("%0t: cycle %0d admin close advance of %02h", $time, cycle, closing);
      end

      // change time and step
      if (pending >= 0 && now_ns >= change_ns) begin
        running = pending;
        pending = -1;
        changed_cycle = cycle;
        waiting = '0;
        closing = '0;
        $display("%0t: cycle %0d list %0d in force", $time, cycle, running);
      end
      if (step_pending && !step_seen) begin
        step_rise_cycle = cycle;
        step_waiting = 1'b1;
      end
      step_seen = step_pending;
      if (epoch !== epoch_seen) begin
        epoch_seen   = epoch;
        step_cycle   = cycle;
        step_waiting = 1'b0;
      end

      // gate generation, from the cycle it is due
      if (generation_cycle >= 0 && cycle == generation_cycle - 1 && tally(
              C_GENERATION, generation[0] != expected_generation
          ))
        $error("cycle %0d: generation %0d shown a cycle early", cycle, generation[0]);
      if (cycle >= generation_cycle && tally(C_GENERATION, generation[0] == expected_generation))
        $error(
            "cycle %0d: generation %0d, expected %0d", cycle, generation[0], expected_generation
        );

      check_all_ones(1);
      if (cycle > blank_until) check_port0();
    end
  end

  // SCENARIO HELPERS
  task automatic write_entry(int i, logic [7:0] gates, gate_op_e op, longint interval);
    @(posedge clk);
    tbl_req <= '{
        valid: 1'b1,
        table_id: TBL_GATE_LIST,
        op: TBL_OP_WRITE,
        index: 16'(i),
        data: {214'd0, op, gates, 32'(interval)}
    };
    @(posedge clk);
    tbl_req <= '0;
    for (int n = 0; !tbl_rsp.done; n++) begin
      if (n == 2000) $fatal(1, "testbench: table write never ends");
      @(posedge clk);
    end
    if (tbl_rsp.status != TBL_OK) $fatal(1, "testbench: table write refused");
    a_gates[i] = gates;
    a_op[i] = op;
    a_interval[i] = interval;
  endtask

  // Entries from one open pattern per class (bit i: open in entry i)
  task automatic write_list(int length, longint intervals[], gate_op_e ops[],
                            logic [15:0] patterns[8]);
    for (int i = 0; i < length; i++) begin
      logic [7:0] gates;
      for (int g = 0; g < 8; g++) gates[g] = patterns[g][i];
      write_entry(i, gates, ops[i], intervals[i]);
    end
    a_length = length;
  endtask

  // Request a change and see that it is accepted with the modelled Tc
  task automatic change_to(longint base, longint cycle_ns);
    logic [31:0] errors_before;
    logic [31:0] low;
    logic [31:0] high;
    reg_read(0, CHANGE_ERROR, errors_before);
    reg_write(0, ADMIN_BASE_NS, 32'(base % BILLION));
    reg_write(0, ADMIN_BASE_SEC_LO, 32'(base / BILLION));
    reg_write(0, ADMIN_BASE_SEC_HI, 32'((base / BILLION) >> 32));
    reg_write(0, ADMIN_CYCLE, 32'(cycle_ns));
    reg_write(0, ADMIN_EXTENSION, 0);
    reg_write(0, ADMIN_LENGTH, 32'(a_length));
    a_base  = base;
    a_cycle = cycle_ns;
    reg_write(0, CONFIG_CHANGE, 1);
    wait_cycles(320);
    reg_read(0, CHANGE_ERROR, low);
    if (tally(C_CHANGE, low == errors_before))
      $error("change to a list of %0d entries counted as an error", a_length);
    reg_read(0, CHANGE_NS, low);
    reg_read(0, CHANGE_SEC_LO, high);
    if (tally(C_CHANGE, longint'(high) * BILLION + longint'(low) == change_ns))
      $error("change time %0d, expected %0d", longint'(high) * BILLION + longint'(low), change_ns);
  endtask

  function automatic longint next_start_of(int id, longint after);
    return after - floor_mod(after - l_origin[id], l_cycle[id]) + l_cycle[id];
  endfunction

  // SCENARIOS
  task automatic admin_close_scenario();
    wait_cycles(200 + $urandom_range(0, 30));
    reg_write(0, CONTROL, 1);
    wait_cycles(400);
    reg_write(0, ADMIN_GATES, 8'h3f);
    wait_cycles(500);
    reg_write(0, ADMIN_GATES, 8'hff);
    wait_cycles(400);
  endtask

  // A change with no list running, to a list with runs across many entries
  // and hold entries
  task automatic first_list();
    longint intervals[] = '{300, 150, 100, 250, 200, 120, 180, 300, 200, 150, 250, 200};
    gate_op_e ops[] = '{
        GATE_OP_SET,
        GATE_OP_SET,
        GATE_OP_SET,
        GATE_OP_HOLD,
        GATE_OP_SET,
        GATE_OP_RELEASE,
        GATE_OP_SET,
        GATE_OP_SET,
        GATE_OP_SET,
        GATE_OP_HOLD,
        GATE_OP_SET,
        GATE_OP_RELEASE
    };
    logic [15:0] patterns[8] = '{
        16'hfbe,
        16'hfef,
        16'hfff,
        16'h7ff,
        16'h060,
        16'h555,
        16'hffc,
        16'h9a3
    };
    write_list(12, intervals, ops, patterns);
    change_to(now_ns + 12_000 + longint'($urandom_range(0, 500)), 2400);
    wait_ns(12_000 + 3 * 2400);
  endtask

  // A change while the first list runs, cutting an old entry, to a list
  // without hold entries. Then steps forward and back inside it.
  task automatic second_list();
    longint intervals[] = '{500, 400, 600, 300, 700, 500};
    gate_op_e ops[] = '{
        GATE_OP_SET,
        GATE_OP_SET,
        GATE_OP_SET,
        GATE_OP_SET,
        GATE_OP_SET,
        GATE_OP_SET
    };
    logic [15:0] patterns[8] = '{16'h3e, 16'h3d, 16'h3e, 16'h3f, 16'h21, 16'h0c, 16'h33, 16'h1f};
    longint base;
    write_list(6, intervals, ops, patterns);
    base = next_start_of(running, now_ns + 9_000) + 1130 + longint'($urandom_range(0, 160));
    change_to(base, 3000);
    wait_ns(base - now_ns + 4 * 3000);
    step_to(next_start_of(running, now_ns + 2_000_000) + 1000 + longint'($urandom_range(0, 400)));
    wait_ns(2 * 3000);
    step_to(next_start_of(running, now_ns - 50_000) + 100 + longint'($urandom_range(0, 300)));
    wait_ns(2 * 3000);
  endtask

  // A run and a hold rise more than 2^20 - 1 ns past the current entry
  task automatic saturated_runs();
    longint intervals[] = '{200, 1_200_000, 500};
    gate_op_e ops[] = '{GATE_OP_RELEASE, GATE_OP_SET, GATE_OP_HOLD};
    logic [15:0] patterns[8] = '{16'h3, 16'h1, 16'h2, 16'h6, 16'h4, 16'h5, 16'h7, 16'h1};
    longint base;
    write_list(3, intervals, ops, patterns);
    base = next_start_of(running, now_ns + 9_000);
    change_to(base, 1_200_700);
    wait_ns(base - now_ns + 3_000);
    step_to(next_start_of(running, now_ns) + 1_200_200 - 1_500 - longint'($urandom_range(0, 300)));
    wait_ns(3_000);
  endtask

  // An open run and a hold rise beyond 2^24 - 1 ns
  task automatic capped_values();
    longint intervals[] = '{1000, 30_000_000, 1000};
    gate_op_e ops[] = '{GATE_OP_RELEASE, GATE_OP_SET, GATE_OP_HOLD};
    logic [15:0] patterns[8] = '{16'h2, 16'h3, 16'h6, 16'h1, 16'h0, 16'h5, 16'h7, 16'h4};
    longint base;
    longint start;
    write_list(3, intervals, ops, patterns);
    base = now_ns + 9_000;
    change_to(base, 30_002_000);
    wait_ns(base - now_ns + 3_000);
    start = next_start_of(running, now_ns);
    step_to(start + 30_001_000 - REMAIN_ALL - 250 - longint'($urandom_range(0, 300)));
    wait_ns(2_000);
    start = next_start_of(running, now_ns);
    step_to(start + 30_001_000 - 2_000 - longint'($urandom_range(0, 500)));
    wait_ns(6_000);
  endtask

  initial begin
    string failing;
    errors = 0;
    for (int c = 0; c < C_CHECKS; c++) begin
      check_count[c] = 0;
      check_failures[c] = 0;
    end
    void'($value$plusargs("max_reports=%d", max_reports));
    either_checks = 0;
    for (int k = 0; k < K_KINDS; k++) kind_checks[k] = 0;
    for (int k = 0; k < SCENARIOS; k++) scenario_checks[k] = 0;
    scenario = 0;
    reg_req = '0;
    tbl_req = '0;
    now_ns = 5 * BILLION;
    now_frac = '0;
    epoch = '0;
    epoch_seen = '0;
    cycle = 0;
    step_pending = 1'b0;
    step_seen = 1'b0;
    step_requests = 0;
    step_served = 0;
    step_at = '0;
    step_offset = '0;
    list_count = 0;
    enabled = 1'b0;
    running = -1;
    pending = -1;
    request_cycle = -1000;
    changed_cycle = -1;
    step_rise_cycle = -1;
    step_cycle = -1;
    step_waiting = 1'b0;
    blank_until = 0;
    admin_value = 8'hff;
    admin_shown = 8'hff;
    opening = '0;
    waiting = '0;
    closing = '0;
    advance_cycle = -1000;
    quiet_from = 0;
    expected_generation = '0;
    generation_cycle = -1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (init_done);
    reg_write(0, HOLD_ADVANCE, 32'(ADVANCE));

    scenario = 0;
    admin_close_scenario();
    $display("%0t: admin close done, %0d errors", $time, errors);
    scenario = 1;
    first_list();
    $display("%0t: first list done, %0d errors", $time, errors);
    scenario = 2;
    second_list();
    $display("%0t: second list and steps done, %0d errors", $time, errors);
    scenario = 3;
    saturated_runs();
    $display("%0t: saturated runs done, %0d errors", $time, errors);
    scenario = 4;
    capped_values();
    $display("%0t: capped values done, %0d errors", $time, errors);
    reg_write(0, CONTROL, 0);
    wait_cycles(300);

    for (int k = 0; k < K_KINDS; k++) begin
      $display("%-16s %0d exact checks (at least %0d)", KIND_NAME[k], kind_checks[k],
               MIN_CHECKS[k]);
      if (tally(C_COUNTS, kind_checks[k] >= MIN_CHECKS[k]))
        $error("too few exact checks of %s", KIND_NAME[k]);
    end
    for (int k = 0; k < SCENARIOS; k++) begin
      $display("%-22s %0d exact checks", SCENARIO_NAME[k], scenario_checks[k]);
      if (tally(C_COUNTS, scenario_checks[k] >= MIN_SCENARIO_CHECKS))
        $error("too few exact checks in %s", SCENARIO_NAME[k]);
    end
    $display("%0d checks accepting one of several values", either_checks);

    for (int c = 0; c < C_CHECKS; c++) begin
      if (c != C_COUNTS && tally(C_COUNTS, check_count[c] > 0))
        $error("check %s never ran", CHECK_NAME[c]);
    end

    // named checks and the summary line
    $display("%-16s %9s %9s", "check", "count", "failures");
    for (int c = 0; c < C_CHECKS; c++) begin
      $display("%-16s %9d %9d", CHECK_NAME[c], check_count[c], check_failures[c]);
      if (check_failures[c] != 0)
        failing = {failing, $sformatf(" %s=%0d", CHECK_NAME[c], check_failures[c])};
    end
    if (errors == 0) $display("PASS tb_gate_remain_cycles");
    else $display("FAIL tb_gate_remain_cycles: %0d errors,%s", errors, failing);
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "watchdog");
  end

endmodule
