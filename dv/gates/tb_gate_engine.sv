// Port gate engines against a model of the gate timeline: list runs, cycle
// boundaries, changes, extension, steps, hold, run tables, table and registers.

`timescale 1ns / 1ps

module tb_gate_engine;
  import mtn_pkg::*;

  localparam realtime PERIOD = 2.7778ns;
  localparam int N = 2;
  localparam int DEPTH = 256;
  localparam int MAX_LISTS = 48;
  localparam longint BILLION = 1_000_000_000;
  localparam longint INF = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam longint MARGIN = 4096;
  localparam longint REMAIN_ALL = (1 << GATE_REMAIN_W) - 1;
  localparam longint RUN_MAX = (1 << GATE_RUN_W) - 1;
  localparam longint HOLD_EARLY = 6;
  localparam int SETTLE_CYCLES = 12;  // run table read and blank after a new list or step
  localparam logic [31:0] INCR_FRAC = 32'hC71C71C7;
  localparam longint STEP_LEAD = 1000;

  `include "gate_regs.svh"

  logic clk;
  logic rst_n;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  tbl_req_t tbl_req;
  tbl_rsp_t tbl_rsp;
  logic init_done;
  gate_status_t [N-1:0] status;
  gate_runs_t [N-1:0] runs;
  logic irq_change;
  time_bcast_t bcast;

  int errors;
  int checks;
  int remain_checks;
  int tight_checks;
  int long_checks;  // exact checks of a close more than eight entries ahead
  int hold_checks;
  int window_checks;
  int near_misses;
  int irq_count;
  int switches;  // changes that took effect in the model

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = !clk;
  end

  gate_gen_t [N-1:0] generation;

  mtn_gates #(
      .N_LINE_PORTS(N)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .time_bcast_i (bcast),
      .reg_req_i    (reg_req),
      .reg_rsp_o    (reg_rsp),
      .tbl_req_i    (tbl_req),
      .tbl_rsp_o    (tbl_rsp),
      .init_done_o  (init_done),
      .gate_status_o(status),
      .gate_runs_o  (runs),
      .gate_generation_o(generation),
      .renew_i      ('0),
      .irq_change_o (irq_change)
  );

  // TIME MASTER
  // Counts like the time unit at its reset increment and applies a step at
  // the first edge whose result reaches step_at.
  longint now_ns;
  logic [31:0] now_frac;
  logic [15:0] epoch;
  logic step_pending = 1'b0;
  longint step_at;
  longint step_offset;
  int steps_taken;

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

  int step_requests;
  int step_served;

  always @(posedge clk) begin
    longint next_ns;
    logic [32:0] frac;
    if (step_requests != step_served && !step_pending) begin
      step_pending <= 1'b1;
      step_served <= step_requests;
    end
    frac = 33'(now_frac) + 33'(INCR_FRAC);
    next_ns = now_ns + 2 + longint'(frac[32]);
    now_frac <= frac[31:0];
    if (step_pending && next_ns >= step_at) begin
      next_ns = next_ns + step_offset;
      // the engine counts admin closes in cycles, which the step leaves
      for (int p = 0; p < N; p++) begin
        if (admin_advance_ns[p] != INF) admin_advance_ns[p] += step_offset;
        if (admin_close_ns[p] != INF) admin_close_ns[p] += step_offset;
        admin_quiet_ns[p] += step_offset;
        admin_started_ns[p] += step_offset;
      end
      epoch <= epoch + 1'b1;
      step_pending <= 1'b0;
      steps_taken <= steps_taken + 1;
    end
    now_ns <= next_ns;
  end

  task automatic step_time(longint offset);
    $display("%0t: step by %0d at %0d", $time, offset, now_ns);
    @(posedge clk);
    step_at <= now_ns + STEP_LEAD;
    step_offset <= offset;
    step_point = now_ns + STEP_LEAD + offset;
    repeat (3) @(posedge clk);
    step_requests++;
    repeat (2) @(posedge clk);
    wait (!step_pending);
    // the position after a step takes every old cycle as extendable
    for (int p = 0; p < N; p++) if (pending[p] >= 0) l_accept[p][pending[p]] = -INF;
    @(posedge clk);
  endtask

  // Step so that the time right after the step is target
  task automatic step_to(longint target);
    @(posedge clk);
    step_at <= now_ns + STEP_LEAD;
    step_offset <= target - (now_ns + STEP_LEAD);
    step_point = target;
    $display("%0t: step to %0d at %0d", $time, target, now_ns);
    repeat (3) @(posedge clk);
    step_requests++;
    repeat (2) @(posedge clk);
    wait (!step_pending);
    for (int p = 0; p < N; p++) if (pending[p] >= 0) l_accept[p][pending[p]] = -INF;
  endtask

  // BUS TASKS
  task automatic reg_write(int port, int offset, logic [31:0] data, input bit expect_error = 1'b0);
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: 1'b1, addr: 16'(port * 'h100 + offset), wdata: data,
                 wstrb: 4'hf};
    do @(posedge clk); while (!reg_rsp.ready);
    last_write_ns = now_ns;
    reg_req <= '0;
    if (reg_rsp.error != expect_error) begin
      errors++;
      $error("write of port %0d offset 0x%0h: error %0b", port, offset, reg_rsp.error);
    end
  endtask

  task automatic reg_read(int port, int offset, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: 1'b0, addr: 16'(port * 'h100 + offset), wdata: '0,
                 wstrb: 4'hf};
    do @(posedge clk); while (!reg_rsp.ready);
    reg_req <= '0;
    data = reg_rsp.rdata;
    if (reg_rsp.error != expect_error) begin
      errors++;
      $error("read of port %0d offset 0x%0h: error %0b", port, offset, reg_rsp.error);
    end
  endtask

  task automatic table_command(tbl_op_e op, int port, bit oper, int entry,
                               logic [TBL_DATA_W-1:0] data, output tbl_rsp_t rsp,
                               input tbl_id_e table_id = TBL_GATE_LIST);
    @(posedge clk);
    tbl_req <= '{valid: 1'b1, table_id: table_id, op: op,
                 index: 16'((port << 9) | (int'(oper) << 8) | entry), data: data};
    @(posedge clk);
    tbl_req <= '0;
    for (int n = 0; !tbl_rsp.done; n++) begin
      if (n == 2000) $fatal(1, "table command of port %0d entry %0d never ends", port, entry);
      @(posedge clk);
    end
    rsp = tbl_rsp;
  endtask

  // MODEL
  // Lists that took or will take effect, per port. A list runs on a grid of
  // cycles from its origin (its change time), also before the origin.
  int list_count[N];
  int effective[N];  // list in force, -1 when none
  int pending[N];    // accepted list waiting for its change time, -1 when none
  gate_gen_t expected_generation[N];  // accepted changes since reset, wrapping
  bit enabled[N];
  logic [7:0] admin_states[N];
  // Admin closes: classes closed by a write while no list runs wait for an
  // advance of their own, then close 363 cycles after it.
  logic [7:0] admin_waiting[N];
  logic [7:0] admin_closing[N];
  longint admin_advance_ns[N];
  longint admin_close_ns[N];
  longint admin_quiet_ns[N];  // no advance before this
  longint admin_started_ns[N];  // cycle of the last advance
  int unsigned admin_advances = 0;
  int unsigned admin_remain_checks = 0;
  longint last_write_ns;  // time of the cycle in which the last register write was taken
  longint hold_advance[N];
  longint l_origin[N][MAX_LISTS];
  longint l_accept[N][MAX_LISTS];  // old cycles from here may be extended to the change
  longint l_advance[N][MAX_LISTS];  // hold advance when the list was walked
  longint change_written[N];  // time of the last change request
  longint l_cycle[N][MAX_LISTS];
  longint l_extension[N][MAX_LISTS];
  int l_length[N][MAX_LISTS];
  int l_inside[N][MAX_LISTS];
  logic [7:0] l_open[N][MAX_LISTS];
  logic [7:0] l_gates[N][MAX_LISTS][DEPTH];
  bit l_level[N][MAX_LISTS][DEPTH];
  longint l_offset[N][MAX_LISTS][DEPTH];

  // admin list as written
  logic [7:0] a_gates[N][DEPTH];
  logic [1:0] a_op[N][DEPTH];
  longint a_interval[N][DEPTH];

  function automatic longint floor_mod(longint a, longint b);
    longint r;
    r = a % b;
    if (r < 0) r += b;
    return r;
  endfunction

  // Copy the admin list into a new list of the model
  function automatic int new_list(int p, longint origin, longint cycle, longint extension,
                                  int length);
    int id;
    longint offset;
    bit seen;
    bit level;
    bit wrap;
    id = list_count[p]++;
    l_origin[p][id] = origin;
    l_advance[p][id] = hold_advance[p];
    l_cycle[p][id] = cycle;
    l_extension[p][id] = extension;
    l_length[p][id] = length;
    l_open[p][id] = 8'hff;
    offset = 0;
    l_inside[p][id] = 0;
    for (int i = 0; i < length; i++) begin
      l_gates[p][id][i] = a_gates[p][i];
      l_offset[p][id][i] = offset;
      if (offset < cycle) begin
        l_inside[p][id] = i + 1;
        l_open[p][id] &= a_gates[p][i];
      end
      offset += a_interval[p][i];
    end
    // hold levels: an entry without an operation keeps the level before it,
    // and the first ones take the level at the end of the cycle
    seen = 0;
    level = 0;
    wrap = 0;
    for (int i = 0; i < l_inside[p][id]; i++) begin
      if (a_op[p][i] == 2'd1) wrap = 1;
      if (a_op[p][i] == 2'd2) wrap = 0;
    end
    level = wrap;
    for (int i = 0; i < l_inside[p][id]; i++) begin
      if (a_op[p][i] == 2'd1) level = 1;
      if (a_op[p][i] == 2'd2) level = 0;
      l_level[p][id][i] = level;
    end
    return id;
  endfunction

  function automatic int list_at(int p, longint t);
    if (pending[p] >= 0 && t >= l_origin[p][pending[p]]) return pending[p];
    return effective[p];
  endfunction

  // Cycle start, entry and cycle end of list id at time t
  function automatic void position(int p, int id, longint t, output longint start,
                                   output int entry, output longint cycle_end);
    longint cycle;
    longint phase;
    bit old;
    longint change;
    longint accept;
    cycle = l_cycle[p][id];
    phase = floor_mod(t - l_origin[p][id], cycle);
    start = t - phase;
    old = (pending[p] >= 0) && (id != pending[p]);
    change = old ? l_origin[p][pending[p]] : INF;
    accept = old ? l_accept[p][pending[p]] : INF;
    if (old && start - cycle >= accept && change <= start + l_extension[p][id]) begin
      start -= cycle;
      phase += cycle;
    end
    entry = 0;
    for (int i = 0; i < l_inside[p][id]; i++) if (l_offset[p][id][i] <= phase) entry = i;
    if (old && change <= start + cycle + (start >= accept ? l_extension[p][id] : 0)) begin
      cycle_end = change;
    end else begin
      cycle_end = start + cycle;
    end
  endfunction

  function automatic logic [7:0] gates_at(int p, longint t);
    int id;
    longint start;
    longint cycle_end;
    int entry;
    if (!enabled[p]) return 8'hff;
    id = list_at(p, t);
    if (id < 0)
      return admin_states[p] | admin_waiting[p] | ((t < admin_close_ns[p]) ? admin_closing[p] : '0);
    position(p, id, t, start, entry, cycle_end);
    return l_gates[p][id][entry];
  endfunction

  function automatic bit level_at(int p, longint t);
    int id;
    longint start;
    longint cycle_end;
    int entry;
    if (!enabled[p]) return 0;
    id = list_at(p, t);
    if (id < 0) return 0;
    position(p, id, t, start, entry, cycle_end);
    return l_level[p][id][entry];
  endfunction

  // The MAC hold at t: the level is set at some time in [t, t + advance]
  function automatic bit hold_at(int p, longint t, longint advance);
    longint at;
    if (level_at(p, t)) return 1;
    at = t;
    for (int n = 0; n < 64; n++) begin
      at = next_event(p, at);
      if (at > t + advance) return 0;
      if (level_at(p, at)) return 1;
    end
    return 0;
  endfunction

  // Next time after t at which the gate states may change
  function automatic longint next_event(int p, longint t);
    int id;
    longint start;
    longint cycle_end;
    int entry;
    longint event_time;
    id = list_at(p, t);
    if (id < 0) begin
      event_time = (pending[p] >= 0) ? l_origin[p][pending[p]] : INF;
      // remain counts the close from the second cycle after the advance
      if (admin_closing[p] != '0 && admin_close_ns[p] > t && admin_close_ns[p] < event_time &&
          t >= admin_started_ns[p] + core_cycles(2) - 1)
        event_time = admin_close_ns[p];
      return event_time;
    end
    position(p, id, t, start, entry, cycle_end);
    event_time = cycle_end;
    if (entry + 1 < l_inside[p][id] && start + l_offset[p][id][entry+1] < cycle_end) begin
      event_time = start + l_offset[p][id][entry+1];
    end
    return event_time;
  endfunction

  // Time to the next close of every gate, and the number of entries passed
  // to reach it
  function automatic void closes(int p, longint t, output longint ahead[8], output int passed[8]);
    logic [7:0] open;
    longint at;
    open = gates_at(p, t);
    for (int g = 0; g < 8; g++) begin
      ahead[g]  = open[g] ? INF : 0;
      passed[g] = 0;
    end
    at = t;
    for (int n = 1; n <= 300 && open != '0; n++) begin
      logic [7:0] next;
      at = next_event(p, at);
      if (at >= t + REMAIN_ALL) break;
      next = gates_at(p, at);
      for (int g = 0; g < 8; g++) begin
        if (open[g] && !next[g]) begin
          ahead[g] = at - t;
          passed[g] = n;
          open[g] = 1'b0;
        end
      end
    end
  endfunction

  // RUN TABLE MODEL
  // Runs are walked entry by entry from the list itself, with the last entry
  // inside the cycle lasting to the cycle end, and saturate like the table.
  function automatic longint span_of(int p, int id, int i);
    if (i + 1 < l_inside[p][id]) return l_offset[p][id][i+1] - l_offset[p][id][i];
    return l_cycle[p][id] - l_offset[p][id][i];
  endfunction

  // Time from the start of entry i to the next close of gate g (RUN_MAX when
  // it is at least that far), wrapping across the cycle end
  function automatic longint run_from(int p, int id, int i, int g);
    longint run;
    int k;
    run = 0;
    k = i;
    for (int n = 0; n < 2 * l_inside[p][id] + 1; n++) begin
      if (!l_gates[p][id][k][g]) return run;
      run += span_of(p, id, k);
      if (run >= RUN_MAX) return RUN_MAX;
      k = (k + 1) % l_inside[p][id];
    end
    return RUN_MAX;
  endfunction

  // Time from the start of entry i to the next entry that sets the hold
  function automatic longint hold_from(int p, int id, int i);
    longint run;
    int k;
    run = 0;
    k = i;
    for (int n = 0; n < 2 * l_inside[p][id] + 1; n++) begin
      if (l_level[p][id][k]) return run;
      run += span_of(p, id, k);
      if (run >= RUN_MAX) return RUN_MAX;
      k = (k + 1) % l_inside[p][id];
    end
    return RUN_MAX;
  endfunction

  function automatic void windows_of(int p, int id, output longint window[8],
                                     output longint free[8]);
    for (int g = 0; g < 8; g++) begin
      window[g] = 0;
      free[g] = 0;
      for (int i = 0; i < l_inside[p][id]; i++) begin
        longint run;
        longint hold;
        longint limit;
        if (!l_gates[p][id][i][g]) continue;
        run = run_from(p, id, i, g);
        if (run > window[g]) window[g] = run;
        if (l_level[p][id][i]) continue;
        hold = hold_from(p, id, i);
        limit = (hold == RUN_MAX) ? RUN_MAX :
            (hold > l_advance[p][id] + HOLD_EARLY) ? hold - l_advance[p][id] - HOLD_EARLY : 0;
        if (limit < run) run = limit;
        if (run > free[g]) free[g] = run;
      end
    end
  endfunction

  // Time from t to the next start of an entry that sets the hold, INF when
  // none comes within 300 entries
  function automatic longint next_hold(int p, longint t);
    longint at;
    if (level_at(p, t)) return 0;
    at = t;
    for (int n = 0; n < 300; n++) begin
      at = next_event(p, at);
      if (at >= INF) return INF;
      if (level_at(p, at)) return at - t;
    end
    return INF;
  endfunction

  // ADMIN CLOSE MODEL
  function automatic longint core_cycles(int count);
    return longint'(real'(count) * 1000.0 / 360.0 + 0.5);
  endfunction

  function automatic void admin_reset(int p);
    admin_waiting[p] = '0;
    admin_closing[p] = '0;
    admin_advance_ns[p] = INF;
    admin_close_ns[p] = INF;
    admin_quiet_ns[p] = 0;
    admin_started_ns[p] = 0;
  endfunction

  // A write taken at t closes the classes in closed
  function automatic void admin_closes(int p, logic [7:0] closed, logic [7:0] value, longint t);
    if (t >= admin_close_ns[p]) admin_closing[p] = '0;
    admin_closing[p] &= ~value;
    if (admin_waiting[p] == '0 && closed != '0) begin
      admin_advance_ns[p] = t;
      if (admin_quiet_ns[p] > t) admin_advance_ns[p] = admin_quiet_ns[p];
      if (admin_closing[p] != '0 && admin_close_ns[p] - core_cycles(1) > admin_advance_ns[p])
        admin_advance_ns[p] = admin_close_ns[p] - core_cycles(1);
    end
    admin_waiting[p] = (admin_waiting[p] & ~value) | closed;
  endfunction

  // A change request taken at t, and its acceptance 299 cycles on
  function automatic void admin_request(int p, longint t, bit accepted);
    longint quiet_end;
    quiet_end = t + core_cycles(accepted ? 600 : 301);
    if (quiet_end > admin_quiet_ns[p]) admin_quiet_ns[p] = quiet_end;
    if (admin_waiting[p] != '0 && admin_advance_ns[p] >= t &&
        admin_advance_ns[p] < admin_quiet_ns[p])
      admin_advance_ns[p] = admin_quiet_ns[p];
  endfunction

  // The advance for the waiting classes, when its time has come
  function automatic void admin_step(int p);
    if (admin_closing[p] != '0 && now_ns >= admin_close_ns[p]) admin_closing[p] = '0;
    if (admin_waiting[p] != '0 && admin_closing[p] == '0 && now_ns >= admin_advance_ns[p]) begin
      admin_closing[p] = admin_waiting[p];
      admin_waiting[p] = '0;
      admin_close_ns[p] = admin_advance_ns[p] + core_cycles(363);
      admin_started_ns[p] = admin_advance_ns[p];
      admin_quiet_ns[p] = admin_advance_ns[p] + core_cycles(303);
      admin_advance_ns[p] = INF;
      expected_generation[p]++;
      admin_advances++;
    end
  endfunction

  // CHECKER
  // Sampled in the middle of each cycle: the gate status must be the model's
  // state at the time now shows in that cycle.
  int quiet[N];  // cycles since the last change or step that disturbs remain
  bit changing[N];  // a change request is being followed
  int hold_settle[N];
  longint step_point;  // time at which the last step placed the lists
  bit check_on;
  int worst_error_ns;

  logic [15:0] epoch_seen;
  bit step_seen;  // the step was pending in the cycle before

  // The time to the next hold rise is never above the model's, and exact
  // when settled with no change pending.
  function automatic void check_hold_remain(int p, bit settled, longint entry_left);
    longint truth;
    longint got;
    if (!enabled[p] || effective[p] < 0 || status[p].hold || hold_settle[p] > 0) return;
    if (hold_at(p, now_ns, hold_advance[p] + HOLD_EARLY)) return;
    truth = next_hold(p, now_ns);
    if (truth != INF) truth = truth - hold_advance[p] - HOLD_EARLY;
    if (step_pending && step_seen && step_at - now_ns < truth) truth = step_at - now_ns;
    got = runs[p].hold_limited ? longint'(runs[p].hold_remain) : INF;
    hold_checks++;
    if (got != INF && got != REMAIN_ALL && truth != INF && got > truth) begin
      errors++;
      if (errors < 60) $error("port %0d at %0d ns: hold remain %0d above %0d", p, now_ns, got,
                              truth);
    end
    if ((got == INF || got == REMAIN_ALL) && truth < REMAIN_ALL) begin
      errors++;
      if (errors < 60) $error("port %0d at %0d ns: no hold limit, hold in %0d", p, now_ns, truth);
    end
    if (settled && pending[p] < 0 && truth != INF && got != INF) begin
      longint floor_value;
      floor_value = truth;
      if (entry_left + RUN_MAX - hold_advance[p] - HOLD_EARLY < floor_value)
        floor_value = entry_left + RUN_MAX - hold_advance[p] - HOLD_EARLY;
      if (got + 4 < floor_value && got != REMAIN_ALL) begin
        errors++;
        if (errors < 60) $error("port %0d at %0d ns: hold remain %0d below %0d", p, now_ns, got,
                                floor_value);
      end
    end
  endfunction

  // Window figures: the larger of the running list's and, once its table is
  // built, the pending list's. Without a running list there are none.
  function automatic void check_windows(int p);
    longint window[8];
    longint free[8];
    bit known;
    if (!enabled[p] || changing[p] || quiet[p] <= SETTLE_CYCLES || step_pending) return;
    if (pending[p] >= 0 && now_ns <= change_written[p] + 2000) return;
    known = 0;
    for (int g = 0; g < 8; g++) begin
      window[g] = 0;
      free[g] = 0;
    end
    for (int k = 0; k < 2; k++) begin
      int id;
      longint w[8];
      longint f[8];
      id = (k == 0) ? effective[p] : pending[p];
      if (id < 0 || effective[p] < 0) continue;
      known = 1;
      windows_of(p, id, w, f);
      for (int g = 0; g < 8; g++) begin
        if (w[g] > window[g]) window[g] = w[g];
        if (f[g] > free[g]) free[g] = f[g];
      end
    end
    window_checks++;
    if (runs[p].windows_known !== known) begin
      errors++;
      if (errors < 60) $error("port %0d at %0d ns: windows known %0b", p, now_ns,
                              runs[p].windows_known);
      return;
    end
    if (!known) return;
    for (int g = 0; g < 8; g++) begin
      if (longint'(runs[p].window[g]) != window[g] || longint'(runs[p].free_window[g]) != free[g])
      begin
        errors++;
        if (errors < 60) $error("port %0d gate %0d at %0d ns: windows %0d %0d, model %0d %0d", p,
                                g, now_ns, runs[p].window[g], runs[p].free_window[g], window[g],
                                free[g]);
      end
    end
  endfunction

  always @(negedge clk) begin
    if (epoch !== epoch_seen) begin
      epoch_seen = epoch;
      for (int p = 0; p < N; p++) quiet[p] = 0;
    end
    if (rst_n && check_on) begin
      // the interrupt is one pulse for all ports that change in a cycle
      bit switched_now;
      switched_now = 1'b0;
      for (int p = 0; p < N; p++) begin
        logic [7:0] want;
        bit hold_want;
        bit hold_early;
        if (pending[p] >= 0 && now_ns >= l_origin[p][pending[p]]) begin
          effective[p] = pending[p];
          pending[p] = -1;
          quiet[p] = 0;
          switched_now = 1'b1;
          admin_reset(p);
        end
        admin_step(p);
        // a closing class counts down to its close
        if (enabled[p] && effective[p] < 0 && admin_closing[p] != '0 &&
            now_ns < admin_close_ns[p] - 6 && now_ns > admin_close_ns[p] - core_cycles(358)) begin
          for (int g = 0; g < 8; g++) begin
            longint left;
            if (!admin_closing[p][g] || !status[p].open[g]) continue;
            left = admin_close_ns[p] - now_ns;
            admin_remain_checks++;
            if (longint'(status[p].remain[g]) > left + 1 || longint'(status[p].remain[g]) + 5 < left)
            begin
              errors++;
              if (errors < 60) $error("port %0d gate %0d at %0d ns: remain %0d, admin close in %0d",
                                      p, g, now_ns, status[p].remain[g], left);
            end
          end
        end
        want = gates_at(p, now_ns);
        checks++;
        if (status[p].open !== want) begin
          // An entry that starts just after a step may wait for the
          // lookahead to refill.
          if (quiet[p] < 12 && status[p].open === gates_at(p, step_point)) begin
            near_misses++;
          end else if (status[p].open === gates_at(p, now_ns - 3) ||
              status[p].open === gates_at(p, now_ns + 3)) begin
            near_misses++;
            if (worst_error_ns < 3) worst_error_ns = 3;
          end else begin
            errors++;
            if (errors < 60) $error("port %0d at %0d ns: open %02h, model %02h", p, now_ns,
                                    status[p].open, want);
          end
        end
        hold_want = hold_at(p, now_ns, hold_advance[p]);
        hold_early = hold_at(p, now_ns, hold_advance[p] + 6);
        // After a step the advanced hold waits for the lookahead to refill.
        if (hold_settle[p] > 0) hold_settle[p]--;
        else if (status[p].hold !== hold_want && !(status[p].hold && hold_early) &&
            !(quiet[p] < 12 && (status[p].hold === level_at(p, now_ns) ||
                               status[p].hold === level_at(p, step_point) ||
                               status[p].hold === hold_at(p, step_point, hold_advance[p]))) &&
            status[p].hold !== hold_at(p, now_ns - 3, hold_advance[p])) begin
          errors++;
          if (errors < 60) $error("port %0d at %0d ns: hold %0b, model %0b", p, now_ns,
                                  status[p].hold, hold_want);
        end
        if (quiet[p] < 1000) quiet[p]++;
        if ((now_ns % 7) == 0 || quiet[p] < 40) begin
          longint ahead[8];
          int passed[8];
          longint bound;
          longint entry_left;
          bit settled;
          closes(p, now_ns, ahead, passed);
          entry_left = next_event(p, now_ns) - now_ns;
          // Exact from the run tables once the table read has settled, also
          // across a pending change whose table has been built.
          settled = !step_pending && quiet[p] > SETTLE_CYCLES && !changing[p] &&
              (pending[p] < 0 || now_ns > change_written[p] + 2000);
          for (int g = 0; g < 8; g++) begin
            longint got;
            got = longint'(status[p].remain[g]);
            if (!status[p].open[g] || !want[g]) continue;
            bound = ahead[g];
            if (step_pending && step_seen && step_at - now_ns < bound) bound = step_at - now_ns;
            remain_checks++;
            // all ones also claims that no close falls within the cap
            if (got > bound) begin
              errors++;
              if (errors < 60) $error("port %0d gate %0d at %0d ns: remain %0d above %0d", p, g,
                                      now_ns, got, bound);
            end
            if (settled) begin
              longint floor_value;
              tight_checks++;
              if (passed[g] > 8) long_checks++;
              floor_value = bound;
              // a run past the saturation counts as ending there
              if (entry_left + RUN_MAX < floor_value) floor_value = entry_left + RUN_MAX;
              if (bound == INF && pending[p] < 0 && l_open[p][effective[p]][g]) begin
                if (got != REMAIN_ALL) begin
                  errors++;
                  if (errors < 60) $error("port %0d gate %0d at %0d ns: remain %0d, never closes",
                                          p, g, now_ns, got);
                end
              end else if (floor_value != INF && got + 4 < floor_value && got != REMAIN_ALL) begin
                errors++;
                if (errors < 60) $error("port %0d gate %0d at %0d ns: remain %0d below %0d", p, g,
                                        now_ns, got, floor_value);
              end
            end
          end
          check_hold_remain(p, settled, entry_left);
        end
        if ((now_ns % 11) == 0) check_windows(p);
      end
      if (switched_now) switches++;
    end
  end

  always @(posedge clk) if (rst_n && irq_change) irq_count++;

  // The engine counts a new pending step from the second cycle after it rises.
  bit step_seen_early;
  always @(negedge clk) begin
    step_seen <= step_seen_early;
    step_seen_early <= step_pending;
  end

  // SCENARIO HELPERS
  task automatic write_entry(int p, int i, logic [7:0] gates, logic [1:0] op, longint interval);
    tbl_rsp_t rsp;
    table_command(TBL_OP_WRITE, p, 1'b0, i, {214'd0, op, gates, 32'(interval)}, rsp);
    if (rsp.status != TBL_OK) begin
      errors++;
      $error("entry write refused");
    end
    a_gates[p][i] = gates;
    a_op[p][i] = op;
    a_interval[p][i] = interval;
  endtask

  task automatic program_admin(int p, longint base, longint cycle, longint extension, int length);
    reg_write(p, ADMIN_BASE_NS, 32'(base % BILLION));
    reg_write(p, ADMIN_BASE_SEC_LO, 32'(base / BILLION));
    reg_write(p, ADMIN_BASE_SEC_HI, 32'((base / BILLION) >> 32));
    reg_write(p, ADMIN_CYCLE, 32'(cycle));
    reg_write(p, ADMIN_EXTENSION, 32'(extension));
    reg_write(p, ADMIN_LENGTH, 32'(length));
  endtask

  // Request a change and follow it into the model. The change time must be
  // the base when it is far enough ahead, else the first cycle boundary of
  // the admin list after now plus the setup margin.
  task automatic config_change(int p, longint base, longint cycle, longint extension,
                               int length, bit expect_refusal = 0);
    logic [31:0] data;
    logic [31:0] errors_before;
    longint written;
    longint change;
    longint expected_low;
    longint expected_high;
    bit predicted;
    // A change requested while another is pending is refused. Requests are
    // kept clear of the pending change time itself.
    if (pending[p] >= 0 && l_origin[p][pending[p]] - now_ns < 300) wait_ns(600);
    if (pending[p] >= 0 || !enabled[p]) expect_refusal = 1;
    reg_read(p, CHANGE_ERROR, errors_before);
    // Keep old cycle starts away from the acceptance time, which is known
    // only to a few nanoseconds here.
    if (!expect_refusal && effective[p] >= 0) begin
      for (int tries = 0; tries < 100; tries++) begin
        longint start;
        longint cycle_end;
        int entry;
        position(p, effective[p], now_ns + 1030, start, entry, cycle_end);
        if (start < now_ns + 990) break;
        wait_ns(50);
      end
    end
    changing[p] = 1;
    written = now_ns;
    if (!expect_refusal) change_written[p] = written;
    // The engine takes now one to three cycles after the write.
    for (longint floor = written + MARGIN; floor <= written + MARGIN + 12; floor++) begin
      longint want;
      want = (base >= floor) ? base : base + ((floor - base + cycle - 1) / cycle) * cycle;
      if (floor == written + MARGIN) expected_low = want;
      expected_high = want;
    end
    predicted = !expect_refusal && (expected_low == expected_high);
    reg_write(p, CONFIG_CHANGE, 1);
    admin_request(p, last_write_ns, !expect_refusal);
    // remain counts the request from the fourth cycle after the write's ready
    repeat (3) @(posedge clk);
    if (predicted) begin
      pending[p] = new_list(p, expected_low, cycle, extension, length);
      l_accept[p][pending[p]] = written + 1000;
    end
    repeat (450) @(posedge clk);
    changing[p] = 0;
    reg_read(p, CHANGE_ERROR, data);
    // Only an accepted change advances the gate generation.
    if (!expect_refusal && data == errors_before) expected_generation[p]++;
    if (generation[p] != expected_generation[p]) begin
      errors++;
      $error("port %0d: gate generation %0d, expected %0d", p, generation[p],
             expected_generation[p]);
    end
    if (expect_refusal) begin
      if (data != errors_before + 1) begin
        errors++;
        $error("port %0d: refused change not counted (%0d to %0d)", p, errors_before, data);
      end
      return;
    end
    if (data != errors_before) begin
      errors++;
      $error("port %0d: change counted as an error", p);
      if (predicted) pending[p] = -1;
      return;
    end
    begin
      logic [31:0] low;
      logic [31:0] high;
      reg_read(p, CHANGE_NS, low);
      reg_read(p, CHANGE_SEC_LO, high);
      change = longint'(high) * BILLION + longint'(low);
    end
    if (change != expected_low && change != expected_high) begin
      errors++;
      $error("port %0d: change time %0d, expected %0d", p, change, expected_low);
    end
    if (!predicted) begin
      pending[p] = new_list(p, change, cycle, extension, length);
      l_accept[p][pending[p]] = written + 1000;
    end
    quiet[p] = 0;
    $display("%0t: port %0d list %0d at %0d (now %0d), cycle %0d extension %0d length %0d in cycle %0d",
             $time, p, list_count[p] - 1, change, now_ns, cycle, extension, length,
             l_inside[p][list_count[p] - 1]);
    for (int i = 0; i < length; i++)
      $display("  entry %0d: gates %02h op %0d interval %0d level %0b", i, a_gates[p][i],
               a_op[p][i], a_interval[p][i], l_level[p][list_count[p] - 1][i]);
  endtask

  // Every entry that starts inside the cycle must last 32 ns or more, up to
  // the next entry or the cycle end.
  function automatic bit list_valid(int p, longint cycle, int length);
    longint offset;
    offset = 0;
    for (int i = 0; i < length && offset < cycle; i++) begin
      longint span;
      span = a_interval[p][i];
      if (i == length - 1 || offset + span >= cycle) span = cycle - offset;
      if (span < 32) return 0;
      offset += a_interval[p][i];
    end
    return 1;
  endfunction

  task automatic wait_ns(longint span);
    longint ahead;
    ahead = now_ns + span;
    while (now_ns < ahead) @(posedge clk);
  endtask

  task automatic set_enable(int p, bit on);
    bit was;
    was = enabled[p];
    reg_write(p, CONTROL, 32'(on));
    if (on && !was) admin_closes(p, ~admin_states[p], admin_states[p], last_write_ns);
    if (!on) admin_reset(p);
    enabled[p] = on;
    if (!on) begin
      pending[p] = -1;
      effective[p] = -1;
    end
    quiet[p] = 0;
  endtask

  task automatic set_admin_states(int p, logic [7:0] value);
    reg_write(p, ADMIN_GATES, 32'(value));
    if (enabled[p] && effective[p] < 0)
      admin_closes(p, admin_states[p] & ~value, value, last_write_ns);
    admin_states[p] = value;
  endtask

  task automatic random_list(int p, int length, longint shortest, longint longest,
                             output longint sum);
    sum = 0;
    for (int i = 0; i < length; i++) begin
      longint interval;
      interval = shortest + longint'($urandom_range(0, 32'(longest - shortest)));
      write_entry(p, i, 8'($urandom), 2'($urandom_range(0, 2)), interval);
      sum += interval;
    end
  endtask

  // SCENARIOS
  // Admin closes on port 1 with no list running: the enable, a second close
  // while the first counts down, and a close just after a change request,
  // which waits for the acceptance and 300 cycles more.
  task automatic admin_close_case();
    logic [31:0] data;
    longint base;
    int unsigned advances_before;
    set_enable(1, 0);
    wait_ns(1_000);
    advances_before = admin_advances;
    set_admin_states(1, 8'h3c);
    set_enable(1, 1);
    wait_ns(200);
    set_admin_states(1, 8'h0c);
    wait_ns(3_000);
    if (generation[1] != expected_generation[1] || admin_advances != advances_before + 2) begin
      errors++;
      $error("port 1: generation %0d after two admin closes, expected %0d (%0d advances)",
             generation[1], expected_generation[1], admin_advances);
    end
    write_entry(1, 0, 8'hff, 2'd0, 500);
    write_entry(1, 1, 8'h0f, 2'd0, 500);
    base = now_ns + 20_000;
    program_admin(1, base, 1000, 0, 2);
    config_change(1, base, 1000, 0, 2);
    // the gates follow the admin states until the change time
    set_admin_states(1, 8'h04);
    wait_ns(150);
    if (admin_waiting[1] != 8'h08 || generation[1] != expected_generation[1]) begin
      errors++;
      $error("port 1: generation %0d (expected %0d), waiting %02h, just after the acceptance",
             generation[1], expected_generation[1], admin_waiting[1]);
    end
    wait_ns(2_500);
    if (generation[1] != expected_generation[1] || admin_advances != advances_before + 3) begin
      errors++;
      $error("port 1: generation %0d after a close behind a request, expected %0d",
             generation[1], expected_generation[1]);
    end
    wait_ns(20_000);
    reg_read(1, OPER_CYCLE, data);
    if (data != 1000) begin
      errors++;
      $error("port 1: oper cycle %0d after the admin closes", data);
    end
    if (admin_remain_checks < 500) begin
      errors++;
      $error("only %0d remain checks of closing classes", admin_remain_checks);
    end
  endtask

  task automatic directed_lists();
    tbl_rsp_t rsp;
    logic [31:0] data;

    // a short list with a base ahead, on port 0
    set_enable(0, 1);
    set_admin_states(0, 8'h0f);
    reg_write(0, HOLD_ADVANCE, 120);
    hold_advance[0] = 120;
    write_entry(0, 0, 8'h81, 2'd0, 300);
    write_entry(0, 1, 8'h7e, 2'd1, 400);
    write_entry(0, 2, 8'hff, 2'd2, 300);
    begin
      longint base;
      base = now_ns + 20_000;
      program_admin(0, base, 1000, 0, 3);
      config_change(0, base, 1000, 0, 3);
    end
    wait_ns(30_000);
    reg_read(0, OPER_CYCLE, data);
    if (data != 1000) begin
      errors++;
      $error("oper cycle %0d", data);
    end

    // readback of the admin and oper lists
    table_command(TBL_OP_READ, 0, 1'b1, 1, '0, rsp);
    if (rsp.status != TBL_OK || rsp.data[41:0] != {2'd1, 8'h7e, 32'd400} ||
        rsp.data[95:64] != 300) begin
      errors++;
      $error("oper entry 1 read %h", rsp.data[95:0]);
    end
    table_command(TBL_OP_WRITE, 0, 1'b1, 1, '0, rsp);
    if (rsp.status != TBL_BAD_INDEX) begin
      errors++;
      $error("oper write not refused");
    end

    // a list longer than its cycle and a base in the past, on port 1
    set_enable(1, 1);
    set_admin_states(1, 8'hff);
    for (int i = 0; i < 6; i++) write_entry(1, i, 8'(1 << i), 2'd0, 1500);
    program_admin(1, 123, 7000, 0, 6);
    config_change(1, 123, 7000, 0, 6);
    wait_ns(40_000);

    // change with the extension: old cycle 1000 on port 0, the new base lands
    // 200 ns after a boundary of the old grid with an extension of 300
    for (int i = 0; i < 4; i++) write_entry(0, i, 8'(8'hf0 >> i), 2'd0, 500);
    begin
      longint origin;
      longint target;
      origin = l_origin[0][effective[0]];
      target = origin + ((now_ns + 20_000 - origin) / 1000) * 1000 + 200;
      program_admin(0, target, 2000, 150, 4);
      config_change(0, target, 2000, 150, 4);
    end
    reg_read(0, STATUS, data);
    wait_ns(25_000);

    // change cutting a cycle short with no extension
    for (int i = 0; i < 3; i++) write_entry(0, i, 8'(8'h11 << i), 2'd0, 700);
    begin
      longint origin;
      longint target;
      origin = l_origin[0][effective[0]];
      target = origin + ((now_ns + 20_000 - origin) / 2000) * 2000 + 1300;
      program_admin(0, target, 2100, 0, 3);
      config_change(0, target, 2100, 0, 3);
    end
    wait_ns(25_000);

    // refused changes: empty list, cycle too short, change while pending
    program_admin(1, 0, 7000, 0, 0);
    config_change(1, 0, 7000, 0, 0, 1);
    program_admin(1, 0, 20, 0, 1);
    config_change(1, 0, 20, 0, 1, 1);
    write_entry(1, 0, 8'h00, 2'd0, 10);
    write_entry(1, 1, 8'hff, 2'd0, 990);
    program_admin(1, 0, 1000, 0, 2);
    config_change(1, 0, 1000, 0, 2, 1);
  endtask

  task automatic directed_steps();
    // steps during runs: forward, back by a second, to 1.7e9 s and back
    step_time(1_000_000_123);
    for (int p = 0; p < N; p++) quiet[p] = 0;
    wait_ns(10_000);
    step_time(-1_000_000_000);
    for (int p = 0; p < N; p++) quiet[p] = 0;
    wait_ns(10_000);
    step_time(64'd1_700_000_000 * BILLION + 777);
    for (int p = 0; p < N; p++) quiet[p] = 0;
    wait_ns(10_000);
    // a base 1.7e9 s in the past, through every bit of the seconds
    for (int i = 0; i < 3; i++) write_entry(1, i, 8'(8'h0f << i), 2'(i), 2345 + 1000 * i);
    program_admin(1, 12345, 7777, 100, 3);
    config_change(1, 12345, 7777, 100, 3);
    wait_ns(20_000);
    step_time(-(64'd1_699_999_999 * BILLION) - 4321);
    for (int p = 0; p < N; p++) quiet[p] = 0;
    wait_ns(10_000);

    // a step that jumps over a pending change
    begin
      longint sum;
      longint base;
      random_list(0, 5, 200, 900, sum);
      base = now_ns + 30_000;
      program_admin(0, base, sum, 0, 5);
      config_change(0, base, sum, 0, 5);
      step_time(100_000);
      quiet[0] = 0;
      wait_ns(10_000);
    end
  endtask

  task automatic access_checks();
    tbl_rsp_t rsp;
    logic [31:0] data;
    reg_read(0, 'h5c, data, 1'b1);
    reg_read(N, CONTROL, data, 1'b1);
    reg_write(0, STATUS, 0, 1'b1);
    reg_write(1, TICK, 0, 1'b1);
    reg_write(0, OPER_GATES, 0, 1'b1);
    table_command(TBL_OP_READ, N, 1'b0, 0, '0, rsp);
    if (rsp.status != TBL_BAD_INDEX) begin
      errors++;
      $error("read of port %0d answered %0d", N, rsp.status);
    end
    table_command(TBL_OP_INSERT, 0, 1'b0, 0, '0, rsp);
    if (rsp.status != TBL_BAD_INDEX) begin
      errors++;
      $error("insert answered %0d", rsp.status);
    end
    table_command(TBL_OP_READ, 0, 1'b0, 0, '0, rsp, TBL_VLAN);
    if (rsp.status != TBL_BAD_TABLE) begin
      errors++;
      $error("other table answered %0d", rsp.status);
    end
    write_entry(1, 200, 8'h5a, 2'd2, 12345);
    table_command(TBL_OP_READ, 1, 1'b0, 200, '0, rsp);
    if (rsp.status != TBL_OK || rsp.data[95:0] != {32'd0, 22'd0, 2'd2, 8'h5a, 32'd12345}) begin
      errors++;
      $error("admin entry read %h", rsp.data[95:0]);
    end
  endtask

  // A change ahead, then steps that keep the stepped time before it: the old
  // list goes on with the change still pending, cut or extended as before.
  task automatic steps_before_change();
    longint base;
    longint sum;
    random_list(1, 4, 300, 800, sum);
    base = now_ns + 40_000;
    program_admin(1, base, sum + 500, 200, 4);
    config_change(1, base, sum + 500, 200, 4);
    step_time(-5_000);
    wait_ns(3_000);
    step_time(12_345);
    wait_ns(30_000);
  endtask

  // Core reset in the middle of a run, then an access in the first cycle
  // after it and a new list.
  task automatic reset_mid_run();
    logic [31:0] data;
    tbl_rsp_t rsp;
    @(negedge clk);
    check_on = 1'b0;
    rst_n = 1'b0;
    for (int p = 0; p < N; p++) begin
      expected_generation[p] = '0;
      effective[p] = -1;
      pending[p] = -1;
      enabled[p] = 0;
      admin_states[p] = 8'hff;
      admin_reset(p);
      hold_advance[p] = 0;
      quiet[p] = 0;
      for (int i = 0; i < DEPTH; i++) begin
        a_gates[p][i] = '0;
        a_op[p][i] = '0;
        a_interval[p][i] = 0;
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    check_on = 1'b1;
    reg_read(1, TICK, data);
    if (data != 28) begin
      errors++;
      $error("first read after reset returned %0d", data);
    end
    reg_read(0, CONTROL, data);
    if (data != 0) begin
      errors++;
      $error("enable after reset %0d", data);
    end
    // a table command waits for the RAM sweep
    table_command(TBL_OP_READ, 0, 1'b1, 3, '0, rsp);
    if (rsp.status != TBL_OK || rsp.data[95:0] != '0) begin
      errors++;
      $error("oper entry after reset %h", rsp.data[95:0]);
    end
    set_enable(0, 1);
    set_enable(1, 1);
    write_entry(0, 0, 8'h3c, 2'd1, 500);
    write_entry(0, 1, 8'hc3, 2'd0, 700);
    program_admin(0, 0, 1200, 0, 2);
    config_change(0, 0, 1200, 0, 2);
    wait_ns(10_000);
  endtask

  // A step that lands after the last boundary of the old list before a
  // change that the extension reaches: the position is in the extended
  // cycle, not in a new one.
  task automatic step_into_extension();
    longint base;
    longint origin;
    longint boundary;
    write_entry(0, 0, 8'h0f, 2'd0, 900);
    write_entry(0, 1, 8'hf0, 2'd0, 1100);
    base = now_ns + 10_000;
    program_admin(0, base, 2000, 1500, 2);
    config_change(0, base, 2000, 1500, 2);
    wait_ns(12_000);
    write_entry(0, 0, 8'h33, 2'd0, 1000);
    write_entry(0, 1, 8'hcc, 2'd0, 2000);
    origin = l_origin[0][effective[0]];
    boundary = origin + ((now_ns + 30_000 - origin) / 2000) * 2000;
    program_admin(0, boundary + 700, 3000, 0, 2);
    config_change(0, boundary + 700, 3000, 0, 2);
    step_to(boundary + 300);
    wait_ns(8_000);
  endtask

  // A change one nanosecond after an old entry starts: that entry lasts
  // less than a cycle and the new list must still start on time.
  task automatic short_cut_entry();
    longint base;
    longint origin;
    longint boundary;
    for (int round = 0; round < 6; round++) begin
      write_entry(1, 0, 8'h81, 2'd0, 1000);
      write_entry(1, 1, 8'h42, 2'd0, 1000);
      base = now_ns + 8_000 + round;
      program_admin(1, base, 2000, 0, 2);
      config_change(1, base, 2000, 0, 2);
      wait_ns(10_000);
      write_entry(1, 0, 8'h24, 2'd0, 1500);
      origin = l_origin[1][effective[1]];
      boundary = origin + ((now_ns + 20_000 - origin) / 2000) * 2000;
      program_admin(1, boundary + 1001, 1500, 0, 1);
      config_change(1, boundary + 1001, 1500, 0, 1);
      wait_ns(20_000);
    end
  endtask

  task automatic random_run(int rounds);
    for (int r = 0; r < rounds; r++) begin
      int p;
      int choice;
      p = $urandom_range(0, N - 1);
      choice = $urandom_range(0, 9);

      if (choice < 6) begin
        longint sum;
        longint cycle;
        longint extension;
        longint base;
        int length;
        length = $urandom_range(1, 12);
        random_list(p, length, 40, 3000, sum);
        cycle = (choice < 3) ? sum : longint'($urandom_range(32'(sum / 2) + 64, 32'(sum + 2000)));
        if (cycle < 1200) cycle = 1200;
        extension = $urandom_range(0, 32'(cycle - 1));
        unique case ($urandom_range(0, 2))
          0: base = now_ns - longint'($urandom_range(0, 1_000_000));
          1: base = now_ns + 6000 + longint'($urandom_range(0, 20_000));
          default: base = longint'({$urandom, $urandom} >> 2) % now_ns;  // far back
        endcase
        program_admin(p, base, cycle, extension, length);
        config_change(p, base, cycle, extension, length, !list_valid(p, cycle, length));
        wait_ns($urandom_range(2_000, 40_000));
      end else if (choice < 9) begin
        longint offset;
        offset = longint'($urandom_range(0, 2_000_000));
        if ($urandom_range(0, 1) == 0 && now_ns > 3 * BILLION) offset = -offset;
        if ($urandom_range(0, 3) == 0) offset = offset * 1000;
        step_time(offset);
        for (int q = 0; q < N; q++) quiet[q] = 0;
        wait_ns($urandom_range(1_000, 20_000));
      end else begin
        begin
          int advance;
          advance = $urandom_range(0, 200);
          reg_write(p, HOLD_ADVANCE, advance);
          hold_advance[p] = advance;
          hold_settle[p] = 5;  // the engine takes the new advance within four cycles
        end
        wait_ns(5_000);
      end
    end
  endtask

  // Gates open for many more entries than the lookahead holds, closes
  // across the cycle end, a class open only under hold and a hold advance
  // that cuts the free windows.
  task automatic long_runs();
    logic [7:0] gates;
    logic [1:0] op;
    longint sum;
    reg_write(0, HOLD_ADVANCE, 150);
    hold_advance[0] = 150;
    sum = 0;
    for (int i = 0; i < 40; i++) begin
      longint interval;
      interval = 200 + longint'($urandom_range(0, 400));
      gates = 8'h00;
      gates[0] = (i != 39);  // open 39 entries, closed in the last
      gates[1] = (i < 5) || (i > 30);  // open across the cycle end
      gates[2] = 1'b1;  // never closed
      gates[3] = (i % 20) != 7;
      gates[4] = (i >= 10 && i < 14);  // open only under the hold
      gates[5] = (i >= 20 && i < 28);
      gates[6] = 1'($urandom_range(0, 1));
      gates[7] = (i > 2);
      op = (i == 9) ? 2'd1 : (i == 14) ? 2'd2 : (i == 25) ? 2'd1 : (i == 27) ? 2'd2 : 2'd0;
      write_entry(0, i, gates, op, interval);
      sum += interval;
    end
    program_admin(0, 0, sum, 0, 40);
    config_change(0, 0, sum, 0, 40);
    wait_ns(3 * sum + 20_000);
    step_time(777_777);
    wait_ns(2 * sum);
    // the same list again with the cycle cut short, as a pending change
    program_admin(0, 0, sum - 100, 300, 40);
    config_change(0, 0, sum - 100, 300, 40);
    wait_ns(3 * sum + 20_000);
    reg_write(0, HOLD_ADVANCE, 0);
    hold_advance[0] = 0;
  endtask

  task automatic long_list();
    // all 256 entries on port 1, with a step into the middle of it
    longint sum;
    random_list(1, 256, 32, 400, sum);
    program_admin(1, 0, sum, 0, 256);
    config_change(1, 0, sum, 0, 256);
    wait_ns(sum + 20_000);
    step_time(3 * BILLION + 12345);
    quiet[1] = 0;
    wait_ns(sum);
  endtask

  initial begin
    logic [31:0] data;
    errors = 0;
    checks = 0;
    switches = 0;
    irq_count = 0;
    reg_req = '0;
    tbl_req = '0;
    now_ns = 5 * BILLION;
    now_frac = '0;
    epoch = '0;
    step_requests = 0;
    step_served = 0;
    step_at = '0;
    step_offset = '0;
    check_on = 1'b0;
    worst_error_ns = 0;
    for (int p = 0; p < N; p++) begin
      list_count[p] = 0;
      expected_generation[p] = '0;
      effective[p] = -1;
      pending[p] = -1;
      enabled[p] = 0;
      admin_states[p] = 8'hff;
      admin_reset(p);
      hold_advance[p] = 0;
      quiet[p] = 0;
      changing[p] = 0;
      hold_settle[p] = 0;
      change_written[p] = 0;
    end
    step_point = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (init_done);
    reg_read(0, TICK, data);
    if (data != 28) begin
      errors++;
      $error("tick granularity %0d", data);
    end
    reg_read(0, STATUS, data);
    check_on = 1'b1;

    access_checks();
    directed_lists();
    $display("%0t: directed lists done, %0d errors", $time, errors);
    directed_steps();
    steps_before_change();
    step_into_extension();
    short_cut_entry();
    $display("%0t: directed steps done, %0d errors", $time, errors);
    long_runs();
    $display("%0t: long runs done, %0d errors", $time, errors);
    long_list();
    $display("%0t: long list done, %0d errors", $time, errors);
    random_run(30);
    reset_mid_run();
    $display("%0t: reset done, %0d errors", $time, errors);
    random_run(30);
    admin_close_case();
    $display("%0t: admin closes done, %0d errors", $time, errors);

    check_on = 1'b0;
    repeat (4) @(posedge clk);
    if (irq_count != switches) begin
      errors++;
      $error("%0d change interrupts for %0d changes", irq_count, switches);
    end
    $display("checks %0d, remain checks %0d (%0d tight, %0d past eight entries), near misses %0d",
             checks, remain_checks, tight_checks, long_checks, near_misses);
    $display("steps %0d, changes %0d, hold checks %0d, window checks %0d", steps_taken, irq_count,
             hold_checks, window_checks);
    if (long_checks < 1000) begin
      errors++;
      $error("too few exact checks of a close past eight entries");
    end
    if (window_checks < 1000 || hold_checks < 1000) begin
      errors++;
      $error("too few window or hold checks");
    end
    $display("worst gate change error outside the step windows: %0d ns", worst_error_ns);
    if (tight_checks < 1000) begin
      errors++;
      $error("too few exact remain checks");
    end
    if (errors == 0) $display("PASS tb_gate_engine");
    else $display("FAIL tb_gate_engine: %0d errors", errors);
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "watchdog");
  end

endmodule
