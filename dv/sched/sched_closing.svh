  // CLOSING CHANGE
  // Class 7 is open in every entry of the oper list. Copies of it wait on
  // their lane behind more than 510 bytes of other copies while a change is
  // requested whose first entry closes class 7, at the earliest Tc that the
  // request allows.
  localparam int unsigned CLOSING_PORT = 0;
  localparam int unsigned WAIT_CLASS = 7;
  longint new_closed_ns = 20_000;  // class 7 closed from Tc this long
  localparam longint CLOSED_SLACK_NS = 12;  // a gate change lands within a cycle or so
  localparam longint GENERATION_REACH_NS = 300 * 3 + 200;  // acceptance and the crossing

  typedef enum {
    REQUEST_ACCEPTED,
    REQUEST_STEP_SHORT,  // accepted, a step forward that stays before Tc
    REQUEST_STEP_PAST,  // accepted, a step forward past Tc
    REQUEST_STEP_BACK,
    REQUEST_REFUSED,  // ADMIN_LIST_LENGTH 0, refused at once
    REQUEST_SHORT_ENTRY,  // refused at the acceptance
    REQUEST_CANCELLED  // a step pending during the preparation
  } request_e;

  typedef enum {
    LOAD_EXPRESS,  // class 7 and class 6 express
    LOAD_BEHIND_EXPRESS,  // class 7 preemptable, class 5 express
    LOAD_PREEMPTABLE,  // class 7 and class 6 preemptable
    LOAD_BOTH  // class 7 behind class 5 express, class 6 behind class 4 preemptable
  } load_e;

  longint closing_base_lead = 33;  // the CONFIG_CHANGE write is taken this long after the base write began
  int unsigned wait_ids[$];  // class 7 copies of the round
  bit wire_checked[int unsigned];
  int unsigned closed_starts = 0;
  int unsigned rounds_returned = 0;
  int unsigned delay_samples[$];  // Tc minus t0 of each accepted request

  // No copy of the port starts while the model has its class closed, near
  // steps too, with the slack of a gate change either side. The process
  // exists in this scenario alone, because one more static process would
  // reseed the main sequence of every other scenario.
  if (SCENARIO == SCENARIO_CLOSING) begin : g_closing_starts
    always @(negedge clk) begin
      if (rst_n && checks_on) begin
        foreach (copies[id]) begin
          if (copies[id].port == CLOSING_PORT && copies[id].state == COPY_WIRE && !wire_checked.exists(
                  id
              )) begin
            int unsigned c;
            wire_checked[id] = 1'b1;
            c = copies[id].tclass;
            if (!gates[CLOSING_PORT].gates[c] && copies[id].start_ns > gates[CLOSING_PORT].last_close[c] + CLOSED_SLACK_NS &&
                copies[id].start_ns > last_step_ns + CLOSED_SLACK_NS) begin
              closed_starts++;
              fail($sformatf(
                   "port %0d: copy %0d class %0d (%0d bytes, lane %0d) starts at %0d, class closed since %0d (change at %0d)",
                   CLOSING_PORT,
                   id,
                   c,
                   copies[id].wire_length,
                   copies[id].preempt,
                   copies[id].start_ns,
                   gates[CLOSING_PORT].last_close[c],
                   gates[CLOSING_PORT].change_time
                   ));
            end
          end
        end
      end
    end
  end

  function automatic gate_config_t always_open_list();
    gate_config_t list;
    list = empty_list(0);
    add_entry(list, 8'hff, 40_000);
    add_entry(list, 8'h8f, 10_000);
    close_cycle(list);
    list.base = master_ns;
    return list;
  endfunction

  function automatic gate_config_t closing_list(logic [7:0] closed);
    gate_config_t list;
    list = empty_list(0);
    add_entry(list, ~closed, new_closed_ns);
    add_entry(list, 8'hff, 20_000);
    close_cycle(list);
    return list;
  endfunction

  // A step that starts at once, also while a change is prepared, which it
  // cancels
  task automatic step_at_once(longint offset);
    while (step_pending) @(posedge clk);
    step_at = master_ns + STEP_LEAD;
    step_offset = offset;
    step_pending = 1'b1;
    step_window = 1'b1;
    step_command_cycle = cycle;
  endtask

  // Waits until the copy has left its queue for a lane
  task automatic wait_on_lane(int unsigned id);
    longint start;
    start = cycle;
    while (copies[id].state == COPY_QUEUED && cycle < start + 20_000) @(posedge clk);
    if (copies[id].state == COPY_QUEUED) fail($sformatf("copy %0d never left its queue", id));
  endtask

  task automatic closing_round(request_e kind, load_e load, bit preempt);
    gate_config_t list;
    longint taken;
    longint request_ns;
    longint base_ns;
    int unsigned ahead;
    int unsigned load_class;
    int unsigned count;
    int unsigned first_id;
    bit accepted;

    // an idle port with the always-open list in force
    wait_drained(2_000_000);
    case (load)
      LOAD_EXPRESS: set_lanes(CLOSING_PORT, 8'h00);
      LOAD_BEHIND_EXPRESS: set_lanes(CLOSING_PORT, 8'h80);
      LOAD_PREEMPTABLE: set_lanes(CLOSING_PORT, 8'hc0);
      default: set_lanes(CLOSING_PORT, 8'h50);
    endcase
    preempt_active[CLOSING_PORT] = preempt;
    program_list(CLOSING_PORT, always_open_list(), 1'b1);
    wait_changes();
    wait_drained(2_000_000);

    // the new list in the admin table before the load
    new_closed_ns = $urandom_range(0, 3) == 0 ? longint'($urandom_range(1_000, 4_000)) :
        longint'($urandom_range(5_000, 30_000));
    list = closing_list((load == LOAD_BOTH) ? 8'hc0 : 8'h80);
    if (kind == REQUEST_SHORT_ENTRY) list.entries[0].interval = 20;
    for (int unsigned i = 0; i < list.length; i++) write_entry(CLOSING_PORT, i, list.entries[i]);
    gate_write(CLOSING_PORT, 8'h08, (kind == REQUEST_REFUSED) ? 32'd0 : 32'(list.length), taken);
    gate_write(CLOSING_PORT, 8'h18, 32'(list.cycle), taken);
    gate_write(CLOSING_PORT, 8'h1C, 32'(list.extension), taken);
    if (kind == REQUEST_REFUSED) list.length = 0;

    // early in entry 0 of the old list, so that the load classes are open
    while (!(gates[CLOSING_PORT].pointer == 0 && master_ns < gates[CLOSING_PORT].cycle_start + 3_000))
      @(posedge clk);

    // copies ahead, then the class 7 copies behind them, and with both
    // lanes loaded class 6 copies behind class 4 on the preemptable lane
    ahead = 0;
    wait_ids.delete();
    for (int lane_load = 0; lane_load < ((load == LOAD_BOTH) ? 2 : 1); lane_load++) begin
      int unsigned lane_ahead;
      load_class = (load == LOAD_BEHIND_EXPRESS || load == LOAD_BOTH) ? 5 : 6;
      if (lane_load == 1) load_class = 4;
      lane_ahead = 0;
      first_id   = 0;
      while (lane_ahead < 520 + $urandom_range(
          0, 1500
      )) begin
        int unsigned length;
        int unsigned id;
        length = $urandom_range(500, 1518);
        id = offer(CLOSING_PORT, load_class, length);
        if (first_id == 0) first_id = id;
        lane_ahead += length;
      end
      wait_on_lane(first_id);
      ahead += lane_ahead;
    end
    count = $urandom_range(1, 4);
    for (int k = 0; k < count; k++) begin
      wait_ids.push_back(offer(CLOSING_PORT, WAIT_CLASS, $urandom_range(60, 600)));
      if (load == LOAD_BOTH) wait_ids.push_back(offer(CLOSING_PORT, 6, $urandom_range(60, 600)));
    end
    foreach (wait_ids[k]) wait_on_lane(wait_ids[k]);

    // the request, with Tc at the setup margin
    request_ns = master_ns;
    base_ns = request_ns + 4096 + closing_base_lead;
    list.base = base_ns;
    write_time(CLOSING_PORT, 8'h0C, base_ns);
    gate_write(CLOSING_PORT, 8'h24, 32'h1, taken);
    // more class 7 copies during the preparation and after the acceptance
    fork
      begin
        int unsigned later;
        later = $urandom_range(0, 3);
        for (int k = 0; k < later; k++) begin
          wait_ns(longint'($urandom_range(0, 1_500)));
          void'(offer(CLOSING_PORT, WAIT_CLASS, $urandom_range(60, 1518)));
        end
      end
    join_none
    gates[CLOSING_PORT].admin = list;
    cache_dirty[CLOSING_PORT] = 1'b1;
    accepted = gates[CLOSING_PORT].request_change(taken);
    last_request_cycle[CLOSING_PORT] = cycle;
    $display(
        "%s: %s %s preempt %0b, %0d bytes ahead, %0d waiting copies, request at %0d (%0d after the write began), Tc %0d (%0d after it), closed for %0d",
        NAME, kind.name(), load.name(), preempt, ahead, wait_ids.size(), taken, taken - request_ns,
        gates[CLOSING_PORT].change_time, gates[CLOSING_PORT].change_time - taken, new_closed_ns);
    if (accepted && gates[CLOSING_PORT].change_time - taken > 4096 + 8)
      fail($sformatf(
           "stimulus: Tc %0d ns after the request", gates[CLOSING_PORT].change_time - taken));
    if (accepted) delay_samples.push_back(int'(gates[CLOSING_PORT].change_time - taken));
    if (accepted == (kind inside {REQUEST_REFUSED, REQUEST_SHORT_ENTRY}))
      fail($sformatf(
           "stimulus: %s request %s by the model", kind.name(), accepted ? "accepted" : "refused"));

    case (kind)
      REQUEST_STEP_SHORT, REQUEST_STEP_PAST, REQUEST_STEP_BACK: begin
        // lands after the acceptance and before Tc
        repeat (720 - 12) @(posedge clk);
        step_at_once((kind == REQUEST_STEP_SHORT) ? longint'($urandom_range(50, 400
                     )) : (kind == REQUEST_STEP_PAST) ? longint'($urandom_range(1_500, 30_000
                     )) : -longint'($urandom_range(1_000, 40_000)));
      end
      REQUEST_SHORT_ENTRY: repeat (320) @(posedge clk);
      REQUEST_CANCELLED: begin
        // the step becomes pending during the preparation and cancels the
        // change there, so the model drops it then
        repeat ($urandom_range(0, 250)) @(posedge clk);
        step_at_once(longint'($urandom_range(1_000, 30_000)));
        if (gates[CLOSING_PORT].pending) begin
          gates[CLOSING_PORT].pending = 1'b0;
          gates[CLOSING_PORT].errors++;
          gates[CLOSING_PORT].place(master_ns, 1'b0);
          cache_dirty[CLOSING_PORT] = 1'b1;
        end
      end
      default: ;
    endcase
    while (gates[CLOSING_PORT].pending) @(posedge clk);
    wait fork;
    wait_drained(2_000_000);

    // copies that waited past the new generation's arrival come back late,
    // and none where the old list stays in force with no step
    foreach (wait_ids[k]) begin
      int unsigned id;
      id = wait_ids[k];
      if (kind inside {REQUEST_REFUSED, REQUEST_SHORT_ENTRY}) begin
        if (copies[id].late_returns != 0)
          fail($sformatf(
               "%s: copy %0d returned late %0d times, the old list still in force",
               kind.name(),
               id,
               copies[id].late_returns
               ));
      end else if (kind == REQUEST_ACCEPTED && copies[id].start_ns > taken + GENERATION_REACH_NS + 200 &&
                   copies[id].late_returns == 0) begin
        fail($sformatf(
             "copy %0d of the old generation started at %0d, %0d ns after the request, with no late return",
             id,
             copies[id].start_ns,
             copies[id].start_ns - taken
             ));
      end
      if (copies[id].late_returns != 0) rounds_returned++;
    end
  endtask

  task automatic closing_run();
    request_e kinds[$];
    void'($value$plusargs("base_lead=%d", closing_base_lead));
    frag_k[CLOSING_PORT] = 0;
    // the other port runs a list too, so that its remain follows the steps
    program_list(1, always_open_list(), 1'b1);
    kinds = '{
        REQUEST_ACCEPTED,
        REQUEST_ACCEPTED,
        REQUEST_STEP_SHORT,
        REQUEST_STEP_PAST,
        REQUEST_STEP_BACK,
        REQUEST_REFUSED,
        REQUEST_SHORT_ENTRY,
        REQUEST_CANCELLED
    };
    kinds.shuffle();
    foreach (kinds[k]) begin
      load_e load;
      load = load_e'($urandom_range(0, 3));
      closing_round(kinds[k], load, $urandom_range(0, 1));
    end
    for (int unsigned k = 0; k < 4; k++) closing_round(REQUEST_ACCEPTED, load_e'(k), k[0]);
    drain_open(1_000_000);
    if (too_long_count != 0)
      fail($sformatf("%0d copies dropped as too long, every copy fits", too_long_count));
    $display("%s: %0d waiting copies returned late, %0d closed starts", NAME, rounds_returned,
             closed_starts);
    foreach (delay_samples[k]) $display("%s: Tc %0d ns after the request", NAME, delay_samples[k]);
  endtask
