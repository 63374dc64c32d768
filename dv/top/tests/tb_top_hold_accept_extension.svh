// MAC hold of three 1G ports across a change whose last old cycle is extended to Tc.

if (1) begin : tb_top_hold_accept_extension
  `include "tb_gate_lists.svh"

  localparam int CASES = 3;
  localparam int PORTS[CASES] = '{1, 2, 3};
  localparam int PROBE_FROM[CASES] = '{8, 9, 8};  // 10G sources, one frame each
  localparam int PROBE_BYTES = 1500;
  localparam longint ADVANCES_NS[CASES] = '{0, 200, 400};
  localparam logic [7:0] GATE_HOLD_ADVANCE = 8'h20;
  localparam logic [11:0] REG_EGR_PATH = 12'hA00;
  localparam logic [11:0] REG_EGR_ADMIT = 12'hA40;
  localparam logic [11:0] REG_EGR_TOO_LONG = 12'hAC0;
  localparam int ACCEPT_CYCLES = 300;

  // The reset preemptable path bound is longer than the hold-free window
  // of the old list and would drop the probe as too long. One frame at a
  // time crosses each port, so 200 ns is ample.
  localparam logic [31:0] PROBE_PATH = 32'h00C8_032F;

  // OLD AND NEW LISTS
  // Every class open in both. The old list holds once a cycle and is
  // extended by up to 2,000 ns. The new list holds from its second entry.
  localparam int N_ENTRIES = 3;
  localparam longint OLD_INTERVALS_NS[N_ENTRIES] = '{500, 500, 2_000};
  localparam logic [1:0] OLD_OPS[N_ENTRIES] = '{
      mtn_pkg::GATE_OP_HOLD, mtn_pkg::GATE_OP_RELEASE, mtn_pkg::GATE_OP_SET};
  localparam longint NEW_INTERVALS_NS[N_ENTRIES] = '{1_000, 500, 1_500};
  localparam logic [1:0] NEW_OPS[N_ENTRIES] = '{
      mtn_pkg::GATE_OP_RELEASE, mtn_pkg::GATE_OP_HOLD, mtn_pkg::GATE_OP_SET};
  localparam longint CYCLE_NS = 3_000;
  localparam longint OLD_EXTENSION_NS = 2_000;
  localparam longint STAGGER_NS = 1_000;  // between the cycle starts of the ports

  // The change is requested 1,400 to 1,600 ns before the cycle start S1,
  // with its base time 4,000 ns after S1. The old cycle from S1 then starts
  // after the acceptance time and is extended to Tc, and the old cycle that
  // would start at S1 + 3,000 ns never starts.
  localparam longint LEAD_LO_NS = 1_400;
  localparam longint LEAD_HI_NS = 1_600;
  localparam longint LEAD_MARGIN_NS = 30;  // for the write's own latency
  localparam longint BASE_AFTER_S1_NS = 4_000;
  localparam longint REMOVED_CYCLE_NS = 3_000;  // offset of that old cycle from S1
  localparam longint NEW_HOLD_NS = 1_000;  // offset of the new list's hold entry

  // Register reads relative to S1 and Tc
  localparam longint BASELINE_BEFORE_S1_NS = 2_200;
  localparam longint AFTER_S1_READ_NS = 1_500;
  localparam longint AFTER_TC_READ_NS = 300;
  localparam longint IN_NEW_HOLD_READ_NS = 1_250;

  // A packet that starts on the pins 100 ns or more after a hold rise was
  // started by the framer after the hold had reached it. A cut fragment
  // ends with its 4-byte mCRC, so its cut was requested 32 ns or more
  // before the end. hold may rise up to 6 ns early.
  localparam longint HOLD_REACH_NS = 100;
  localparam longint MCRC_NS = 32;
  localparam longint HOLD_EARLY_NS = 6;

  longint advance_ns[CASES];
  longint start_ns[CASES];  // S1
  longint disabled_ns[CASES];

  task automatic write_entries(int port, longint interval_ns[N_ENTRIES],
                               logic [1:0] ops[N_ENTRIES], longint extension_ns);
    int index;
    for (int i = 0; i < N_ENTRIES; i++) begin
      entry_t data = '0;
      data[31:0] = 32'(interval_ns[i]);
      data[39:32] = 8'hFF;
      data[41:40] = ops[i];
      u_h.table_expect_ok(TABLE_GATE_LIST, OP_WRITE, (port << 9) | i, data, index);
    end
    u_h.reg_write(gate_reg(port, GATE_ADMIN_LENGTH), 32'(N_ENTRIES));
    u_h.reg_write(gate_reg(port, GATE_ADMIN_CYCLE), 32'(CYCLE_NS));
    u_h.reg_write(gate_reg(port, GATE_ADMIN_EXTENSION), 32'(extension_ns));
  endtask

  function automatic gate_list open_list(longint interval_ns[N_ENTRIES], longint extension_ns,
                                         longint base_ns);
    gate_list list = new();
    list.cycle = CYCLE_NS;
    list.extension = extension_ns;
    list.base = base_ns;
    foreach (interval_ns[i]) list.add(8'hFF, interval_ns[i]);
    return list;
  endfunction

  // HOLD MODEL
  // Level of an entry: set by a hold entry, cleared by a release entry and
  // kept by a plain one, wrapping within the cycle
  function automatic bit entry_level(bit new_list, int entry);
    for (int back = 0; back < N_ENTRIES; back++) begin
      int i = (entry - back + N_ENTRIES) % N_ENTRIES;
      logic [1:0] op = new_list ? NEW_OPS[i] : OLD_OPS[i];
      if (op == mtn_pkg::GATE_OP_HOLD) return 1'b1;
      if (op == mtn_pkg::GATE_OP_RELEASE) return 1'b0;
    end
    return 1'b0;
  endfunction

  // Whether the level is set at some time in [t, t + window]. The list
  // model places each old cycle, the extended one included.
  function automatic bit level_within(int index, longint t_ns, longint window_ns);
    int port = PORTS[index];
    longint at_ns = t_ns;
    for (int n = 0; n < 64 && at_ns <= t_ns + window_ns; n++) begin
      logic [7:0] states;
      int entry;
      longint ends_ns;
      int list = -1;
      if (at_ns >= disabled_ns[index]) return 1'b0;
      segment(port, at_ns, states, entry, ends_ns);
      for (int i = 0; i < lists[port].size(); i++) if (lists[port][i].origin <= at_ns) list = i;
      if (entry >= 0 && entry_level(list > 0, entry)) return 1'b1;
      if (ends_ns == NEVER) return 1'b0;
      at_ns = ends_ns;
    end
    return 1'b0;
  endfunction

  function automatic bit hold_rule(int index, longint t_ns);
    return level_within(index, t_ns, advance_ns[index]);
  endfunction

  function automatic bit hold_may(int index, longint t_ns);
    return level_within(index, t_ns, advance_ns[index] + HOLD_EARLY_NS);
  endfunction

  // WIRE
  // Every preemptable packet (SMD-S or SMD-C) on a port, from the edge at
  // which the partner samples its first preamble byte to the first edge
  // with tx_en low
  typedef struct {
    longint start_ns;
    longint end_ns;
    bit continuation;
  } mpacket_t;
  mpacket_t packets[CASES][$];

  task automatic watch_packets(int index);
    int port = PORTS[index];
    bytes_t head;
    longint first_ns = -1;
    bit open = 1'b0;
    forever begin
      @(posedge u_h.gmii_tx_clk);
      if (u_h.gmii_tx_en[port] !== 1'b1) begin
        if (open) packets[index][$].end_ns = now_ns();
        open = 1'b0;
        head.delete();
        continue;
      end
      if (head.size() == 0) first_ns = now_ns();
      if (head.size() < 8) begin
        head.push_back(u_h.gmii_txd[port]);
        // The frag count octet of a continuation takes the values of SMD-S
        if (head.size() == 8 && (smd_index(head[6], SMD_C) >= 0 || is_smd_s(head[7]))) begin
          mpacket_t packet;
          packet.start_ns = first_ns;
          packet.end_ns = -1;
          packet.continuation = smd_index(head[6], SMD_C) >= 0;
          packets[index].push_back(packet);
          open = 1'b1;
        end
      end
    end
  endtask

  function automatic void check_wire(int index);
    int port = PORTS[index];
    longint removed_ns = start_ns[index] + REMOVED_CYCLE_NS - advance_ns[index];
    bit covered = 1'b0;
    for (int i = 0; i < packets[index].size(); i++) begin
      mpacket_t packet = packets[index][i];
      $display("port %0d: %s mPacket from S1 + %0d ns to S1 + %0d ns", port,
               packet.continuation ? "SMD-C" : "SMD-S", packet.start_ns - start_ns[index],
               packet.end_ns - start_ns[index]);
      if (packet.start_ns <= removed_ns - 50 && (packet.end_ns < 0 || packet.end_ns > removed_ns - 50))
        covered = 1'b1;
      if (hold_rule(index, packet.start_ns - HOLD_REACH_NS) && hold_rule(index, packet.start_ns))
        u_h.fail($sformatf(
                 "port %0d: %s mPacket started at %0d ns while the hold is in effect (S1 %0d ns, Tc %0d ns)",
                 port, packet.continuation ? "SMD-C" : "SMD-S", packet.start_ns, start_ns[index],
                 start_ns[index] + BASE_AFTER_S1_NS));
      if (i + 1 < packets[index].size() && packets[index][i+1].continuation &&
          !hold_may(index, packet.end_ns - MCRC_NS))
        u_h.fail($sformatf(
                 "port %0d: preemptable fragment cut at %0d ns (%0d ns after S1, Tc at S1 + %0d ns) with no hold in effect and no express frame on the port",
                 port, packet.end_ns, packet.end_ns - start_ns[index], BASE_AFTER_S1_NS));
    end
    if (!covered)
      u_h.fail($sformatf("port %0d: no preemptable frame was on the wire at %0d ns, so the extended entry was not probed",
                         port, removed_ns - 50));
  endfunction

  // ONE CASE
  task automatic accept_case(int index, longint lead_ns);
    int port = PORTS[index];
    longint s1_ns = start_ns[index];
    longint tc_ns = s1_ns + BASE_AFTER_S1_NS;
    longint holds[4];
    longint request_ns;
    longint accept_ns;
    logic [31:0] status;
    gate_list list = open_list(NEW_INTERVALS_NS, 0, tc_ns);

    fork
      begin
        u_h.wait_until_ns(s1_ns - 1_300);
        u_h.send(PROBE_FROM[index], make_frame(u_h.station(port, 8'h71),
                                               u_h.station(PROBE_FROM[index]), PROBE_BYTES,
                                               u_h.new_id()));
      end
    join_none

    u_h.wait_until_ns(s1_ns - BASELINE_BEFORE_S1_NS);
    u_h.merge_holds(port, holds[0]);

    // Request
    u_h.wait_until_ns(s1_ns - lead_ns);
    request_ns = now_ns();
    request_change(port, list);
    accept_ns = list.accept - ACCEPT_NS + longint'(real'(ACCEPT_CYCLES) * CORE_PERIOD_PS / 1000.0);
    $display("port %0d: HOLD_ADVANCE %0d ns, S1 %0d ns, request taken %0d to %0d ns before S1, accepted at about S1 - %0d ns, Tc %0d ns",
             port, advance_ns[index], s1_ns, s1_ns - request_ns, s1_ns - (list.accept - ACCEPT_NS),
             s1_ns - accept_ns, list.origin);
    if (request_ns < s1_ns - LEAD_HI_NS || list.accept - ACCEPT_NS > s1_ns - LEAD_LO_NS)
      u_h.fail($sformatf("port %0d: the request missed %0d to %0d ns before S1", port, LEAD_HI_NS,
                         LEAD_LO_NS));
    if (accept_ns >= s1_ns - advance_ns[index] - HOLD_EARLY_NS)
      u_h.fail($sformatf("port %0d: the acceptance at %0d ns does not come before the hold of S1",
                         port, accept_ns));

    // Reads
    u_h.wait_until_ns(s1_ns + AFTER_S1_READ_NS);
    u_h.merge_holds(port, holds[1]);
    u_h.wait_until_ns(tc_ns + AFTER_TC_READ_NS);
    u_h.merge_holds(port, holds[2]);
    u_h.wait_until_ns(tc_ns + IN_NEW_HOLD_READ_NS);
    u_h.merge_holds(port, holds[3]);
    $display("port %0d: TX_MM_HOLDS %0d at S1 - %0d ns, %0d at S1 + %0d ns, %0d at Tc + %0d ns, %0d at Tc + %0d ns",
             port, holds[0], BASELINE_BEFORE_S1_NS, holds[1], AFTER_S1_READ_NS, holds[2],
             AFTER_TC_READ_NS, holds[3], IN_NEW_HOLD_READ_NS);
    if (holds[1] - holds[0] != 1)
      u_h.fail($sformatf("port %0d: TX_MM_HOLDS rose by %0d up to S1 + %0d ns, expected 1 for the hold entry at S1",
                         port, holds[1] - holds[0], AFTER_S1_READ_NS));
    if (holds[2] - holds[1] != 0)
      u_h.fail($sformatf(
               "port %0d (HOLD_ADVANCE %0d ns): TX_MM_HOLDS rose by %0d from S1 + %0d ns to Tc + %0d ns, expected 0; the cycle from S1 is extended to Tc, the old cycle at S1 + %0d ns never starts, and the new list's first entry releases",
               port, advance_ns[index], holds[2] - holds[1], AFTER_S1_READ_NS, AFTER_TC_READ_NS,
               REMOVED_CYCLE_NS));
    if (holds[3] - holds[2] != 1)
      u_h.fail($sformatf("port %0d: TX_MM_HOLDS rose by %0d from Tc + %0d ns to Tc + %0d ns, expected 1 for the new list's hold entry at Tc + %0d ns",
                         port, holds[3] - holds[2], AFTER_TC_READ_NS, IN_NEW_HOLD_READ_NS,
                         NEW_HOLD_NS));
    u_h.reg_read(gate_reg(port, GATE_STATUS), status);
    if (status[1:0] != 2'b10)
      u_h.fail($sformatf("port %0d: GATE_STATUS %08h after Tc, expected running and no change pending",
                         port, status));

    // The gates are disabled, so that the probe ends without waiting
    // for the short hold-free entries of the new list
    disabled_ns[index] = now_ns();
    u_h.reg_write(gate_reg(port, GATE_CONTROL), 32'd0);
  endtask

  initial if (test_is("tb_top_hold_accept_extension")) begin
    int rotation;
    longint lead_ns[CASES];
    longint first_ns;
    logic [31:0] value;
    int fragments;
    int assembled;

    // Advances by port and request leads of this seed
    rotation = int'($urandom_range(CASES - 1));
    foreach (advance_ns[i]) advance_ns[i] = ADVANCES_NS[(i + rotation) % CASES];
    foreach (lead_ns[i])
      lead_ns[i] = longint'($urandom_range(LEAD_HI_NS - LEAD_MARGIN_NS, LEAD_LO_NS + LEAD_MARGIN_NS));
    foreach (disabled_ns[i]) disabled_ns[i] = NEVER;

    u_h.open_captures("tb_top_hold_accept_extension");
    u_h.watchdog_cycles = 300_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    foreach (PORTS[i]) begin
      automatic int port = PORTS[i];
      u_h.fdb_static(1, u_h.station(port, 8'h71), mask_t'(1) << port);
      u_h.lane_map(port, 8'h7F);
      u_h.merge_enable(port, 1'b0, 0);
      u_h.reg_write(EGRESS_BASE + REG_EGR_PATH + 12'(4 * port), PROBE_PATH);
      u_h.reg_write(EGRESS_BASE + REG_EGR_ADMIT + 12'(4 * port), 32'd0);
    end

    // Old lists, staggered by STAGGER_NS from port to port
    foreach (PORTS[i]) begin
      automatic int port = PORTS[i];
      u_h.reg_write(gate_reg(port, GATE_HOLD_ADVANCE), 32'(advance_ns[i]));
      u_h.reg_write(gate_reg(port, GATE_CONTROL), 32'd1);
      write_entries(port, OLD_INTERVALS_NS, OLD_OPS, OLD_EXTENSION_NS);
      write_time(port, GATE_ADMIN_BASE_NS, i * STAGGER_NS);
      request_change(port, open_list(OLD_INTERVALS_NS, OLD_EXTENSION_NS, i * STAGGER_NS));
    end

    // New lists, whose base times follow once S1 is chosen
    foreach (PORTS[i]) write_entries(PORTS[i], NEW_INTERVALS_NS, NEW_OPS, 0);
    first_ns = 0;
    foreach (PORTS[i]) if (lists[PORTS[i]][0].origin > first_ns) first_ns = lists[PORTS[i]][0].origin;
    if (now_ns() + 3_000 > first_ns) first_ns = now_ns() + 3_000;
    start_ns[0] = lists[PORTS[0]][0].origin + CYCLE_NS;
    while (start_ns[0] < first_ns + BASELINE_BEFORE_S1_NS) start_ns[0] += CYCLE_NS;
    foreach (PORTS[i]) begin
      start_ns[i] = start_ns[0] + i * STAGGER_NS;
      if ((start_ns[i] - lists[PORTS[i]][0].origin) % CYCLE_NS != 0)
        u_h.fail($sformatf("port %0d: S1 %0d ns is not a cycle start of the list from %0d ns",
                           PORTS[i], start_ns[i], lists[PORTS[i]][0].origin));
      write_time(PORTS[i], GATE_ADMIN_BASE_NS, start_ns[i] + BASE_AFTER_S1_NS);
    end
    if (now_ns() > start_ns[0] - BASELINE_BEFORE_S1_NS - 50)
      u_h.fail("the setup ran past the first baseline read");

    fork
      watch_packets(0);
      watch_packets(1);
      watch_packets(2);
    join_none
    fork
      accept_case(0, lead_ns[0]);
      accept_case(1, lead_ns[1]);
      accept_case(2, lead_ns[2]);
    join

    u_h.wait_drained();
    foreach (PORTS[i]) begin
      automatic int port = PORTS[i];
      check_wire(i);
      u_h.reg_read(EGRESS_BASE + REG_EGR_TOO_LONG + 12'(4 * port), value);
      if (value != 0) u_h.fail($sformatf("port %0d: %0d copies dropped as too long", port, value));
      u_h.merge_counts(port, fragments, assembled);
      $display("port %0d: %0d preemptable packets, %0d fragments sent, %0d frames preempted", port,
               packets[i].size(), fragments, assembled);
      if (assembled == 0) u_h.fail($sformatf("port %0d: the probe was not preempted", port));
    end
    u_h.finish_test(CASES);
  end
end
