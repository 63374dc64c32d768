// MAC hold of a 1G port across a forward time step, with and without a gate change pending.

if (1) begin : tb_top_hold_step_pending
  `include "tb_gate_lists.svh"

  localparam int PORT = 1;
  localparam int PROBE_FROM = 8;  // 10G source of the frame cut by each hold
  localparam int PROBE_BYTES = 600;
  localparam logic [7:0] GATE_HOLD_ADVANCE = 8'h20;
  localparam logic [11:0] REG_EGR_PATH = 12'hA00;
  localparam logic [11:0] REG_EGR_ADMIT = 12'hA40;
  localparam logic [11:0] REG_EGR_TOO_LONG = 12'hAC0;

  // The reset preemptable path bound (3,342 ns) is longer than the free
  // window of the list (3,094 ns) and would drop every probe as too long.
  // The port carries one frame at a time, so 200 ns is ample.
  localparam logic [31:0] PROBE_PATH = 32'h00C8_032F;
  localparam longint HOLD_ADVANCE_NS = 400;
  localparam int ACCEPT_CYCLES = 300;
  localparam int STEP_CASES = 4;  // next cycle, two and three cycles on, or onto Tc
  localparam int TC_CASE = 3;

  // A packet that starts on the pins 100 ns or more after the rise of the
  // hold was started by the framer after the hold had reached it.
  localparam longint HOLD_REACH_NS = 100;

  // The step command is written this far into the hold entry, and the new
  // time lands LANDING_LO_NS to LANDING_HI_NS ahead of a later hold entry
  localparam longint COMMAND_INTO_HOLD_NS = 400;
  localparam longint LANDING_LO_NS = 147;
  localparam longint LANDING_HI_NS = 295;
  localparam longint LANDING_TOLERANCE_NS = 12;

  // LIST
  // Three entries, every class open: hold, release, then a plain entry that
  // keeps the hold level clear until the cycle wraps
  localparam int N_ENTRIES = 3;
  localparam longint INTERVAL_NS[N_ENTRIES] = '{3_000, 500, 3_000};
  localparam longint CYCLE_NS = 6_500;
  localparam longint RELEASE_OFFSET_NS = 3_000;

  longint origin_ns;

  function automatic longint cycle_start(longint k);
    return origin_ns + k * CYCLE_NS;
  endfunction

  function automatic longint cycle_of(longint t_ns);
    return (t_ns - origin_ns) / CYCLE_NS;
  endfunction

  // The hold level is set in the first 3,000 ns of every cycle, and the
  // hold rises HOLD_ADVANCE ahead of that. The same list follows a change
  // on the same origin, so the rule holds on both sides of Tc.
  function automatic bit hold_in_effect(longint t_ns);
    longint k;
    if (t_ns < origin_ns) return 1'b0;
    k = cycle_of(t_ns);
    return t_ns < cycle_start(k) + RELEASE_OFFSET_NS ||
        t_ns >= cycle_start(k + 1) - HOLD_ADVANCE_NS + HOLD_REACH_NS;
  endfunction

  task automatic write_list(longint base_ns);
    int index;
    for (int i = 0; i < N_ENTRIES; i++) begin
      entry_t data = '0;
      data[31:0] = 32'(INTERVAL_NS[i]);
      data[39:32] = 8'hFF;
      data[41:40] = i == 0 ? mtn_pkg::GATE_OP_HOLD :
                    i == 1 ? mtn_pkg::GATE_OP_RELEASE : mtn_pkg::GATE_OP_SET;
      u_h.table_expect_ok(TABLE_GATE_LIST, OP_WRITE, (PORT << 9) | i, data, index);
    end
    u_h.reg_write(gate_reg(PORT, GATE_ADMIN_LENGTH), 32'(N_ENTRIES));
    u_h.reg_write(gate_reg(PORT, GATE_ADMIN_CYCLE), 32'(CYCLE_NS));
    u_h.reg_write(gate_reg(PORT, GATE_ADMIN_EXTENSION), 32'd0);
    write_time(PORT, GATE_ADMIN_BASE_NS, base_ns);
  endtask

  // WIRE CHECK
  // Start of every preemptable packet (SMD-S or SMD-C) on the port, at the
  // edge at which the partner samples its first preamble byte
  int preemptable_starts;
  int starts_in_hold;
  longint continuation_ns[$];

  task automatic watch_starts();
    bytes_t head;
    longint start_ns = -1;
    forever begin
      @(posedge u_h.gmii_tx_clk);
      if (u_h.gmii_tx_en[PORT] !== 1'b1) begin
        head.delete();
        continue;
      end
      if (head.size() == 0) start_ns = now_ns();
      if (head.size() < 8) begin
        head.push_back(u_h.gmii_txd[PORT]);
        // The frag count octet of a continuation takes the values of SMD-S
        if (head.size() == 8 && smd_index(head[6], SMD_C) >= 0) check_start(start_ns, 1'b1);
        else if (head.size() == 8 && is_smd_s(head[7])) check_start(start_ns, 1'b0);
      end
    end
  endtask

  function automatic void check_start(longint start_ns, bit continuation);
    preemptable_starts++;
    if (continuation) continuation_ns.push_back(start_ns);
    if (!hold_in_effect(start_ns)) return;
    starts_in_hold++;
    u_h.fail($sformatf(
             "port %0d: %s mPacket started at %0d ns, %0d ns into gate cycle %0d, while the hold is in effect (set from %0d ns before each cycle start to %0d ns after it)",
             PORT, continuation ? "SMD-C" : "SMD-S", start_ns,
             start_ns - cycle_start(cycle_of(start_ns)), cycle_of(start_ns), HOLD_ADVANCE_NS,
             RELEASE_OFFSET_NS));
  endfunction

  // HELPERS
  task automatic send_probe();
    u_h.send(PROBE_FROM, make_frame(u_h.station(PORT, 8'h71), u_h.station(PROBE_FROM),
                                    PROBE_BYTES, u_h.new_id()));
  endtask

  // One step from COMMAND_INTO_HOLD_NS into the hold entry of cycle k onto
  // landing_ns ahead of the hold entry of cycle k + ahead. The probe is sent
  // in the cycle before, so that the hold of cycle k cuts it and its
  // continuation waits across the step. TX_MM_HOLDS is read after the rise
  // and in the middle of the later hold entry.
  task automatic step_across(string name, longint k, longint ahead, longint landing_ns);
    longint hold_ns = cycle_start(k + ahead);
    longint command_ns = cycle_start(k) + COMMAND_INTO_HOLD_NS;
    longint offset_ns = hold_ns - landing_ns - (command_ns + TIME_STEP_LEAD_NS);
    longint command_cycle;
    longint edge_cycle;
    longint landed_ns;
    longint holds_before;
    longint holds_after;
    int waited = 0;
    logic [31:0] status;

    u_h.wait_until_ns(cycle_start(k) - 3_400);
    send_probe();

    u_h.wait_until_ns(cycle_start(k) + 50);
    u_h.merge_holds(PORT, holds_before);
    do u_h.reg_read(TIME_BASE + REG_TIME_STATUS, status); while (status[0]);
    u_h.reg_write(TIME_BASE + REG_TIME_STEP_NS, 32'(offset_ns));
    u_h.reg_write(TIME_BASE + REG_TIME_STEP_SEC_LO, 32'd0);
    u_h.reg_write(TIME_BASE + REG_TIME_STEP_SEC_HI, 32'd0);
    if (now_ns() > command_ns - 10)
      u_h.fail($sformatf("%s: the step setup ran past the command time %0d ns", name,
                         command_ns));

    // The write is taken about 8 ns after it is issued. The command cycle
    // is counted as in the harness's own step task.
    u_h.wait_until_ns(command_ns - 8);
    u_h.reg_write(TIME_BASE + REG_TIME_COMMAND, 32'd2);
    command_cycle = core_cycles - 2;
    edge_cycle = u_h.ptp.edge_at(command_cycle, u_h.ptp.ns_at(command_cycle) + TIME_STEP_LEAD_NS);
    u_h.ptp.step(edge_cycle, offset_ns);
    landed_ns = u_h.ptp.ns_at(edge_cycle);
    $display("%s: STEP_NS %0d written %0d ns into the hold entry of cycle %0d, edge at cycle %0d lands %0d ns ahead of the hold entry of cycle %0d",
             name, offset_ns, u_h.ptp.ns_at(command_cycle) - cycle_start(k), k, edge_cycle,
             hold_ns - landed_ns, k + ahead);
    if (landed_ns < hold_ns - landing_ns - LANDING_TOLERANCE_NS ||
        landed_ns > hold_ns - landing_ns + LANDING_TOLERANCE_NS)
      u_h.fail($sformatf("%s: the step landed at %0d ns, not %0d ns ahead of %0d ns", name,
                         landed_ns, landing_ns, hold_ns));

    while (core_cycles <= edge_cycle + 1) @(posedge u_h.clk);
    u_h.wait_until_ns(hold_ns + RELEASE_OFFSET_NS / 2);
    u_h.merge_holds(PORT, holds_after);
    $display("%s: TX_MM_HOLDS %0d before the command, %0d in the next hold entry", name,
             holds_before, holds_after);
    if (holds_after != holds_before)
      u_h.fail($sformatf(
               "%s: TX_MM_HOLDS went from %0d to %0d across the step; the hold level is set before the step and within HOLD_ADVANCE of the new time, so the hold stays high and no rise is counted",
               name, holds_before, holds_after));

    // The probe was cut by the hold before the step, so a continuation
    // follows it once the hold is released
    u_h.wait_until_ns(hold_ns + RELEASE_OFFSET_NS + 1_500);
    foreach (continuation_ns[i])
      if (continuation_ns[i] >= cycle_start(k) - HOLD_ADVANCE_NS &&
          continuation_ns[i] < hold_ns + RELEASE_OFFSET_NS + 1_500)
        waited++;
    if (waited == 0)
      u_h.fail($sformatf("%s: no continuation of the probe followed the hold of cycle %0d", name,
                         k));
  endtask

  initial if (test_is("tb_top_hold_step_pending")) begin
    logic [31:0] status;
    longint change_ns;
    longint base_ns;
    longint request_cycle;
    int step_case;
    int ahead;
    int control_ahead;
    int base_ahead;
    longint landing_ns;
    longint k;
    int fragments;
    int assembled;

    // Case of this seed, or the one given by +step_case=<n>
    step_case = int'($urandom_range(STEP_CASES - 1));
    void'($value$plusargs("step_case=%d", step_case));
    landing_ns = longint'($urandom_range(LANDING_HI_NS, LANDING_LO_NS));
    base_ahead = int'($urandom_range(14, 12));
    control_ahead = step_case == TC_CASE ? int'($urandom_range(3, 1)) : step_case + 1;

    u_h.open_captures("tb_top_hold_step_pending");
    u_h.watchdog_cycles = 600_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    u_h.fdb_static(1, u_h.station(PORT, 8'h71), mask_t'(1) << PORT);
    u_h.lane_map(PORT, 8'h7F);
    u_h.merge_enable(PORT, 1'b0, 0);
    u_h.reg_write(EGRESS_BASE + REG_EGR_PATH + 12'(4 * PORT), PROBE_PATH);
    u_h.reg_write(EGRESS_BASE + REG_EGR_ADMIT + 12'(4 * PORT), 32'd0);

    // The list runs from its first Tc, one hold a cycle
    u_h.reg_write(gate_reg(PORT, GATE_HOLD_ADVANCE), 32'(HOLD_ADVANCE_NS));
    u_h.reg_write(gate_reg(PORT, GATE_CONTROL), 32'd1);
    write_list(0);
    u_h.reg_write(gate_reg(PORT, GATE_CONFIG_CHANGE), 32'd1);
    u_h.wait_cycles(ACCEPT_CYCLES + 10);
    read_time(PORT, GATE_CHANGE_TIME_NS, origin_ns);
    $display("port %0d: list of %0d ns cycles from %0d ns, case %0d, landing %0d ns ahead of the hold entry",
             PORT, CYCLE_NS, origin_ns, step_case, landing_ns);
    fork
      watch_starts();
    join_none

    // CONTROL
    // No change pending: the step lands in the list in force
    k = cycle_of(now_ns()) + 2;
    if (now_ns() > cycle_start(k) - 3_600) k++;
    step_across("no change pending", k, control_ahead, landing_ns);

    // CHANGE PENDING
    // The same list on the running origin, base_ahead cycles on
    request_cycle = cycle_of(now_ns());
    base_ns = cycle_start(request_cycle + base_ahead);
    write_list(base_ns);
    u_h.reg_write(gate_reg(PORT, GATE_CONFIG_CHANGE), 32'd1);
    u_h.wait_cycles(ACCEPT_CYCLES + 10);
    u_h.reg_read(gate_reg(PORT, GATE_STATUS), status);
    read_time(PORT, GATE_CHANGE_TIME_NS, change_ns);
    if (status[1:0] != 2'b11)
      u_h.fail($sformatf("GATE_STATUS %08h after the request, expected running with a change pending",
                         status));
    if (change_ns != base_ns)
      u_h.fail($sformatf("change time %0d ns, expected the base time %0d ns", change_ns, base_ns));
    k = cycle_of(now_ns()) + 1;
    if (now_ns() > cycle_start(k) - 3_600) k++;
    ahead = step_case == TC_CASE ? int'(cycle_of(base_ns) - k) : step_case + 1;
    if (cycle_start(k + ahead) > base_ns)
      u_h.fail($sformatf("the step lands past Tc %0d ns", base_ns));
    step_across(step_case == TC_CASE ? "change pending, onto Tc" : "change pending", k, ahead,
                landing_ns);

    // The change stays pending up to Tc and takes effect there
    u_h.reg_read(gate_reg(PORT, GATE_STATUS), status);
    if (step_case == TC_CASE && status[1:0] != 2'b10)
      u_h.fail($sformatf("GATE_STATUS %08h after Tc, expected running and no change pending",
                         status));
    if (step_case != TC_CASE && status[1:0] != 2'b11)
      u_h.fail($sformatf("GATE_STATUS %08h before Tc, expected running with a change pending",
                         status));

    u_h.wait_drained();
    u_h.reg_read(EGRESS_BASE + REG_EGR_TOO_LONG + 12'(4 * PORT), status);
    if (status != 0) u_h.fail($sformatf("port %0d: %0d copies dropped as too long", PORT, status));
    u_h.merge_counts(PORT, fragments, assembled);
    $display("port %0d: %0d preemptable packets started, %0d inside a hold, %0d frames preempted",
             PORT, preemptable_starts, starts_in_hold, assembled);
    if (assembled == 0) u_h.fail($sformatf("port %0d: no frame was preempted", PORT));
    u_h.finish_test(2);
  end
end
