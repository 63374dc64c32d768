// Drive bridge bench for the MAC hold tests, which picks its test by +TEST=<name>.

module tb_bridge_hold;
  timeunit 1ns; timeprecision 1ps;

  localparam int VARIANT_CODE = 1;
  localparam int N_GMII = 2;
  localparam int N_LINE = N_GMII;
  localparam int N_CELLS = 512;
  localparam int N_QENTRIES = 512;
  localparam int N_STREAMS = 128;
  localparam int N_STREAM_SETS = 64;
  localparam int N_LANES = 2 * N_LINE + 1;
  localparam longint WATCHDOG_CYCLES = 300_000;

  typedef byte unsigned bytes_t[$];

  // CLOCKS AND RESETS
  // The core clock runs on the nominal 360 MHz grid, rounded to the picosecond
  logic clk;
  logic gmii_tx_clk = 1'b0;
  logic rst_n;
  logic line_rst_n;
  always #4.0 gmii_tx_clk = ~gmii_tx_clk;

  initial begin
    automatic longint edges = 0;
    clk = 1'b0;
    forever begin
      edges++;
      #(real'(edges) * (1.0e3 / 360.0) / 2.0 - $realtime);
      clk = ~clk;
    end
  end

  // BUS AND PINS
  `include "topregs_bus.svh"

  logic [N_GMII-1:0] gmii_rx_clk;
  logic [N_GMII-1:0][7:0] gmii_rxd;
  logic [N_GMII-1:0] gmii_rx_dv;
  logic [N_GMII-1:0] gmii_rx_er;
  logic [N_GMII-1:0][7:0] gmii_txd;
  logic [N_GMII-1:0] gmii_tx_en;
  logic [N_GMII-1:0] gmii_tx_er;
  logic [63:0] m_axis_tdata;
  logic [7:0] m_axis_tkeep;
  logic m_axis_tvalid;
  logic m_axis_tlast;
  logic m_axis_tready = 1'b1;
  logic s_axis_tready;

  mtn_drive_bridge dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .gmii_rx_clk_i   (gmii_rx_clk),
      .gmii_rx_rst_ni  ({N_GMII{line_rst_n}}),
      .gmii_rxd_i      (gmii_rxd),
      .gmii_rx_dv_i    (gmii_rx_dv),
      .gmii_rx_er_i    (gmii_rx_er),
      .gmii_tx_clk_i   (gmii_tx_clk),
      .gmii_tx_rst_ni  ({N_GMII{line_rst_n}}),
      .gmii_txd_o      (gmii_txd),
      .gmii_tx_en_o    (gmii_tx_en),
      .gmii_tx_er_o    (gmii_tx_er),
      .s_axis_tdata_i  ('0),
      .s_axis_tkeep_i  ('0),
      .s_axis_tvalid_i (1'b0),
      .s_axis_tlast_i  (1'b0),
      .s_axis_tready_o (s_axis_tready),
      .m_axis_tdata_o  (m_axis_tdata),
      .m_axis_tkeep_o  (m_axis_tkeep),
      .m_axis_tvalid_o (m_axis_tvalid),
      .m_axis_tlast_o  (m_axis_tlast),
      .m_axis_tready_i (m_axis_tready),
      .s_axil_awaddr_i (axil_awaddr),
      .s_axil_awvalid_i(axil_awvalid),
      .s_axil_awready_o(axil_awready),
      .s_axil_wdata_i  (axil_wdata),
      .s_axil_wstrb_i  (axil_wstrb),
      .s_axil_wvalid_i (axil_wvalid),
      .s_axil_wready_o (axil_wready),
      .s_axil_bresp_o  (axil_bresp),
      .s_axil_bvalid_o (axil_bvalid),
      .s_axil_bready_i (axil_bready),
      .s_axil_araddr_i (axil_araddr),
      .s_axil_arvalid_i(axil_arvalid),
      .s_axil_arready_o(axil_arready),
      .s_axil_rdata_o  (axil_rdata),
      .s_axil_rresp_o  (axil_rresp),
      .s_axil_rvalid_o (axil_rvalid),
      .s_axil_rready_i (axil_rready),
      .irq_o           (irq),
      .pps_o           (pps),
      .capture_i       (capture)
  );

  // Receive clocks 100 ppm slow and 100 ppm fast
  topregs_gmii_partner #(
      .PERIOD_NS(8.0008)
  ) partner0 (
      .rx_clk_o(gmii_rx_clk[0]),
      .rxd_o   (gmii_rxd[0]),
      .rx_dv_o (gmii_rx_dv[0]),
      .rx_er_o (gmii_rx_er[0]),
      .tx_clk_i(gmii_tx_clk),
      .txd_i   (gmii_txd[0]),
      .tx_en_i (gmii_tx_en[0]),
      .tx_er_i (gmii_tx_er[0]),
      .monitor_en_i(line_rst_n)
  );

  topregs_gmii_partner #(
      .PERIOD_NS(7.9992)
  ) partner1 (
      .rx_clk_o(gmii_rx_clk[1]),
      .rxd_o   (gmii_rxd[1]),
      .rx_dv_o (gmii_rx_dv[1]),
      .rx_er_o (gmii_rx_er[1]),
      .tx_clk_i(gmii_tx_clk),
      .txd_i   (gmii_txd[1]),
      .tx_en_i (gmii_tx_en[1]),
      .tx_er_i (gmii_tx_er[1]),
      .monitor_en_i(line_rst_n)
  );

  `include "topregs_axil.svh"
  `include "topregs_checks.svh"

  // REGISTERS
  localparam int PORT = 1;
  localparam logic [19:0] GATE = 20'h07000;
  localparam logic [7:0] GATE_CONTROL = 8'h00;
  localparam logic [7:0] GATE_ADMIN_LENGTH = 8'h08;
  localparam logic [7:0] GATE_ADMIN_BASE_NS = 8'h0C;
  localparam logic [7:0] GATE_ADMIN_CYCLE = 8'h18;
  localparam logic [7:0] GATE_ADMIN_EXTENSION = 8'h1C;
  localparam logic [7:0] GATE_HOLD_ADVANCE = 8'h20;
  localparam logic [7:0] GATE_CONFIG_CHANGE = 8'h24;
  localparam logic [7:0] GATE_STATUS = 8'h28;
  localparam logic [7:0] GATE_CHANGE_TIME_NS = 8'h2C;
  localparam logic [7:0] GATE_CHANGE_ERROR = 8'h38;
  localparam int TABLE_GATE_LIST = 'h20;
  localparam logic [19:0] TIME_STEP_NS = TIME + 'h030;
  localparam logic [19:0] TIME_STEP_SEC_LO = TIME + 'h034;
  localparam logic [19:0] TIME_STEP_SEC_HI = TIME + 'h038;
  localparam logic [11:0] PORT_MM_CONTROL = 12'h024;
  localparam logic [11:0] PORT_MM_STATUS = 12'h030;
  localparam logic [11:0] PORT_TX_MM_FRAGMENTS = 12'h194;
  localparam logic [11:0] PORT_TX_MM_HOLDS = 12'h198;
  localparam logic [19:0] EGRESS_LANE_MAP = EGRESS + 'h000;
  localparam logic [19:0] EGRESS_PATH = EGRESS + 'hA00;
  localparam logic [19:0] EGRESS_ADMIT = EGRESS + 'hA40;
  localparam logic [19:0] EGRESS_TOO_LONG = EGRESS + 'hAC0;

  function automatic logic [19:0] gate_reg(logic [7:0] offset);
    return GATE + 20'(PORT) * 20'h100 + 20'(offset);
  endfunction

  task automatic write_time(logic [7:0] offset, longint t);
    wr(gate_reg(offset), 32'(t % 1_000_000_000), "gate time ns");
    wr(gate_reg(offset + 4), 32'(t / 1_000_000_000), "gate time seconds");
    wr(gate_reg(offset + 8), 32'(t / 1_000_000_000 >> 32), "gate time seconds high");
  endtask

  task automatic read_time(logic [7:0] offset, output longint t);
    logic [31:0] ns;
    logic [31:0] sec;
    rd(gate_reg(offset), ns, "gate time ns");
    rd(gate_reg(offset + 4), sec, "gate time seconds");
    t = longint'(sec) * 1_000_000_000 + longint'(ns[29:0]);
  endtask

  // PTP TIME
  // Master time by core cycle, from the third edge after the reset rises,
  // with the offset of every step from its edge on
  localparam longint INCREMENT = longint'((1.0e9 / 360.0e6) * 4294967296.0);
  localparam longint FIRST_CYCLE = 2;
  localparam longint STEP_LEAD_NS = 1000;
  longint core_cycles = 0;
  longint step_edges[$];
  longint step_offsets[$];

  always @(posedge clk) begin
    if (!rst_n) core_cycles <= 0;
    else core_cycles <= core_cycles + 1;
    if (core_cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d core cycles", core_cycles);
  end

  function automatic longint ns_at(longint cycle);
    longint ns = cycle < FIRST_CYCLE ? 0 : ((cycle - FIRST_CYCLE) * INCREMENT) >>> 32;
    foreach (step_edges[i]) if (cycle >= step_edges[i]) ns += step_offsets[i];
    return ns;
  endfunction

  function automatic longint now_ns();
    return ns_at(core_cycles);
  endfunction

  // Cycle in which a write of the time unit's COMMAND or of CONFIG_CHANGE is
  // taken, with both channels
  longint command_cycle = -1;
  bit command_address = 1'b0;
  bit command_data = 1'b0;

  always @(posedge clk) begin
    if (axil_awvalid === 1'b1 && axil_awready === 1'b1 &&
        (axil_awaddr == TIME_COMMAND || axil_awaddr == gate_reg(GATE_CONFIG_CHANGE)))
      command_address = 1'b1;
    if (axil_wvalid === 1'b1 && axil_wready === 1'b1 && command_address) command_data = 1'b1;
    if (command_address && command_data) begin
      command_cycle = core_cycles;
      command_address = 1'b0;
      command_data = 1'b0;
    end
  end

  // SETUP OF THE CASE
  localparam int PROBE_BYTES = 600;
  localparam int PROBE_VID = 100;
  localparam logic [47:0] STATION_A = 48'h02_00_00_00_00_A0;  // on port 0
  localparam logic [47:0] STATION_B = 48'h02_00_00_00_00_B1;  // on port 1
  localparam longint HOLD_ADVANCE_NS = 400;
  localparam int ACCEPT_CYCLES = 300;
  localparam int STEP_CASES = 4;  // next cycle, two and three cycles on, or onto Tc
  localparam int TC_CASE = 3;

  // The reset preemptable path bound (3,342 ns) is longer than the free
  // window of the list (3,094 ns) and would drop every probe as too long.
  // The port carries one frame at a time, so 200 ns is ample.
  localparam logic [31:0] PROBE_PATH = 32'h00C8_032F;

  // A packet that starts on the pins 100 ns or more after the rise of the
  // hold was started by the framer after the hold had reached it.
  localparam longint HOLD_REACH_NS = 100;

  localparam longint COMMAND_INTO_HOLD_NS = 400;
  localparam longint LANDING_LO_NS = 147;
  localparam longint LANDING_HI_NS = 295;
  localparam longint LANDING_TOLERANCE_NS = 12;
  localparam longint TIME_TOLERANCE_NS = 40;  // a register read against the model

  // LIST
  // Three entries, every class open: hold, release, then a plain entry that
  // keeps the hold level clear until the cycle wraps
  localparam int N_ENTRIES = 3;
  localparam longint INTERVAL_NS[N_ENTRIES] = '{3_000, 500, 3_000};
  localparam logic [1:0] OP[N_ENTRIES] = '{
      mtn_pkg::GATE_OP_HOLD, mtn_pkg::GATE_OP_RELEASE, mtn_pkg::GATE_OP_SET};
  localparam longint CYCLE_NS = 6_500;
  localparam longint RELEASE_OFFSET_NS = 3_000;

  longint origin_ns;

  function automatic longint cycle_start(longint k);
    return origin_ns + k * CYCLE_NS;
  endfunction

  function automatic longint cycle_of(longint t_ns);
    return (t_ns - origin_ns) / CYCLE_NS;
  endfunction

  // The hold level is set in the first 3,000 ns of every cycle, and the
  // hold rises HOLD_ADVANCE ahead of that, on both sides of Tc
  function automatic bit hold_in_effect(longint t_ns);
    longint k;
    if (t_ns < origin_ns) return 1'b0;
    k = cycle_of(t_ns);
    return t_ns < cycle_start(k) + RELEASE_OFFSET_NS ||
        t_ns >= cycle_start(k + 1) - HOLD_ADVANCE_NS + HOLD_REACH_NS;
  endfunction

  // A list of three entries with every class open, as the admin list
  task automatic write_list(longint interval_ns[N_ENTRIES], logic [1:0] op[N_ENTRIES],
                            longint cycle_ns, longint extension_ns, longint base_ns);
    for (int i = 0; i < N_ENTRIES; i++) begin
      logic [255:0] entry = '0;
      entry[31:0] = 32'(interval_ns[i]);
      entry[39:32] = 8'hFF;
      entry[41:40] = op[i];
      table_command(TABLE_GATE_LIST, (PORT << 9) | i, OP_WRITE, entry);
      table_wait(ST_OK, -1, $sformatf("gate list entry %0d", i));
    end
    wr(gate_reg(GATE_ADMIN_LENGTH), 32'(N_ENTRIES), "ADMIN_LIST_LENGTH");
    wr(gate_reg(GATE_ADMIN_CYCLE), 32'(cycle_ns), "ADMIN_CYCLE_TIME");
    wr(gate_reg(GATE_ADMIN_EXTENSION), 32'(extension_ns), "ADMIN_CYCLE_EXTENSION");
    write_time(GATE_ADMIN_BASE_NS, base_ns);
  endtask

  function automatic bytes_t probe_frame(int seed);
    bytes_t frame;
    for (int i = 5; i >= 0; i--) frame.push_back(STATION_B[8*i+:8]);
    for (int i = 5; i >= 0; i--) frame.push_back(STATION_A[8*i+:8]);
    frame.push_back(8'h81);
    frame.push_back(8'h00);
    frame.push_back(8'(PROBE_VID >> 8));
    frame.push_back(8'(PROBE_VID));
    frame.push_back(8'h88);
    frame.push_back(8'hB5);
    while (frame.size() < PROBE_BYTES) frame.push_back(8'(frame.size() * 7 + seed));
    return frame;
  endfunction

  // WIRE CHECK
  // Start of every preemptable packet (SMD-S or SMD-C) on the port, at the
  // edge at which the partner samples its first preamble byte
  localparam logic [7:0] SMD_S[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
  localparam logic [7:0] SMD_C[4] = '{8'h61, 8'h52, 8'h9E, 8'h2A};
  int preemptable_starts;
  int starts_in_hold;
  longint continuation_ns[$];

  function automatic bit is_one_of(logic [7:0] code, logic [7:0] codes[4]);
    foreach (codes[i]) if (codes[i] == code) return 1'b1;
    return 1'b0;
  endfunction

  initial begin
    bytes_t head;
    automatic longint start_ns = -1;
    forever begin
      @(posedge gmii_tx_clk);
      if (gmii_tx_en[PORT] !== 1'b1) begin
        head.delete();
        continue;
      end
      if (head.size() == 0) start_ns = now_ns();
      if (head.size() < 8) begin
        head.push_back(gmii_txd[PORT]);
        // The frag count octet of a continuation takes the values of SMD-S
        if (head.size() == 8 && is_one_of(head[6], SMD_C)) check_start(start_ns, 1'b1);
        else if (head.size() == 8 && is_one_of(head[7], SMD_S)) check_start(start_ns, 1'b0);
      end
    end
  end

  function automatic void check_start(longint start_ns, bit continuation);
    preemptable_starts++;
    if (continuation) continuation_ns.push_back(start_ns);
    if (!hold_in_effect(start_ns)) return;
    starts_in_hold++;
    errors++;
    $error("port %0d: %s mPacket started at %0d ns, %0d ns into gate cycle %0d, while the hold is in effect (set from %0d ns before each cycle start to %0d ns after it)",
           PORT, continuation ? "SMD-C" : "SMD-S", start_ns,
           start_ns - cycle_start(cycle_of(start_ns)), cycle_of(start_ns), HOLD_ADVANCE_NS,
           RELEASE_OFFSET_NS);
  endfunction

  // HELPERS
  task automatic wait_until_ns(longint t_ns);
    if (t_ns - now_ns() > 20) #((t_ns - now_ns() - 20) * 1ns);
    while (now_ns() < t_ns) @(posedge clk);
  endtask

  task automatic read_holds(output longint holds);
    logic [31:0] value;
    rd(port_region(PORT) + PORT_TX_MM_HOLDS, value, "TX_MM_HOLDS");
    holds = value;
  endtask

  // The time register against the model
  task automatic check_time(string when);
    logic [31:0] value;
    longint before_ns = now_ns();
    rd(TIME_NS, value, "TIME_NS");
    if (longint'(value[29:0]) < before_ns % 1_000_000_000 ||
        longint'(value[29:0]) > now_ns() % 1_000_000_000 + TIME_TOLERANCE_NS)
      fail($sformatf("%s: TIME_NS %0d, the model gives %0d to %0d ns", when, value[29:0],
                     before_ns, now_ns()));
  endtask

  // One step from COMMAND_INTO_HOLD_NS into the hold entry of cycle k onto
  // landing_ns ahead of the hold entry of cycle k + ahead. The probe reaches
  // the port in the free part of the cycle before, so that the hold of
  // cycle k cuts it and its continuation waits across the step.
  task automatic step_across(string name, longint k, longint ahead, longint landing_ns);
    longint hold_ns = cycle_start(k + ahead);
    longint command_ns = cycle_start(k) + COMMAND_INTO_HOLD_NS;
    longint offset_ns = hold_ns - landing_ns - (command_ns + STEP_LEAD_NS);
    longint edge_cycle;
    longint landed_ns;
    longint holds_before;
    longint holds_after;
    int waited = 0;
    logic [31:0] status;

    wait_until_ns(cycle_start(k) - 8_400);
    fork
      partner0.send(probe_frame(int'(k)));
    join_none

    wait_until_ns(cycle_start(k) + 50);
    read_holds(holds_before);
    do rd(TIME_STATUS, status, "TIME_STATUS"); while (status[0]);
    wr(TIME_STEP_NS, 32'(offset_ns), "STEP_NS");
    wr(TIME_STEP_SEC_LO, 32'd0, "STEP_SEC_LO");
    wr(TIME_STEP_SEC_HI, 32'd0, "STEP_SEC_HI");
    if (now_ns() > command_ns - 20)
      fail($sformatf("%s: the step setup ran past the command time %0d ns", name, command_ns));

    wait_until_ns(command_ns - 3);
    command_cycle = -1;
    wr(TIME_COMMAND, 32'd2, "COMMAND");
    if (command_cycle < 0) fail($sformatf("%s: the COMMAND write was not seen", name));
    edge_cycle = command_cycle;
    while (ns_at(edge_cycle) < ns_at(command_cycle) + STEP_LEAD_NS) edge_cycle++;
    step_edges.push_back(edge_cycle);
    step_offsets.push_back(offset_ns);
    landed_ns = ns_at(edge_cycle);
    $display("%s: STEP_NS %0d written %0d ns into the hold entry of cycle %0d, edge at cycle %0d lands %0d ns ahead of the hold entry of cycle %0d",
             name, offset_ns, ns_at(command_cycle) - cycle_start(k), k, edge_cycle,
             hold_ns - landed_ns, k + ahead);
    if (landed_ns < hold_ns - landing_ns - LANDING_TOLERANCE_NS ||
        landed_ns > hold_ns - landing_ns + LANDING_TOLERANCE_NS)
      fail($sformatf("%s: the step landed at %0d ns, not %0d ns ahead of %0d ns", name,
                     landed_ns, landing_ns, hold_ns));

    while (core_cycles <= edge_cycle + 1) @(posedge clk);
    check_time({name, ", after the step"});
    wait_until_ns(hold_ns + RELEASE_OFFSET_NS / 2);
    read_holds(holds_after);
    $display("%s: TX_MM_HOLDS %0d before the command, %0d in the next hold entry", name,
             holds_before, holds_after);
    if (holds_after != holds_before)
      fail($sformatf(
           "%s: TX_MM_HOLDS went from %0d to %0d across the step; the hold level is set before the step and within HOLD_ADVANCE of the new time, so the hold stays high and no rise is counted",
           name, holds_before, holds_after));

    // The probe was cut by the hold before the step, so a continuation
    // follows it once the hold is released
    wait_until_ns(hold_ns + RELEASE_OFFSET_NS + 1_500);
    foreach (continuation_ns[i])
      if (continuation_ns[i] >= cycle_start(k) - HOLD_ADVANCE_NS &&
          continuation_ns[i] < hold_ns + RELEASE_OFFSET_NS + 1_500)
        waited++;
    if (waited == 0)
      fail($sformatf("%s: no continuation of the probe followed the hold of cycle %0d", name, k));
  endtask

  // CHANGE ACCEPTANCE
  // The old list holds for 500 ns and releases for 500 ns in each 3,000 ns
  // cycle, and may extend its last cycle by 2,000 ns. The new list releases
  // for 1,000 ns, then holds until its cycle ends. The change is requested
  // 1,400 to 1,600 ns before an old cycle start S1 with Tc at S1 + 4,000 ns,
  // so the cycle from S1 is extended to Tc and the old hold entry at
  // S1 + 3,000 ns never starts.
  localparam longint ACCEPT_CYCLE_NS = 3_000;
  localparam longint OLD_EXTENSION_NS = 2_000;
  localparam longint OLD_INTERVAL_NS[N_ENTRIES] = '{500, 500, 2_000};
  localparam logic [1:0] OLD_OP[N_ENTRIES] = '{
      mtn_pkg::GATE_OP_HOLD, mtn_pkg::GATE_OP_RELEASE, mtn_pkg::GATE_OP_SET};
  localparam longint NEW_INTERVAL_NS[N_ENTRIES] = '{1_000, 500, 1_500};
  localparam logic [1:0] NEW_OP[N_ENTRIES] = '{
      mtn_pkg::GATE_OP_RELEASE, mtn_pkg::GATE_OP_HOLD, mtn_pkg::GATE_OP_SET};
  localparam longint NEW_BASE_AFTER_S1_NS = 4_000;
  localparam longint NEW_HOLD_OFFSET_NS = 1_000;
  localparam longint ACCEPT_ADVANCE_NS[3] = '{0, 200, 400};
  localparam longint REQUEST_LEAD_LO_NS = 1_400;  // t0 before S1
  localparam longint REQUEST_LEAD_HI_NS = 1_600;
  localparam longint WRITE_TAKEN_NS = 3;  // from the call of wr to its ready
  localparam longint LIST_SETUP_NS = 4_000;  // least time from the choice of S1 to S1

  task automatic expect_gate_status(longint advance_ns, logic [1:0] flags, int entry,
                                    string when);
    logic [31:0] status;
    rd(gate_reg(GATE_STATUS), status, "GATE_STATUS");
    if (status[1:0] != flags || status[23:16] != 8'(entry))
      fail($sformatf("advance %0d ns: GATE_STATUS %08h %s, expected RUNNING %0d, CONFIG_PENDING %0d and entry %0d",
                     advance_ns, status, when, flags[1], flags[0], entry));
  endtask

  // A read that starts late could see the next rise or miss a rise that
  // the check expects, so it fails the test
  localparam longint READ_LATE_NS = 50;

  task automatic read_holds_at(longint t_ns, output longint holds);
    wait_until_ns(t_ns);
    if (now_ns() > t_ns + READ_LATE_NS)
      fail($sformatf("TX_MM_HOLDS read %0d ns late", now_ns() - t_ns));
    read_holds(holds);
  endtask

  task automatic accept_extension(longint advance_ns);
    longint origin;
    longint s1;
    longint tc;
    longint lead;
    longint t0;
    longint change_ns;
    longint holds[4];
    logic [31:0] errors_before;
    logic [31:0] errors_after;
    logic [31:0] value;
    int polls;

    // Old list from a fresh start
    wr(gate_reg(GATE_CONTROL), 32'd0, "GATE_CONTROL");
    wr(gate_reg(GATE_HOLD_ADVANCE), 32'(advance_ns), "HOLD_ADVANCE");
    wr(gate_reg(GATE_CONTROL), 32'd1, "GATE_CONTROL");
    write_list(OLD_INTERVAL_NS, OLD_OP, ACCEPT_CYCLE_NS, OLD_EXTENSION_NS, 0);
    wr(gate_reg(GATE_CONFIG_CHANGE), 32'd1, "CONFIG_CHANGE");
    repeat (ACCEPT_CYCLES + 10) @(posedge clk);
    read_time(GATE_CHANGE_TIME_NS, origin);
    wait_until_ns(origin + 100);
    polls = 0;
    do rd(gate_reg(GATE_STATUS), value, "GATE_STATUS");
    while (value[1:0] != 2'b10 && ++polls < 100);
    if (value[1:0] != 2'b10) begin
      fail($sformatf("advance %0d ns: the old list is not running, GATE_STATUS %08h", advance_ns,
                     value));
      return;
    end

    // New list, based 4,000 ns after the chosen old cycle start
    s1 = origin + ((now_ns() + LIST_SETUP_NS - origin) / ACCEPT_CYCLE_NS + 1) * ACCEPT_CYCLE_NS;
    tc = s1 + NEW_BASE_AFTER_S1_NS;
    write_list(NEW_INTERVAL_NS, NEW_OP, ACCEPT_CYCLE_NS, 0, tc);
    if (now_ns() > s1 - 2_100)
      fail($sformatf("advance %0d ns: the new list was written only %0d ns before S1", advance_ns,
                     s1 - now_ns()));

    // Before the request, after the hold of the cycle before S1 has fallen
    read_holds_at(s1 - 2_000, holds[0]);
    rd(gate_reg(GATE_CHANGE_ERROR), errors_before, "CONFIG_CHANGE_ERROR");

    // Request with t0 1,400 to 1,600 ns before S1
    lead = longint'($urandom_range(REQUEST_LEAD_HI_NS - 40, REQUEST_LEAD_LO_NS + 40));
    wait_until_ns(s1 - lead - WRITE_TAKEN_NS);
    command_cycle = -1;
    wr(gate_reg(GATE_CONFIG_CHANGE), 32'd1, "CONFIG_CHANGE");
    if (command_cycle < 0) fail($sformatf("advance %0d ns: the CONFIG_CHANGE write was not seen",
                                          advance_ns));
    t0 = ns_at(command_cycle);
    $display("advance %0d ns: old list from %0d ns, S1 %0d ns, t0 %0d ns before S1, Tc %0d ns",
             advance_ns, origin, s1, s1 - t0, tc);
    if (s1 - t0 < REQUEST_LEAD_LO_NS || s1 - t0 > REQUEST_LEAD_HI_NS)
      fail($sformatf("advance %0d ns: t0 came %0d ns before S1, not %0d to %0d ns", advance_ns,
                     s1 - t0, REQUEST_LEAD_LO_NS, REQUEST_LEAD_HI_NS));

    // Through the extended cycle into the new list
    read_holds_at(s1 + 1_500, holds[1]);

    // Taken and pending, with Tc at the base time
    wait_until_ns(s1 + 1_600);
    rd(gate_reg(GATE_CHANGE_ERROR), errors_after, "CONFIG_CHANGE_ERROR");
    read_time(GATE_CHANGE_TIME_NS, change_ns);
    if (errors_after != errors_before)
      fail($sformatf("advance %0d ns: CONFIG_CHANGE_ERROR went from %0d to %0d", advance_ns,
                     errors_before, errors_after));
    if (change_ns != tc)
      fail($sformatf("advance %0d ns: change time %0d ns, expected the base time %0d ns",
                     advance_ns, change_ns, tc));

    wait_until_ns(s1 + 3_250);
    expect_gate_status(advance_ns, 2'b11, 2, "250 ns after the removed old cycle start");
    read_holds_at(tc + 300, holds[2]);
    expect_gate_status(advance_ns, 2'b10, 0, "300 ns after Tc");
    read_holds_at(tc + NEW_HOLD_OFFSET_NS + 250, holds[3]);
    expect_gate_status(advance_ns, 2'b10, 1, "in the new hold entry");
    $display("advance %0d ns: TX_MM_HOLDS %0d at S1 - 2,000 ns, %0d at S1 + 1,500 ns, %0d at Tc + 300 ns, %0d at Tc + 1,250 ns",
             advance_ns, holds[0], holds[1], holds[2], holds[3]);

    // One rise for S1, none in the extension or the new release entry, one
    // for the new hold entry
    if (holds[1] - holds[0] != 1)
      fail($sformatf("advance %0d ns: TX_MM_HOLDS rose by %0d from S1 - 2,000 to S1 + 1,500 ns, expected 1 for the hold entry at S1",
                     advance_ns, holds[1] - holds[0]));
    if (holds[2] != holds[1])
      fail($sformatf("advance %0d ns: TX_MM_HOLDS rose by %0d from S1 + 1,500 ns to Tc + 300 ns; the cycle from S1 ends at Tc, so the old hold entry at S1 + 3,000 ns never starts and the level stays clear",
                     advance_ns, holds[2] - holds[1]));
    if (holds[3] - holds[2] != 1)
      fail($sformatf("advance %0d ns: TX_MM_HOLDS rose by %0d from Tc + 300 ns to Tc + 1,250 ns, expected 1 for the new hold entry at Tc + 1,000 ns",
                     advance_ns, holds[3] - holds[2]));
  endtask

  // MAIN
  initial begin
    logic [255:0] entry;
    logic [31:0] data;
    logic [31:0] status;
    longint change_ns;
    longint base_ns;
    longint request_cycle;
    longint k;
    longint landing_ns;
    int step_case;
    int ahead;
    int control_ahead;
    int base_ahead;
    int polls;
    string test_name;

    if ($value$plusargs("TEST=%s", test_name) == 0) $fatal(1, "no test given: run with +TEST=<name>");
    if (test_name != "tb_bridge_hold_step_pending" && test_name != "tb_bridge_hold_accept_extension")
      $fatal(1, "no test named %s in tb_bridge_hold", test_name);

    // Case of this seed, or the one given by +step_case=<n>
    step_case = int'($urandom_range(STEP_CASES - 1));
    void'($value$plusargs("step_case=%d", step_case));
    landing_ns = longint'($urandom_range(LANDING_HI_NS, LANDING_LO_NS));
    base_ahead = int'($urandom_range(14, 12));
    control_ahead = step_case == TC_CASE ? int'($urandom_range(3, 1)) : step_case + 1;

    errors = 0;
    capture = '0;
    rst_n = 1'b1;
    line_rst_n = 1'b1;
    #1ns;
    rst_n = 1'b0;
    line_rst_n = 1'b0;
    repeat (20) @(posedge clk);
    line_rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;

    polls = 0;
    do rd(CORE_STATUS, data, "CORE_STATUS"); while (data[0] !== 1'b1 && ++polls < 5_000);
    if (data[0] !== 1'b1) fail("core not ready");
    check_time("after reset");

    // Probe path: VLAN 100 on both ports, station B behind port 1
    entry = '0;
    entry[10:0] = 11'b111;
    table_command(TABLE_VLAN, PROBE_VID, OP_WRITE, entry);
    table_wait(ST_OK, PROBE_VID, "VLAN 100 write");
    table_command(TABLE_FDB, 0, 2, fdb_entry(STATION_B, PROBE_VID, 11'b010));
    table_wait(ST_OK, -1, "FDB insert of station B");
    wr(EGRESS_LANE_MAP + 20'(4 * PORT), 32'h7F, "LANE_MAP");
    wr(EGRESS_PATH + 20'(4 * PORT), PROBE_PATH, "PATH");
    wr(EGRESS_ADMIT + 20'(4 * PORT), 32'd0, "ADMIT");

    // MAC merge with verification disabled and addFragSize 0
    wr(port_region(PORT) + PORT_MM_CONTROL, 32'h3, "MM_CONTROL");
    polls = 0;
    do rd(port_region(PORT) + PORT_MM_STATUS, data, "MM_STATUS");
    while (data[3] !== 1'b1 && ++polls < 2_000);
    if (data[3] !== 1'b1) fail($sformatf("preemption never active, MM_STATUS %08h", data));

    if (test_name == "tb_bridge_hold_accept_extension") begin
      foreach (ACCEPT_ADVANCE_NS[i]) accept_extension(ACCEPT_ADVANCE_NS[i]);
    end else begin
      // The list runs from its first Tc, one hold a cycle
      wr(gate_reg(GATE_HOLD_ADVANCE), 32'(HOLD_ADVANCE_NS), "HOLD_ADVANCE");
      wr(gate_reg(GATE_CONTROL), 32'd1, "GATE_CONTROL");
      write_list(INTERVAL_NS, OP, CYCLE_NS, 0, 0);
      wr(gate_reg(GATE_CONFIG_CHANGE), 32'd1, "CONFIG_CHANGE");
      repeat (ACCEPT_CYCLES + 10) @(posedge clk);
      read_time(GATE_CHANGE_TIME_NS, origin_ns);
      $display("port %0d: list of %0d ns cycles from %0d ns, case %0d, landing %0d ns ahead of the hold entry",
               PORT, CYCLE_NS, origin_ns, step_case, landing_ns);

      // CONTROL
      // No change pending: the step lands in the list in force
      k = cycle_of(now_ns()) + 2;
      if (now_ns() > cycle_start(k) - 8_600) k++;
      step_across("no change pending", k, control_ahead, landing_ns);

      // CHANGE PENDING
      // The same list on the running origin, base_ahead cycles on
      request_cycle = cycle_of(now_ns());
      base_ns = cycle_start(request_cycle + base_ahead);
      write_list(INTERVAL_NS, OP, CYCLE_NS, 0, base_ns);
      wr(gate_reg(GATE_CONFIG_CHANGE), 32'd1, "CONFIG_CHANGE");
      repeat (ACCEPT_CYCLES + 10) @(posedge clk);
      rd(gate_reg(GATE_STATUS), status, "GATE_STATUS");
      read_time(GATE_CHANGE_TIME_NS, change_ns);
      if (status[1:0] != 2'b11)
        fail($sformatf("GATE_STATUS %08h after the request, expected running with a change pending",
                       status));
      if (change_ns != base_ns)
        fail($sformatf("change time %0d ns, expected the base time %0d ns", change_ns, base_ns));
      k = cycle_of(now_ns()) + 1;
      while (now_ns() > cycle_start(k) - 8_600) k++;
      ahead = step_case == TC_CASE ? int'(cycle_of(base_ns) - k) : step_case + 1;
      if (ahead < 1 || cycle_start(k + ahead) > base_ns)
        fail($sformatf("the step from cycle %0d does not land ahead of a hold entry up to Tc %0d ns",
                       k, base_ns));
      step_across(step_case == TC_CASE ? "change pending, onto Tc" : "change pending", k, ahead,
                  landing_ns);

      // The change stays pending up to Tc and takes effect there
      rd(gate_reg(GATE_STATUS), status, "GATE_STATUS");
      if (step_case == TC_CASE && status[1:0] != 2'b10)
        fail($sformatf("GATE_STATUS %08h after Tc, expected running and no change pending", status));
      if (step_case != TC_CASE && status[1:0] != 2'b11)
        fail($sformatf("GATE_STATUS %08h before Tc, expected running with a change pending", status));

      // Both probes left whole or in fragments, none too long
      repeat (4_000) @(posedge clk);
      rd(EGRESS_TOO_LONG + 20'(4 * PORT), data, "TOO_LONG");
      if (data != 0) fail($sformatf("port %0d: %0d copies dropped as too long", PORT, data));
      rd(port_region(PORT) + PORT_TX_MM_FRAGMENTS, data, "TX_MM_FRAGMENTS");
      $display("port %0d: %0d preemptable packets started, %0d inside a hold, %0d continuations counted",
               PORT, preemptable_starts, starts_in_hold, data);
      if (data == 0) fail($sformatf("port %0d: no frame was preempted", PORT));
    end

    $display("%0d errors", errors);
    if (errors == 0) $display("PASS %s", test_name);
    $finish;
  end

  function automatic logic [255:0] fdb_entry(logic [47:0] mac, int vid, logic [10:0] ports);
    logic [255:0] entry = '0;
    entry[47:0] = mac;
    entry[59:48] = 12'(vid);
    entry[106:96] = ports;
    entry[126] = 1'b1;  // static
    return entry;
  endfunction
endmodule
