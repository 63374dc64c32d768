// MAC hold of a 1G port through the acceptance of a change that keeps the list, with preemptable traffic.

if (1) begin : tb_top_hold_change
  `include "tb_gate_lists.svh"

  localparam int PORT = 1;
  localparam int BULK_FROM = 0;  // preemptable frames at line rate
  localparam int EXPRESS_FROM = 2;  // class 7 frames now and then
  localparam logic [7:0] GATE_HOLD_ADVANCE = 8'h20;
  localparam longint HOLD_ADVANCE_NS = 400;
  localparam longint HOLD_EARLY_NS = 6;  // hold may rise this much ahead of its advance
  localparam int ACCEPT_CYCLES = 300;
  localparam int GATE_CYCLES = 4;  // cycles whose holds are counted
  localparam int CHANGE_CYCLE = 2;  // cycle of the accepted change
  localparam int PROBE_FROM = 8;  // 10G source of the frame on the wire at the hold of that cycle

  // The acceptance of the change lands this long after the hold rises,
  // while the hold entry is still four entries ahead
  localparam longint ACCEPT_AFTER_RISE_NS = 130;
  localparam longint ACCEPT_WINDOW_LO_NS = 60;
  localparam longint ACCEPT_WINDOW_HI_NS = 200;

  // A hold reaches the framer through the gate outputs and two flops on
  // the tx clock, and a packet shows on the pins a few tx cycles after the
  // framer starts it. A release was seen to start the waiting fragment 83
  // ns after the release entry began, so a packet that starts 100 ns or
  // more after the rise started inside the hold.
  localparam longint HOLD_REACH_NS = 100;

  // LIST
  // Seven entries, every class open: a long entry, four short ones, a hold
  // entry and a release entry
  localparam int N_ENTRIES = 7;
  localparam longint INTERVAL_NS[N_ENTRIES] = '{9_000, 40, 40, 40, 40, 4_000, 4_000};
  localparam int HOLD_ENTRY = 5;
  localparam int RELEASE_ENTRY = 6;

  longint cycle_ns;
  longint origin_ns;

  function automatic longint entry_offset(int entry);
    longint sum = 0;
    for (int i = 0; i < entry; i++) sum += INTERVAL_NS[i];
    return sum;
  endfunction

  // Rise of the hold and start of the release entry in cycle k
  function automatic longint hold_rise_ns(int k);
    return origin_ns + k * cycle_ns + entry_offset(HOLD_ENTRY) - HOLD_ADVANCE_NS;
  endfunction

  function automatic longint release_ns(int k);
    return origin_ns + k * cycle_ns + entry_offset(RELEASE_ENTRY);
  endfunction

  task automatic write_list(longint base_ns);
    int index;
    for (int i = 0; i < N_ENTRIES; i++) begin
      entry_t data = '0;
      data[31:0] = 32'(INTERVAL_NS[i]);
      data[39:32] = 8'hFF;
      data[41:40] = i == HOLD_ENTRY ? mtn_pkg::GATE_OP_HOLD :
                    i == RELEASE_ENTRY ? mtn_pkg::GATE_OP_RELEASE : mtn_pkg::GATE_OP_SET;
      u_h.table_expect_ok(TABLE_GATE_LIST, OP_WRITE, (PORT << 9) | i, data, index);
    end
    u_h.reg_write(gate_reg(PORT, GATE_ADMIN_LENGTH), 32'(N_ENTRIES));
    u_h.reg_write(gate_reg(PORT, GATE_ADMIN_CYCLE), 32'(cycle_ns));
    u_h.reg_write(gate_reg(PORT, GATE_ADMIN_EXTENSION), 32'd0);
    write_time(PORT, GATE_ADMIN_BASE_NS, base_ns);
  endtask

  // Cycle in which a CONFIG_CHANGE write of the port is taken
  longint change_taken_cycle = -1;
  bit address_taken = 1'b0;
  bit address_ours = 1'b0;
  bit data_taken = 1'b0;

  initial if (test_is("tb_top_hold_change"))
    forever begin
      @(posedge u_h.clk);
      if (u_h.awvalid === 1'b1 && u_h.awready === 1'b1) begin
        address_taken = 1'b1;
        address_ours  = u_h.awaddr == gate_reg(PORT, GATE_CONFIG_CHANGE);
      end
      if (u_h.wvalid === 1'b1 && u_h.wready === 1'b1) data_taken = 1'b1;
      if (address_taken && data_taken) begin
        if (address_ours) change_taken_cycle = core_cycles;
        address_taken = 1'b0;
        data_taken = 1'b0;
      end
    end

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
    int k;
    preemptable_starts++;
    if (continuation) continuation_ns.push_back(start_ns);
    if (start_ns < origin_ns) return;
    k = int'((start_ns - origin_ns) / cycle_ns);
    if (start_ns >= hold_rise_ns(k) + HOLD_REACH_NS && start_ns < release_ns(k)) begin
      starts_in_hold++;
      u_h.fail($sformatf(
               "port %0d: %s mPacket started at %0d ns, inside the hold that rose at %0d ns and ends at %0d ns; the preemptable MAC starts no packet while a hold is in effect",
               PORT, continuation ? "SMD-C" : "SMD-S", start_ns, hold_rise_ns(k), release_ns(k)));
    end
  endfunction

  // TRAFFIC
  // Express frames run throughout. Up to the change the preemptable lane
  // carries a single long frame from a 10G port, which reaches the idle lane
  // early enough to start and late enough to be on the wire when the hold
  // of the change cycle rises. The hold cuts it, and its continuation must
  // wait through the acceptance. Preemptable frames from a 1G port at line
  // rate follow the acceptance.
  bit bulk_on = 1'b0;
  bit running = 1'b1;

  task automatic bulk();
    while (running) begin
      int length;
      wait (bulk_on || !running);
      if (!running) break;
      length = int'($urandom_range(1000, 124));
      u_h.send(BULK_FROM, make_frame(u_h.station(PORT, 8'h71), u_h.station(BULK_FROM), length,
                                     u_h.new_id()));
      #1ns;
      wait (line_busy[BULK_FROM] < 2);
    end
  endtask

  task automatic express();
    while (running) begin
      longint gap_ns;
      u_h.send(EXPRESS_FROM, make_frame(u_h.station(PORT, 8'h70), u_h.station(EXPRESS_FROM, 1),
                                        int'($urandom_range(128, 64)), u_h.new_id(), 1'b1,
                                        12'd1, 3'd7));

      // A cast call inside a delay stops Verilator, so the gap is drawn first
      gap_ns = longint'($urandom_range(5_000, 1_500));
      #(gap_ns * 1ns);
    end
  endtask

  task automatic probe();
    u_h.wait_until_ns(origin_ns + CHANGE_CYCLE * cycle_ns + 200);
    u_h.send(PROBE_FROM, make_frame(u_h.station(PORT, 8'h71), u_h.station(PROBE_FROM), 1000,
                                    u_h.new_id()));
  endtask

  initial if (test_is("tb_top_hold_change")) begin
    logic [31:0] status;
    longint holds_before;
    longint holds_after;
    longint change_ns;
    longint request_ns;
    longint accept_ns;
    longint taken_cycle;
    int fragments;
    int assembled;
    u_h.open_captures("tb_top_hold_change");
    u_h.watchdog_cycles = 800_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    u_h.fdb_static(1, u_h.station(PORT, 8'h70), mask_t'(1) << PORT);
    u_h.fdb_static(1, u_h.station(PORT, 8'h71), mask_t'(1) << PORT);
    u_h.lane_map(PORT, 8'h7F);
    u_h.merge_enable(PORT, 1'b0, int'($urandom_range(3)));

    // The list runs from its first Tc
    cycle_ns = 0;
    for (int i = 0; i < N_ENTRIES; i++) cycle_ns += INTERVAL_NS[i];
    u_h.reg_write(gate_reg(PORT, GATE_HOLD_ADVANCE), 32'(HOLD_ADVANCE_NS));
    u_h.reg_write(gate_reg(PORT, GATE_CONTROL), 32'd1);
    write_list(0);
    u_h.reg_write(gate_reg(PORT, GATE_CONFIG_CHANGE), 32'd1);
    u_h.wait_cycles(ACCEPT_CYCLES + 10);
    read_time(PORT, GATE_CHANGE_TIME_NS, origin_ns);
    $display("port %0d: list of %0d ns cycles from %0d ns, holds at %0d ns into each cycle",
             PORT, cycle_ns, origin_ns, entry_offset(HOLD_ENTRY) - HOLD_ADVANCE_NS);

    fork
      watch_starts();
      bulk();
      express();
      probe();
    join_none
    u_h.merge_holds(PORT, holds_before);
    if (now_ns() >= hold_rise_ns(0) - HOLD_EARLY_NS)
      u_h.fail("the setup ran past the first hold of the list");

    // The same list again, on the running origin, accepted just after the
    // hold of cycle CHANGE_CYCLE has risen
    write_list(origin_ns);
    request_ns = hold_rise_ns(CHANGE_CYCLE) + ACCEPT_AFTER_RISE_NS -
        longint'(real'(ACCEPT_CYCLES) * CORE_PERIOD_PS / 1000.0);
    u_h.wait_until_ns(request_ns - 3);
    change_taken_cycle = -1;
    u_h.reg_write(gate_reg(PORT, GATE_CONFIG_CHANGE), 32'd1);
    wait (change_taken_cycle >= 0);
    taken_cycle = change_taken_cycle;
    accept_ns = u_h.ptp.ns_at(taken_cycle + ACCEPT_CYCLES);
    $display("port %0d: same list requested at %0d ns, accepted at about %0d ns, %0d ns after the hold rose",
             PORT, u_h.ptp.ns_at(taken_cycle), accept_ns, accept_ns - hold_rise_ns(CHANGE_CYCLE));
    if (accept_ns < hold_rise_ns(CHANGE_CYCLE) + ACCEPT_WINDOW_LO_NS ||
        accept_ns > hold_rise_ns(CHANGE_CYCLE) + ACCEPT_WINDOW_HI_NS)
      u_h.fail($sformatf("the acceptance at %0d ns missed the %0d to %0d ns after the hold rise",
                         accept_ns, ACCEPT_WINDOW_LO_NS, ACCEPT_WINDOW_HI_NS));
    u_h.wait_cycles(ACCEPT_CYCLES + 10);
    read_time(PORT, GATE_CHANGE_TIME_NS, change_ns);
    if (change_ns != origin_ns + (CHANGE_CYCLE + 1) * cycle_ns)
      u_h.fail($sformatf("change time %0d ns, expected the next cycle start %0d ns", change_ns,
                         origin_ns + (CHANGE_CYCLE + 1) * cycle_ns));
    bulk_on = 1'b1;

    // One hold in each cycle, the change adding none
    u_h.wait_until_ns(release_ns(GATE_CYCLES - 1) + 1_000);
    u_h.merge_holds(PORT, holds_after);
    u_h.reg_read(gate_reg(PORT, GATE_STATUS), status);
    if (status[1:0] != 2'b10)
      u_h.fail($sformatf("GATE_STATUS %08h after the change, expected running and no change pending",
                         status));
    $display("port %0d: TX_MM_HOLDS +%0d over %0d gate cycles, %0d preemptable packets started",
             PORT, holds_after - holds_before, GATE_CYCLES, preemptable_starts);
    if (holds_after - holds_before != GATE_CYCLES)
      u_h.fail($sformatf(
               "port %0d: TX_MM_HOLDS went up by %0d over %0d gate cycles with one hold each; a change that keeps the list keeps the hold high through its acceptance",
               PORT, holds_after - holds_before, GATE_CYCLES));
    running = 1'b0;
    u_h.wait_drained();
    u_h.merge_counts(PORT, fragments, assembled);
    if (assembled == 0) u_h.fail($sformatf("port %0d: no frame was preempted", PORT));
    $display("port %0d: %0d preempted frames, %0d fragments, %0d starts inside a hold", PORT,
             assembled, fragments, starts_in_hold);

    // The probe frame was cut by the hold of the change cycle, so a
    // continuation waited through the acceptance
    begin
      bit waited = 1'b0;
      foreach (continuation_ns[i])
        waited |= continuation_ns[i] > hold_rise_ns(CHANGE_CYCLE) &&
            continuation_ns[i] < release_ns(CHANGE_CYCLE) + 1_000;
      if (!waited)
        u_h.fail($sformatf("no continuation waited through the hold of cycle %0d, so no fragment was held across the acceptance",
                           CHANGE_CYCLE));
    end
    u_h.finish_test(20);
  end
end
