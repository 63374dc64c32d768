// Each reset alone in mid-traffic with frames on the wire, in the lane crossings and in the queues.

if (1) begin : tb_top_reset_lanes
  localparam int TX_XGMII = 9;  // 10G tx reset in mid-copy
  localparam int TX_GMII = 5;  // 1G tx reset in mid-copy
  localparam int RX_GMII = 2;
  localparam int RX_XGMII = 8;
  localparam int FIRST_AFTER_CORE[2] = '{3, 9};  // frames offered in the first cycle after the core reset
  localparam int XGMII_INTO_NS[3] = '{100, 300, 1_000};
  localparam int GMII_INTO_NS[3] = '{600, 3_000, 11_000};
  localparam logic [11:0] REG_PORT_SOURCE_MAC_LOW = 12'h014;
  localparam logic [11:0] REG_PORT_RX_ALIGNMENT_ERRORS = 12'h11C;
  localparam logic [11:0] REG_PORT_TX_UNDERRUNS = 12'h190;
  localparam int RX_IN_SERVICE = 3;  // bits of the port STATUS
  localparam int TX_IN_SERVICE = 4;

  // Wire tally of good frames, by port and id
  int good_seen[N_LINE][int unsigned];
  int seen_on_wire[int];
  int seen_after_core[int];
  int unsigned first_post_core_id;
  bit core_phase;
  longint tx_release_ps[int];  // port whose first copy after its tx reset is checked
  bit first_copy_checked[int];
  int wire_errors;
  logic [31:0] mac_value[N_LINE];  // last value written to each port's SOURCE_MAC_LOW

  // Port p sends to the station of partner_of(p). The second destination
  // oversubscribes ports 5 and 9, so that their queues hold copies.
  function automatic int partner_of(int port);
    if (port == N_GMII) return N_GMII + 1;
    if (port == N_GMII + 1) return N_GMII;
    return (port + 3) % N_GMII;
  endfunction

  function automatic int second_of(int port);
    if (port == 0) return TX_XGMII;
    if (port == 6) return TX_GMII;
    return -1;
  endfunction

  task automatic traffic(int microseconds, int skip[$] = {});
    for (int p = 0; p < N_LINE; p++) begin
      int frames = is_xgmii(p) ? microseconds * 10 / 7 : microseconds / 7;
      bit skipped = 1'b0;
      foreach (skip[i]) skipped |= skip[i] == p;
      if (skipped) continue;
      repeat (frames) begin
        int to = partner_of(p);
        if (second_of(p) >= 0 && $urandom_range(1)) to = second_of(p);
        u_h.send(p, make_frame(u_h.station(to), u_h.station(p), u_h.random_length(),
                               u_h.new_id()));
      end
    end
  endtask

  // WIRE CHECK
  // Every frame with a good FCS must be one copy that the model expects on
  // that port, byte for byte, and must arrive once. This holds inside the
  // loss windows too, where the scoreboard only asks for no duplicate.
  task automatic watch_wire();
    tb_frame frame;
    forever begin
      u_h.egress_tap.get(frame);
      if (frame.port >= N_LINE) continue;
      if (tx_release_ps.exists(frame.port) && frame.sfd_ps > tx_release_ps[frame.port] &&
          !first_copy_checked.exists(frame.port)) begin
        first_copy_checked[frame.port] = 1'b1;
        if (frame.error_marked || frame.fcs_error || frame.framing_error)
          wire_fail($sformatf("port %0d: first copy after the tx reset is not whole: %s",
                              frame.port, frame.describe()));
        else $display("port %0d: first copy after the tx reset, SFD %0d ns after the release",
                      frame.port, (frame.sfd_ps - tx_release_ps[frame.port]) / 1000);
      end
      if (frame.error_marked) continue;
      check_whole(frame);
    end
  endtask

  function automatic void check_whole(tb_frame frame);
    longint id = frame.trailer_id();
    tb_decision decision;
    if (frame.fcs_error || frame.framing_error) begin
      wire_fail($sformatf("port %0d: malformed frame with no error mark: %s", frame.port,
                          frame.describe()));
      return;
    end
    if (id < 0 || !u_h.scoreboard.decisions.exists(int'(id))) begin
      wire_fail($sformatf("port %0d: good FCS on a frame of no known id: %s", frame.port,
                          frame.describe()));
      return;
    end
    decision = u_h.scoreboard.decisions[int'(id)];
    // Between a core reset and the programming of the tables a frame may be
    // flooded, and then it leaves as it came in
    if (decision.copies.exists(frame.port) ? !decision.copies[frame.port].same_bytes(frame) :
        !u_h.scoreboard.tolerant.exists(int'(id)) || !decision.frame.same_bytes(frame)) begin
      wire_fail($sformatf("port %0d: good FCS on a mixed frame, trailer of id %0d: %s",
                          frame.port, id, frame.describe()));
      return;
    end
    if (good_seen[frame.port].exists(int'(id)))
      wire_fail($sformatf("port %0d: frame %0d sent again", frame.port, id));
    good_seen[frame.port][int'(id)] = 1;
    if (!decision.copies.exists(frame.port)) return;
    seen_on_wire[frame.port] = seen_on_wire.exists(frame.port) ? seen_on_wire[frame.port] + 1 : 1;
    if (core_phase && int'(id) >= int'(first_post_core_id))
      seen_after_core[frame.port] =
          seen_after_core.exists(frame.port) ? seen_after_core[frame.port] + 1 : 1;
  endfunction

  function automatic bit seen_anywhere(int unsigned id);
    foreach (good_seen[p]) if (good_seen[p].exists(id)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void wire_fail(string text);
    wire_errors++;
    u_h.fail(text);
  endfunction

  // LINE SIGNALS
  function automatic bit xgmii_tx_busy(int port);
    return u_h.xgmii_txc[port-N_GMII] != 8'hFF;
  endfunction

  function automatic bit xgmii_rx_busy(int port);
    return u_h.xgmii_rxc[port-N_GMII] != 8'hFF;
  endfunction

  // Waits until a copy has been on the port's wire for at least into_ns
  task automatic wait_mid_copy(int port, int into_ns);
    forever begin
      if (is_xgmii(port)) begin
        do @(posedge u_h.xgmii_tx_clk); while (xgmii_tx_busy(port));
        do @(posedge u_h.xgmii_tx_clk); while (!xgmii_tx_busy(port));
        #(into_ns * 1ns);
        if (xgmii_tx_busy(port)) return;
      end else begin
        @(posedge u_h.gmii_tx_en[port]);
        #(into_ns * 1ns);
        if (u_h.gmii_tx_en[port] === 1'b1) return;
      end
    end
  endtask

  task automatic wait_mid_frame(int port, int into_ns);
    forever begin
      if (is_xgmii(port)) begin
        do @(posedge u_h.xgmii_rx_clk[port-N_GMII]); while (xgmii_rx_busy(port));
        do @(posedge u_h.xgmii_rx_clk[port-N_GMII]); while (!xgmii_rx_busy(port));
        #(into_ns * 1ns);
        if (xgmii_rx_busy(port)) return;
      end else begin
        @(posedge u_h.gmii_rx_dv[port]);
        #(into_ns * 1ns);
        if (u_h.gmii_rx_dv[port] === 1'b1) return;
      end
    end
  endtask

  // Waits for the end of the frame on the port's receive side and then for
  // the first byte of the next one
  task automatic wait_next_start(int port);
    if (is_xgmii(port)) begin
      while (xgmii_rx_busy(port)) @(posedge u_h.xgmii_rx_clk[port-N_GMII]);
      while (!xgmii_rx_busy(port)) @(posedge u_h.xgmii_rx_clk[port-N_GMII]);
    end else begin
      if (u_h.gmii_rx_dv[port] === 1'b1) @(negedge u_h.gmii_rx_dv[port]);
      @(posedge u_h.gmii_rx_dv[port]);
    end
  endtask

  // REGISTER ACCESS AFTER A RESET
  // A port register that software wrote keeps its value through a line-side
  // reset, and a write in the first cycle after it takes effect.
  task automatic access_after(int port, string what);
    logic [31:0] new_value = mac_value[port] ^ 32'h5A5A_0F0F;
    @(posedge u_h.clk);
    u_h.u_axil.expect_read(port_base(port) + REG_PORT_SOURCE_MAC_LOW, mac_value[port], '1,
                           $sformatf("%s, first access", what));
    mac_value[port] = new_value;
    u_h.u_axil.write(port_base(port) + REG_PORT_SOURCE_MAC_LOW, new_value);
    u_h.u_axil.expect_read(port_base(port) + REG_PORT_SOURCE_MAC_LOW, new_value, '1,
                           $sformatf("%s, second access", what));
  endtask

  // A side is out of service while it is in reset, and back within the
  // flush handshake after it
  task automatic expect_in_service(int port, int bit_index, bit value, string when);
    longint status;
    read_port(port, REG_PORT_STATUS, status);
    if (status[bit_index] != value)
      u_h.fail($sformatf("port %0d %0s: STATUS %02h, %0s side %0s service", port, when, status,
                         bit_index == RX_IN_SERVICE ? "rx" : "tx", status[bit_index] ? "in" : "out of"));
  endtask

  task automatic read_port(int port, logic [11:0] offset, output longint value);
    logic [31:0] word;
    u_h.reg_read(port_base(port) + offset, word);
    value = word;
  endtask

  // The first frame whose SFD came at or after t on a port
  function automatic int unsigned first_frame_from(int port, longint t_ps);
    int unsigned best = 0;
    longint best_ps = -1;
    foreach (u_h.scoreboard.decisions[id]) begin
      tb_frame frame = u_h.scoreboard.decisions[id].frame;
      if (frame.port != port || frame.sfd_ps < t_ps) continue;
      if (best_ps < 0 || frame.sfd_ps < best_ps) begin
        best = id;
        best_ps = frame.sfd_ps;
      end
    end
    return best;
  endfunction

  // PHASES
  task automatic tx_reset_mid_copy(int port, int into_ns, int low_ns);
    longint underruns_before;
    longint underruns_after;
    read_port(port, REG_PORT_TX_UNDERRUNS, underruns_before);
    wait_mid_copy(port, into_ns);
    first_copy_checked.delete(port);
    tx_release_ps.delete(port);
    u_h.port_tx_reset(port, 1'b0);
    #(low_ns * 1ns);
    if (is_xgmii(port)) @(posedge u_h.xgmii_tx_clk);
    else @(posedge u_h.gmii_tx_clk);
    u_h.port_tx_reset(port, 1'b1);
    tx_release_ps[port] = u_h.now_ps();
    $display("tx reset of port %0d %0d ns into a copy, released at %0d ps", port, into_ns,
             tx_release_ps[port]);
    access_after(port, $sformatf("port %0d after its tx reset", port));
    #2us;
    expect_in_service(port, TX_IN_SERVICE, 1'b1, "2 us after its tx reset");
    #28us;
    read_port(port, REG_PORT_TX_UNDERRUNS, underruns_after);
    if (underruns_after != underruns_before)
      u_h.fail($sformatf("port %0d: tx reset counted %0d underruns", port,
                         underruns_after - underruns_before));
    if (!first_copy_checked.exists(port))
      u_h.fail($sformatf("port %0d sent no copy in 30 us after its tx reset", port));
  endtask

  task automatic wait_port_idle(int port);
    while (to_line[port].num() != 0 || line_busy[port] != 0) #100ns;
    #200ns;
  endtask

  // Long frames on one port, so that an rx reset finds one on the wire and
  // another behind it
  task automatic more_frames(int port);
    repeat (is_xgmii(port) ? 24 : 4)
      u_h.send(port, make_frame(u_h.station(partner_of(port)), u_h.station(port),
                                int'($urandom_range(1514, 1000)), u_h.new_id()));
  endtask

  // A short rx reset in mid-frame: the rest of the frame is one alignment
  // error on GMII and is never joined to the next frame
  task automatic rx_reset_short(int port);
    longint alignment_before;
    longint alignment_after;
    more_frames(port);
    read_port(port, REG_PORT_RX_ALIGNMENT_ERRORS, alignment_before);
    wait_mid_frame(port, is_xgmii(port) ? 300 : 2_000);
    u_h.port_rx_reset(port, 1'b0);
    #200ns;
    u_h.port_rx_reset(port, 1'b1);
    $display("short rx reset of port %0d in mid-frame at %0d ps", port, u_h.now_ps());
    access_after(port, $sformatf("port %0d after a short rx reset", port));
    #20us;
    read_port(port, REG_PORT_RX_ALIGNMENT_ERRORS, alignment_after);
    if (!is_xgmii(port) && alignment_after - alignment_before != 1)
      u_h.fail($sformatf("port %0d: %0d alignment errors for the rest of a frame cut by an rx reset, expected 1",
                         port, alignment_after - alignment_before));
  endtask

  // An rx reset from the middle of one frame until after its end, and a
  // frame whose first byte the MAC samples in its first cycle out of reset.
  // The synchronizer releases the reset at the second rising edge of the
  // receive clock, and the partner drives a frame at the edge after the one
  // at which it is handed over. That frame either passes whole or is one
  // not-ready drop.
  task automatic rx_reset_to_next(int port);
    longint drops_before;
    longint drops_after;
    longint release_ps;
    int unsigned first;
    tb_frame frame;
    wait_port_idle(port);
    u_h.port_drop_count(port, drops_before);
    u_h.send(port, make_frame(u_h.station(partner_of(port)), u_h.station(port), 1514,
                              u_h.new_id()));
    wait_mid_frame(port, is_xgmii(port) ? 300 : 2_000);
    u_h.port_rx_reset(port, 1'b0);
    #200ns;
    expect_in_service(port, RX_IN_SERVICE, 1'b0, "during its rx reset");
    wait_port_idle(port);
    #300ns;
    u_h.port_rx_reset(port, 1'b1);
    release_ps = u_h.now_ps();
    fork
      access_after(port, $sformatf("port %0d after its rx reset", port));
    join_none
    if (is_xgmii(port)) @(posedge u_h.xgmii_rx_clk[port-N_GMII]);
    else @(posedge u_h.gmii_rx_clk[port]);
    repeat (2) begin
      frame = make_frame(u_h.station(partner_of(port)), u_h.station(port), 1514, u_h.new_id());
      frame.start_lane = 0;
      u_h.send(port, frame);
    end
    $display("rx reset of port %0d from mid-frame, released at %0d ps with a frame due in its first cycle",
             port, release_ps);
    #2us;
    expect_in_service(port, RX_IN_SERVICE, 1'b1, "2 us after its rx reset");
    #28us;
    u_h.port_drop_count(port, drops_after);
    first = first_frame_from(port, release_ps);
    if (first == 0) begin
      u_h.fail($sformatf("port %0d: no frame started after its rx reset", port));
      return;
    end
    $display("port %0d: first frame after the rx reset %0s, %0d not-ready drops", port,
             seen_anywhere(first) ? "passed" : "lost", drops_after - drops_before);
    if (seen_anywhere(first) && drops_after != drops_before)
      u_h.fail($sformatf("port %0d: %0d not-ready drops, and the first frame after the rx reset passed",
                         port, drops_after - drops_before));
    if (!seen_anywhere(first) && drops_after - drops_before != 1)
      u_h.fail($sformatf("port %0d: first frame after the rx reset lost with %0d not-ready drops counted",
                         port, drops_after - drops_before));
  endtask

  // Frames in times copies against frames out plus drops, for every stream.
  // The only frames counted against their port alone are those an rx reset
  // discarded before their first cell was written, which have no decision.
  task automatic check_line_streams(int rx_ports[$]);
    longint unaccounted = 0;
    longint port_counted = 0;
    for (int s = 0; s < N_LINE; s++) begin
      stats_record_t record;
      longint drops = 0;
      longint planned = 0;
      int unsigned id;
      u_h.read_record(s, record);
      for (int r = 1; r < NUM_REASONS; r++) drops += record.dropped[r];
      if (u_h.model.stream_frames.exists(s) && u_h.model.stream_frames[s].first(id))
        do
          if (core_frames.exists(id) || u_h.cut_in_lane(u_h.scoreboard.decisions[id].frame))
            planned += u_h.model.stream_frames[s][id];
        while (u_h.model.stream_frames[s].next(id));
      if (planned < record.transmitted + drops)
        u_h.fail($sformatf("stream %0d: %0d copies in, %0d sent + %0d dropped", s, planned,
                           record.transmitted, drops));
      unaccounted += planned - record.transmitted - drops;
      if (record.transmitted != (seen_on_wire.exists(s) ? seen_on_wire[s] : 0))
        u_h.fail($sformatf("stream %0d: %0d counted as sent, %0d seen whole on the wire", s,
                           record.transmitted, seen_on_wire.exists(s) ? seen_on_wire[s] : 0));
      u_h.check_latency(s, record);
      $display("stream %0d: %0d copies in, %0d sent, %0d dropped (%0d port reset, %0d congestion)",
               s, planned, record.transmitted, drops, record.dropped[DROP_PORT_RESET],
               record.dropped[DROP_CONGESTION]);
    end
    for (int p = 0; p < N_LINE; p++) begin
      stats_record_t record;
      bit rx_reset_port = 1'b0;
      foreach (rx_ports[i]) rx_reset_port |= rx_ports[i] == p;
      u_h.read_record(STATS_PORT_RECORD + p, record);
      port_counted += record.dropped[DROP_PORT_RESET];
      if (!rx_reset_port && record.dropped[DROP_PORT_RESET] != 0)
        u_h.fail($sformatf("port %0d: %0d port-reset drops with no decision, and no rx reset",
                           p, record.dropped[DROP_PORT_RESET]));
    end
    $display("%0d frames counted against their port alone", port_counted);
    if (unaccounted != port_counted)
      u_h.fail($sformatf("%0d copies missing from the stream counts, %0d counted against ports",
                         unaccounted, port_counted));
  endtask

  initial if (test_is("tb_top_reset_lanes")) begin
    int status;
    longint reset_ps;
    u_h.open_captures("tb_top_reset_lanes");
    u_h.watchdog_cycles = 6_000_000;
    u_h.check_sent = 1'b0;  // the core reset clears the sent counters
    u_h.release_all_resets();
    program_tables();
    u_h.egress_tap = new();
    fork
      watch_wire();
    join_none

    // TX RESETS IN MID-COPY
    // Early in a copy, in its middle and near its end, with the words of the
    // next copy in the lane
    traffic(160);
    #25us;
    u_h.open_tolerance(u_h.now_ps() - 40_000_000);
    foreach (XGMII_INTO_NS[i]) tx_reset_mid_copy(TX_XGMII, XGMII_INTO_NS[i], 100 + 50 * i);
    u_h.tolerant_to_ps = u_h.now_ps();
    u_h.wait_sent();

    traffic(160);
    #25us;
    u_h.open_tolerance(u_h.now_ps() - 40_000_000);
    foreach (GMII_INTO_NS[i]) tx_reset_mid_copy(TX_GMII, GMII_INTO_NS[i], 200 + 100 * i);
    u_h.tolerant_to_ps = u_h.now_ps();
    u_h.wait_sent();

    // RX RESETS IN MID-FRAME
    traffic(120);
    #10us;
    u_h.open_tolerance(u_h.now_ps() - 40_000_000);
    rx_reset_short(RX_GMII);
    rx_reset_short(RX_XGMII);
    rx_reset_to_next(RX_GMII);
    rx_reset_to_next(RX_XGMII);
    u_h.tolerant_to_ps = u_h.now_ps();
    u_h.wait_sent();

    // The ports carry traffic again, and every stream adds up
    traffic(30);
    u_h.wait_drained();
    check_line_streams('{RX_GMII, RX_XGMII});

    // CORE RESET
    // The ports that offer a frame in the first cycle after the reset are
    // idle at the reset, the others are busy and oversubscribed
    traffic(80, '{FIRST_AFTER_CORE[0], FIRST_AFTER_CORE[1]});
    #25us;
    u_h.open_tolerance(u_h.now_ps() - 40_000_000);
    reset_ps = u_h.now_ps();
    u_h.core_reset(40);
    fork
      foreach (FIRST_AFTER_CORE[i])
        u_h.send(FIRST_AFTER_CORE[i], make_frame(u_h.station(partner_of(FIRST_AFTER_CORE[i])),
                                                 u_h.station(FIRST_AFTER_CORE[i]), 1514,
                                                 u_h.new_id()));
      begin
        u_h.u_axil.expect_read(port_base(TX_XGMII) + REG_PORT_SOURCE_MAC_LOW, 32'h0, '1,
                               "first access after the core reset");
        u_h.u_axil.expect_read(GLOBAL_BASE + REG_ID, ID_VALUE, '1, "identity after the core reset");
      end
    join
    u_h.model.fdb_port.delete();
    u_h.port_cfg = '{default: PORT_CFG_RESET};
    program_tables();
    u_h.tolerant_to_ps = u_h.now_ps() + 2_000_000;
    u_h.wait_drained();
    take_baseline();
    first_post_core_id = u_h.next_id;
    core_phase = 1'b1;
    traffic(40);
    u_h.wait_drained();
    check_core_reset(reset_ps);

    begin
      automatic int whole = 0;
      foreach (good_seen[p]) whole += good_seen[p].size();
      $display("%0d frames on the wire checked whole", whole);
    end
    if (wire_errors != 0) u_h.fail($sformatf("%0d wire errors", wire_errors));
    u_h.finish_test(100);
  end

  task automatic program_tables();
    int status;
    u_h.open_switch();
    u_h.learning_set(1'b0);
    for (int p = 0; p < N_LINE; p++) begin
      u_h.fdb_static(1, u_h.station(p), mask_t'(1) << p);
      u_h.stream_add(p, u_h.station(p), 1, 1'b0, status);
      if (status != STATUS_OK) u_h.fail($sformatf("stream %0d refused", p));
      mac_value[p] = 32'hC0DE_0000 | 32'(p);
      u_h.reg_write(port_base(p) + REG_PORT_SOURCE_MAC_LOW, mac_value[p]);
    end
  endtask

  // Stream records once the frames that straddle the core reset are gone
  stats_record_t baseline[N_LINE];

  task automatic take_baseline();
    u_h.snapshot_taken = 1'b0;
    for (int s = 0; s < N_LINE; s++) u_h.read_record(s, baseline[s]);
  endtask

  // After the core reset: the first-cycle frames are not-ready drops, every
  // port counts its not-ready drops, and the streams add up exactly over the
  // frames sent once the tables were programmed again
  task automatic check_core_reset(longint reset_ps);
    foreach (FIRST_AFTER_CORE[i]) begin
      int unsigned first = first_frame_from(FIRST_AFTER_CORE[i], reset_ps);
      if (first == 0) u_h.fail($sformatf("port %0d: no frame after the core reset", FIRST_AFTER_CORE[i]));
      else if (seen_anywhere(first))
        u_h.fail($sformatf("port %0d: frame %0d offered in the first cycle after the core reset was forwarded before the core was ready",
                           FIRST_AFTER_CORE[i], first));
    end
    for (int p = 0; p < N_LINE; p++) begin
      longint counted;
      int surely = 0;
      int maybe = 0;
      foreach (u_h.scoreboard.decisions[id]) begin
        tb_frame frame = u_h.scoreboard.decisions[id].frame;
        if (frame.port != p) continue;
        if (frame.sfd_ps >= reset_ps && frame.sfd_ps <= u_h.not_ready_seen_ps) surely++;
        else if (frame.end_ps >= reset_ps && frame.sfd_ps <= u_h.ready_seen_ps) maybe++;
      end
      u_h.port_drop_count(p, counted);
      $display("port %0d: %0d counted as not-ready drops after the core reset (%0d to %0d expected)",
               p, counted, surely, surely + maybe);
      if (counted < surely || counted > surely + maybe)
        u_h.fail($sformatf("port %0d counted %0d not-ready drops, expected %0d to %0d", p, counted,
                           surely, surely + maybe));
    end
    u_h.snapshot_taken = 1'b0;
    for (int s = 0; s < N_LINE; s++) begin
      stats_record_t record;
      longint drops = 0;
      longint frames = 0;
      int unsigned id;
      if (u_h.model.stream_frames.exists(s) && u_h.model.stream_frames[s].first(id))
        do if (id >= first_post_core_id) frames += u_h.model.stream_frames[s][id];
        while (u_h.model.stream_frames[s].next(id));
      u_h.read_record(s, record);
      record.received -= baseline[s].received;
      record.transmitted -= baseline[s].transmitted;
      for (int r = 1; r < NUM_REASONS; r++) drops += record.dropped[r] - baseline[s].dropped[r];
      if (record.received != frames || record.transmitted + drops != frames ||
          record.transmitted != (seen_after_core.exists(s) ? seen_after_core[s] : 0))
        u_h.fail($sformatf("stream %0d after the core reset: %0d received, %0d sent, %0d dropped, %0d seen, model %0d frames",
                           s, record.received, record.transmitted, drops,
                           seen_after_core.exists(s) ? seen_after_core[s] : 0, frames));
    end
  endtask
end
