// A second ConfigChange while a change is prepared or pending is refused and counted once.

if (1) begin : tb_top_gate_refused
  `include "tb_gate_lists.svh"

  localparam int PORT = 4;
  localparam int FEW = -1;  // second request right behind the first
  localparam int VALID_OFFSETS[4] = '{FEW, 100, 290, 310};
  localparam int ACCEPT_CYCLES = 300;  // from a request to its acceptance
  localparam int ACCEPT_FROM = 294;  // offsets tried around the acceptance of an invalid list
  localparam int ACCEPT_TO = 305;

  // Cycle in which the last CONFIG_CHANGE write of the port had both of
  // its channels taken. The unit sees it a fixed number of cycles later,
  // so the distance between two requests is the same at the unit.
  longint change_taken_cycle = -1;
  bit address_taken = 1'b0;
  bit address_ours = 1'b0;
  bit data_taken = 1'b0;

  initial if (test_is("tb_top_gate_refused"))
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

  // LISTS
  function automatic gate_list list_first();
    gate_list list = new();
    list.cycle = 2000;
    list.add(8'h0F, 1000);
    list.add(8'hF0, 1000);
    return list;
  endfunction

  function automatic gate_list list_second();
    gate_list list = new();
    list.cycle = 3000;
    list.add(8'h33, 1500);
    list.add(8'hCC, 1500);
    return list;
  endfunction

  // Entry 0 is below the 32 ns that every entry must last
  function automatic gate_list list_invalid();
    gate_list list = new();
    list.cycle = 2000;
    list.add(8'h0F, 20);
    list.add(8'hF0, 1980);
    return list;
  endfunction

  // REQUESTS
  task automatic change_request(output longint taken_cycle);
    change_taken_cycle = -1;
    u_h.reg_write(gate_reg(PORT, GATE_CONFIG_CHANGE), 32'd1);
    wait (change_taken_cycle >= 0);
    taken_cycle = change_taken_cycle;
  endtask

  // Cycles from a write call to the cycle in which the write is taken,
  // with the bus idle
  longint call_latency = 1;

  task automatic change_request_at(longint cycle, output longint taken_cycle);
    while (core_cycles < cycle - call_latency) @(posedge u_h.clk);
    change_request(taken_cycle);
  endtask

  task automatic read_gate(logic [7:0] offset, output logic [31:0] value);
    u_h.reg_read(gate_reg(PORT, offset), value);
  endtask

  task automatic read_errors(longint not_before_cycle, output int errors);
    logic [31:0] value;
    while (core_cycles < not_before_cycle) @(posedge u_h.clk);
    read_gate(GATE_CHANGE_ERROR, value);
    errors = int'(value);
  endtask

  // The oper gate states against the model, over the cycles of each read
  task automatic poll_states(longint until_ns);
    while (now_ns() < until_ns) begin
      logic [31:0] value;
      longint first_cycle = core_cycles;
      bit match = 1'b0;
      read_gate(GATE_OPER_STATES, value);
      for (longint c = first_cycle; c <= core_cycles; c++)
        if (states_at(PORT, u_h.ptp.ns_at(c)) == value[7:0]) match = 1'b1;
      if (!match)
        u_h.fail($sformatf("port %0d: OPER_GATE_STATES %02h at %0d ns, the list in force gives %02h",
                           PORT, value[7:0], now_ns(), states_at(PORT, now_ns())));
      #(150ns);
    end
  endtask

  // The oper registers of the list that the first request took
  task automatic check_oper(gate_list list, string round);
    logic [31:0] status;
    logic [31:0] value;
    longint base;
    read_gate(GATE_STATUS, status);
    if (status[1:0] != 2'b10)
      u_h.fail($sformatf("%s: GATE_STATUS %08h after Tc, expected running and no change pending",
                         round, status));
    read_gate(GATE_OPER_CYCLE, value);
    if (value != 32'(list.cycle))
      u_h.fail($sformatf("%s: OPER_CYCLE_TIME %0d, the first request took %0d", round, value,
                         list.cycle));
    read_gate(GATE_OPER_LENGTH, value);
    if (value != 32'(list.length))
      u_h.fail($sformatf("%s: OPER_LIST_LENGTH %0d, the first request took %0d", round, value,
                         list.length));
    read_time(PORT, GATE_OPER_BASE_NS, base);
    if (base != list.base)
      u_h.fail($sformatf("%s: OPER_BASE %0d ns, the first request took %0d ns", round, base,
                         list.base));
  endtask

  // ROUNDS
  // A valid list is requested at t0 and again at t0 + offset, before Tc. The
  // second request must be refused and counted within two cycles, must
  // leave CONFIG_PENDING set and must change nothing: the first list takes
  // effect at the Tc of the first request, even though the admin cycle time
  // was changed before the second request.
  task automatic valid_round(gate_list list, int offset);
    string round = $sformatf("second request %0s after the first",
                             offset == FEW ? "a few cycles" : $sformatf("%0d cycles", offset));
    int errors_before;
    int errors_after;
    longint call_cycle;
    longint first_cycle;
    longint second_cycle;
    longint before_ns;
    longint after_ns;
    longint change_ns;
    longint expected_lo;
    longint expected_hi;
    logic [31:0] status;

    write_admin(PORT, list);
    read_errors(0, errors_before);

    before_ns = now_ns();
    call_cycle = core_cycles;
    change_request(first_cycle);
    call_latency = first_cycle - call_cycle;
    after_ns = now_ns();
    list.accept = after_ns + ACCEPT_NS;

    if (offset == FEW) begin
      change_request(second_cycle);
    end else begin
      u_h.reg_write(gate_reg(PORT, GATE_ADMIN_CYCLE), 32'(list.cycle + 500));
      change_request_at(first_cycle + offset, second_cycle);
    end
    read_errors(second_cycle + 2, errors_after);
    read_gate(GATE_STATUS, status);
    $display("%s (%0d cycles): CONFIG_CHANGE_ERROR %0d to %0d, GATE_STATUS %08h", round,
             second_cycle - first_cycle, errors_before, errors_after, status);
    if (errors_after != errors_before + 1)
      u_h.fail($sformatf(
               "%s (%0d cycles): CONFIG_CHANGE_ERROR went from %0d to %0d; a request while a change is pending must be refused and counted within two cycles",
               round, second_cycle - first_cycle, errors_before, errors_after));
    if (!status[0])
      u_h.fail($sformatf("%s: CONFIG_PENDING clear after the refused request (%08h)", round,
                         status));

    // The first change, at its own time
    while (core_cycles < first_cycle + ACCEPT_CYCLES + 10) @(posedge u_h.clk);
    expected_lo = change_time(list, before_ns);
    expected_hi = change_time(list, after_ns);
    read_time(PORT, GATE_CHANGE_TIME_NS, change_ns);
    if (change_ns < expected_lo || change_ns > expected_hi)
      u_h.fail($sformatf("%s: change time %0d ns, the first request gives %0d to %0d ns", round,
                         change_ns, expected_lo, expected_hi));
    list.origin = change_ns;
    lists[PORT].push_back(list);
    poll_states(change_ns + 2 * list.cycle);
    check_oper(list, round);
    read_errors(0, errors_before);
    if (errors_before != errors_after)
      u_h.fail($sformatf("%s: CONFIG_CHANGE_ERROR went from %0d to %0d while a valid change was accepted and took effect",
                         round, errors_after, errors_before));
  endtask

  // An invalid list is refused at its acceptance, with a count. A second
  // request near that cycle is either refused, or taken and refused at its
  // own acceptance, so the count must advance by two whichever cycle it
  // meets, and nothing else may change.
  int offsets_tried[$];

  task automatic invalid_round(gate_list running, int offset);
    int errors_before;
    int errors_after;
    longint first_cycle;
    longint second_cycle;
    logic [31:0] status;

    read_errors(0, errors_before);
    change_request(first_cycle);
    change_request_at(first_cycle + offset, second_cycle);
    offsets_tried.push_back(int'(second_cycle - first_cycle));
    u_h.wait_cycles(700);
    read_errors(0, errors_after);
    read_gate(GATE_STATUS, status);
    $display("invalid list, second request %0d cycles after the first: CONFIG_CHANGE_ERROR %0d to %0d",
             second_cycle - first_cycle, errors_before, errors_after);
    if (errors_after != errors_before + 2)
      u_h.fail($sformatf(
               "invalid list with a second request %0d cycles after the first: CONFIG_CHANGE_ERROR went from %0d to %0d, expected two counts (the list refused at its acceptance and the second request)",
               second_cycle - first_cycle, errors_before, errors_after));
    if (status[0])
      u_h.fail($sformatf("invalid list: CONFIG_PENDING still set 700 cycles after the second request (%08h)",
                         status));
    check_oper(running, $sformatf("invalid list, second request at %0d cycles",
                                  second_cycle - first_cycle));
  endtask

  initial if (test_is("tb_top_gate_refused")) begin
    gate_list list;
    u_h.open_captures("tb_top_gate_refused");
    u_h.watchdog_cycles = 400_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.reg_write(gate_reg(PORT, GATE_CONTROL), 32'd1);

    foreach (VALID_OFFSETS[i]) begin
      list = i % 2 == 0 ? list_first() : list_second();
      valid_round(list, VALID_OFFSETS[i]);
    end

    write_admin(PORT, list_invalid());
    for (int offset = ACCEPT_FROM; offset <= ACCEPT_TO; offset++) invalid_round(list, offset);
    for (int offset = ACCEPT_CYCLES - 2; offset <= ACCEPT_CYCLES + 1; offset++)
      if (!(offset inside {offsets_tried}))
        u_h.fail($sformatf("no second request came %0d cycles after the first: offsets %p", offset,
                           offsets_tried));
    poll_states(now_ns() + 2 * list.cycle);

    u_h.finish_test(0, 0);
  end
end
