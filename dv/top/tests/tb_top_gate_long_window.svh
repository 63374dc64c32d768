// A 30 ms window whose long preemptable frame waits behind express load across steps near its close.

if (1) begin : tb_top_gate_long_window
  `include "tb_gate_lists.svh"

  localparam int PORT = 1;  // 1G, preemption active
  localparam int EXPRESS_SOURCE = 8;
  localparam int LONG_SOURCE = 0;
  localparam int LONG_CLASS = 2;
  localparam int EXPRESS_CLASS = 7;
  localparam longint WINDOW_NS = 30_000_000;
  localparam longint GAP_NS = 200_000;
  localparam int EXPRESS_LENGTH = 1500;
  localparam int LONG_LENGTH = 1500;
  localparam logic [11:0] REG_EGR_LATE = 12'hA80;
  localparam logic [11:0] REG_EGR_TOO_LONG = 12'hAC0;

  // WIRE CHECK
  // Every frame on the port starts, at its first SFD, with its class open
  // in the programmed timeline at the PTP time of the wire
  int checked;
  int long_seen;
  int closed_starts;

  task automatic watch_wire();
    tb_frame frame;
    tb_decision decision;
    forever begin
      longint start_ns;
      longint tolerance_ns;
      logic [7:0] at_start;
      logic [7:0] after_start;
      int tclass;
      u_h.egress_tap.get(frame);
      if (frame.port != PORT) continue;
      if (frame.trailer_id() < 0 || !u_h.scoreboard.decisions.exists(int'(frame.trailer_id())))
        continue;
      decision = u_h.scoreboard.decisions[int'(frame.trailer_id())];
      tclass = decision.tclass;
      start_ns = u_h.ptp.ns_at(frame.sfd_cycle) + longint'(frame.sfd_extra_ns);
      tolerance_ns = longint'(line_period_ps(PORT) / 1000.0) + 3;
      checked++;
      at_start = states_at(PORT, start_ns);
      after_start = states_at(PORT, start_ns + tolerance_ns);
      if (tclass == LONG_CLASS) begin
        long_seen++;
        $display("class %0d frame %0d starts at %0d ns in %0d fragments", tclass,
                 frame.trailer_id(), start_ns, frame.fragments);
      end
      if (!at_start[tclass] && !after_start[tclass]) begin
        closed_starts++;
        u_h.fail($sformatf("port %0d: class %0d frame %0d starts at %0d ns with its gate closed (%02h)",
                           PORT, tclass, frame.trailer_id(), start_ns, at_start));
      end
    end
  endtask

  // EXPRESS LOAD
  // A burst of three frames, then one every 11.5 us from a 10G port, a
  // little above the rate of the 1G port, so that an express frame is
  // always waiting when the one on the wire ends
  bit load_on;

  task automatic express_load();
    forever begin
      wait (load_on);
      repeat (3) begin
        u_h.send(EXPRESS_SOURCE, make_frame(u_h.station(PORT, 7), u_h.station(EXPRESS_SOURCE, 1),
                                            EXPRESS_LENGTH, u_h.new_id(), 1'b1, 1, 3'(EXPRESS_CLASS)));
        #1300ns;
      end
      while (load_on) begin
        #11500ns;
        u_h.send(EXPRESS_SOURCE, make_frame(u_h.station(PORT, 7), u_h.station(EXPRESS_SOURCE, 1),
                                            EXPRESS_LENGTH, u_h.new_id(), 1'b1, 1, 3'(EXPRESS_CLASS)));
      end
    end
  endtask

  task automatic send_long();
    u_h.send(LONG_SOURCE, make_frame(u_h.station(PORT, 2), u_h.station(LONG_SOURCE, 2), LONG_LENGTH,
                                     u_h.new_id(), 1'b1, 1, 3'(LONG_CLASS)));
  endtask

  task automatic wait_until_ns(longint t);
    while (now_ns() < t) #1us;
  endtask

  initial if (test_is("tb_top_gate_long_window")) begin
    int status;
    gate_list list;
    longint close_ns;
    logic [31:0] late;
    logic [31:0] too_long;
    u_h.open_captures("tb_top_gate_long_window");
    u_h.watchdog_cycles = 3_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    u_h.egress_tap = new();
    u_h.fdb_static(1, u_h.station(PORT, 7), mask_t'(1) << PORT);
    u_h.fdb_static(1, u_h.station(PORT, 2), mask_t'(1) << PORT);
    u_h.stream_add(0, u_h.station(PORT, 7), 1, 1'b0, status);
    u_h.stream_add(1, u_h.station(PORT, 2), 1, 1'b0, status);
    u_h.lane_map(PORT, 8'(1 << LONG_CLASS));
    u_h.merge_enable(PORT, 1'b1);

    // Class 2 open for 30 ms, closed for 200 us; express class 7 always open
    list = new();
    list.cycle = WINDOW_NS + GAP_NS;
    list.add(8'h84, WINDOW_NS);
    list.add(8'h80, GAP_NS);
    list.base = now_ns() + 50_000;
    write_admin(PORT, list);
    u_h.reg_write(gate_reg(PORT, GATE_ADMIN_STATES), 32'hFF);
    u_h.reg_write(gate_reg(PORT, GATE_CONTROL), 32'd1);
    request_change(PORT, list);
    wait_until_ns(lists[PORT][0].origin + 1000);
    close_ns = lists[PORT][0].origin + WINDOW_NS;
    fork
      watch_wire();
      express_load();
    join_none

    // The long frame is selected with its close 30 ms away and waits
    // behind the express frames. A step brings the close 60 us near.
    load_on = 1'b1;
    #40us;
    send_long();
    #30us;
    u_h.time_step(close_ns - 60_000 - now_ns() - TIME_STEP_LEAD_NS);
    wait_until_ns(close_ns + 30_000);
    load_on = 1'b0;
    wait_until_ns(close_ns + GAP_NS + 60_000);

    // Class 2 open again: another long frame waits, and a step goes back 5 ms
    load_on = 1'b1;
    #40us;
    send_long();
    #30us;
    u_h.time_step(-5_000_000);
    #30us;
    load_on = 1'b0;
    u_h.wait_drained();

    u_h.reg_read(EGRESS_BASE + REG_EGR_LATE + 12'(4 * PORT), late);
    u_h.reg_read(EGRESS_BASE + REG_EGR_TOO_LONG + 12'(4 * PORT), too_long);
    $display("port %0d: %0d frames checked on the wire, %0d of class %0d, %0d started closed, %0d returned late",
             PORT, checked, long_seen, LONG_CLASS, closed_starts, late);
    if (long_seen != 2) u_h.fail($sformatf("%0d long frames seen, 2 sent", long_seen));
    // each long frame waited unstarted across a step, so it came back late
    if (late < 2) u_h.fail($sformatf("port %0d: %0d copies returned late, at least 2 expected", PORT, late));
    if (too_long != 0) u_h.fail($sformatf("port %0d: %0d copies dropped as too long", PORT, too_long));
    u_h.check_stream(0);
    u_h.check_stream(1);
    u_h.finish_test(checked);
  end
end
