// A class closed by a write of the admin gate states or of the gate enable while no list runs, with long copies of it selected and queued.

if (1) begin : tb_top_gate_admin
  `include "tb_gate_lists.svh"

  localparam int PORT = 5;  // 1G egress under test
  localparam int LONG_FROM = 9;  // 10G source of the long class 0 copies
  localparam int SHORT_FROM = 2;  // source of short class 5 frames, whose gate stays open
  localparam int CLOSED_CLASS = 0;
  localparam int OPEN_CLASS = 5;
  localparam int LONG_FRAMES = 14;
  localparam int CLOSED_NS = 60_000;
  localparam int INTO_NS[2] = '{3_000, 11_000};

  // A copy that MAC tx has not started when the write lands must not start
  // later. The allowance is the bound on the gate generation's way to MAC
  // tx, through which the scheduler tells MAC tx of a change, plus the
  // preamble ahead of the SFD at 1 Gb/s.
  localparam longint ALLOWANCE_PS = 200_000 + 64_000;

  typedef struct {
    string name;
    longint closed_ps;  // end of the write that closes the class
    longint reopened_ps;  // start of the write that opens it again
    int late_starts;
    int open_class_starts;
    int closed_class_after;
  } scenario_t;

  scenario_t scenarios[$];
  int current = -1;

  // Frames of the port under test against the open interval of the scenario
  task automatic watch_port();
    tb_frame frame;
    forever begin
      longint id;
      int tclass;
      u_h.egress_tap.get(frame);
      if (frame.port != PORT || current < 0) continue;
      id = frame.trailer_id();
      if (id < 0 || !u_h.scoreboard.decisions.exists(int'(id))) continue;
      tclass = u_h.scoreboard.decisions[int'(id)].tclass;
      if (scenarios[current].closed_ps < 0) continue;
      if (scenarios[current].reopened_ps >= 0 && frame.sfd_ps > scenarios[current].reopened_ps) begin
        if (tclass == CLOSED_CLASS) scenarios[current].closed_class_after++;
        continue;
      end
      if (frame.sfd_ps <= scenarios[current].closed_ps + ALLOWANCE_PS) continue;
      if (tclass == OPEN_CLASS) scenarios[current].open_class_starts++;
      if (tclass == CLOSED_CLASS) begin
        scenarios[current].late_starts++;
        u_h.fail($sformatf("%s: class %0d copy %0d of %0d bytes started %0d ns after its gate closed",
                           scenarios[current].name, tclass, id, frame.length(),
                           (frame.sfd_ps - 64_000 - scenarios[current].closed_ps) / 1000));
      end
    end
  endtask

  // Long class 0 copies from a 10G port oversubscribe the 1G port, so one is
  // on the wire, the next is selected and the others are queued, and short
  // class 5 frames run beside them
  task automatic offer_load();
    repeat (LONG_FRAMES)
      u_h.send(LONG_FROM, make_frame(u_h.station(PORT), u_h.station(LONG_FROM), 1514,
                                     u_h.new_id()));
    fork
      repeat (30) begin
        u_h.send(SHORT_FROM, make_frame(u_h.station(PORT), u_h.station(SHORT_FROM), 64,
                                        u_h.new_id(), 1'b1, 12'd1, 3'(OPEN_CLASS)));
        #5us;
      end
    join_none
  endtask

  // A long copy that has been on the wire for into_ns. At 3 us the copy is
  // still being read and the next one is queued; 1.2 us before its end the
  // next copy has been selected and its first words wait in the lane.
  task automatic wait_long_copy(int into_ns);
    forever begin
      longint start_ps;
      @(posedge u_h.gmii_tx_en[PORT]);
      start_ps = u_h.now_ps();
      while (u_h.gmii_tx_en[PORT] === 1'b1 && u_h.now_ps() < start_ps + longint'(into_ns) * 1000)
        @(posedge u_h.gmii_tx_clk);
      if (u_h.gmii_tx_en[PORT] === 1'b1) return;
    end
  endtask

  task automatic run(string name, int into_ns, logic [7:0] close_register,
                     logic [31:0] close_value, logic [7:0] open_register,
                     logic [31:0] open_value);
    scenario_t scenario;
    scenario.name = $sformatf("%s %0d ns into a long copy", name, into_ns);
    scenario.closed_ps = -1;
    scenario.reopened_ps = -1;
    scenarios.push_back(scenario);
    current = scenarios.size() - 1;

    offer_load();
    repeat (2) @(negedge u_h.gmii_tx_en[PORT]);
    wait_long_copy(into_ns);
    u_h.reg_write(gate_reg(PORT, close_register), close_value);
    scenarios[current].closed_ps = u_h.now_ps();
    $display("%s: class %0d closed at %0d ps", scenarios[current].name, CLOSED_CLASS,
             scenarios[current].closed_ps);
    #(CLOSED_NS * 1ns);
    scenarios[current].reopened_ps = u_h.now_ps();
    u_h.reg_write(gate_reg(PORT, open_register), open_value);
    u_h.wait_drained();
  endtask

  initial if (test_is("tb_top_gate_admin")) begin
    u_h.open_captures("tb_top_gate_admin");
    u_h.watchdog_cycles = 3_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    for (int p = 0; p < N_LINE; p++) u_h.fdb_static(1, u_h.station(p), mask_t'(1) << p);
    u_h.egress_tap = new();
    fork
      watch_port();
    join_none

    foreach (INTO_NS[i]) begin
      // Gates enabled with no list, and the admin states close class 0
      u_h.reg_write(gate_reg(PORT, GATE_ADMIN_STATES), 32'hFF);
      u_h.reg_write(gate_reg(PORT, GATE_CONTROL), 32'd1);
      run("admin states written", INTO_NS[i], GATE_ADMIN_STATES,
          32'hFF & ~(32'd1 << CLOSED_CLASS), GATE_ADMIN_STATES, 32'hFF);

      // Gates disabled with class 0 closed in the admin states, and the
      // enable closes it
      u_h.reg_write(gate_reg(PORT, GATE_CONTROL), 32'd0);
      u_h.reg_write(gate_reg(PORT, GATE_ADMIN_STATES), 32'hFF & ~(32'd1 << CLOSED_CLASS));
      run("gate enable set", INTO_NS[i], GATE_CONTROL, 32'd1, GATE_ADMIN_STATES, 32'hFF);
      u_h.reg_write(gate_reg(PORT, GATE_CONTROL), 32'd0);
    end

    foreach (scenarios[i]) begin
      $display("%s: %0d class %0d starts while closed, %0d class %0d starts meanwhile, %0d class %0d copies after reopening",
               scenarios[i].name, scenarios[i].late_starts, CLOSED_CLASS,
               scenarios[i].open_class_starts, OPEN_CLASS, scenarios[i].closed_class_after,
               CLOSED_CLASS);
      if (scenarios[i].open_class_starts == 0)
        u_h.fail($sformatf("%s: no class %0d frame left while class %0d was closed",
                           scenarios[i].name, OPEN_CLASS, CLOSED_CLASS));
      if (scenarios[i].closed_class_after == 0)
        u_h.fail($sformatf("%s: no class %0d copy was left for the reopened gate",
                           scenarios[i].name, CLOSED_CLASS));
    end
    u_h.finish_test(4 * LONG_FRAMES);
  end
end
