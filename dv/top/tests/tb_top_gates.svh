// Qbv gate lists on six ports with frames offered near every close, checked on the wire.

if (1) begin : tb_top_gates
  `include "tb_gate_lists.svh"

  // Egress counters per line port
  localparam logic [11:0] REG_EGR_LATE = 12'hA80;
  localparam logic [11:0] REG_EGR_TOO_LONG = 12'hAC0;
  localparam logic [11:0] REG_EGR_TX_OVERRUN = 12'hB00;
  localparam logic [11:0] REG_EGR_PATH = 12'hA00;

  // Ports 1 and 9 admit against a path bound far below the worst case, so
  // that copies reach the wire after their latest start and come back late
  localparam logic [31:0] SHORT_PATH = 32'h0040_0040;

  localparam int N_GATED = 6;
  localparam int GATED[N_GATED] = '{0, 1, 2, 3, 8, 9};

  // About 1,000 gate cycles of the 10G ports over the whole run
  int run_ns = 2_500_000;
  int change_after_ns = 1_000_000;

  // WIRE CHECK
  int checked_frames[N_LINE];
  longint worst_end_margin_ns[N_LINE];  // smallest time from a frame end to its close
  longint near_close_frames;  // ended within 100 ns of their close
  int class_seen[N_LINE][8];
  longint change_frames[int unsigned];  // change time by frame id
  int change_frames_before;
  int change_frames_after;

  task automatic check_wire();
    tb_frame frame;
    tb_decision decision;
    longint start_ns;
    longint end_ns;
    longint close_ns;
    longint tolerance_ns;
    logic [7:0] at_start;
    logic [7:0] after_start;
    int tclass;
    forever begin
      u_h.egress_tap.get(frame);
      if (frame.port >= N_LINE || lists[frame.port].size() == 0) continue;
      if (frame.trailer_id() < 0 || !u_h.scoreboard.decisions.exists(int'(frame.trailer_id())))
        continue;
      decision = u_h.scoreboard.decisions[int'(frame.trailer_id())];
      tclass = decision.tclass;
      start_ns = u_h.ptp.ns_at(frame.sfd_cycle) + longint'(frame.sfd_extra_ns);
      end_ns = start_ns + wire_ns(frame.port, frame.raw.size());
      tolerance_ns = longint'(line_period_ps(frame.port) / 1000.0) + 3;
      checked_frames[frame.port]++;
      if (change_frames.exists(int'(frame.trailer_id()))) begin
        if (start_ns < change_frames[int'(frame.trailer_id())]) change_frames_before++;
        else change_frames_after++;
      end
      class_seen[frame.port][tclass]++;
      for (int k = 1; k < lists[frame.port].size(); k++)
        if (lists[frame.port][k].origin > start_ns && lists[frame.port][k].origin < end_ns)
          u_h.model.hit("gate change mid-frame");
      at_start = states_at(frame.port, start_ns);
      after_start = states_at(frame.port, start_ns + tolerance_ns);
      if (!at_start[tclass] && !after_start[tclass]) begin
        u_h.fail($sformatf("port %0d: class %0d frame %0d starts at %0d ns with its gate closed (%02h)",
                           frame.port, tclass, frame.trailer_id(), start_ns, at_start));
        continue;
      end
      close_ns = next_close(frame.port, tclass, start_ns);
      if (close_ns == start_ns) close_ns = next_close(frame.port, tclass, start_ns + tolerance_ns);
      if (close_ns == NEVER) continue;
      if (close_ns - end_ns < worst_end_margin_ns[frame.port])
        worst_end_margin_ns[frame.port] = close_ns - end_ns;
      if (close_ns - end_ns < 100) near_close_frames++;
      if (end_ns > close_ns + tolerance_ns) begin
        u_h.fail($sformatf(
                 "port %0d: class %0d frame %0d of %0d bytes from %0d ns ends at %0d ns, its gate closed at %0d ns",
                 frame.port, tclass, frame.trailer_id(), frame.raw.size(), start_ns, end_ns,
                 close_ns));
      end
    end
  endtask


  // LISTS
  // Every window is long enough for the longest frame of its classes after
  // the path bound, so that no offered frame is too long for a list
  function automatic gate_list list_1g_first();
    gate_list list = new();
    list.cycle = 6000;
    list.add(8'h80, 2000);
    list.add(8'h00, 500);
    list.add(8'h7F, 2000);
    list.add(8'h0F, 1500);
    return list;
  endfunction

  function automatic gate_list list_1g_second();
    gate_list list = new();
    list.cycle = 7500;
    list.add(8'h0F, 3500);
    list.add(8'h80, 2000);
    list.add(8'h70, 2000);
    return list;
  endfunction

  // Classes 0 to 3 open over 17 entries of 200 ns, so that a 150-byte frame
  // needs its class open for more than eight entries ahead
  function automatic gate_list list_1g_long();
    gate_list list = new();
    list.cycle = 7500;
    repeat (17) list.add(8'h0F, 200);
    list.add(8'h80, 2000);
    list.add(8'h70, 2100);
    return list;
  endfunction

  function automatic gate_list list_10g_first();
    gate_list list = new();
    list.cycle = 2400;
    list.add(8'h80, 1000);
    list.add(8'h00, 200);
    list.add(8'h7F, 1200);
    return list;
  endfunction

  function automatic gate_list list_10g_second();
    gate_list list = new();
    list.cycle = 2600;
    list.add(8'h80, 1100);
    list.add(8'h7F, 1300);
    list.add(8'h00, 200);
    return list;
  endfunction

  function automatic int max_length(int port, int tclass);
    if (is_xgmii(port)) return tclass == 7 ? 150 : 350;
    return tclass inside {[0 : 3]} ? 150 : 100;
  endfunction

  // TRAFFIC
  function automatic int source_of(int port);
    if (port == 8) return 9;
    if (port == 9) return 8;
    return port + 4;
  endfunction

  function automatic logic [47:0] class_station(int port, int tclass);
    return u_h.station(port, tclass == 7 ? 7 : 0);
  endfunction

  // One frame per close of the port: each frame is timed to reach the switch
  // up to 2 us ahead of the next close of its class, and every frame aims at
  // a later close than the frame before, which keeps every window within its
  // capacity
  task automatic near_close_talker(int port, longint until_ns);
    longint last_target = -1;
    int source = source_of(port);
    while (now_ns() < until_ns) begin
      int tclass = $urandom_range(9) < 4 ? 7 : int'($urandom_range(6));
      int length = int'($urandom_range(max_length(port, tclass), 64));
      longint ingress_ns = wire_ns(source, length + 24) + 200;
      longint close_ns = next_close(port, tclass, now_ns() + ingress_ns + 100);
      longint arrive_ns;
      tb_frame frame;
      while (close_ns != NEVER && close_ns <= last_target)
        close_ns = next_close(port, tclass, next_open(port, tclass, close_ns + 1));
      if (close_ns == NEVER) begin
        #500ns;
        continue;
      end
      last_target = close_ns;
      arrive_ns = close_ns - longint'($urandom_range(2000));
      if (arrive_ns - ingress_ns > now_ns()) #((arrive_ns - ingress_ns - now_ns()) * 1ns);
      frame = make_frame(class_station(port, tclass), u_h.station(source, 3), length, u_h.new_id(),
                         1'b1, 1, 3'(tclass));
      u_h.send(source, frame);
    end
  endtask

  // Background on every other port, so that every express lane is loaded
  task automatic background(int source, int port, int gap_ns, longint until_ns);
    while (now_ns() < until_ns) begin
      int length = int'($urandom_range(1200, 60));
      int gap;
      u_h.send(source, make_frame(u_h.station(port), u_h.station(source), length, u_h.new_id()));

      // A cast call inside a delay stops Verilator, so the gap is drawn first
      gap = gap_ns + int'($urandom_range(gap_ns));
      #(gap * 1ns);
    end
  endtask

  // Long frames of the classes that a change closes, reaching the switch
  // just ahead of its change time
  task automatic long_before_change(int port, int tclass, longint change_ns, int count);
    int source = source_of(port);
    tb_frame frame;
    for (int i = 0; i < count; i++) begin
      int length = max_length(port, tclass) - int'($urandom_range(40));
      longint ingress_ns = wire_ns(source, length + 24) + 200;
      longint arrive_ns = change_ns - 200 - longint'(i) * (ingress_ns + 100);
      if (arrive_ns - ingress_ns > now_ns()) #((arrive_ns - ingress_ns - now_ns()) * 1ns);
      frame = make_frame(class_station(port, tclass), u_h.station(source, 4), length, u_h.new_id(),
                         1'b1, 1, 3'(tclass));
      change_frames[frame.id] = change_ns;
      u_h.send(source, frame);
    end
  endtask

  // REGISTER CHECKS
  int register_reads;
  int register_mismatches;

  // The oper gate states against the model over the cycles of the read
  task automatic poll_states(int port, longint until_ns);
    while (now_ns() < until_ns) begin
      logic [31:0] value;
      longint first_cycle = core_cycles;
      longint last_cycle;
      bit match = 1'b0;
      u_h.reg_read(gate_reg(port, GATE_OPER_STATES), value);
      last_cycle = core_cycles;
      for (longint c = first_cycle; c <= last_cycle; c++)
        if (states_at(port, u_h.ptp.ns_at(c)) == value[7:0]) match = 1'b1;
      register_reads++;
      if (!match) begin
        register_mismatches++;
        u_h.fail($sformatf("port %0d: OPER_GATE_STATES %02h between %0d and %0d ns, model %02h", port,
                           value[7:0], u_h.ptp.ns_at(first_cycle), u_h.ptp.ns_at(last_cycle),
                           states_at(port, u_h.ptp.ns_at(last_cycle))));
      end
      #((200 + $urandom_range(900)) * 1ns);
    end
  endtask

  // Rises of the interrupt output, one per change once the status is cleared
  longint irq_rise_cycles[$];
  always @(posedge u_h.irq) if (test_is("tb_top_gates")) irq_rise_cycles.push_back(core_cycles);

  task automatic clear_irq_after(longint change_ns);
    #((change_ns + 1000 - now_ns()) * 1ns);
    u_h.reg_write(GLOBAL_BASE + REG_IRQ_STATUS, 32'(1 << IRQ_GATE_CHANGE_BIT));
  endtask

  task automatic check_oper(int port, gate_list list);
    logic [31:0] value;
    longint base;
    u_h.reg_read(gate_reg(port, GATE_STATUS), value);
    if (value[1:0] != 2'b10)
      u_h.fail($sformatf("port %0d: GATE_STATUS %08h, expected running and no change pending",
                         port, value));
    u_h.reg_read(gate_reg(port, GATE_OPER_CYCLE), value);
    if (value != 32'(list.cycle))
      u_h.fail($sformatf("port %0d: OPER_CYCLE_TIME %0d, expected %0d", port, value, list.cycle));
    u_h.reg_read(gate_reg(port, GATE_OPER_EXTENSION), value);
    if (value != 32'(list.extension))
      u_h.fail($sformatf("port %0d: OPER_CYCLE_EXTENSION %0d, expected %0d", port, value,
                         list.extension));
    u_h.reg_read(gate_reg(port, GATE_OPER_LENGTH), value);
    if (value != 32'(list.length))
      u_h.fail($sformatf("port %0d: OPER_LIST_LENGTH %0d, expected %0d", port, value, list.length));
    read_time(port, GATE_OPER_BASE_NS, base);
    if (base != list.base)
      u_h.fail($sformatf("port %0d: OPER_BASE_TIME %0d, expected %0d", port, base, list.base));
    u_h.reg_read(gate_reg(port, GATE_CHANGE_ERROR), value);
    if (value != 0) u_h.fail($sformatf("port %0d: %0d change errors", port, value));

    // Oper list as written, with the offsets of its entries
    for (int i = 0; i < list.length; i++) begin
      int status;
      int index;
      entry_t result;
      u_h.table_command(TABLE_GATE_LIST, OP_READ, (port << 9) | (1 << 8) | i, '0, status, index,
                        result);
      if (status != STATUS_OK || result[31:0] != 32'(list.interval[i]) ||
          result[39:32] != list.gates[i] || result[95:64] != 32'(list.offset(i)))
        u_h.fail($sformatf(
                 "port %0d oper entry %0d: status %0d interval %0d gates %02h offset %0d, expected %0d %02h %0d",
                 port, i, status, result[31:0], result[39:32], result[95:64], list.interval[i],
                 list.gates[i], list.offset(i)));
    end
  endtask

  task automatic check_counters(int port);
    logic [31:0] late;
    logic [31:0] too_long;
    logic [31:0] overrun;
    u_h.reg_read(EGRESS_BASE + REG_EGR_LATE + 12'(4 * port), late);
    u_h.reg_read(EGRESS_BASE + REG_EGR_TOO_LONG + 12'(4 * port), too_long);
    u_h.reg_read(EGRESS_BASE + REG_EGR_TX_OVERRUN + 12'(4 * port), overrun);
    if (too_long != 0) u_h.fail($sformatf("port %0d: %0d copies dropped as too long", port, too_long));
    if (overrun != 0) u_h.fail($sformatf("port %0d: TX_OVERRUN counts %0d", port, overrun));
    $display("port %0d: %0d frames checked on the wire, %0d returned late, worst end %0d ns before its close",
             port, checked_frames[port], late, worst_end_margin_ns[port]);
  endtask

  // TEST
  gate_list second[N_LINE];

  initial if (test_is("tb_top_gates")) begin
    int status;
    longint start_ns;
    longint change_ns[N_LINE];
    longint plan_ns;
    void'($value$plusargs("run_ns=%d", run_ns));
    void'($value$plusargs("change_after_ns=%d", change_after_ns));
    u_h.open_captures("tb_top_gates");
    u_h.watchdog_cycles = longint'(real'(run_ns) * 0.36 * 1.3) + 1_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    u_h.egress_tap = new();
    foreach (worst_end_margin_ns[p]) worst_end_margin_ns[p] = NEVER;
    for (int p = 0; p < N_LINE; p++) begin
      u_h.fdb_static(1, u_h.station(p), mask_t'(1) << p);
      u_h.fdb_static(1, u_h.station(p, 7), mask_t'(1) << p);
    end
    foreach (GATED[i]) u_h.stream_add(i, u_h.station(GATED[i], 7), 1, 1'b0, status);
    u_h.reserve_class7(8, 8);
    u_h.reg_write(EGRESS_BASE + REG_EGR_PATH + 12'(4 * 1), SHORT_PATH);
    u_h.reg_write(EGRESS_BASE + REG_EGR_PATH + 12'(4 * 9), SHORT_PATH);

    // First lists, with a base time in the past
    foreach (GATED[i]) begin
      automatic int port = GATED[i];
      automatic gate_list list = is_xgmii(port) ? list_10g_first() : list_1g_first();
      list.base = 0;
      if (port == 9) list.extension = 1000;
      write_admin(port, list);
      u_h.reg_write(gate_reg(port, GATE_ADMIN_STATES), 32'hFF);
      u_h.reg_write(gate_reg(port, GATE_CONTROL), 32'd1);
      request_change(port, list);
    end
    foreach (GATED[i]) begin
      if (lists[GATED[i]][0].origin > now_ns())
        #((lists[GATED[i]][0].origin - now_ns() + 100) * 1ns);
    end
    u_h.reg_write(GLOBAL_BASE + REG_IRQ_STATUS, 32'(1 << IRQ_GATE_CHANGE_BIT));
    u_h.reg_write(GLOBAL_BASE + REG_IRQ_ENABLE, 32'(1 << IRQ_GATE_CHANGE_BIT));
    #200ns;
    irq_rise_cycles.delete();
    start_ns = now_ns();

    fork
      check_wire();
      poll_states(0, start_ns + run_ns);
      poll_states(8, start_ns + run_ns);
    join_none
    fork
      foreach (GATED[i]) begin
        automatic int port = GATED[i];
        fork
          near_close_talker(port, start_ns + run_ns);
        join_none
      end
      background(0, 4, 10_000, start_ns + run_ns);
      background(1, 5, 10_000, start_ns + run_ns);
      background(2, 6, 10_000, start_ns + run_ns);
      background(3, 7, 10_000, start_ns + run_ns);
      background(8, 4, 12_000, start_ns + run_ns);
      background(9, 6, 12_000, start_ns + run_ns);

      // Mid-run change on every gated port, each at its own time:
      // port 0 and 8 inside a window of the classes the new list closes
      // (DR-4), port 9 inside its cycle extension, port 1 on a cycle
      // boundary, port 2 from a base time in the past, port 3 in a gap
      begin
        gate_list old;
        #(change_after_ns * 1ns);
        plan_ns = now_ns() + 60_000;
        foreach (GATED[i]) begin
          automatic int port = GATED[i];
          automatic longint cycle_start;
          old = lists[port][0];
          second[port] = is_xgmii(port) ? list_10g_second() :
              (port == 3) ? list_1g_long() : list_1g_second();
          cycle_start = old.origin + ((plan_ns + 8000 * i - old.origin) / old.cycle + 1) * old.cycle;
          case (port)
            0: second[port].base = cycle_start + 3500;
            1: second[port].base = cycle_start;
            2: second[port].base = 7_777;
            3: second[port].base = cycle_start + 2200;
            8: second[port].base = cycle_start + 1800;
            default: second[port].base = cycle_start + old.cycle + 600;
          endcase
          write_admin(port, second[port]);
        end
        foreach (GATED[i]) begin
          automatic int port = GATED[i];
          request_change(port, second[port]);
          change_ns[port] = lists[port][1].origin;
        end
        fork
          long_before_change(0, 5, change_ns[0], 3);
          long_before_change(8, 2, change_ns[8], 4);
          long_before_change(9, 4, change_ns[9], 4);
          long_before_change(3, 7, change_ns[3], 2);
          begin
            longint order[$];
            foreach (GATED[i]) order.push_back(change_ns[GATED[i]]);
            order.sort();
            foreach (order[k]) clear_irq_after(order[k]);
          end
        join
      end
    join

    u_h.wait_drained();
    check_changes(change_ns);
    foreach (GATED[i]) begin
      check_oper(GATED[i], second[GATED[i]]);
      check_counters(GATED[i]);
      for (int c = 0; c < 8; c++)
        if (class_seen[GATED[i]][c] == 0)
          u_h.fail($sformatf("port %0d: no class %0d frame checked", GATED[i], c));
    end
    foreach (GATED[i]) u_h.check_stream(i);
    $display("gate cycles run: 10G %0d, 1G %0d; %0d frames ended within 100 ns of their close",
             run_ns / 2500, run_ns / 6750, near_close_frames);
    $display("long frames offered just before a change: %0d sent before it, %0d after it",
             change_frames_before, change_frames_after);
    if (change_frames_before + change_frames_after != change_frames.size())
      u_h.fail($sformatf("%0d of %0d long frames offered before a change were seen",
                         change_frames_before + change_frames_after, change_frames.size()));
    $display("%0d register reads of the gate states, %0d mismatches", register_reads,
             register_mismatches);
    u_h.finish_test(run_ns / 1000);
  end

  // Every change raised the interrupt within a few cycles of its change time
  task automatic check_changes(longint change_ns[N_LINE]);
    longint edges[$];
    foreach (GATED[i])
      edges.push_back(u_h.ptp.edge_at(longint'(real'(change_ns[GATED[i]]) * 0.36) - 20,
                                      change_ns[GATED[i]]));
    edges.sort();
    if (irq_rise_cycles.size() != edges.size())
      u_h.fail($sformatf("%0d rises of the interrupt for %0d gate changes", irq_rise_cycles.size(),
                         edges.size()));
    foreach (edges[k]) begin
      if (k >= irq_rise_cycles.size()) break;
      $display("gate change at edge %0d: interrupt %0d cycles later", edges[k],
               irq_rise_cycles[k] - edges[k]);
      if (irq_rise_cycles[k] - edges[k] < 1 || irq_rise_cycles[k] - edges[k] > 6)
        u_h.fail($sformatf("gate change at edge %0d raised the interrupt at edge %0d", edges[k],
                           irq_rise_cycles[k]));
    end
  endtask
end
