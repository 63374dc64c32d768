// Every feature on at line rate, zero loss and express latency, one test per frame size.

if (1) begin : tb_perf_tsn
  localparam logic [19:0] GATE_BASE = 20'h0_7000;
  localparam logic [19:0] FRER_BASE = 20'h0_8000;
  localparam int TABLE_GATE_LIST = 8'h20;
  localparam int TABLE_FRER_STREAM = 8'h10;
  localparam int TABLE_FRER_SEQ = 8'h11;
  localparam int COUNTER_VIEW = 16'h8000;
  localparam int DROP_FRER = 6;
  localparam int HISTORY = 32;

  localparam logic [11:0] REG_FRER_LATENT_PERIOD = 12'h008;
  localparam logic [11:0] REG_FRER_LATENT_RESET_PERIOD = 12'h00C;
  localparam logic [11:0] REG_FRER_DISCARD_DROPS = 12'h180;
  localparam logic [11:0] REG_EGR_LATE = 12'hA80;
  localparam logic [11:0] REG_EGR_TOO_LONG = 12'hAC0;
  localparam logic [11:0] REG_EGR_TX_OVERRUN = 12'hB00;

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
  localparam logic [7:0] GATE_OPER_CYCLE = 8'h54;
  localparam longint SETUP_MARGIN_NS = 4096;

  localparam real TARGET_1G_NS = 2000.0;
  localparam real TARGET_10G_NS = 500.0;

  // Ports whose gate list changes in mid-run
  localparam int N_CHANGED = 3;
  localparam int CHANGED[N_CHANGED] = '{0, 3, 8};

  // LOAD PLAN
  // Every ingress sends back to back at the minimum gap. Each 1G port has the
  // other port of its pair (p ^ 1) as partner, and ports 8 and 9 are partners.
  // Frames take the slots of a repeating pattern, and both ports of a pair use
  // the same length in each slot, so that the two copies of a recovered stream
  // stay exactly one occurrence apart and the leading copy always passes.
  //
  // 1G pattern, 16 slots: R_even at 0, 5, 11; R_odd at 2, 8, 13; class 0 at
  // 1, 4, 6, 10, 12; class 1 at 3, 9, 15; the replicated stream at 7; express
  // (class 7) at 14. R_even is led by the even port of the pair, which sends
  // number n while the odd port sends number n - 1, and R_odd the other way
  // round. Both recovered streams leave on the pair's 10G port (8 for ports 0
  // to 3, 9 for ports 4 to 7). The replicated stream goes to the partner and
  // to the same 10G port.
  //
  // 10G pattern, 41 slots: R_k (k = 0 to 7) at slot 5k, led by port 8 for even
  // k and by port 9 for odd k, leaving on 1G port k; express at 2 and 22;
  // class 1 at 5k + 3; class 0 in the other 23 slots. With 40 slots the two
  // patterns would last exactly 1:4 at one frame length, and their phases
  // would lock so that the 1G express frames always found their egress idle.
  // The extra slot lets the R_k copies drift through the 1G pattern.
  //
  // A short run (+divide) is too short for that drift, 0.4 1G slots per 1G
  // pattern, to cross the pattern, so the express frames of some ports never
  // meet an R_k copy on the wire and nothing is preempted there. Short runs
  // add a second class 0 slot at 41 (42 slots, a drift of 0.8 slots per
  // pattern), which carries every R_k copy through the whole 1G pattern in a
  // twentieth of the frames. Their egress load is 0.867 at 1G and 0.910 at
  // 10G.
  //
  // Offered load per egress port, as a share of its line rate (64-byte
  // frames, 84 bytes on the wire each; the replicated copies carry 6 more):
  //
  //   egress   from partner                 from the other speed          total
  //   1G p     c0 5/16, c1 3/16, S 1/16,    R_k of 10G 10 Gb/s / 41        0.629 + 0.244 = 0.873
  //            E 1/16 (+6 B per S copy)     = 0.244
  //   10G x    c0 23/41, c1 8/41, E 2/41    4 R of 3/16 Gb/s, 4 S copies   0.805 + 0.075 + 0.025
  //            = 0.805                      of 1/16 Gb/s                   = 0.905
  //
  // Each express frame preempts at most one frame, which costs at most 24
  // bytes (mCRC, gap, preamble and SMD-C with frag count) and 4 more for the
  // XGMII column. With one express frame in 16 slots (1G) or about 20 slots
  // (10G) that is below 2% even at 84 bytes a slot, and only frames of 124
  // bytes and more can be cut. That leaves 10% of 1G and 8% of 10G for guard
  // bands and clock offsets (30 ppm). Recovery removes 8 x 3/16 + 8 x 10/41 =
  // 3.45 Gb/s of ingress copies and replication adds 8 x 1/16 = 0.5 Gb/s, so
  // the 28 Gb/s of ingress leave as 25 Gb/s.
  //
  // Gates. Classes 0 and 7 are open in every entry, so the only closing class
  // with traffic is class 1, and every express frame meets its gate open.
  //
  //   list                 cycle    entries                      class 1 admission window
  //   1G first             60 us    FF 48 us, 81 12 us           48 - 3.35 - t(N) - t(B_p) >= 17 us
  //   1G after change      80 us    83 64 us, 85 16 us           >= 33 us
  //   10G first            20 us    FF 16 us, C1 4 us            >= 10 us
  //   10G after change     25 us    C3 20 us, 81 5 us            >= 14 us
  //
  // 3.35 us is the preemptable path bound D_p, t(N) the first fragment (276
  // bytes at ADMIT k = 3) and t(B_p) at most one long frame on the wire and
  // one selected behind it (25 us at 1G with 1,518-byte frames, 2.5 us at
  // 10G). Class 1 offers 3/16 = 19% at 1G and 8/41 = 20% at 10G, below every
  // window share (28%, 42%, 50%, 56%), and class 0 fills the wire while class
  // 1 waits, so no egress is oversubscribed.

  typedef enum int {
    SLOT_C0,
    SLOT_C1,
    SLOT_EXPRESS,
    SLOT_REPLICATED,
    SLOT_R_EVEN,  // 1G: led by the even port; 10G: R_k with k = slot / 5
    SLOT_R_ODD
  } slot_e;

  typedef enum int {
    FLOW_PLAIN,
    FLOW_REPLICATED,
    FLOW_RECOVERED
  } flow_e;

  // STREAMS
  int next_handle;
  int handle_of[logic [47:0]];  // by destination station
  flow_e flow_of[int];
  int split_port[int];  // replicated: the second port
  int out_port[int];  // recovered: the listener port
  int lead_port[int];  // recovered: the port whose copies pass
  int generated[int];  // replicated: numbers given so far
  int recovered_numbers[int];  // recovered: numbers sent
  int lag_copies[int];  // recovered: copies sent by the lagging port
  int discarded_by_port[N_LINE];

  function automatic int partner_of(int port);
    return port ^ 1;
  endfunction

  function automatic int tengig_of(int port);
    return port < 4 ? 8 : 9;
  endfunction

  function automatic logic [47:0] source_station(int port);
    return u_h.station(port, 200);
  endfunction

  task automatic add_stream(logic [47:0] station, int port, flow_e flow);
    int status;
    int handle = next_handle++;
    u_h.fdb_static(1, station, mask_t'(1) << port);
    u_h.stream_add(handle, station, 1, 1'b0, status);
    if (status != STATUS_OK) u_h.fail($sformatf("stream %0d not added (%0d)", handle, status));
    handle_of[station] = handle;
    flow_of[handle] = flow;
  endtask

  task automatic frer_stream(int handle, logic [10:0] talkers, bit generate_on, bit sequence_on,
                             logic [10:0] split, logic [10:0] recovery, logic [10:0] insert,
                             logic [10:0] strip);
    entry_t data = '0;
    int index;
    data[10:0] = talkers;
    data[16] = generate_on;
    data[17] = sequence_on;
    data[32+:11] = split;
    data[48+:11] = recovery;
    data[64+:11] = insert;
    data[80+:11] = strip;
    data[96+:10] = 10'(handle);
    data[128] = 1'b1;
    u_h.table_expect_ok(TABLE_FRER_STREAM, OP_WRITE, handle, data, index);
  endtask

  task automatic frer_sequence(int handle);
    entry_t data = '0;
    int index;
    data[13:8] = 6'(HISTORY);
    u_h.table_expect_ok(TABLE_FRER_SEQ, OP_WRITE, handle, data, index);
    u_h.table_expect_ok(TABLE_FRER_SEQ, OP_WRITE, COUNTER_VIEW | handle, '0, index);
  endtask

  // Stations: 1G port p takes class 0 at (p, 0..2), class 1 at (p, 3..4),
  // express at (p, 7), the partner's replicated stream at (p, 8) and the 10G
  // recovered stream R_p at (p, 9). 10G port x takes class 0 at (x, 0..7),
  // class 1 at (x, 10..12), express at (x, 13) and the recovered stream led
  // by 1G port p at (x, 16 + p). Of the 96 streams, 8 are replicated and 16
  // recovered, a quarter in all.
  task automatic set_up_streams();
    for (int p = 0; p < N_GMII; p++) begin
      for (int i = 0; i < 5; i++) add_stream(u_h.station(p, i), p, FLOW_PLAIN);
      add_stream(u_h.station(p, 7), p, FLOW_PLAIN);
      add_stream(u_h.station(p, 8), p, FLOW_REPLICATED);
      split_port[handle_of[u_h.station(p, 8)]] = tengig_of(p);
      frer_stream(handle_of[u_h.station(p, 8)], 11'(1 << partner_of(p)), 1'b1, 1'b0,
                  11'((1 << p) | (1 << tengig_of(p))), '0, 11'((1 << p) | (1 << tengig_of(p))), '0);
      add_stream(u_h.station(tengig_of(p), 16 + p), tengig_of(p), FLOW_RECOVERED);
      add_stream(u_h.station(p, 9), p, FLOW_RECOVERED);
    end
    for (int x = N_GMII; x < N_LINE; x++) begin
      for (int i = 0; i < 8; i++) add_stream(u_h.station(x, i), x, FLOW_PLAIN);
      for (int i = 10; i < 14; i++) add_stream(u_h.station(x, i), x, FLOW_PLAIN);
    end

    // Recovery at the listener port, which strips the R-tag
    for (int p = 0; p < N_GMII; p++) begin
      int handle = handle_of[u_h.station(tengig_of(p), 16 + p)];
      out_port[handle] = tengig_of(p);
      lead_port[handle] = p;
      frer_stream(handle, '0, 1'b0, 1'b1, '0, 11'(1 << tengig_of(p)), '0, 11'(1 << tengig_of(p)));
      frer_sequence(handle);
      handle = handle_of[u_h.station(p, 9)];
      out_port[handle] = p;
      lead_port[handle] = p % 2 == 0 ? 8 : 9;
      frer_stream(handle, '0, 1'b0, 1'b1, '0, 11'(1 << p), '0, 11'(1 << p));
      frer_sequence(handle);
    end
  endtask

  // R-tag after the source address, where both the sender and the switch
  // place it on untagged frames
  function automatic void insert_rtag(tb_frame frame, int number);
    byte unsigned rtag[6] = '{8'hF1, 8'hC1, 8'h00, 8'h00, 8'(number >> 8), 8'(number)};
    for (int i = 5; i >= 0; i--) frame.data.insert(12, rtag[i]);
  endfunction

  function automatic bit strip_rtag(tb_frame frame);
    if (frame.field16(12) != 16'hF1C1) return 1'b0;
    repeat (6) frame.data.delete(12);
    frame.pad();
    return 1'b1;
  endfunction

  // EXPECTED COPIES OF REPLICATION AND RECOVERY
  // The model decides the frame as plain forwarding. Generation adds the
  // split copy and the R-tags, and recovery strips the R-tag of the leading
  // copy and removes the lagging one.
  task automatic amend_decisions();
    tb_decision d;
    forever begin
      u_h.decision_tap.get(d);
      if (d.stream < 0 || !flow_of.exists(d.stream) || flow_of[d.stream] == FLOW_PLAIN) continue;
      if (d.drop != DROP_NONE) begin
        u_h.fail($sformatf("model drops frame %0d of stream %0d (reason %0d)", d.frame.id,
                           d.stream, d.drop));
        continue;
      end
      if (flow_of[d.stream] == FLOW_REPLICATED) amend_replicated(d);
      else amend_recovered(d);
    end
  endtask

  function automatic void amend_replicated(tb_decision d);
    int handle = d.stream;
    int second = split_port[handle];
    int number = generated.exists(handle) ? generated[handle] : 0;
    generated[handle] = number + 1;
    d.dest[second] = 1'b1;
    d.copies[second] = u_h.model.edited(d, second);
    foreach (d.copies[p]) insert_rtag(d.copies[p], number % 65536);
    u_h.scoreboard.expected[second][d.frame.id] = d.copies[second];
    u_h.model.stream_frames[handle][d.frame.id] = 2;
    u_h.model.stream_copies[handle]++;
  endfunction

  function automatic void amend_recovered(tb_decision d);
    int handle = d.stream;
    int listener = out_port[handle];
    if (!d.copies.exists(listener)) begin
      u_h.fail($sformatf("recovered frame %0d of stream %0d has no copy to port %0d", d.frame.id,
                         handle, listener));
      return;
    end
    if (d.in_port == lead_port[handle]) begin
      if (!strip_rtag(d.copies[listener]))
        u_h.fail($sformatf("recovered frame %0d carries no R-tag", d.frame.id));
      return;
    end
    u_h.scoreboard.expected[listener].delete(d.frame.id);
    d.copies.delete(listener);
    d.dest = '0;
    d.drop = DROP_FRER;
    u_h.model.stream_fwd[handle]--;
    u_h.model.stream_copies[handle]--;
    u_h.model.stream_drop[handle][DROP_FRER]++;
    u_h.model.stream_frames[handle][d.frame.id] = 1;
    discarded_by_port[d.in_port]++;
  endfunction

  // GATE LISTS
  class tsn_gate_list;
    longint origin;
    longint cycle;
    longint interval[$];
    logic [7:0] gates[$];

    function new(longint cycle, logic [7:0] first, longint first_ns, logic [7:0] second);
      this.cycle = cycle;
      gates = '{first, second};
      interval = '{first_ns, cycle - first_ns};
    endfunction

    function logic [7:0] states_at(longint t);
      longint offset = (t - origin) % cycle;
      if (offset < 0) offset += cycle;
      return offset < interval[0] ? gates[0] : gates[1];
    endfunction
  endclass

  tsn_gate_list lists[N_LINE][$];

  function automatic tsn_gate_list first_list(int port);
    tsn_gate_list list;
    if (is_xgmii(port)) list = new(20_000, 8'hFF, 16_000, 8'hC1);
    else list = new(60_000, 8'hFF, 48_000, 8'h81);
    return list;
  endfunction

  function automatic tsn_gate_list second_list(int port);
    tsn_gate_list list;
    if (is_xgmii(port)) list = new(25_000, 8'hC3, 20_000, 8'h81);
    else list = new(80_000, 8'h83, 64_000, 8'h85);
    return list;
  endfunction

  // Gate states of a port at t, all open before its first list
  function automatic logic [7:0] gates_at(int port, longint t);
    int k = -1;
    foreach (lists[port][i]) if (lists[port][i].origin <= t) k = i;
    return k < 0 ? 8'hFF : lists[port][k].states_at(t);
  endfunction

  function automatic logic [19:0] gate_reg(int port, logic [7:0] offset);
    return GATE_BASE + 20'(port) * 20'h100 + 20'(offset);
  endfunction

  function automatic longint now_ns();
    return u_h.ptp.ns_at(core_cycles);
  endfunction

  task automatic write_admin(int port, tsn_gate_list list, longint base);
    int index;
    for (int i = 0; i < 2; i++) begin
      entry_t data = '0;
      data[31:0] = 32'(list.interval[i]);
      data[39:32] = list.gates[i];
      u_h.table_expect_ok(TABLE_GATE_LIST, OP_WRITE, (port << 9) | i, data, index);
    end
    u_h.reg_write(gate_reg(port, GATE_ADMIN_LENGTH), 32'd2);
    u_h.reg_write(gate_reg(port, GATE_ADMIN_CYCLE), 32'(list.cycle));
    u_h.reg_write(gate_reg(port, GATE_ADMIN_EXTENSION), 32'd0);
    u_h.reg_write(gate_reg(port, GATE_ADMIN_BASE_NS), 32'(base % 1_000_000_000));
    u_h.reg_write(gate_reg(port, GATE_ADMIN_BASE_NS + 4), 32'(base / 1_000_000_000));
    u_h.reg_write(gate_reg(port, GATE_ADMIN_BASE_NS + 8), 32'd0);
  endtask

  // Requests the change and takes the change time that the port reports,
  // which must be the base time or its first cycle past the setup margin
  task automatic request_change(int port, tsn_gate_list list, longint base);
    longint before_ns = now_ns();
    longint after_ns;
    longint lowest;
    longint change_ns;
    logic [31:0] ns;
    logic [31:0] sec;
    u_h.reg_write(gate_reg(port, GATE_CONFIG_CHANGE), 32'd1);
    after_ns = now_ns();
    #1200ns;
    u_h.reg_read(gate_reg(port, GATE_CHANGE_TIME_NS), ns);
    u_h.reg_read(gate_reg(port, GATE_CHANGE_TIME_NS + 4), sec);
    change_ns = longint'(sec) * 1_000_000_000 + longint'(ns[29:0]);
    lowest = before_ns + SETUP_MARGIN_NS;
    if (base >= after_ns + SETUP_MARGIN_NS) begin
      if (change_ns != base)
        u_h.fail($sformatf("port %0d: change time %0d ns, base %0d ns", port, change_ns, base));
    end else if (change_ns < lowest || change_ns > after_ns + SETUP_MARGIN_NS + list.cycle ||
                 (change_ns - base) % list.cycle != 0)
      u_h.fail($sformatf("port %0d: change time %0d ns for a request at %0d ns", port, change_ns,
                         before_ns));
    list.origin = change_ns;
    lists[port].push_back(list);
  endtask

  // Mid-run change on a cycle boundary of the running list, so that no cycle
  // is cut or extended
  task automatic change_mid_run(int port);
    tsn_gate_list old = lists[port][lists[port].size()-1];
    tsn_gate_list list = second_list(port);
    longint base;
    write_admin(port, list, 0);
    base = old.origin + ((now_ns() + 3 * SETUP_MARGIN_NS - old.origin) / old.cycle + 1) * old.cycle;
    u_h.reg_write(gate_reg(port, GATE_ADMIN_BASE_NS), 32'(base % 1_000_000_000));
    u_h.reg_write(gate_reg(port, GATE_ADMIN_BASE_NS + 4), 32'(base / 1_000_000_000));
    request_change(port, list, base);
    $display("port %0d: gate list change at %0d ns", port, list.origin);
  endtask

  // The oper gate states of a port against the model over the cycles of each
  // read, and the changes between reads
  int gate_reads[N_LINE];
  int gate_changes_seen[N_LINE];
  bit polling = 1'b1;

  task automatic poll_gates(int port);
    logic [7:0] last = 8'hFF;
    while (polling) begin
      logic [31:0] value;
      longint first_cycle = core_cycles;
      longint last_cycle;
      bit match = 1'b0;
      u_h.reg_read(gate_reg(port, GATE_OPER_STATES), value);
      last_cycle = core_cycles;
      for (longint c = first_cycle; c <= last_cycle; c++)
        if (gates_at(port, u_h.ptp.ns_at(c)) == value[7:0]) match = 1'b1;
      if (!match)
        u_h.fail($sformatf("port %0d: OPER_GATE_STATES %02h between %0d and %0d ns, model %02h", port,
                           value[7:0], u_h.ptp.ns_at(first_cycle), u_h.ptp.ns_at(last_cycle),
                           gates_at(port, u_h.ptp.ns_at(last_cycle))));
      if (gate_reads[port] > 0 && value[7:0] != last) gate_changes_seen[port]++;
      last = value[7:0];
      gate_reads[port]++;
      #((500 + $urandom_range(1000)) * 1ns);
    end
  endtask

  // WIRE CHECKS
  // Every copy must start while the gate of its class is open, and every
  // express copy within the latency target from its last ingress byte
  int gate_checked[N_LINE];
  int closing_class_frames[N_LINE];
  real express_max_ns[2];
  real express_sum_ns[2];
  int express_count[2];
  int express_late[2];
  int express_sent;

  task automatic check_wire();
    tb_frame frame;
    forever begin
      longint id;
      tb_decision d;
      u_h.egress_tap.get(frame);
      id = frame.trailer_id();
      if (frame.port >= N_LINE || id < 0 || !u_h.scoreboard.decisions.exists(int'(id))) continue;
      d = u_h.scoreboard.decisions[int'(id)];
      if (!d.copies.exists(frame.port)) continue;
      begin
        longint start_ns = u_h.ptp.ns_at(frame.sfd_cycle) + longint'(frame.sfd_extra_ns);
        longint tolerance_ns = longint'(line_period_ps(frame.port) / 1000.0) + 3;
        logic [7:0] at_start = gates_at(frame.port, start_ns);
        logic [7:0] after_start = gates_at(frame.port, start_ns + tolerance_ns);
        gate_checked[frame.port]++;
        if (d.tclass == 1) closing_class_frames[frame.port]++;
        if (!at_start[d.tclass] && !after_start[d.tclass]) begin
          u_h.fail($sformatf("port %0d: class %0d frame %0d starts at %0d ns with its gate closed (%02h)",
                             frame.port, d.tclass, id, start_ns, at_start));
        end
      end
      if (d.tclass == 7) begin
        int speed = is_xgmii(frame.port);
        real latency_ns = real'(frame.sfd_ps - d.frame.end_ps) / 1000.0;
        real target_ns = speed ? TARGET_10G_NS : TARGET_1G_NS;
        express_count[speed]++;
        express_sum_ns[speed] += latency_ns;
        if (latency_ns > express_max_ns[speed]) express_max_ns[speed] = latency_ns;
        if (latency_ns > target_ns) begin
          express_late[speed]++;
          if (express_late[speed] <= 10)
            u_h.fail($sformatf("port %0d: express frame %0d %0.1f ns from last ingress byte to SFD, target %0.0f ns",
                               frame.port, id, latency_ns, target_ns));
        end
      end
    end
  endtask

  // TRAFFIC
  // Frame of one slot. Replicated frames are 6 bytes shorter than the slot so
  // that their copies keep the slot's length with the R-tag.
  function automatic tb_frame slot_frame(int port, slot_e kind, int slot, int length);
    int partner = partner_of(port);
    logic [47:0] src = source_station(port);
    tb_frame frame;
    case (kind)
      SLOT_C0: begin
        int index = is_xgmii(port) ? slot % 8 : slot % 3;
        frame = make_frame(u_h.station(partner, index), src, length, u_h.new_id());
      end
      SLOT_C1: begin
        int index = is_xgmii(port) ? 10 + (slot / 5) % 3 : 3 + (slot / 16) % 2;
        frame = make_frame(u_h.station(partner, index), src, length, u_h.new_id(), 1'b1, 1, 3'd1);
      end
      SLOT_EXPRESS: begin
        frame = make_frame(u_h.station(partner, is_xgmii(port) ? 13 : 7), src, length, u_h.new_id(),
                           1'b1, 1, 3'd7);
        express_sent++;
      end
      default: begin
        frame = make_frame(u_h.station(partner, 8), src, length >= 66 ? length - 6 : length,
                           u_h.new_id());
      end
    endcase
    return frame;
  endfunction

  // Copy of a recovered stream. The leading port sends number n at
  // occurrence n and the lagging port number n - 1, so at the first
  // occurrence the lagging port and at the last the leading port send a class
  // 0 frame instead.
  function automatic tb_frame recovered_frame(int port, logic [47:0] station, bit lead,
                                              int occurrence, bit last, int slot, int length);
    int handle = handle_of[station];
    int number = lead ? occurrence : occurrence - 1;
    tb_frame frame;
    if (lead ? last : occurrence == 0) return slot_frame(port, SLOT_C0, slot, length);
    if (lead) recovered_numbers[handle] = number + 1;
    else lag_copies[handle] = number + 1;
    frame = make_frame(station, source_station(port), length - 6, u_h.new_id());
    insert_rtag(frame, number % 65536);
    return frame;
  endfunction

  function automatic slot_e slot_1g(int slot);
    case (slot % 16)
      0, 5, 11: return SLOT_R_EVEN;
      2, 8, 13: return SLOT_R_ODD;
      3, 9, 15: return SLOT_C1;
      7: return SLOT_REPLICATED;
      14: return SLOT_EXPRESS;
      default: return SLOT_C0;
    endcase
  endfunction

  int slots_10g = 41;  // 42 in a short run

  function automatic slot_e slot_10g(int slot);
    int s = slot % slots_10g;
    if (s >= 40) return SLOT_C0;
    if (s % 5 == 0) return SLOT_R_EVEN;
    if (s == 2 || s == 22) return SLOT_EXPRESS;
    if (s % 5 == 3) return SLOT_C1;
    return SLOT_C0;
  endfunction

  // The frames of one port, slot by slot
  tb_frame port_frames[N_LINE][$];

  function automatic void build_port(int port, int lengths[$]);
    int slots = lengths.size();
    for (int i = 0; i < slots; i++) begin
      int length = lengths[i];
      tb_frame frame;
      if (is_xgmii(port)) begin
        slot_e kind = slot_10g(i);
        if (kind == SLOT_R_EVEN) begin
          int k = (i % slots_10g) / 5;
          bit lead = (k % 2 == 0) == (port == 8);
          frame = recovered_frame(port, u_h.station(k, 9), lead, i / slots_10g,
                                  i + slots_10g >= slots, i, length);
        end else frame = slot_frame(port, kind, i, length);
      end else begin
        slot_e kind = slot_1g(i);
        if (kind == SLOT_R_EVEN || kind == SLOT_R_ODD) begin
          int leader = kind == SLOT_R_EVEN ? port & ~1 : port | 1;
          int occurrence = 0;
          bit last = 1'b1;
          for (int j = i - i % 16; j < i; j++) if (slot_1g(j) == kind) occurrence++;
          for (int j = i + 1; j < slots && j <= i + 16; j++) if (slot_1g(j) == kind) last = 1'b0;
          frame = recovered_frame(port, u_h.station(tengig_of(port), 16 + leader), port == leader,
                                  3 * (i / 16) + occurrence, last, i, length);
        end else frame = slot_frame(port, kind, i, length);
      end
      port_frames[port].push_back(frame);
    end
  endfunction

  // REPORTS AND END CHECKS
  task automatic read_frer_counters(int handle, output logic [31:0] counters[8]);
    int status;
    int index;
    entry_t result;
    u_h.table_command(TABLE_FRER_SEQ, OP_READ, COUNTER_VIEW | handle, '0, status, index, result);
    if (status != STATUS_OK) u_h.fail($sformatf("counters of record %0d: status %0d", handle, status));
    for (int i = 0; i < 8; i++) counters[i] = result[32*i+:32];
  endtask

  task automatic check_frer();
    logic [31:0] counters[8];
    logic [31:0] value;
    foreach (flow_of[handle]) begin
      if (flow_of[handle] == FLOW_RECOVERED) begin
        int numbers = recovered_numbers.exists(handle) ? recovered_numbers[handle] : 0;
        int lagging = lag_copies.exists(handle) ? lag_copies[handle] : 0;
        read_frer_counters(handle, counters);
        if (counters[2] != 32'(numbers) || counters[3] != 32'(lagging) || counters[1] != 0 ||
            counters[5] != 0)
          u_h.fail($sformatf("recovery %0d: PASSED %0d DISCARDED %0d ROGUE %0d TAGLESS %0d, expected %0d, %0d, 0, 0",
                             handle, counters[2], counters[3], counters[1], counters[5], numbers,
                             lagging));
      end else if (flow_of[handle] == FLOW_REPLICATED) begin
        int status;
        int index;
        entry_t result;
        int count = generated.exists(handle) ? generated[handle] : 0;
        u_h.table_command(TABLE_FRER_STREAM, OP_READ, handle, '0, status, index, result);
        if (result[128+:16] != 16'(count))
          u_h.fail($sformatf("stream %0d: GenSeqNum %0d after %0d frames", handle, result[128+:16],
                             count));
      end
    end
    for (int p = 0; p < N_LINE; p++) begin
      u_h.reg_read(FRER_BASE + REG_FRER_DISCARD_DROPS + 12'(4 * p), value);
      if (value != 32'(discarded_by_port[p]))
        u_h.fail($sformatf("port %0d: DISCARD_DROPS %0d, %0d copies eliminated", p, value,
                           discarded_by_port[p]));
    end
  endtask

  task automatic check_gates(string name);
    logic [31:0] value;
    foreach (CHANGED[i]) begin
      int port = CHANGED[i];
      u_h.reg_read(gate_reg(port, GATE_OPER_CYCLE), value);
      if (value != 32'(lists[port][1].cycle))
        u_h.fail($sformatf("port %0d: OPER_CYCLE_TIME %0d after the change, expected %0d", port,
                           value, lists[port][1].cycle));
    end
    for (int p = 0; p < N_LINE; p++) begin
      logic [31:0] late;
      logic [31:0] overrun;
      longint cycles = 0;
      longint end_ns = now_ns();
      u_h.reg_read(gate_reg(p, GATE_STATUS), value);
      if (value[1:0] != 2'b10)
        u_h.fail($sformatf("port %0d: GATE_STATUS %08h, expected running and no change pending", p,
                           value));
      u_h.reg_read(gate_reg(p, GATE_CHANGE_ERROR), value);
      if (value != 0) u_h.fail($sformatf("port %0d: %0d gate change errors", p, value));
      u_h.reg_read(EGRESS_BASE + REG_EGR_TOO_LONG + 12'(4 * p), value);
      if (value != 0) u_h.fail($sformatf("port %0d: %0d copies dropped as too long", p, value));
      u_h.reg_read(EGRESS_BASE + REG_EGR_LATE + 12'(4 * p), late);
      u_h.reg_read(EGRESS_BASE + REG_EGR_TX_OVERRUN + 12'(4 * p), overrun);
      foreach (lists[p][i]) begin
        longint until_ns = i + 1 < lists[p].size() ? lists[p][i+1].origin : end_ns;
        if (until_ns > lists[p][i].origin)
          cycles += (until_ns - lists[p][i].origin) / lists[p][i].cycle;
      end
      $display("%s: port %0d gates: %0d lists, %0d cycles, %0d changes seen in %0d reads during traffic, %0d copies checked, %0d of class 1, %0d returned late, %0d overran",
               name, p, lists[p].size(), cycles, gate_changes_seen[p], gate_reads[p],
               gate_checked[p], closing_class_frames[p], late, overrun);
      if (closing_class_frames[p] == 0) u_h.fail($sformatf("port %0d: no class 1 frame checked", p));
      if (gate_changes_seen[p] == 0) u_h.fail($sformatf("port %0d: no gate change seen", p));
    end
  endtask

  task automatic check_merge(string name, bit can_cut);
    int total = 0;
    for (int p = 0; p < N_LINE; p++) begin
      int fragments;
      int assembled;
      u_h.merge_counts(p, fragments, assembled);
      total += assembled;
      $display("%s: port %0d MAC merge: %0d continuation fragments, %0d frames preempted, %0d verify mPackets",
               name, p, fragments, assembled, partner_merge[p].verifies);
      if (partner_merge[p].verifies == 0)
        u_h.fail($sformatf("port %0d: preemption active without a verify mPacket", p));
      if (can_cut && assembled == 0) u_h.fail($sformatf("port %0d: no frame was preempted", p));
    end
    $display("%s: %0d frames preempted in all", name, total);
    if (!can_cut)
      $display("%s: no preemption possible, every preemptable frame is below 124 bytes", name);
  endtask

  // TEST
  task automatic run_tsn(string name, int min_length, int max_length);
    int frames_1g = 2000;
    int frames_10g = 20000;
    int divisor = 1;
    int total = 0;
    int expected_copies = 0;
    longint start_ps;
    longint end_ps;
    void'($value$plusargs("divide=%d", divisor));
    frames_1g /= divisor;
    frames_10g /= divisor;
    if (divisor > 1) slots_10g = 42;
    u_h.open_captures(name);
    u_h.watchdog_cycles = 400_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    set_up_streams();

    // Classes 0 to 6 preemptable, verification with every partner
    for (int p = 0; p < N_LINE; p++) u_h.lane_map(p, 8'h7F);
    for (int p = 0; p < N_LINE; p++) u_h.merge_enable(p, 1'b1);

    // First lists from a base time in the past
    for (int p = 0; p < N_LINE; p++) begin
      tsn_gate_list list = first_list(p);
      write_admin(p, list, 0);
      u_h.reg_write(gate_reg(p, GATE_ADMIN_STATES), 32'hFF);
      u_h.reg_write(gate_reg(p, GATE_CONTROL), 32'd1);
      request_change(p, list, 0);
    end
    for (int p = 0; p < N_LINE; p++)
      if (lists[p][0].origin + 100 > now_ns()) #((lists[p][0].origin + 100 - now_ns()) * 1ns);

    // Frames of every port, the pairs sharing their slot lengths
    for (int q = 0; q < N_LINE / 2; q++) begin
      int slots = is_xgmii(2 * q) ? frames_10g : frames_1g;
      int lengths[$];
      for (int i = 0; i < slots; i++)
        lengths.push_back(min_length == max_length ? min_length :
                          u_h.random_length(min_length, max_length));
      build_port(2 * q, lengths);
      build_port(2 * q + 1, lengths);
    end

    u_h.egress_tap = new();
    u_h.decision_tap = new();
    fork
      check_wire();
      amend_decisions();
    join_none

    for (int p = 0; p < N_LINE; p++) begin
      automatic int port = p;
      fork
        poll_gates(port);
      join_none
    end

    start_ps = u_h.now_ps();
    for (int p = 0; p < N_LINE; p++) begin
      foreach (port_frames[p][i]) u_h.send(p, port_frames[p][i]);
      total += port_frames[p].size();
    end

    // Mid-run change once half of the frames of port 0 are out
    wait (line_sent[0] >= frames_1g / 2);
    foreach (CHANGED[i]) change_mid_run(CHANGED[i]);

    // The drain stops after two quiet periods with no frame out, which must
    // outlast a 1,518-byte frame on a 1G port (12.3 us)
    u_h.wait_drained(10_000);
    end_ps = u_h.now_ps();
    polling = 1'b0;
    #3us;
    foreach (u_h.scoreboard.matched[p]) expected_copies += u_h.scoreboard.matched[p];
    expected_copies += u_h.scoreboard.missing();

    // Results
    for (int p = 0; p < N_LINE; p++)
      $display("%s: port %0d sent %0d, received %0d", name, p, line_sent[p], u_h.egress_seen[p]);
    $display("%s: %0d frames in, %0d copies expected, %0d lost, %0.1f us", name, total,
             expected_copies, u_h.scoreboard.missing(), real'(end_ps - start_ps) / 1.0e6);
    for (int speed = 0; speed < 2; speed++)
      $display("%s: express latency %s: max %0.1f ns, mean %0.1f ns over %0d frames (target %0.0f ns)",
               name, speed ? "10G" : "1G", express_max_ns[speed],
               express_count[speed] > 0 ? express_sum_ns[speed] / express_count[speed] : 0.0,
               express_count[speed], speed ? TARGET_10G_NS : TARGET_1G_NS);
    if (express_count[0] + express_count[1] != express_sent)
      u_h.fail($sformatf("%0d express frames sent, %0d measured", express_sent,
                         express_count[0] + express_count[1]));
    check_merge(name, max_length >= 120);
    check_gates(name);
    check_frer();
    foreach (flow_of[handle]) u_h.check_stream(handle);
    u_h.finish_test(expected_copies);
  endtask

  initial
    if (test_is("tb_perf_tsn_64")) run_tsn("tb_perf_tsn_64", 60, 60);
    else if (test_is("tb_perf_tsn_1518")) run_tsn("tb_perf_tsn_1518", 1514, 1514);
    else if (test_is("tb_perf_tsn_mixed")) run_tsn("tb_perf_tsn_mixed", 60, 1514);
end
