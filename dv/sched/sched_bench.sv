// Scheduler testbench: master time, gate models, buffer stand-in, frame
// source, link models and the checks of gates, admission and late copies.

module sched_bench #(
    parameter string NAME = "tb_sched",
    parameter int unsigned SCENARIO = 0,
    parameter int unsigned N_LINE = 2,
    parameter int unsigned N_GMII = 1,
    parameter bit EXTERNAL = 1'b0  // 1: the testbench drives the gate status from its model
);

  import mtn_pkg::*;
  import sched_model_pkg::*;
  import sched_tb_pkg::*;

  localparam int unsigned SCENARIO_RANDOM = 0;
  localparam int unsigned SCENARIO_DR3 = 1;
  localparam int unsigned SCENARIO_DR4 = 2;
  localparam int unsigned SCENARIO_DR10 = 3;
  localparam int unsigned SCENARIO_SR1 = 4;
  localparam int unsigned SCENARIO_RUN = 5;
  localparam int unsigned SCENARIO_WINDOWS = 6;
  localparam int unsigned SCENARIO_CHANGE = 7;
  localparam int unsigned SCENARIO_CLOSING = 8;
  localparam int unsigned SCENARIO_HELD_DROP = 9;
  localparam int unsigned SCENARIO_HOLD_ACCEPT = 10;
  localparam int unsigned SCENARIO_HOLD_STEP = 11;
  localparam int unsigned SCENARIO_HOLD_STEP_CHANGE = 12;
  localparam int unsigned SCENARIO_HOLD_ACCEPT_EXTENSION = 13;
  localparam int unsigned N_LANES = 2 * N_LINE + 1;
  localparam int unsigned N_QENTRIES = 1024;
  localparam int unsigned N_CELLS = 4096;
  localparam int unsigned READ_LATENCY = 3;
  localparam longint WATCHDOG = 12_000_000;
  localparam logic [31:0] INCR_FRAC = 32'hC71C71C7;
  localparam longint STEP_LEAD = 1000;
  localparam longint SETTLE_CYCLES = 8;  // remain may miss a change request this long
  localparam longint EXACT_CYCLES = 10;  // remain is 0 for 8 cycles of a new list or after a step
  localparam longint WALK_CYCLES = 560;  // run table walk of a new list, 2 x 256 + 16 at most
  localparam longint RUN_SATURATION = (1 << 20) - 1;  // a run past the current entry, ns
  localparam longint REMAIN_HORIZON = 64'd17_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // MASTER TIME
  time_bcast_t bcast;
  ptp_time_t now;
  logic [31:0] frac = '0;
  bit step_pending = 1'b0;
  longint step_at = 0;
  longint step_offset = 0;
  longint step_quiet_until = 0;  // checks near a step wait until here
  longint step_command_cycle = -100;

  function automatic ptp_time_t time_of(longint t);
    return '{epoch: epoch, sec: SEC_W'(t / NS_PER_S), ns: NS_W'(t % NS_PER_S), frac: frac};
  endfunction

  // The time of the next cycle is prepared in the middle of a cycle and
  // shown from the next edge, as the time unit's register shows it.
  time_bcast_t bcast_next;
  gate_status_t [N_LINE-1:0] gate_status;
  gate_status_t [N_LINE-1:0] status_next;
  longint dut_ns = 0;  // time the DUT sees in this cycle

  function automatic void drive_time();
    longint magnitude;
    bcast_next = '0;
    bcast_next.now = time_of(master_ns);
    bcast_next.step_pending = step_pending;
    bcast_next.step_at_sec = SEC_W'(step_at / NS_PER_S);
    bcast_next.step_at_ns = NS_W'(step_at % NS_PER_S);
    magnitude = (step_offset < 0) ? -step_offset : step_offset;
    bcast_next.step_negative = (step_offset < 0);
    bcast_next.step_sec = SEC_W'(magnitude / NS_PER_S);
    bcast_next.step_ns = NS_W'(magnitude % NS_PER_S);
  endfunction

  always @(posedge clk) begin
    bcast <= bcast_next;
    now <= bcast_next.now;
    dut_ns <= master_ns;
    if (EXTERNAL) gate_status <= status_next;
  end

  // Steps the master time by offset ns at a lead after now.
  // With to_time set, offset is the time that the step lands on.
  task automatic step_time(longint offset, bit to_time = 1'b0);
    bit settled;
    while (step_pending) @(posedge clk);
    // a step pending while a change is prepared cancels the change
    do begin
      settled = 1'b1;
      for (int p = 0; p < N_LINE; p++) if (cycle < last_request_cycle[p] + 720) settled = 1'b0;
      if (!settled) @(posedge clk);
    end while (!settled);
    step_at = master_ns + STEP_LEAD;
    step_offset = to_time ? offset - step_at : offset;
    step_pending = 1'b1;
    step_window = 1'b1;
    step_command_cycle = cycle;
    while (step_pending) @(posedge clk);
  endtask

  // DUT SIGNALS
  logic enq_valid;
  enqueue_t enq;
  logic rd_slot;
  logic rd_req_valid;
  cell_t rd_req_cell;
  lane_t rd_req_lane;
  logic rd_word_valid;
  logic [127:0] rd_word;
  lane_t rd_word_lane;
  logic [1:0] rd_word_index;
  cell_t rd_next;
  logic rel_valid;
  release_t rel;
  logic [2*N_LINE-1:0] txl_valid;
  lane_word_t [2*N_LINE-1:0] txl_word;
  logic [2*N_LINE-1:0] txl_ready;
  logic [2*N_LINE-1:0][5:0] txl_space;
  logic [N_LINE-1:0] preempt_active = '0;
  logic [N_LINE-1:0] mm_hold;
  gate_gen_t [N_LINE-1:0] gate_generation;
  logic [N_LINE-1:0] txrec_valid;
  tx_record_t [N_LINE-1:0] txrec;
  logic [N_LINE-1:0] txrec_ready;
  logic [63:0] m_tdata;
  logic [7:0] m_tkeep;
  logic m_tvalid;
  logic m_tlast;
  logic s_tready;
  logic host_valid;
  lane_word_t host_word;
  logic sev_valid;
  stat_event_t sev;
  logic tsev_valid;
  ts_event_t tsev;
  tbl_req_t tbl_req;
  tbl_rsp_t tbl_rsp;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  reg_req_t gate_reg_req;
  reg_rsp_t gate_reg_rsp;
  logic irq_gate_change;
  logic init_done;

  mtn_egress #(
      .N_LINE_PORTS  (N_LINE),
      .N_LANES       (N_LANES),
      .N_QENTRIES    (N_QENTRIES),
      .N_GMII        (N_GMII),
      .EXTERNAL_GATES(EXTERNAL)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .core_ready_i     (init_done),
      .now_i            (now),
      .time_bcast_i     (bcast),
      .enq_valid_i      (enq_valid),
      .enq_i            (enq),
      .rd_slot_i        (rd_slot),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_cell_o    (rd_req_cell),
      .rd_req_lane_o    (rd_req_lane),
      .rd_word_valid_i  (rd_word_valid),
      .rd_word_i        (rd_word),
      .rd_word_lane_i   (rd_word_lane),
      .rd_word_index_i  (rd_word_index),
      .rd_next_i        (rd_next),
      .rel_valid_o      (rel_valid),
      .rel_o            (rel),
      .txl_valid_o      (txl_valid),
      .txl_word_o       (txl_word),
      .txl_ready_i      (txl_ready),
      .txl_space_i      (txl_space),
      .tx_active_i      ('1),
      .preempt_active_i (preempt_active),
      .mm_hold_o        (mm_hold),
      .gate_generation_o(gate_generation),
      .gate_status_i    (gate_status),
      .tx_flush_i       ('0),
      .tx_written_valid_i(1'b0),
      .tx_written_i     ('0),
      .tx_sent_i        ('0),
      .txrec_valid_i    (txrec_valid),
      .txrec_i          (txrec),
      .txrec_ready_o    (txrec_ready),
      .s_axis_tdata_i   ('0),
      .s_axis_tkeep_i   ('0),
      .s_axis_tvalid_i  (1'b0),
      .s_axis_tlast_i   (1'b0),
      .s_axis_tready_o  (s_tready),
      .m_axis_tdata_o   (m_tdata),
      .m_axis_tkeep_o   (m_tkeep),
      .m_axis_tvalid_o  (m_tvalid),
      .m_axis_tlast_o   (m_tlast),
      .m_axis_tready_i  (1'b1),
      .host_valid_o     (host_valid),
      .host_word_o      (host_word),
      .host_ready_i     (1'b1),
      .sev_valid_o      (sev_valid),
      .sev_o            (sev),
      .sev_ready_i      (sev_ready),
      .tsev_valid_o     (tsev_valid),
      .tsev_o           (tsev),
      .tbl_req_i        (tbl_req),
      .tbl_rsp_o        (tbl_rsp),
      .reg_req_i        (reg_req),
      .reg_rsp_o        (reg_rsp),
      .gate_reg_req_i   (gate_reg_req),
      .gate_reg_rsp_o   (gate_reg_rsp),
      .irq_gate_change_o(irq_gate_change),
      .sched_classes_i  ('0),
      .init_done_o      (init_done)
  );

  // LINK MODELS
  int unsigned force_late_percent = 0;

  for (genvar p = 0; p < N_LINE; p++) begin : g_link
    sched_link_model #(
        .PORT(p),
        .BYTES_PER_CYCLE((p < N_GMII) ? 0.347222 : 3.472222)
    ) u_link (
        .clk_i               (clk),
        .rst_ni              (rst_n),
        .txl_valid_i         (txl_valid[2*p+:2]),
        .txl_word_i          (txl_word[2*p+:2]),
        .txl_ready_o         (txl_ready[2*p+:2]),
        .txl_space_o         (txl_space[2*p+:2]),
        .txrec_valid_o       (txrec_valid[p]),
        .txrec_o             (txrec[p]),
        .txrec_ready_i       (txrec_ready[p]),
        .preempt_active_i    (preempt_active[p]),
        .hold_i              (mm_hold[p]),
        .force_late_percent_i(force_late_percent),
        .gate_generation_i   (gate_generation[p])
    );
  end

  // GATE MODELS AND THE GATE STATUS
  longint close_cache[MAX_LINE][NUM_CLASSES];
  int unsigned entries_cache[MAX_LINE][NUM_CLASSES];  // entries that start up to the close
  int unsigned log_size[MAX_LINE];
  int unsigned changes_seen[MAX_LINE];
  bit change_cycles[longint];
  bit cache_dirty[MAX_LINE];

  // Time until class c of port p may close, as the scheduler must see it
  function automatic longint remain_limit(int p, int c);
    longint limit;
    if (!gates[p].enabled) return NEVER;
    if (!gates[p].gates[c]) return 0;
    if (cache_dirty[p]) begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        // a class open in every entry of a running list closes only at a change
        if (gates[p].running && !gates[p].pending && longest_open(gates[p].oper, k) == NEVER) begin
          close_cache[p][k]   = NEVER;
          entries_cache[p][k] = 0;
        end else begin
          close_cache[p][k]   = gates[p].next_close(k, master_ns, REMAIN_HORIZON);
          entries_cache[p][k] = gates[p].entries_ahead;
        end
      end
      cache_dirty[p] = 1'b0;
    end
    limit = close_cache[p][c];
    // an admin close counts from the second cycle after its advance
    if (gates[p].enabled && !gates[p].running && gates[p].admin_closing[c] &&
        master_ns >= gates[p].admin_started_ns + gates[p].core_cycles(2) - 1 &&
        gates[p].admin_close_ns < limit)
      limit = gates[p].admin_close_ns;
    if (step_pending && step_at < limit) limit = step_at;
    return (limit == NEVER) ? NEVER : limit - master_ns;
  endfunction

  function automatic gate_status_t model_status(int p);
    gate_status_t status;
    status.open = gates[p].gates;
    status.hold = gates[p].hold;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      longint remain;
      remain = remain_limit(p, c);
      if (remain >= longint'(1 << GATE_REMAIN_W) - 1) status.remain[c] = '1;
      else if (remain < 0) status.remain[c] = '0;
      else status.remain[c] = GATE_REMAIN_W'(remain);
    end
    return status;
  endfunction

  // GATE STATUS OF THE DUT AGAINST THE MODEL
  // Sampled in the middle of the cycle, against the model at the time that
  // the DUT took at the edge before. A change may land one cycle either side.
  gate_status_t [N_LINE-1:0] observed;

  gate_runs_t [N_LINE-1:0] observed_runs;

  if (EXTERNAL) begin : g_observe_external
    assign observed = gate_status;
    assign observed_runs = '0;
  end else begin : g_observe_gates
    assign observed = dut.g_gates.u_gates.gate_status_o;
    assign observed_runs = dut.g_gates.u_gates.gate_runs_o;
  end

  logic [N_LINE-1:0][NUM_CLASSES-1:0] model_previous;
  logic [N_LINE-1:0][NUM_CLASSES-1:0] model_before;
  logic [N_LINE-1:0][NUM_CLASSES-1:0] dut_previous;
  logic [N_LINE-1:0][NUM_CLASSES-1:0] dut_before;
  longint model_change_cycle[MAX_LINE][NUM_CLASSES];
  longint dut_change_cycle[MAX_LINE][NUM_CLASSES];
  longint model_change_ns[MAX_LINE][NUM_CLASSES];
  longint step_cycle = -100;
  int unsigned gate_offsets[int];  // DUT change cycle minus model change cycle
  int unsigned gate_mismatches = 0;
  int unsigned conservative_remain = 0;
  bit checks_on = 1'b0;

  typedef struct {
    longint at;
    logic   hold;
  } hold_sample_t;

  hold_sample_t hold_history[MAX_LINE][$];

  // An entry that starts less than STEP_LATE_NS after a step may land up to
  // eleven cycles late, so it is not compared for that long plus the two
  // cycles of the comparison's own slack.
  localparam longint STEP_LATE_NS = 31;
  localparam longint STEP_LATE_CYCLES = 11 + 2;

  int unsigned after_step_offsets = 0;  // changes within STEP_LATE_NS after a step

  function automatic void note_offset(int offset, int p, int c);
    if (cycle <= step_cycle + STEP_LATE_CYCLES && model_change_ns[p][c] < last_step_ns + STEP_LATE_NS) begin
      after_step_offsets++;
      return;
    end
    if (!gate_offsets.exists(offset)) gate_offsets[offset] = 0;
    gate_offsets[offset]++;
    if ((offset < 0 ? -offset : offset) > worst_gate_error)
      worst_gate_error = (offset < 0) ? -offset : offset;
  endfunction

  function automatic void check_gates(int p);
    logic [NUM_CLASSES-1:0] model_now;
    logic [NUM_CLASSES-1:0] dut_now;
    model_now = gates[p].gates;
    dut_now   = observed[p].open;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      // change times
      if (model_now[c] != model_previous[p][c]) begin
        model_change_cycle[p][c] = cycle;
        model_change_ns[p][c] = master_ns;
        if (dut_now[c] == model_now[c] && dut_previous[p][c] == model_now[c])
          note_offset(int'(dut_change_cycle[p][c] - cycle), p, c);
      end
      if (dut_now[c] != dut_previous[p][c]) begin
        dut_change_cycle[p][c] = cycle;
        gate_changes_seen++;
        if (dut_now[c] == model_now[c]) note_offset(int'(cycle - model_change_cycle[p][c]), p, c);
      end
      // the DUT a cycle ago against the model one cycle either side
      // unless it is an entry just after a step
      if (dut_previous[p][c] != model_now[c] && dut_previous[p][c] != model_previous[p][c] &&
          dut_previous[p][c] != model_before[p][c] &&
          !(cycle <= step_cycle + STEP_LATE_CYCLES &&
            model_change_ns[p][c] < last_step_ns + STEP_LATE_NS)) begin
        gate_mismatches++;
        if (gate_mismatches <= 20)
          fail($sformatf(
               "port %0d class %0d: gate %0b at time %0d, model %0b (last model change at cycle %0d, now %0d)",
               p,
               c,
               dut_previous[p][c],
               master_ns - 3,
               model_previous[p][c],
               model_change_cycle[p][c],
               cycle
               ));
      end
    end
    model_before[p]   = model_previous[p];
    model_previous[p] = model_now;
    dut_previous[p]   = dut_now;
  endfunction

  int unsigned remain_failures = 0;
  int unsigned too_long_failures = 0;

  function automatic bit recent_change(int unsigned cycles);
    for (int unsigned k = 0; k <= cycles; k++) if (change_cycles.exists(cycle - k)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void dump_model(int p);
    $display(
        "  port %0d: running %0b pending %0b change at %0d, cycle %0d to %0d, entry %0d, gates %b",
        p, gates[p].running, gates[p].pending, gates[p].change_time, gates[p].cycle_start,
        gates[p].next_start, gates[p].pointer, gates[p].gates);
    $display("  oper: origin %0d cycle %0d extension %0d", gates[p].oper.base, gates[p].oper.cycle,
             gates[p].oper.extension);
    for (int unsigned i = 0; i < gates[p].oper.length; i++)
    $display(
        "    %0d: %b %0d ns %s",
        i,
        gates[p].oper.entries[i].states,
        gates[p].oper.entries[i].interval,
        gates[p].oper.entries[i].op.name()
    );
    if (gates[p].pending) begin
      $display("  pending: base %0d cycle %0d", gates[p].next.base, gates[p].next.cycle);
      for (int unsigned i = 0; i < gates[p].next.length; i++)
      $display(
          "    %0d: %b %0d ns %s",
          i,
          gates[p].next.entries[i].states,
          gates[p].next.entries[i].interval,
          gates[p].next.entries[i].op.name()
      );
    end
  endfunction

  // remain never above the time to the next close or possible close, and
  // exact but for the run table saturation, the first cycles of a new list
  // or after a step, and the walk of a pending list
  function automatic void check_remain(int p);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      longint truth;
      longint reported;
      longint floor_ns;
      longint entry_end;
      if (!observed[p].open[c] || !gates[p].gates[c] || cycle < step_command_cycle + 4 ||
          cycle < last_request_cycle[p] + SETTLE_CYCLES)
        continue;
      truth = remain_limit(p, c);
      reported = longint'(observed[p].remain[c]);
      remain_checks++;
      entry_end = gates[p].entry_end;
      if (gates[p].next_start < entry_end) entry_end = gates[p].next_start;
      floor_ns = truth;
      if (entry_end != NEVER && entry_end - master_ns + RUN_SATURATION < floor_ns)
        floor_ns = entry_end - master_ns + RUN_SATURATION;
      if (observed[p].remain[c] == '1) begin
        if (truth != NEVER && truth < longint'(1 << GATE_REMAIN_W) - 1 - 10)
          fail($sformatf(
               "port %0d class %0d: remain all ones at %0d, close in %0d ns", p, c, master_ns, truth
               ));
      end else if (truth != NEVER && reported > truth + 6) begin
        remain_failures++;
        fail($sformatf(
             "port %0d class %0d: remain %0d at %0d, close in %0d ns",
             p,
             c,
             reported,
             master_ns,
             truth
             ));
        if (remain_failures == 1) dump_model(p);
      end else if (reported + 6 < floor_ns && floor_ns < longint'(1 << GATE_REMAIN_W) - 1 - 10 &&
                   !step_pending && cycle > step_cycle + EXACT_CYCLES &&
                   cycle > last_request_cycle[p] + WALK_CYCLES &&
                   cycle > change_write_cycle[p] + WALK_CYCLES && !recent_change(
              EXACT_CYCLES
          )) begin
        remain_failures++;
        fail($sformatf(
             "port %0d class %0d: remain %0d at %0d, close in %0d ns, %0d entries ahead (%0d cycles after a step)",
             p,
             c,
             reported,
             master_ns,
             truth,
             entries_cache[p][c],
             cycle - step_cycle
             ));
        if (remain_failures == 1) dump_model(p);
      end else if (truth != NEVER && reported + 1000 < truth) begin
        conservative_remain++;
      end
    end
  endfunction

  // Hold: high at time t when the hold level of the list is set at t or at
  // t + HOLD_ADVANCE, within a cycle either side.
  typedef struct {
    longint at;
    logic   level;
  } level_t;

  level_t levels[MAX_LINE][$];
  int unsigned hold_mismatches = 0;
  int unsigned hold_samples = 0;
  // Hold is checked after steps too, where the first cycles after a step
  // may rise up to 6 ns early.
  bit hold_after_step = (SCENARIO == SCENARIO_HOLD_STEP) ||
      (SCENARIO == SCENARIO_HOLD_STEP_CHANGE);
  localparam longint STEP_EARLY_NS = 15;

  function automatic logic level_of(int p, longint t);
    logic level;
    level = 1'b0;
    for (int i = 0; i < levels[p].size(); i++) begin
      if (levels[p][i].at > t) break;
      level = levels[p][i].level;
    end
    return level;
  endfunction

  // Hold is high when the level is set at some time in [t, t + advance].
  function automatic logic expected_hold(int p, longint t);
    logic hold;
    hold = level_of(p, t);
    for (int i = 0; i < levels[p].size(); i++) begin
      if (levels[p][i].at > t + hold_advance[p]) break;
      // a level that the model sets and clears at one time, as an old
      // entry at the change time, never holds
      if (i + 1 < levels[p].size() && levels[p][i+1].at == levels[p][i].at) continue;
      if (levels[p][i].at > t && levels[p][i].level) hold = 1'b1;
    end
    return hold;
  endfunction

  function automatic void check_hold(int p);
    while (gates[p].hold_log.size() != 0) begin
      gate_change_t change;
      change = gates[p].hold_log.pop_front();
      levels[p].push_back('{at: change.at, level: change.hold});
    end
    if ((!step_window || (hold_after_step && !step_pending)) && cycle >= hold_quiet_until[p])
      hold_history[p].push_back('{at: master_ns, hold: mm_hold[p]});
    else hold_history[p].delete();
    while (hold_history[p].size() != 0 &&
           hold_history[p][0].at + hold_advance[p] + 9 <= master_ns) begin
      hold_sample_t sample;
      sample = hold_history[p].pop_front();
      hold_samples++;
      if (sample.hold != expected_hold(
              p, sample.at
          ) && sample.hold != expected_hold(
              p, sample.at - 3
          ) && sample.hold != expected_hold(
              p, sample.at + 3
          ) && !(hold_after_step && sample.at < last_step_ns + STEP_EARLY_NS &&
                 sample.hold == expected_hold(p, sample.at + 6))) begin
        hold_mismatches++;
        if (hold_mismatches <= 20)
          fail($sformatf(
               "port %0d: hold %0b at %0d, level %0b there and %0b at %0d",
               p,
               sample.hold,
               sample.at,
               level_of(
                   p, sample.at
               ),
               level_of(
                   p, sample.at + hold_advance[p]
               ),
               sample.at + hold_advance[p]
               ));
        if (hold_mismatches == 1)
          for (int i = 0; i < levels[p].size(); i++)
          if (levels[p][i].at > sample.at - 3000 && levels[p][i].at < sample.at + 3000)
            $display("  level %0b from %0d", levels[p][i].level, levels[p][i].at);
      end
    end
    // keep one level at or before the oldest sample still to check
    while (levels[p].size() > 1 && hold_history[p].size() != 0 &&
           levels[p][1].at <= hold_history[p][0].at - 10)
    void'(levels[p].pop_front());
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      longint next_ns;
      logic [32:0] sum;

      // outputs of this cycle against the model
      if (checks_on) begin
        for (int p = 0; p < N_LINE; p++) begin
          check_gates(p);
          check_hold(p);
          if (cycle % 16 == p) check_remain(p);
          if (dense_hold[p]) check_hold_exact(p);
        end
        if (!EXTERNAL && cycle % 64 == 40) check_runs();
      end

      // time of the next cycle
      sum = {1'b0, frac} + {1'b0, INCR_FRAC};
      frac = sum[31:0];
      next_ns = master_ns + 2 + longint'(sum[32]) + time_boost_ns;
      if (step_pending && next_ns >= step_at) begin
        longint stepped;
        stepped = next_ns + step_offset;
        epoch++;
        for (int p = 0; p < N_LINE; p++) gates[p].step(next_ns, stepped);
        next_ns = stepped;
        step_pending = 1'b0;
        last_step_ns = stepped;
        step_cycle = cycle;
        for (int p = 0; p < N_LINE; p++) begin
          levels[p].delete();
          levels[p].push_back('{at: stepped, level: gates[p].hold});
          gates[p].hold_log.delete();
        end
        step_quiet_until = stepped + 20_000;
      end else begin
        for (int p = 0; p < N_LINE; p++) gates[p].advance(next_ns);
      end
      master_ns = next_ns;
      cycle++;
      if (!step_pending && master_ns > step_quiet_until) step_window = 1'b0;
      if (cycle > WATCHDOG) $fatal(1, "%s: watchdog at cycle %0d", NAME, cycle);
      for (int p = 0; p < N_LINE; p++) begin
        // changes on several ports in one cycle raise one interrupt
        if (gates[p].changes != changes_seen[p]) change_cycles[cycle] = 1'b1;
        changes_seen[p] = gates[p].changes;
        if (gates[p].log.size() != log_size[p]) cache_dirty[p] = 1'b1;
        gates[p].log.delete();
        if (!checks_on) gates[p].hold_log.delete();
        log_size[p] = gates[p].log.size();
        if (EXTERNAL) status_next[p] = model_status(p);
      end
      drive_time();
    end
  end

  // BUFFER STAND-IN
  logic [127:0] cell_words[int unsigned];
  cell_t cell_link[int unsigned];
  int unsigned frame_cells[int unsigned][$];  // head cell to its cells
  int unsigned free_cells[$];

  function automatic bit read_slots_on();
    return 1'b1;
  endfunction

  function automatic void check_read();
    note_read(int'(rd_req_lane), int'(rd_req_cell));
  endfunction

  function automatic void take_release();
    if (!frame_cells.exists(rel.head)) begin
      fail($sformatf("release of unknown frame %0d", rel.head));
    end else begin
      for (int i = 0; i < frame_cells[rel.head].size(); i++)
      free_cells.push_back(frame_cells[rel.head][i]);
      frame_cells.delete(rel.head);
    end
  endfunction

  function automatic bit enqueue_now();
    return 1'b1;
  endfunction

`include "egr_store_stand_in.svh"

  // FRAME SOURCE
  logic [MAX_LINE-1:0][NUM_CLASSES-1:0] lane_preempt = '0;
  logic [MAX_LINE-1:0][NUM_CLASSES-1:0] traffic = '0;  // classes kept loaded
  int unsigned backlog = 2;
  int unsigned min_length = 60;
  int unsigned max_length = 1518;
  bit source_on = 1'b0;

  // One copy of a new frame to a port and class. Returns 0 when the buffer
  // is short of cells.
  function automatic int unsigned offer(int unsigned port, int unsigned tclass,
                                        int unsigned length);
    int unsigned count;
    int unsigned head;
    int unsigned id;
    copy_info_t info;
    copy_t copy;
    enqueue_t e;
    count = (length + 63) / 64;
    if (free_cells.size() < count || next_copy_id >= COPY_ID_LIMIT) return 0;
    id = next_copy_id++;
    for (int i = 0; i < count; i++) begin
      int unsigned cell_index;
      cell_index = free_cells.pop_front();
      if (i == 0) head = cell_index;
      else cell_link[frame_cells[head][i-1]] = cell_t'(cell_index);
      frame_cells[head].push_back(cell_index);
      for (int w = 0; w < 4; w++)
      cell_words[cell_index*4+w] = {$urandom, $urandom, $urandom, $urandom};
    end
    cell_link[frame_cells[head][count-1]] = cell_t'($urandom);
    copy = '0;
    copy.head = cell_t'(head);
    copy.edit.length = len_t'(length);
    copy.edit.rtag_seq = 16'(id);
    copy.edit.vid = vid_t'(id >> 16);
    copy.edit.vlan_op = VLAN_KEEP;
    copy.wire_length = len_t'(length);
    copy.ingress_ts.ns = 30'(id);
    copy.stream_valid = 1'b1;
    copy.stream = stream_t'(id);
    info.port = port;
    info.tclass = tclass;
    info.preempt = lane_preempt[port][tclass];
    info.length = length;
    info.wire_length = length;
    info.copy = copy;
    info.state = COPY_QUEUED;
    info.late_returns = 0;
    info.forced_late = 0;
    info.preempt_mode = 1'b0;
    info.behind = 1'b0;
    info.enqueued_ns = master_ns;
    info.latest = '0;
    info.latest_ns = NEVER;
    info.lane_ns = 0;
    info.returned_ns = -NEVER;
    info.start_ns = 0;
    info.end_ns = 0;
    info.force_late = 0;
    info.selected = 1'b0;
    info.fragments = 0;
    info.offered_cycle = cycle;
    info.dropped_cycle = -1;
    copies[id] = info;
    note_offer(id, head);
    order[port][tclass].push_back(id);
    outstanding++;
    e.port   = port_t'(port);
    e.tclass = class_t'(tclass);
    e.copy   = copy;
    enq_pending.push_back(e);
    return id;
  endfunction

  function automatic int unsigned random_length();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 40)
      return $urandom_range(
          min_length, (min_length + 200 < max_length) ? min_length + 200 : max_length
      );
    return $urandom_range(min_length, max_length);
  endfunction

  // Every loaded class keeps a few copies queued, so the scheduler decides
  // on a copy of random length whenever a gate nears its close.
  always @(posedge clk) begin
    if (rst_n && source_on && enq_pending.size() < 4) begin
      for (int p = 0; p < N_LINE; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (traffic[p][c] && order[p][c].size() < backlog && $urandom_range(0, 7) == 0)
            void'(offer(p, c, random_length()));
        end
      end
    end
  end

  // STATISTICS EVENTS
  bit sev_ready = 1'b1;  // the statistics input takes events
  longint sev_held_cycle = -1;  // last cycle in which it did not

  always @(posedge clk) if (!sev_ready) sev_held_cycle = cycle;

  always @(posedge clk) begin
    if (rst_n && sev_valid && sev_ready) begin
      int unsigned id;
      id = sev.ingress_ts.ns;
      if (id == trace_id)
        $display("copy %0d: event %s %s at %0d", id, sev.kind.name(), sev.reason.name(), master_ns);
      if (!copies.exists(id)) begin
        fail($sformatf("event for unknown copy %0d", id));
      end else if (sev.kind == STAT_SENT) begin
        if (copies[id].state != COPY_SENT)
          fail($sformatf("copy %0d: sent event in state %s", id, copies[id].state.name()));
        copies[id].state = COPY_DONE;
        outstanding--;
      end else if (sev.kind == STAT_EGRESS_DROP) begin
        if (sev.reason == DROP_TOO_LONG) begin
          too_long_count++;
          too_long_of[copies[id].port]++;
          copies[id].dropped_cycle = cycle;
          // Older copies of the queue still waiting here have been selected,
          // although their read may not have started yet.
          foreach (order[copies[id].port][copies[id].tclass][i]) begin
            int unsigned older;
            older = order[copies[id].port][copies[id].tclass][i];
            if (older == id) break;
            if (copies[older].state == COPY_QUEUED) copies[older].selected = 1'b1;
          end
          judge_drop(id);
        end else begin
          fail($sformatf("copy %0d: drop reason %s", id, sev.reason.name()));
        end
        if (copies[id].state == COPY_SENT)
          fail($sformatf("copy %0d dropped after it was sent", id));
        leave_order(id);
        copies[id].state = COPY_DONE;
        outstanding--;
      end
    end
  end

  // REGISTER ACCESS
  task automatic egress_read(logic [15:0] addr, output logic [31:0] data);
    logic error;
    reg_read(addr, data, error);
    if (error) fail($sformatf("register read %h refused", addr));
  endtask

  task automatic set_lanes(int unsigned port, logic [7:0] map);
    reg_write(16'(4 * port), 32'(map));
    lane_preempt[port] = map;
  endtask

  // GATE PROGRAMMING
  // Access to the gate registers of a port. Returns the time that the DUT
  // saw in the cycle of the answer, when it takes the access.
  task automatic gate_access(int unsigned port, logic [7:0] offset, bit write, logic [31:0] data,
                             output logic [31:0] rdata, output longint taken_ns,
                             input bit expect_error = 1'b0);
    @(posedge clk);
    gate_reg_req <= '{
        valid: 1'b1,
        write: write,
        addr: 16'(port * 256 + offset),
        wdata: data,
        wstrb: 4'hf
    };
    if (write && offset == 8'h24) begin
      change_write_cycle[port] = cycle;
      change_write_ns[port] = master_ns;
    end
    do @(negedge clk); while (!gate_reg_rsp.ready);
    if (write && offset == 8'h24) begin
      change_taken_ns[port] = master_ns;
      change_taken_cycle[port] = cycle;
    end
    taken_ns = dut_ns;
    rdata = gate_reg_rsp.rdata;
    if (gate_reg_rsp.error != expect_error)
      fail($sformatf(
           "gate register %0d:%h %s: error %0b",
           port,
           offset,
           write ? "write" : "read",
           gate_reg_rsp.error
           ));
    @(posedge clk);
    gate_reg_req <= '0;
  endtask

  task automatic gate_write(int unsigned port, logic [7:0] offset, logic [31:0] data,
                            output longint taken_ns);
    logic [31:0] unused;
    gate_access(port, offset, 1'b1, data, unused, taken_ns);
  endtask

  task automatic gate_read(int unsigned port, logic [7:0] offset, output logic [31:0] data);
    longint unused;
    gate_access(port, offset, 1'b0, '0, data, unused);
  endtask

  task automatic table_command(tbl_op_e op, logic [15:0] index, logic [TBL_DATA_W-1:0] data,
                               output tbl_rsp_t response);
    @(posedge clk);
    tbl_req <= '{valid: 1'b1, table_id: TBL_GATE_LIST, op: op, index: index, data: data};
    @(posedge clk);
    tbl_req <= '0;
    do @(negedge clk); while (!tbl_rsp.done);
    response = tbl_rsp;
  endtask

  task automatic write_entry(int unsigned port, int unsigned index, gate_entry_t entry);
    tbl_rsp_t response;
    logic [TBL_DATA_W-1:0] data;
    data = '0;
    data[31:0] = entry.interval;
    data[39:32] = entry.states;
    data[41:40] = entry.op;
    table_command(TBL_OP_WRITE, 16'(port * 512 + index), data, response);
    if (response.status != TBL_OK)
      fail($sformatf("gate list write %0d:%0d: status %s", port, index, response.status.name()));
  endtask

  task automatic write_time(int unsigned port, logic [7:0] offset, longint t);
    longint unused;
    gate_write(port, offset, 32'(t % NS_PER_S), unused);
    gate_write(port, offset + 4, 32'((t / NS_PER_S) & 64'hffff_ffff), unused);
    gate_write(port, offset + 8, 32'((t / NS_PER_S) >> 32), unused);
  endtask

  task automatic set_hold_advance(int unsigned port, longint advance);
    longint unused;
    // samples taken under the old advance are not checked against the new one
    hold_advance[port] = advance;
    hold_history[port].delete();
    hold_quiet_until[port] = cycle + 1_000_000;
    if (!EXTERNAL) gate_write(port, 8'h20, 32'(advance), unused);
    hold_quiet_until[port] = cycle + 8;
  endtask

  // ADMIT of the port: the addFragSize that the link model cuts with
  task automatic set_admit(int unsigned port, gate_config_t list);
    reg_write(16'h0A40 + 16'(4 * port), 32'(frag_k[port]));
  endtask

  // The list goes to the admin registers and table of the DUT and to the
  // model, and a change is requested when asked. With the testbench driving
  // the gate status the model alone takes it.
  task automatic program_list(int unsigned port, gate_config_t list, bit change,
                              bit wait_pending = 1'b1);
    longint taken;
    if (wait_pending) while (gates[port].pending) @(posedge clk);
    if (EXTERNAL) begin
      gates[port].admin = list;
      if (!gates[port].enabled) gates[port].enable(1'b1, master_ns);
      taken = master_ns;
    end else begin
      for (int unsigned i = 0; i < list.length; i++) write_entry(port, i, list.entries[i]);
      gate_write(port, 8'h08, 32'(list.length), taken);
      write_time(port, 8'h0C, list.base);
      gate_write(port, 8'h18, 32'(list.cycle), taken);
      gate_write(port, 8'h1C, 32'(list.extension), taken);
      gate_write(port, 8'h04, 32'(list.gate_states), taken);
      gates[port].set_admin_gates(list.gate_states, taken);
      if (!gates[port].enabled) begin
        gate_write(port, 8'h00, 32'h1, taken);
        gates[port].enable(1'b1, taken);
      end
      if (change) begin
        while (step_pending) @(posedge clk);
        gate_write(port, 8'h24, 32'h1, taken);
      end
    end
    cache_dirty[port] = 1'b1;
    if (change) begin
      gates[port].admin = list;
      if (!EXTERNAL) set_admit(port, list);
      if (gates[port].request_change(taken)) begin
        cache_dirty[port] = 1'b1;
        last_request_cycle[port] = cycle;
        $display("%s: port %0d list change requested at %0d for %0d, cycle %0d, %0d entries", NAME,
                 port, taken, gates[port].change_time, list.cycle, list.length);
        if (!EXTERNAL) begin
          logic [31:0] value;
          logic [31:0] seconds_low;
          longint change_time;
          repeat (310) @(posedge clk);
          gate_read(port, 8'h2C, value);
          change_time = longint'(value[29:0]);
          gate_read(port, 8'h30, seconds_low);
          gate_read(port, 8'h34, value);
          change_time += longint'({value[15:0], seconds_low}) * NS_PER_S;
          if (change_time != gates[port].change_time)
            fail($sformatf(
                 "port %0d: change time %0d, model %0d", port, change_time, gates[port].change_time
                 ));
        end
      end else begin
        $display("%s: port %0d list change at %0d refused", NAME, port, taken);
        last_request_cycle[port] = cycle;
        // a list refused for its entries is refused at the acceptance
        if (!EXTERNAL) repeat (320) @(posedge clk);
      end
    end
  endtask

  task automatic wait_ns(longint duration);
    longint finish;
    finish = master_ns + duration;
    while (master_ns < finish) @(posedge clk);
  endtask

  // Short lists whose first entry opens every class, so that every queue
  // drains, and the wait for it
  task automatic drain_open(longint limit);
    source_on = 1'b0;
    for (int p = 0; p < N_LINE; p++) begin
      gate_config_t list;
      list = list_for(p, 40_000, 4, 2_000);
      list.entries[0].states = '1;
      program_list(p, list, 1'b1);
    end
    wait_drained(limit);
  endtask

  task automatic wait_drained(longint limit);
    longint start;
    source_on = 1'b0;
    start = cycle;
    while ((outstanding != 0 || enq_pending.size() != 0) && (cycle - start < limit)) begin
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
  endtask

  function automatic gate_config_t list_for(int unsigned port, longint cycle_ns,
                                            int unsigned length, longint min_interval);
    gate_config_t list;
    list = random_list(cycle_ns, length, min_interval, ($urandom_range(0, 4) == 0));
    list.base = master_ns - longint'($urandom) % (5 * cycle_ns);
    if (list.base < 0) list.base = 0;
    return list;
  endfunction

  // SCENARIOS
  function automatic gate_config_t random_config(int unsigned port, longint cycle_ns,
                                                 int unsigned length);
    gate_config_t list;
    longint shortest;
    shortest = cycle_ns / longint'(2 * length);
    if (shortest > 3000) shortest = 3000;
    if (shortest < 40) shortest = 40;
    list = list_for(port, cycle_ns, length, shortest);
    if ($urandom_range(0, 2) == 0) list.extension = longint'($urandom) % (cycle_ns / 2);
    if ($urandom_range(0, 2) == 0) list.base = master_ns + longint'($urandom_range(5_000, 80_000));
    return list;
  endfunction

  // Changes that must be refused and counted: a second request while one is
  // pending, an empty list, an extension as long as the cycle and an entry
  // shorter than 32 ns.
  task automatic refused_changes(int unsigned port);
    gate_config_t list;
    list = random_config(port, 50_000, 4);
    list.base = master_ns + 200_000;
    program_list(port, list, 1'b1);
    program_list(port, random_config(port, 30_000, 3), 1'b1, 1'b0);
    while (gates[port].pending) @(posedge clk);
    list = random_config(port, 50_000, 4);
    list.length = 0;
    program_list(port, list, 1'b1);
    list = random_config(port, 50_000, 4);
    list.extension = list.cycle;
    program_list(port, list, 1'b1);
    list = random_config(port, 50_000, 4);
    list.entries[1].interval = 20;
    program_list(port, list, 1'b1);
  endtask

  // A list with a cycle of one second in four entries, reached by steps
  // to just before its entry starts.
  task automatic second_cycle(int unsigned port);
    gate_config_t list;
    list = two_entry_list(master_ns + 20_000, 8'hf0, 250_000_000, 8'h0f, 250_000_000);
    list.length = 4;
    list.cycle = NS_PER_S;
    list.entries[2] = '{states: 8'h3c, interval: 32'd300_000_000, op: GATE_OP_HOLD};
    list.entries[3] = '{states: 8'hc3, interval: 32'd200_000_000, op: GATE_OP_RELEASE};
    program_list(port, list, 1'b1);
    while (gates[port].pending) @(posedge clk);
    for (int k = 0; k < 4; k++) begin
      longint target;
      wait_ns(20_000);
      // a little before the next entry of the list
      target = gates[port].entry_end;
      if (target == NEVER || target > gates[port].next_start) target = gates[port].next_start;
      step_time(target - master_ns - STEP_LEAD - longint'($urandom_range(2_000, 30_000)));
    end
    wait_ns(20_000);
    program_list(port, random_config(port, 50_000, 6), 1'b1);
  endtask

  task automatic random_run();
    // +rules_only runs the directed cases alone
    if ($test$plusargs("rules_only")) begin
      rule_cases();
      return;
    end
    for (int p = 0; p < N_LINE; p++) begin
      traffic[p] = '1;
      set_lanes(p, (p % 2 == 0) ? 8'h0f : 8'h00);
      preempt_active[p] = (p % 2 == 0);
      set_hold_advance(p, longint'($urandom_range(0, 800)));
      program_list(p, random_config(
                   p, longint'($urandom_range(20_000, 120_000)), $urandom_range(2, 16)), 1'b1);
    end
    refused_changes(0);
    source_on = 1'b1;
    for (int round = 0; round < 14; round++) begin
      int unsigned p;
      p = $urandom_range(0, N_LINE - 1);
      wait_ns(longint'($urandom_range(60_000, 150_000)));
      case (round)
        1, 9: step_time(-longint'($urandom_range(1000, 50_000)));
        3, 11: step_time(longint'($urandom_range(1000, 900_000)));
        4: begin
          preempt_active[p]  = !preempt_active[p];
          preempt_toggled[p] = 1'b1;
        end
        5: second_cycle(p);
        6: step_time(-NS_PER_S);
        7: step_time(1_700_000_000 * NS_PER_S);
        8:
        program_list(N_LINE - 1, random_config(N_LINE - 1, 100_000, $urandom_range(200, 256)),
                     1'b1);
        12: step_time(-NS_PER_S - longint'($urandom_range(0, 999_999)));
        default:
        program_list(p, random_config(
                     p, longint'($urandom_range(3_000, 150_000)), $urandom_range(1, 40)), 1'b1);
      endcase
    end
    drain_open(1_000_000);
    rule_cases();
  endtask

  // DIRECTED LISTS
  function automatic gate_config_t two_entry_list(longint base, logic [7:0] first_states,
                                                  longint first_ns, logic [7:0] second_states,
                                                  longint second_ns);
    gate_config_t list;
    list.base = base;
    list.cycle = first_ns + second_ns;
    list.extension = 0;
    list.length = 2;
    list.gate_states = '1;
    for (int unsigned i = 0; i < LIST_SIZE; i++) list.entries[i] = '0;
    list.entries[0] = '{states: first_states, interval: 32'(first_ns), op: GATE_OP_SET};
    list.entries[1] = '{states: second_states, interval: 32'(second_ns), op: GATE_OP_SET};
    return list;
  endfunction

  // Offers a copy to a class at a random lead before each of its closes.
  task automatic offer_near_closes(int unsigned port, int unsigned tclass, longint lead_min,
                                   longint lead_max, int unsigned length_min,
                                   int unsigned length_max, longint duration);
    longint finish;
    finish = master_ns + duration;
    while (master_ns < finish) begin
      longint close;
      longint lead;
      close = gates[port].next_close(tclass, master_ns, 64'd5_000_000);
      if (close == NEVER || close == master_ns) begin
        wait_ns(500);
        continue;
      end
      lead = lead_min + longint'($urandom) % (lead_max - lead_min + 1);
      while (master_ns < close - lead) @(posedge clk);
      void'(offer(port, tclass, $urandom_range(length_min, length_max)));
      while (master_ns <= close + 10) @(posedge clk);
    end
  endtask

  // DR-3: express frames offered just before their close behind preemptable
  // frames too short to fragment, with preemption on and then off.
  task automatic dr3_run();
    set_lanes(0, 8'h0f);
    for (int half = 0; half < 2; half++) begin
      preempt_active[0] = (half == 0);
      program_list(0, two_entry_list(master_ns - 7_000, 8'hff, 24_000, 8'h0f, 16_000), 1'b1);
      fork
        offer_near_closes(0, 7, 0, 8_000, 60, 64, 800_000);
        offer_near_closes(0, 6, 500, 14_000, 60, 1518, 800_000);
        begin
          longint finish;
          finish = master_ns + 800_000;
          while (master_ns < finish) begin
            if (order[0][0].size() < 2)
              void'(offer(0, 0, $urandom_range(0, 1) ? 123 : $urandom_range(60, 300)));
            if (order[0][1].size() < 1) void'(offer(0, 1, $urandom_range(60, 1518)));
            wait_ns(200);
          end
        end
      join
      wait_drained(800_000);
    end
    if (express_late != 0) fail($sformatf("%0d express copies went late", express_late));
  endtask

  // DR-4: changes at Tc to a list whose first entry closes class 0, which
  // the old list keeps open across Tc, with long class 0 frames offered just
  // before Tc.
  task automatic dr4_run();
    set_lanes(0, 8'h00);
    traffic[0] = 8'b0000_0010;
    program_list(0, two_entry_list(master_ns, 8'hff, 30_000, 8'h03, 20_000), 1'b1);
    source_on = 1'b1;
    for (int change = 0; change < 12; change++) begin
      longint change_at;
      gate_config_t list;
      wait_ns(longint'($urandom_range(20_000, 60_000)));
      change_at = master_ns + 40_000 + longint'($urandom_range(0, 20_000));
      if (change % 2 == 0) list = two_entry_list(change_at, 8'hfe, 15_000, 8'hff, 35_000);
      else list = two_entry_list(change_at, 8'hff, 30_000, 8'h03, 20_000);
      program_list(0, list, 1'b1);
      // long frames just before Tc, in the old list's open class 0
      while (master_ns < change_at - 16_000) @(posedge clk);
      for (int k = 0; k < 3; k++) begin
        void'(offer(0, 0, $urandom_range(1200, 1518)));
        wait_ns(longint'($urandom_range(1_000, 4_000)));
      end
      while (master_ns < change_at + 1000) @(posedge clk);
    end
    wait_drained(1_000_000);
  endtask

  // DR-10: every express lane loaded, frames offered near every close
  task automatic dr10_run();
    int unsigned late_before_drain;
    for (int p = 0; p < N_LINE; p++) begin
      set_lanes(p, 8'h00);
      traffic[p] = 8'h0f;
      program_list(
          p, list_for(
          p, (p < N_GMII) ? 50_000 : 12_000, $urandom_range(2, 8), (p < N_GMII) ? 3_000 : 600),
          1'b1);
    end
    source_on = 1'b1;
    fork
      for (int p = 0; p < N_LINE; p++) begin
        fork
          automatic int unsigned port = p;
          offer_near_closes(port, 4 + port % 4, 0, (port < N_GMII) ? 13_000 : 1_300, 60, 1518,
                            600_000);
        join_none
      end
      wait_ns(600_000);
    join
    wait fork;
    // The drain installs new lists, and MAC tx returns the express copies
    // selected before their acceptance late, as it must.
    late_before_drain = express_late;
    drain_open(1_000_000);
    if (late_before_drain != 0) begin
      fail($sformatf("%0d express copies went late", late_before_drain));
    end
  endtask

  // SR-1: copies returned late by the MAC, forced and real, come back in
  // order; preemptable copies are selected behind express ones near closes.
  task automatic sr1_run();
    for (int p = 0; p < N_LINE; p++) begin
      set_lanes(p, 8'h0f);
      preempt_active[p] = 1'b1;
      traffic[p] = 8'hff;
      program_list(
          p, list_for(
          p, (p < N_GMII) ? 80_000 : 15_000, $urandom_range(2, 10), (p < N_GMII) ? 4_000 : 800),
          1'b1);
    end
    force_late_percent = 15;
    backlog = 3;
    source_on = 1'b1;
    wait_ns(1_000_000);
    force_late_percent = 0;
    drain_open(1_500_000);
    if (forced_late_count == 0 || late_count == 0) fail("no late copy in the run");
  endtask

  // 1,000 gate cycles on every port with traffic in every class,
  // preemption active and a change halfway that closes class 2, which the
  // old list keeps open across the change, with long class 2 frames offered
  // just before it.
  task automatic long_run();
    localparam longint CYCLE_NS = 10_000;
    longint change_at;
    max_length = 500;
    for (int p = 0; p < N_LINE; p++) begin
      gate_config_t list;
      set_lanes(p, 8'h0f);
      preempt_active[p] = 1'b1;
      traffic[p] = 8'hff;
      list = list_for(p, CYCLE_NS, $urandom_range(3, 12), 300);
      for (int unsigned i = 0; i < list.length; i++) list.entries[i].states[2] = 1'b1;
      program_list(p, list, 1'b1);
    end
    source_on = 1'b1;
    wait_ns(500 * CYCLE_NS);
    change_at = master_ns + 20 * CYCLE_NS;
    for (int p = 0; p < N_LINE; p++) begin
      gate_config_t list;
      list = list_for(p, CYCLE_NS, $urandom_range(3, 12), 300);
      list.base = change_at;
      list.entries[0].states[2] = 1'b0;
      list.entries[1].states[2] = 1'b1;
      program_list(p, list, 1'b1, 1'b0);
    end
    while (master_ns < change_at - 6_000) @(posedge clk);
    for (int p = 0; p < N_LINE; p++) begin
      void'(offer(p, 2, $urandom_range(400, 500)));
      void'(offer(p, 6, $urandom_range(400, 500)));
    end
    wait_ns(480 * CYCLE_NS);
    drain_open(1_500_000);
  endtask

  `include "sched_cases.svh"
  `include "sched_rules.svh"
  `include "sched_closing.svh"

  // REPORT
  int unsigned irq_count = 0;
  always @(posedge clk) if (rst_n && irq_gate_change) irq_count++;

  task automatic check_registers();
    if (EXTERNAL) return;
    for (int p = 0; p < N_LINE; p++) begin
      logic [31:0] value;
      gate_read(p, 8'h38, value);
      if (value != gates[p].errors)
        fail($sformatf("port %0d: CONFIG_CHANGE_ERROR %0d, model %0d", p, value, gates[p].errors));
      gate_read(p, 8'h28, value);
      if (value[0] != gates[p].pending || value[1] != gates[p].running)
        fail($sformatf(
             "port %0d: GATE_STATUS %h, model pending %0b running %0b",
             p,
             value,
             gates[p].pending,
             gates[p].running
             ));
      gate_read(p, 8'h40, value);
      if (value[7:0] != gates[p].gates)
        fail($sformatf("port %0d: OPER_GATE_STATES %h, model %b", p, value, gates[p].gates));
      gate_read(p, 8'h54, value);
      if (gates[p].running && value != 32'(gates[p].oper.cycle))
        fail($sformatf("port %0d: OPER_CYCLE_TIME %0d, model %0d", p, value, gates[p].oper.cycle));
    end
    for (int p = 0; p < N_LINE; p++) begin
      logic [31:0] value;
      egress_read(16'h0A80 + 16'(4 * p), value);
      if (value != late_returns_of[p])
        fail($sformatf("port %0d: LATE %0d, copies returned late %0d", p, value, late_returns_of[p]
             ));
      egress_read(16'h0AC0 + 16'(4 * p), value);
      if (value != too_long_of[p])
        fail($sformatf("port %0d: TOO_LONG %0d, drops seen %0d", p, value, too_long_of[p]));
    end
    if (irq_count != change_cycles.num())
      fail($sformatf("%0d change interrupts, changes in %0d cycles", irq_count, change_cycles.num()
           ));
  endtask



  task automatic report();
    foreach (copies[id]) begin
      if (copies[id].state != COPY_DONE)
        fail($sformatf(
             "copy %0d of port %0d class %0d (%0d bytes, lane %0d, needs %0d ns, %0d ns to spare) never finished (%s, %0d late returns)",
             id,
             copies[id].port,
             copies[id].tclass,
             copies[id].wire_length,
             copies[id].preempt,
             admission_ns(
                 copies[id].port,
                 copies[id].wire_length,
                 copies[id].preempt,
                 preempt_active[copies[id].port]
             ),
             copy_slack(id, 1'b1),
             copies[id].state.name(),
             copies[id].late_returns
             ));
    end
    $display("%s: %0d copies, %0d sent, %0d late, %0d forced late, %0d too long, %0d late express",
             NAME, copies.size(), sent_count, late_count, forced_late_count, too_long_count,
             express_late);
    $display("%s: %0d too-long drops judged, %0d near a change or step not judged, %0d head checks",
             NAME, drops_judged, drops_unjudged, heads_checked);
    $display("%s: %0d end checks, %0d latest start checks, smallest margin to a close %0.1f ns",
             NAME, end_checks, latest_checks, worst_end_margin);
    $display("%s: %0d cycles, time %0d ns", NAME, cycle, master_ns);
    $display(
        "%s: %0d gate changes seen, worst gate change error %0d cycles (%0d changes just after a step not counted)",
        NAME, gate_changes_seen, worst_gate_error, after_step_offsets);
    foreach (gate_offsets[k])
      $display("%s: gate changes %0d cycles from the model: %0d", NAME, k, gate_offsets[k]);
    $display("%s: %0d hold samples checked, %0d run figure checks", NAME, hold_samples, run_checks);
    $display("%s: %0d remain checks, %0d more than 1 us below the next close", NAME, remain_checks,
             conservative_remain);
  endtask

  initial begin
    reg_req = '0;
    gate_reg_req = '0;
    tbl_req = '0;
    gate_status = '0;
    for (int p = 0; p < N_LINE; p++) begin
      gates[p] = new();
      hold_advance[p] = 0;
      last_request_cycle[p] = -100_000;
      late_returns_of[p] = 0;
      too_long_of[p] = 0;
      frag_k[p] = 0;
      pause_until[p] = 0;
      service_exact[p] = 1'b0;
      windows_changed[p] = 0;
      window_valid[p] = 1'b0;
      preempt_toggled[p] = 1'b0;
      for (int c = 0; c < NUM_CLASSES; c++) in_flight[p][c] = 0;
      byte_ns[p] = (p < N_GMII) ? 8.0 : 0.8;
      cache_dirty[p] = 1'b1;
      log_size[p] = 0;
      changes_seen[p] = 0;
    end
    for (int c = 1; c < N_CELLS; c++) free_cells.push_back(c);
    void'($value$plusargs("trace=%d", trace_id));
    void'($value$plusargs("trace_port=%d", trace_port));
    master_ns = 1_000_000_000;
    drive_time();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (!init_done) @(posedge clk);
    checks_on = 1'b1;

    case (SCENARIO)
      SCENARIO_RANDOM: random_run();
      SCENARIO_DR3: dr3_run();
      SCENARIO_DR4: dr4_run();
      SCENARIO_DR10: dr10_run();
      SCENARIO_SR1: sr1_run();
      SCENARIO_RUN: long_run();
      SCENARIO_WINDOWS: windows_run();
      SCENARIO_CHANGE: change_run();
      SCENARIO_CLOSING: closing_run();
      SCENARIO_HELD_DROP: held_drop_run();
      SCENARIO_HOLD_ACCEPT: hold_accept_run();
      SCENARIO_HOLD_STEP: hold_step_run();
      SCENARIO_HOLD_STEP_CHANGE: hold_step_change_run();
      SCENARIO_HOLD_ACCEPT_EXTENSION: hold_extension_run();
      default: fail("unknown scenario");
    endcase

    check_registers();
    // express load in the other runs may delay a preemptable copy past its
    // latest start in cycle after cycle
    if (SCENARIO == SCENARIO_WINDOWS) check_late_loops();
    report();
    if (errors == 0) $display("PASS %s", NAME);
    else $error("%s: %0d errors", NAME, errors);
    $finish;
  end

endmodule
