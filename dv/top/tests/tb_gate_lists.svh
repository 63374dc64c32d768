// Gate list model and gate programming, included in the block of each gate test.

  localparam logic [19:0] GATE_BASE = 20'h0_7000;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h024;
  localparam int IRQ_GATE_CHANGE_BIT = 10;
  localparam int TABLE_GATE_LIST = 8'h20;
  localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam longint SETUP_MARGIN_NS = 4096;
  localparam longint ACCEPT_NS = 1000;

  // Gate registers of one port
  localparam logic [7:0] GATE_CONTROL = 8'h00;
  localparam logic [7:0] GATE_ADMIN_STATES = 8'h04;
  localparam logic [7:0] GATE_ADMIN_LENGTH = 8'h08;
  localparam logic [7:0] GATE_ADMIN_BASE_NS = 8'h0C;
  localparam logic [7:0] GATE_ADMIN_CYCLE = 8'h18;
  localparam logic [7:0] GATE_ADMIN_EXTENSION = 8'h1C;
  localparam logic [7:0] GATE_CONFIG_CHANGE = 8'h24;
  localparam logic [7:0] GATE_STATUS = 8'h28;
  localparam logic [7:0] GATE_CHANGE_TIME_NS = 8'h2C;
  localparam logic [7:0] GATE_CHANGE_ERROR = 8'h38;
  localparam logic [7:0] GATE_OPER_STATES = 8'h40;
  localparam logic [7:0] GATE_OPER_LENGTH = 8'h44;
  localparam logic [7:0] GATE_OPER_BASE_NS = 8'h48;
  localparam logic [7:0] GATE_OPER_CYCLE = 8'h54;
  localparam logic [7:0] GATE_OPER_EXTENSION = 8'h58;

  // GATE LIST MODEL
  class gate_list;
    longint origin;  // Tc of the change that started it
    longint accept;  // acceptance time A of that change
    longint cycle;
    longint extension;
    longint base;
    int length;
    longint interval[$];
    logic [7:0] gates[$];

    function void add(logic [7:0] states, longint ns);
      gates.push_back(states);
      interval.push_back(ns);
      length++;
    endfunction

    function longint offset(int i);
      longint sum = 0;
      for (int k = 0; k < i; k++) sum += interval[k];
      return sum;
    endfunction

    // Index of the last entry that starts inside the cycle
    function int last_inside();
      int last = 0;
      for (int i = 0; i < length; i++) if (offset(i) < cycle) last = i;
      return last;
    endfunction
  endclass

  gate_list lists[N_LINE][$];  // in force from each origin on

  // Gate states at t, the entry and the time at which that entry ends
  function automatic void segment(int port, longint t, output logic [7:0] states,
                                  output int entry, output longint ends_ns);
    int k = -1;
    longint next_tc = NEVER;
    longint accept = NEVER;
    longint start;
    longint cycle_end;
    longint relative;
    gate_list list;
    for (int i = 0; i < lists[port].size(); i++) if (lists[port][i].origin <= t) k = i;
    entry = -1;
    if (k < 0) begin
      states = 8'hFF;
      ends_ns  = lists[port].size() > 0 ? lists[port][0].origin : NEVER;
      return;
    end
    list = lists[port][k];
    if (k + 1 < lists[port].size()) begin
      next_tc = lists[port][k+1].origin;
      accept  = lists[port][k+1].accept;
    end
    start = list.origin + ((t - list.origin) / list.cycle) * list.cycle;

    // Extended last cycle of the old list
    if (start - list.cycle >= list.origin && start - list.cycle >= accept &&
        next_tc <= start + list.extension) begin
      entry  = list.last_inside();
      states = list.gates[entry];
      ends_ns  = next_tc;
      return;
    end

    cycle_end = start + list.cycle;
    if (next_tc != NEVER &&
        (start >= accept ? next_tc <= start + list.cycle + list.extension :
                           next_tc <= start + list.cycle))
      cycle_end = next_tc;
    relative = t - start;
    entry = 0;
    for (int i = 0; i < list.length; i++)
      if (list.offset(i) <= relative && list.offset(i) < list.cycle) entry = i;
    states = list.gates[entry];
    if (entry == list.last_inside()) ends_ns = cycle_end;
    else begin
      ends_ns = start + list.offset(entry + 1);
      if (cycle_end < ends_ns) ends_ns = cycle_end;
    end
  endfunction

  function automatic logic [7:0] states_at(int port, longint t);
    logic [7:0] states;
    int entry;
    longint ends_ns;
    segment(port, t, states, entry, ends_ns);
    return states;
  endfunction

  // First time at or after t at which class c is closed
  function automatic longint next_close(int port, int c, longint t);
    logic [7:0] states;
    int entry;
    longint ends_ns;
    for (int i = 0; i < 4000; i++) begin
      segment(port, t, states, entry, ends_ns);
      if (!states[c]) return t;
      if (ends_ns == NEVER) return NEVER;
      t = ends_ns;
    end
    return NEVER;
  endfunction

  function automatic longint next_open(int port, int c, longint t);
    logic [7:0] states;
    int entry;
    longint ends_ns;
    for (int i = 0; i < 4000; i++) begin
      segment(port, t, states, entry, ends_ns);
      if (states[c]) return t;
      if (ends_ns == NEVER) return NEVER;
      t = ends_ns;
    end
    return NEVER;
  endfunction

  function automatic longint wire_ns(int port, longint bytes);
    return is_xgmii(port) ? (bytes * 4 + 4) / 5 : bytes * 8;
  endfunction

  // PROGRAMMING
  function automatic logic [19:0] gate_reg(int port, logic [7:0] offset);
    return GATE_BASE + 20'(port) * 20'h100 + 20'(offset);
  endfunction

  function automatic longint now_ns();
    return u_h.ptp.ns_at(core_cycles);
  endfunction

  task automatic write_time(int port, logic [7:0] offset, longint t);
    u_h.reg_write(gate_reg(port, offset), 32'(t % 1_000_000_000));
    u_h.reg_write(gate_reg(port, offset + 4), 32'(t / 1_000_000_000));
    u_h.reg_write(gate_reg(port, offset + 8), 32'(t / 1_000_000_000 >> 32));
  endtask

  task automatic read_time(int port, logic [7:0] offset, output longint t);
    logic [31:0] ns;
    logic [31:0] sec;
    u_h.reg_read(gate_reg(port, offset), ns);
    u_h.reg_read(gate_reg(port, offset + 4), sec);
    t = longint'(sec) * 1_000_000_000 + longint'(ns[29:0]);
  endtask

  task automatic write_admin(int port, gate_list list);
    int index;
    for (int i = 0; i < list.length; i++) begin
      entry_t data = '0;
      data[31:0] = 32'(list.interval[i]);
      data[39:32] = list.gates[i];
      data[41:40] = 2'd0;  // SetGateStates
      u_h.table_expect_ok(TABLE_GATE_LIST, OP_WRITE, (port << 9) | i, data, index);
    end
    u_h.reg_write(gate_reg(port, GATE_ADMIN_LENGTH), 32'(list.length));
    u_h.reg_write(gate_reg(port, GATE_ADMIN_CYCLE), 32'(list.cycle));
    u_h.reg_write(gate_reg(port, GATE_ADMIN_EXTENSION), 32'(list.extension));
    write_time(port, GATE_ADMIN_BASE_NS, list.base);
  endtask

  // Requests the change and checks the change time that the port reports.
  // A base time at or after the setup margin is taken as it is, an earlier
  // one moves to the first cycle boundary past the margin.
  task automatic request_change(int port, gate_list list);
    longint before_ns;
    longint after_ns;
    longint change_ns;
    longint expected_lo;
    longint expected_hi;
    logic [31:0] status;
    before_ns = now_ns();
    u_h.reg_write(gate_reg(port, GATE_CONFIG_CHANGE), 32'd1);
    after_ns = now_ns();
    list.accept = after_ns + ACCEPT_NS;
    #1200ns;
    u_h.reg_read(gate_reg(port, GATE_STATUS), status);
    if (!status[0]) u_h.fail($sformatf("port %0d: no change pending after the request (%08h)", port, status));
    read_time(port, GATE_CHANGE_TIME_NS, change_ns);
    expected_lo = change_time(list, before_ns);
    expected_hi = change_time(list, after_ns);
    if (change_ns < expected_lo || change_ns > expected_hi ||
        (change_ns - list.base) % list.cycle != 0)
      u_h.fail($sformatf("port %0d: change time %0d ns, expected %0d to %0d ns", port, change_ns,
                         expected_lo, expected_hi));
    list.origin = change_ns;
    lists[port].push_back(list);
    $display("port %0d: change requested at %0d ns, takes effect at %0d ns", port, before_ns,
             change_ns);
  endtask

  function automatic longint change_time(gate_list list, longint request_ns);
    longint first = request_ns + SETUP_MARGIN_NS;
    if (list.base >= first) return list.base;
    return list.base + ((first - list.base + list.cycle - 1) / list.cycle) * list.cycle;
  endfunction
