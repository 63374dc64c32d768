// Gate list changes that land while a frame of a class open on both sides of Tc is on the wire.

if (1) begin : tb_top_gate_midframe
  `include "tb_gate_lists.svh"

  localparam int N_CHANGES = 4;
  localparam int MIDFRAME_PORTS[2] = '{0, 8};

  // Lists A and B alternate. At A to B class 5 is open in A's last entry and
  // in B's first and class 2 closes at Tc, and at B to A the other way round.
  function automatic gate_list list_a(int port);
    gate_list list = new();
    if (is_xgmii(port)) begin
      list.cycle = 5000;
      list.add(8'h84, 2200);
      list.add(8'h00, 500);
      list.add(8'h24, 2300);
    end else begin
      list.cycle = 29_000;
      list.add(8'h84, 14_000);
      list.add(8'h00, 1000);
      list.add(8'h24, 14_000);
    end
    return list;
  endfunction

  function automatic gate_list list_b(int port);
    gate_list list = new();
    if (is_xgmii(port)) begin
      list.cycle = 5000;
      list.add(8'h20, 2200);
      list.add(8'h80, 500);
      list.add(8'h04, 2300);
    end else begin
      list.cycle = 30_000;
      list.add(8'h20, 14_000);
      list.add(8'h80, 2000);
      list.add(8'h04, 14_000);
    end
    return list;
  endfunction

  // WIRE CHECK
  int checked[N_LINE];
  int across[N_LINE];  // frames on the wire at a change time
  int ended_at_close[N_LINE];  // frames of the class that the change closed, ending before it

  task automatic check_midframe_wire();
    tb_frame frame;
    tb_decision decision;
    forever begin
      longint start_ns;
      longint end_ns;
      longint close_ns;
      longint tolerance_ns;
      logic [7:0] at_start;
      logic [7:0] after_start;
      int tclass;
      u_h.egress_tap.get(frame);
      if (frame.port >= N_LINE || lists[frame.port].size() == 0) continue;
      if (frame.trailer_id() < 0 || !u_h.scoreboard.decisions.exists(int'(frame.trailer_id())))
        continue;
      decision = u_h.scoreboard.decisions[int'(frame.trailer_id())];
      tclass = decision.tclass;
      start_ns = u_h.ptp.ns_at(frame.sfd_cycle) + longint'(frame.sfd_extra_ns);
      end_ns = start_ns + wire_ns(frame.port, frame.raw.size());
      tolerance_ns = longint'(line_period_ps(frame.port) / 1000.0) + 3;
      checked[frame.port]++;
      for (int k = 1; k < lists[frame.port].size(); k++) begin
        longint change_ns = lists[frame.port][k].origin;
        if (change_ns > start_ns && change_ns < end_ns) begin
          across[frame.port]++;
          u_h.model.hit("gate change mid-frame");
        end
        if (end_ns <= change_ns && end_ns > change_ns - 2000 &&
            !lists[frame.port][k].gates[0][tclass])
          ended_at_close[frame.port]++;
      end
      at_start = states_at(frame.port, start_ns);
      after_start = states_at(frame.port, start_ns + tolerance_ns);
      if (!at_start[tclass] && !after_start[tclass]) begin
        u_h.fail($sformatf("port %0d: class %0d frame %0d starts at %0d ns with its gate closed",
                           frame.port, tclass, frame.trailer_id(), start_ns));
        continue;
      end
      close_ns = next_close(frame.port, tclass, start_ns);
      if (close_ns == start_ns) close_ns = next_close(frame.port, tclass, start_ns + tolerance_ns);
      if (close_ns != NEVER && end_ns > close_ns + tolerance_ns)
        u_h.fail($sformatf(
                 "port %0d: class %0d frame %0d of %0d bytes from %0d ns ends at %0d ns, its gate closed at %0d ns",
                 frame.port, tclass, frame.trailer_id(), frame.raw.size(), start_ns, end_ns,
                 close_ns));
    end
  endtask

  // Two long frames of each class from four 1G ports, reaching the switch
  // together just before the last entry of the old list opens, so that the
  // second frame of the class kept open is selected before Tc and ends after
  // it
  function automatic int source_of(int port, int index);
    return (port == 0) ? ((index < 3) ? 1 + index : 9) : 4 + index;
  endfunction

  task automatic offer_one(int port, int index, longint arrive_ns);
    int source = source_of(port, index);
    int tclass = (index < 2) ? 5 : 2;
    int length = (is_xgmii(port) && tclass == 2) ? 1000 : 1518;
    longint ingress_ns = wire_ns(source, length + 24) + 200;
    if (arrive_ns - ingress_ns > now_ns()) #((arrive_ns - ingress_ns - now_ns()) * 1ns);
    u_h.send(source, make_frame(u_h.station(port, 7), u_h.station(source, 4), length,
                                u_h.new_id(), 1'b1, 1, 3'(tclass)));
  endtask

  task automatic offer_before(int port, longint change_ns, longint last_entry_ns);
    for (int index = 0; index < 4; index++) begin
      fork
        automatic int source_index = index;
        offer_one(port, source_index, change_ns - last_entry_ns - 800);
      join_none
    end
  endtask

  semaphore program_lock = new(1);

  task automatic change_series(int port);
    for (int k = 0; k < N_CHANGES; k++) begin
      gate_list old = lists[port][lists[port].size()-1];
      gate_list next = (k % 2 == 0) ? list_b(port) : list_a(port);
      longint cycles_ahead = is_xgmii(port) ? 6 : 2;
      longint last_entry_ns = old.interval[old.length-1];
      next.base = old.origin + ((now_ns() - old.origin) / old.cycle + cycles_ahead) * old.cycle;
      // the two series share the table interface
      program_lock.get();
      write_admin(port, next);
      request_change(port, next);
      program_lock.put();
      fork
        offer_before(port, next.origin, last_entry_ns);
      join_none
      #((next.origin - now_ns() + next.cycle) * 1ns);
    end
  endtask

  initial if (test_is("tb_top_gate_midframe")) begin
    int status;
    u_h.open_captures("tb_top_gate_midframe");
    u_h.watchdog_cycles = 2_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    u_h.egress_tap = new();
    for (int p = 0; p < N_LINE; p++) u_h.fdb_static(1, u_h.station(p, 7), mask_t'(1) << p);
    foreach (MIDFRAME_PORTS[i])
      u_h.stream_add(i, u_h.station(MIDFRAME_PORTS[i], 7), 1, 1'b0, status);

    // List A from a base time in the past
    foreach (MIDFRAME_PORTS[i]) begin
      automatic int port = MIDFRAME_PORTS[i];
      automatic gate_list list = list_a(port);
      list.base = 0;
      write_admin(port, list);
      u_h.reg_write(gate_reg(port, GATE_ADMIN_STATES), 32'hFF);
      u_h.reg_write(gate_reg(port, GATE_CONTROL), 32'd1);
      request_change(port, list);
    end
    foreach (MIDFRAME_PORTS[i])
      if (lists[MIDFRAME_PORTS[i]][0].origin > now_ns())
        #((lists[MIDFRAME_PORTS[i]][0].origin - now_ns() + 100) * 1ns);

    fork
      check_midframe_wire();
    join_none
    fork
      change_series(0);
      change_series(8);
    join
    u_h.wait_drained();

    foreach (MIDFRAME_PORTS[i]) begin
      automatic int port = MIDFRAME_PORTS[i];
      logic [31:0] too_long;
      $display("port %0d: %0d frames checked, %0d on the wire at a change, %0d of a closing class ending within 2 us before it",
               port, checked[port], across[port], ended_at_close[port]);
      if (across[port] == 0)
        u_h.fail($sformatf("port %0d: no frame was on the wire at a change", port));
      u_h.reg_read(EGRESS_BASE + 12'hAC0 + 12'(4 * port), too_long);
      if (too_long != 0)
        u_h.fail($sformatf("port %0d: %0d copies dropped as too long", port, too_long));
      u_h.check_stream(i);
    end
    u_h.finish_test(N_CHANGES * 6);
  end
end
