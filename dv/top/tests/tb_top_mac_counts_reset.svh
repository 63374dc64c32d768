// Frame and octet counters of a port whose rx or tx side is reset just after two frames have ended.

if (1) begin : tb_top_mac_counts_reset
  localparam int RX_GMII = 2;
  localparam int RX_XGMII = 9;
  localparam int TX_GMII = 5;
  localparam int TX_XGMII = 9;
  localparam int FEED = 8;  // 10G source of the copies of the tx cases
  localparam int RX_AFTER[5] = '{2, 3, 4, 6, 30};  // line periods from the last byte to the rx reset
  localparam int TX_AFTER[5] = '{0, 1, 2, 4, 30};  // line periods from the last byte to the tx reset
  localparam int RX_RESET_NS = 50;
  localparam int TX_RESET_NS = 60;
  localparam logic [11:0] REG_PORT_RX_OCTETS = 12'h104;
  localparam logic [11:0] REG_PORT_TX_OCTETS = 12'h184;
  localparam logic [11:0] REG_STORE_DROPS = 12'h100;  // port p, reason r at 0x20p + 4r
  localparam int STORE_DROP_PORT_RESET = 1;

  function automatic int rx_destination(int port);
    return port == RX_GMII ? 3 : 6;
  endfunction

  // WIRE TALLY
  // Copies seen whole by each partner, with their bytes after the SFD
  int whole_copies[N_LINE];
  longint whole_octets[N_LINE];
  bit delivered[int unsigned];

  task automatic watch_wire();
    tb_frame frame;
    forever begin
      u_h.egress_tap.get(frame);
      if (frame.port >= N_LINE || frame.error_marked || frame.fcs_error || frame.framing_error)
        continue;
      whole_copies[frame.port]++;
      whole_octets[frame.port] += frame.raw.size();
      if (frame.trailer_id() >= 0) delivered[int'(frame.trailer_id())] = 1'b1;
    end
  endtask

  // COUNTERS
  task automatic read_counters(int port, bit tx, output longint frames, output longint octets);
    logic [31:0] low;
    logic [31:0] high;
    u_h.reg_read(port_base(port) + (tx ? REG_PORT_TX_FRAMES : REG_PORT_RX_FRAMES), low);
    frames = low;
    u_h.reg_read(port_base(port) + (tx ? REG_PORT_TX_OCTETS : REG_PORT_RX_OCTETS), low);
    u_h.reg_read(port_base(port) + (tx ? REG_PORT_TX_OCTETS : REG_PORT_RX_OCTETS) + 12'h4, high);
    octets = longint'({high, low});
  endtask

  task automatic read_port_resets(int port, output longint drops);
    logic [31:0] value;
    u_h.reg_read(STORE_BASE + REG_STORE_DROPS + 12'(32 * port + 4 * STORE_DROP_PORT_RESET), value);
    drops = value;
  endtask

  function automatic tb_frame short_frame(int from, int to);
    return make_frame(u_h.station(to), u_h.station(from), int'($urandom_range(67, 60)),
                      u_h.new_id());
  endfunction

  // PIN WATCHERS
  // Values read right after an edge are those sampled at it. The rx watcher
  // returns where the switch first sees rx_dv low after the second frame
  // (GMII, one period after its last byte) or samples its terminate
  // (XGMII). The tx watcher returns where the partner samples the last byte
  // (GMII) or the terminate (XGMII) of the second copy.
  localparam logic [7:0] TERMINATE = 8'hFD;

  function automatic bit has_terminate(logic [63:0] data, logic [7:0] control);
    for (int i = 0; i < 8; i++) if (control[i] && data[8*i+:8] == TERMINATE) return 1'b1;
    return 1'b0;
  endfunction

  task automatic wait_rx_line(int port);
    if (is_xgmii(port)) @(posedge u_h.xgmii_rx_clk[port-N_GMII]);
    else @(posedge u_h.gmii_rx_clk[port]);
  endtask

  task automatic wait_tx_line(int port);
    if (is_xgmii(port)) @(posedge u_h.xgmii_tx_clk);
    else @(posedge u_h.gmii_tx_clk);
  endtask

  task automatic wait_rx_second_end(int port, output int late_periods);
    int ends = 0;
    bit was_valid = 1'b0;
    while (ends < 2) begin
      wait_rx_line(port);
      if (is_xgmii(port)) begin
        if (has_terminate(u_h.xgmii_rxd[port-N_GMII], u_h.xgmii_rxc[port-N_GMII])) ends++;
      end else begin
        if (was_valid && u_h.gmii_rx_dv[port] !== 1'b1) ends++;
        was_valid = u_h.gmii_rx_dv[port] === 1'b1;
      end
    end
    late_periods = is_xgmii(port) ? 0 : 1;
  endtask

  task automatic wait_tx_second_end(int port, int second_bytes);
    int starts = 0;
    int bytes = 0;
    forever begin
      wait_tx_line(port);
      if (is_xgmii(port)) begin
        // A terminate on lane 0 comes in a column of control characters only
        bit terminate = has_terminate(u_h.xgmii_txd[port-N_GMII], u_h.xgmii_txc[port-N_GMII]);
        if (u_h.xgmii_txc[port-N_GMII] != 8'hFF || terminate) begin
          if (bytes == 0) starts++;
          bytes++;
          if (starts == 2 && terminate) return;
          if (terminate) bytes = 0;
        end
      end else if (u_h.gmii_tx_en[port] === 1'b1) begin
        if (bytes == 0) starts++;
        bytes++;
        if (starts == 2 && bytes == 8 + second_bytes) return;
      end else bytes = 0;
    end
  endtask

  // CASES
  longint counted_total[N_LINE][2];

  // Two short frames 12 byte times apart, and an rx reset of the port after
  // periods line periods from the last byte of the second. A frame that had
  // ended is delivered, or lost in the lane flush and counted as a
  // port-reset drop, and either way counted once in RX_FRAMES. Only the
  // frame on the wire is lost with no count. Two periods after its last
  // byte the second frame may still be on the wire for the MAC, which has
  // not yet closed it, so from three periods on both frames must be
  // delivered or dropped.
  localparam int RX_CLOSED_PERIODS = 3;

  task automatic rx_case(int port, int periods);
    tb_frame frames[2];
    string name = $sformatf("port %0d rx reset %0d line periods after the last byte", port,
                            periods);
    longint frames_before;
    longint octets_before;
    longint drops_before;
    longint frames_after;
    longint octets_after;
    longint drops_after;
    longint reset_ps;
    int late;
    int ended = 0;
    int arrived = 0;
    int accounted;
    bit octets_match = 1'b0;

    foreach (frames[i]) frames[i] = short_frame(port, rx_destination(port));
    read_counters(port, 1'b0, frames_before, octets_before);
    read_port_resets(port, drops_before);
    u_h.open_tolerance(u_h.now_ps());
    fork
      begin
        wait_rx_second_end(port, late);
        repeat (periods - late) wait_rx_line(port);
        #1ns;
        u_h.port_rx_reset(port, 1'b0);
        reset_ps = u_h.now_ps();
        #(RX_RESET_NS * 1ns);
        u_h.port_rx_reset(port, 1'b1);
      end
      foreach (frames[i]) u_h.send(port, frames[i]);
    join
    for (int i = 0; i < 20 && !(delivered.exists(frames[0].id) && delivered.exists(frames[1].id));
         i++)
      #1us;
    #2us;
    u_h.tolerant_to_ps = u_h.now_ps();
    read_counters(port, 1'b0, frames_after, octets_after);
    read_port_resets(port, drops_after);
    counted_total[port][0] = frames_after;

    foreach (frames[i]) begin
      ended += frames[i].end_ps < reset_ps;
      arrived += delivered.exists(frames[i].id);
    end
    accounted = arrived + int'(drops_after - drops_before);

    // The octets of the frames delivered and of those dropped, whichever
    // frames the drops were
    for (int set = 0; set < 4; set++) begin
      int members = 0;
      longint octets = 0;
      bit possible = 1'b1;
      foreach (frames[i])
        if (set[i]) begin
          members++;
          octets += frames[i].wire_bytes().size();
          possible &= frames[i].end_ps < reset_ps;
        end else possible &= !delivered.exists(frames[i].id);
      if (possible && members == accounted && octets == octets_after - octets_before)
        octets_match = 1'b1;
    end

    $display("%s: %0d frames ended, the second %0d ns before the reset, %0d delivered, %0d port-reset drops, RX_FRAMES +%0d, RX_OCTETS +%0d",
             name, ended, (reset_ps - frames[1].end_ps) / 1000, arrived, drops_after - drops_before,
             frames_after - frames_before, octets_after - octets_before);
    if (ended != 2) u_h.fail($sformatf("%s: the reset came before the end of a frame", name));
    if (accounted > ended)
      u_h.fail($sformatf("%s: %0d frames delivered and %0d port-reset drops, %0d frames ended",
                         name, arrived, drops_after - drops_before, ended));
    if (periods >= RX_CLOSED_PERIODS && accounted != ended)
      u_h.fail($sformatf(
               "%s: %0d of %0d frames that had ended delivered and %0d port-reset drops; a frame that had ended is delivered or counted as lost",
               name, arrived, ended, drops_after - drops_before));
    if (frames_after - frames_before > accounted)
      u_h.fail($sformatf(
               "%s: RX_FRAMES +%0d, but %0d frames delivered and %0d port-reset drops; a frame counted as received has ended, and a frame that had ended is delivered or counted as lost",
               name, frames_after - frames_before, arrived, drops_after - drops_before));
    else if (frames_after - frames_before < accounted || !octets_match)
      u_h.fail($sformatf(
               "%s: RX_FRAMES +%0d and RX_OCTETS +%0d for %0d frames delivered or dropped; a frame that had ended before an rx reset is counted once, and only the frame on the wire is not counted",
               name, frames_after - frames_before, octets_after - octets_before, accounted));
  endtask

  // Two copies back to back, and a tx reset of the port after periods line
  // periods from the partner's sampling of the last byte (GMII) or the
  // terminate (XGMII) of the second. Both left the wire whole, so both must
  // be counted, once.
  task automatic tx_case(int port, int periods);
    tb_frame first = short_frame(FEED, port);
    tb_frame second = short_frame(FEED, port);
    string name = $sformatf("port %0d tx reset %0d line periods after the last byte", port,
                            periods);
    longint frames_before;
    longint octets_before;
    longint frames_after;
    longint octets_after;
    int copies_before = whole_copies[port];
    longint wire_before = whole_octets[port];
    int copies;
    longint octets;

    read_counters(port, 1'b1, frames_before, octets_before);
    u_h.open_tolerance(u_h.now_ps());
    fork
      begin
        wait_tx_second_end(port, second.wire_bytes().size());
        repeat (periods) wait_tx_line(port);
        #1ns;
        u_h.port_tx_reset(port, 1'b0);
        #(TX_RESET_NS * 1ns);
        u_h.port_tx_reset(port, 1'b1);
      end
      begin
        u_h.send(FEED, first);
        u_h.send(FEED, second);
      end
    join

    // The harness hands a copy on once its tx record is in, or once it
    // has given up on a record lost in the reset
    for (int i = 0; i < 40 && whole_copies[port] - copies_before < 2; i++) #1us;
    #3us;
    u_h.tolerant_to_ps = u_h.now_ps();
    read_counters(port, 1'b1, frames_after, octets_after);
    copies = whole_copies[port] - copies_before;
    octets = whole_octets[port] - wire_before;
    counted_total[port][1] = frames_after;
    $display("%s: %0d copies whole at the partner, TX_FRAMES +%0d, TX_OCTETS +%0d of %0d", name,
             copies, frames_after - frames_before, octets_after - octets_before, octets);
    if (copies != 2)
      u_h.fail($sformatf("%s: the partner saw %0d copies whole, 2 were sent before the reset",
                         name, copies));
    if (frames_after - frames_before != copies || octets_after - octets_before != octets)
      u_h.fail($sformatf(
               "%s: TX_FRAMES +%0d and TX_OCTETS +%0d, expected +%0d and +%0d; a copy that left the wire whole before a tx reset is counted once",
               name, frames_after - frames_before, octets_after - octets_before, copies, octets));
  endtask

  initial if (test_is("tb_top_mac_counts_reset")) begin
    u_h.open_captures("tb_top_mac_counts_reset");
    u_h.watchdog_cycles = 1_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    for (int p = 0; p < N_LINE; p++) u_h.fdb_static(1, u_h.station(p), mask_t'(1) << p);
    u_h.egress_tap = new();
    fork
      watch_wire();
    join_none

    foreach (RX_AFTER[i]) begin
      rx_case(RX_GMII, RX_AFTER[i]);
      rx_case(RX_XGMII, RX_AFTER[i]);
    end
    foreach (TX_AFTER[i]) begin
      tx_case(TX_GMII, TX_AFTER[i]);
      tx_case(TX_XGMII, TX_AFTER[i]);
    end
    u_h.wait_drained();

    // Nothing counted after the last case was read
    foreach (counted_total[port, tx]) begin
      longint frames;
      longint octets;
      if (counted_total[port][tx] == 0) continue;
      read_counters(port, tx[0], frames, octets);
      if (frames != counted_total[port][tx])
        u_h.fail($sformatf("port %0d: %s_FRAMES went from %0d to %0d after the last case", port,
                           tx ? "TX" : "RX", counted_total[port][tx], frames));
    end
    u_h.finish_test(20);
  end
end
