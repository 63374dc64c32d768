// Register checks of the register map, shared by the cell switch and drive bridge tests.
// The including module sets VARIANT_CODE, N_LINE, N_CELLS, N_QENTRIES, N_STREAMS,
// N_STREAM_SETS and N_LANES, and drives capture.

localparam int N_PORTS = N_LINE + 1;  // line ports and the host
localparam logic [31:0] LINE_MASK = (32'd1 << N_LINE) - 1;
localparam logic [31:0] PORT_MASK = (32'd1 << N_PORTS) - 1;
localparam int N_QUEUES = 8 * N_PORTS;
localparam int N_RECORDS = N_STREAMS + N_PORTS;

// REGION BASES
localparam logic [19:0] GLOBAL = 20'h00000;
localparam logic [19:0] TIME = 20'h01000;
localparam logic [19:0] TSFIFO = 20'h02000;
localparam logic [19:0] FWD = 20'h03000;
localparam logic [19:0] STORE = 20'h04000;
localparam logic [19:0] EGRESS = 20'h05000;
localparam logic [19:0] STATS = 20'h06000;

function automatic logic [19:0] port_region(int p);
  return 20'h10000 + 20'(p) * 20'h1000;
endfunction

// GLOBAL REGISTERS
localparam logic [19:0] ID = GLOBAL + 'h000;
localparam logic [19:0] VERSION = GLOBAL + 'h004;
localparam logic [19:0] VARIANT = GLOBAL + 'h008;
localparam logic [19:0] CORE_STATUS = GLOBAL + 'h00C;
localparam logic [19:0] SCRATCH = GLOBAL + 'h010;
localparam logic [19:0] IRQ_STATUS = GLOBAL + 'h020;
localparam logic [19:0] IRQ_ENABLE = GLOBAL + 'h024;
localparam logic [19:0] IRQ_RAW = GLOBAL + 'h028;
localparam logic [19:0] TBL_DATA = GLOBAL + 'h100;
localparam logic [19:0] TBL_TABLE = GLOBAL + 'h120;
localparam logic [19:0] TBL_INDEX = GLOBAL + 'h124;
localparam logic [19:0] TBL_COMMAND = GLOBAL + 'h128;
localparam logic [19:0] TBL_STATUS = GLOBAL + 'h12C;
localparam logic [19:0] TBL_RESULT = GLOBAL + 'h140;

localparam int IRQ_TABLE_DONE = 0;
localparam int IRQ_CAPTURE0 = 3;
localparam int IRQ_SNAPSHOT_DONE = 6;
localparam int IRQ_CORE_READY = 8;

localparam int OP_WRITE = 0;
localparam int OP_READ = 1;
localparam int ST_OK = 0;
localparam int ST_BAD_TABLE = 4;
localparam int ST_BAD_INDEX = 5;
localparam int TABLE_FDB = 'h01;
localparam int TABLE_VLAN = 'h02;
localparam int TABLE_STREAM_ID = 'h03;
localparam int TABLE_STREAM_CFG = 'h04;

// TIME, FORWARDING, STORE, EGRESS, STATISTICS
localparam logic [19:0] TIME_NS = TIME + 'h000;
localparam logic [19:0] TIME_CONTROL = TIME + 'h018;
localparam logic [19:0] TIME_COMMAND = TIME + 'h040;
localparam logic [19:0] TIME_STATUS = TIME + 'h044;
localparam logic [19:0] CAP0_NS = TIME + 'h050;
localparam logic [19:0] CAP0_STATUS = TIME + 'h05C;
localparam logic [19:0] FWD_STATUS = FWD + 'h000;
localparam logic [19:0] STORE_STATUS = STORE + 'h000;
localparam logic [19:0] FREE_CELLS = STORE + 'h004;
localparam logic [19:0] FREE_LOW = STORE + 'h008;
localparam logic [19:0] EGR_STATUS = EGRESS + 'h140;
localparam logic [19:0] FREE_ENTRIES = EGRESS + 'h144;
localparam logic [19:0] STATS_CONTROL = STATS + 'h000;
localparam logic [19:0] STATS_COMMAND = STATS + 'h004;
localparam logic [19:0] STATS_STATUS = STATS + 'h008;
localparam logic [19:0] SNAP_COUNT = STATS + 'h00C;
localparam logic [19:0] STATS_SELECT = STATS + 'h020;
localparam logic [19:0] LAT_AVG = STATS + 'h140;

// Registers the test cannot check, printed at the end of the run
string not_checked[$];

// TABLE COMMANDS
task automatic table_command(input int table_number, input int index, input int op,
                             input logic [255:0] entry, input bit write_data = 1'b1);
  if (write_data)
    for (int i = 0; i < 8; i++) wr(TBL_DATA + 20'(4 * i), entry[32*i+:32], "TBL_DATA");
  wr(TBL_TABLE, 32'(table_number), "TBL_TABLE");
  wr(TBL_INDEX, 32'(index), "TBL_INDEX");
  wr(TBL_COMMAND, 32'(op), "TBL_COMMAND");
endtask

// Polls until busy is low and done high, then checks status and index.
task automatic table_wait(input int want_status, input int want_index, input string what,
                          input int limit = 20_000);
  logic [31:0] status;
  int polls = 0;
  do begin
    rd(TBL_STATUS, status, "TBL_STATUS");
    if (++polls > limit) begin
      fail($sformatf("%s: table command still busy after %0d polls", what, limit));
      return;
    end
  end while (status[0] !== 1'b0);
  if (status[1] !== 1'b1)
    fail($sformatf("%s: TBL_STATUS %08h, done bit low when busy fell", what, status));
  if (status[6:4] !== 3'(want_status))
    fail($sformatf("%s: status code %0d, expected %0d", what, status[6:4], want_status));
  if (want_index >= 0 && status[31:16] !== 16'(want_index))
    fail($sformatf("%s: returned index %04h, expected %04h", what, status[31:16], want_index));
endtask

task automatic expect_result(input logic [255:0] want, input string what);
  for (int i = 0; i < 8; i++) expect_rd(TBL_RESULT + 20'(4 * i), want[32*i+:32], what);
endtask

// RESET VALUES
// Registers that hold their reset value whatever the initialization does.
task automatic check_global_reset_values();
  expect_rd(ID, 32'h4D544E53, "ID");
  expect_rd(VERSION, 32'h00010000, "VERSION");
  expect_rd(VARIANT, {16'h0, 8'(N_LINE), 8'(VARIANT_CODE)}, "VARIANT");
  expect_rd(SCRATCH, 0, "SCRATCH");
  expect_rd(IRQ_ENABLE, 0, "IRQ_ENABLE");
  for (int i = 0; i < 8; i++) expect_rd(TBL_DATA + 20'(4 * i), 0, $sformatf("TBL_DATA[%0d]", i));
  expect_rd(TBL_TABLE, 0, "TBL_TABLE");
  expect_rd(TBL_INDEX, 0, "TBL_INDEX");
  expect_rd(TBL_COMMAND, 0, "TBL_COMMAND");
  expect_rd(TBL_STATUS, 0, "TBL_STATUS");
  for (int i = 0; i < 8; i++)
    expect_rd(TBL_RESULT + 20'(4 * i), 0, $sformatf("TBL_RESULT[%0d]", i));
endtask

task automatic check_time_reset_values();
  logic [31:0] ns;
  // Latched words read zero until the first read of TIME_NS
  expect_rd(TIME + 'h004, 0, "TIME_SEC_LO");
  expect_rd(TIME + 'h008, 0, "TIME_SEC_HI");
  expect_rd(TIME + 'h00C, 0, "TIME_FRAC");
  rd(TIME_NS, ns, "TIME_NS");
  if (ns > 32'd200_000) fail($sformatf("TIME_NS %0d soon after reset, expected below 200 us", ns));
  expect_rd(TIME + 'h004, 0, "TIME_SEC_LO after TIME_NS");
  expect_rd(TIME + 'h008, 0, "TIME_SEC_HI after TIME_NS");
  expect_rd(TIME + 'h010, 32'h2, "INCR_NS");
  expect_rd(TIME + 'h014, 32'hC71C71C7, "INCR_FRAC");
  expect_rd(TIME_CONTROL, 32'h1, "CONTROL");
  expect_rd(TIME + 'h01C, 32'd100_000_000, "PPS_WIDTH");
  expect_rd(TIME + 'h020, 0, "SET_NS");
  expect_rd(TIME + 'h024, 0, "SET_SEC_LO");
  expect_rd(TIME + 'h028, 0, "SET_SEC_HI");
  expect_rd(TIME + 'h030, 0, "STEP_NS");
  expect_rd(TIME + 'h034, 0, "STEP_SEC_LO");
  expect_rd(TIME + 'h038, 0, "STEP_SEC_HI");
  expect_rd(TIME_COMMAND, 0, "time COMMAND");
  expect_rd(TIME_STATUS, 0, "time STATUS");
  expect_rd(TIME + 'h048, 0, "STEP_AT_NS");
  expect_rd(TIME + 'h04C, 0, "STEP_AT_SEC_LO");
  for (int n = 0; n < 2; n++) begin
    logic [19:0] cap = TIME + 20'h050 + 20'(16 * n);
    expect_rd(cap + 'h4, 0, $sformatf("CAP%0d_SEC_LO", n));
    expect_rd(cap + 'h8, 0, $sformatf("CAP%0d_SEC_HI", n));
    expect_rd(cap + 'hC, 0, $sformatf("CAP%0d_STATUS", n));
    expect_rd(cap, 0, $sformatf("CAP%0d_NS", n));
  end
endtask

task automatic check_fwd_reset_values();
  expect_rd(FWD + 'h004, 32'h88A8, "S_TPID");
  expect_rd(FWD + 'h008, 0, "LINK_LOCAL_TRAP");
  expect_rd(FWD + 'h010, LINE_MASK, "UC_FLOOD_MASK");
  expect_rd(FWD + 'h014, LINE_MASK, "MC_FLOOD_MASK");
  expect_rd(FWD + 'h018, LINE_MASK, "BC_MASK");
  expect_rd(FWD + 'h020, 32'd26_367_188, "AGE_TIME");
  expect_rd(FWD + 'h024, 0, "AGE_PASSES");
  expect_rd(FWD + 'h028, 0, "LEARN_QUEUE_DROPS");
  expect_rd(FWD + 'h02C, 0, "LEARN_FULL_DROPS");
  expect_rd(FWD + 'h030, 0, "FDB_ENTRIES");
  expect_rd(FWD + 'h034, 0, "STREAM_CAM_ENTRIES");
  for (int p = 0; p < N_PORTS; p++) begin
    expect_rd(FWD + 20'h100 + 20'(4 * p), 32'h00080001, $sformatf("PORT_CFG[%0d]", p));
    expect_rd(FWD + 20'h200 + 20'(4 * p), 32'h00FAC688, $sformatf("PCP_MAP[%0d]", p));
  end
endtask

task automatic check_store_reset_values();
  expect_rd(STORE + 'h00C, 0, "RECV_CELLS");
  expect_rd(STORE + 'h010, 0, "HELD_CELLS");
  expect_rd(STORE + 'h014, N_CELLS - N_LANES - 4, "CELL_POOL");
  expect_rd(STORE + 'h018, 0, "CELL_POOL_USED");
  expect_rd(STORE + 'h01C, N_QENTRIES, "ENTRY_POOL");
  expect_rd(STORE + 'h020, 0, "ENTRY_POOL_USED");
  expect_rd(STORE + 'h024, 0, "SCHED");
  expect_rd(STORE + 'h028, 0, "TRUNCATIONS");
  for (int c = 0; c < 8; c++) begin
    expect_rd(STORE + 20'h040 + 20'(4 * c), 0, $sformatf("CELL_RESERVE[%0d]", c));
    expect_rd(STORE + 20'h060 + 20'(4 * c), N_CELLS, $sformatf("CELL_LIMIT[%0d]", c));
    expect_rd(STORE + 20'h080 + 20'(4 * c), 0, $sformatf("ENTRY_RESERVE[%0d]", c));
    expect_rd(STORE + 20'h0A0 + 20'(4 * c), N_QENTRIES, $sformatf("ENTRY_LIMIT[%0d]", c));
  end
  for (int p = 0; p < N_PORTS; p++)
    for (int r = 0; r < 6; r++)
      expect_rd(STORE + 20'h100 + 20'(32 * p + 4 * r), 0, $sformatf("DROPS[%0d][%0d]", p, r));
  for (int q = 0; q < N_QUEUES; q++) begin
    expect_rd(STORE + 20'h400 + 20'(4 * q), 0, $sformatf("QUEUE_USE[%0d][%0d]", q / 8, q % 8));
    expect_rd(STORE + 20'h600 + 20'(4 * q), 0, $sformatf("RESERVE_USE[%0d][%0d]", q / 8, q % 8));
  end
endtask

task automatic check_egress_reset_values();
  for (int p = 0; p < N_LINE; p++) expect_rd(EGRESS + 20'(4 * p), 0, $sformatf("LANE_MAP[%0d]", p));
  for (int p = 0; p < N_PORTS; p++) begin
    expect_rd(EGRESS + 20'h040 + 20'(4 * p), 0, $sformatf("CBS_ENABLE[%0d]", p));
    expect_rd(EGRESS + 20'h080 + 20'(4 * p), 0, $sformatf("PROJECTION[%0d]", p));
    expect_rd(EGRESS + 20'h0C0 + 20'(4 * p), 0, $sformatf("SENT[%0d]", p));
    expect_rd(EGRESS + 20'h100 + 20'(4 * p), 0, $sformatf("DROPPED[%0d]", p));
  end
  expect_rd(EGRESS + 'h148, 0, "HOST_RX_FRAMES");
  expect_rd(EGRESS + 'h14C, 0, "HOST_RX_ERRORS");
  expect_rd(EGRESS + 'h150, 0, "HOST_TX_FRAMES");
  for (int q = 0; q < N_QUEUES; q++) begin
    expect_rd(EGRESS + 20'h200 + 20'(4 * q), 0, $sformatf("QUEUE_LENGTH[%0d]", q));
    expect_rd(EGRESS + 20'h400 + 20'(16 * q), 0, $sformatf("IDLE_SLOPE[%0d]", q));
    expect_rd(EGRESS + 20'h404 + 20'(16 * q), 0, $sformatf("HI_CREDIT[%0d]", q));
    expect_rd(EGRESS + 20'h408 + 20'(16 * q), 0, $sformatf("LO_CREDIT[%0d]", q));
    expect_rd(EGRESS + 20'h40C + 20'(16 * q), 0, $sformatf("CREDIT[%0d]", q));
  end
endtask

task automatic check_stats_reset_values();
  expect_rd(STATS_CONTROL, 0, "stats CONTROL");
  expect_rd(STATS_COMMAND, 0, "stats COMMAND");
  expect_rd(SNAP_COUNT, 0, "SNAP_COUNT");
  expect_rd(STATS + 'h010, 0, "SNAP_TIME_NS");
  expect_rd(STATS + 'h014, 0, "SNAP_TIME_SEC_LO");
  expect_rd(STATS + 'h018, 0, "SNAP_TIME_SEC_HI");
  expect_rd(STATS_SELECT, 0, "SELECT");
  expect_rd(STATS + 'h024, {8'h0, 8'(N_PORTS), 16'(N_STREAMS)}, "GEOMETRY");
  for (int offset = 'h100; offset < 'h140; offset += 4)
    expect_rd(STATS + 20'(offset), 0, $sformatf("window word %03h", offset));
  expect_rd(LAT_AVG, 0, "LAT_AVG");
  expect_rd(LAT_AVG + 'h4, 0, "LAT_AVG high");
  for (int r = 1; r <= 10; r++) begin
    expect_rd(STATS + 20'h180 + 20'(8 * r), 0, $sformatf("DROPPED[%0d]", r));
    expect_rd(STATS + 20'h184 + 20'(8 * r), 0, $sformatf("DROPPED[%0d] high", r));
  end
endtask

task automatic check_tsfifo_reset_values();
  expect_rd(TSFIFO + 'h000, 0, "timestamp FIFO STATUS");
  expect_rd(TSFIFO + 'h004, 0, "OVERFLOW_COUNT");
  expect_rd(TSFIFO + 'h014, 0, "ENTRY_NS");
  expect_rd(TSFIFO + 'h018, 0, "ENTRY_SEC");
  expect_rd(TSFIFO + 'h010, 0, "ENTRY_POP of an empty FIFO");
endtask

// Line port regions. STATUS bits 3 and 4 (rx and tx in service) depend on
// the flush handshakes and are checked after readiness.
task automatic check_port_reset_values();
  for (int p = 0; p < N_LINE; p++) begin
    logic [19:0] base = port_region(p);
    expect_rd(base + 'h000, 0, $sformatf("port %0d CONTROL", p));
    expect_rd(base + 'h004, 1522, $sformatf("port %0d MAX_LENGTH", p));
    expect_rd(base + 'h008, 32'hFFFF, $sformatf("port %0d PAUSE_QUANTA", p));
    expect_rd(base + 'h00C, 32'h1FFF, $sformatf("port %0d XOFF_THRESHOLD", p));
    expect_rd(base + 'h010, 0, $sformatf("port %0d XON_THRESHOLD", p));
    expect_rd(base + 'h014, 0, $sformatf("port %0d SOURCE_MAC_LOW", p));
    expect_rd(base + 'h018, 0, $sformatf("port %0d SOURCE_MAC_HIGH", p));
    expect_rd(base + 'h01C, 32'h18, $sformatf("port %0d STATUS with both sides in service", p));
    for (int offset = 'h100; offset <= 'h128; offset += 4)
    expect_rd(base + 20'(offset), 0, $sformatf("port %0d receive counter %03h", p, offset));
    for (int offset = 'h180; offset <= 'h190; offset += 4)
    expect_rd(base + 20'(offset), 0, $sformatf("port %0d transmit counter %03h", p, offset));
  end
endtask

task automatic check_port_read_write();
  for (int p = 0; p < N_LINE; p++) begin
    logic [19:0] base = port_region(p);
    logic [ 1:0] resp;
    check_rw(base + 'h000, 32'hFFFF_FFFE, 32'h0000_0003, $sformatf("port %0d CONTROL", p), 1'b0);
    check_rw(base + 'h004, 32'h0000_05EE, 32'h0000_3FFF, $sformatf("port %0d MAX_LENGTH", p), 1'b0);
    wr(base + 'h004, 32'hFFFF_C5EE, $sformatf("port %0d MAX_LENGTH", p));
    expect_rd(base + 'h004, 32'd2048, $sformatf("port %0d MAX_LENGTH written above 2,048", p));
    wr(base + 'h004, 32'd1522, $sformatf("port %0d MAX_LENGTH", p));
    check_rw(base + 'h008, 32'hFFFF_A5C3, 32'h0000_FFFF, $sformatf("port %0d PAUSE_QUANTA", p));
    check_rw(base + 'h00C, 32'hFFFF_F5C3, 32'h0000_1FFF, $sformatf("port %0d XOFF_THRESHOLD", p),
             1'b0);
    check_rw(base + 'h010, 32'hFFFF_E0A3, 32'h0000_1FFF, $sformatf("port %0d XON_THRESHOLD", p),
             1'b0);
    check_rw(base + 'h014, 32'hA5C3_5A3C, '1, $sformatf("port %0d SOURCE_MAC_LOW", p));
    check_rw(base + 'h018, 32'hFFFF_A5C3, 32'h0000_FFFF, $sformatf("port %0d SOURCE_MAC_HIGH", p));
    // Writes to read-only words end with SLVERR and change nothing
    axil_write(base + 'h01C, 32'hFFFF_FFFF, resp);
    if (resp !== RESP_SLVERR)
      fail($sformatf("port %0d write to STATUS: response %0d, expected SLVERR", p, resp));
    axil_write(base + 'h100, 32'h1234_5678, resp);
    if (resp !== RESP_SLVERR)
      fail($sformatf("port %0d write to RX_FRAMES: response %0d, expected SLVERR", p, resp));
    expect_rd(base + 'h01C, 32'h18, $sformatf("port %0d STATUS after a write", p));
    expect_rd(base + 'h100, 0, $sformatf("port %0d RX_FRAMES after a write", p));
    wr(base + 'h020, 32'h1, $sformatf("port %0d COUNTER_CLEAR", p));
    check_unmapped_offsets(base, '{'h034, 'h0FC, 'h13C, 'h17C, 'h1A0, 'hFFC}, $sformatf(
                           "port %0d", p));
  end
  check_unmapped_offsets(TSFIFO, '{'h008, 'h00C, 'h01C, 'hFFC}, "timestamp FIFO");
  expect_slverr_wr(TSFIFO + 'h014, 32'h1, "ENTRY_NS");
  expect_slverr_wr(TSFIFO + 'h010, 32'h1, "ENTRY_POP");
endtask

// READ-WRITE REGISTERS
task automatic check_read_write();
  logic [31:0] port_mask = VARIANT_CODE == 1 ? 32'h7 : 32'h7FF;

  // Global
  check_rw(SCRATCH, 32'h5A3C_C3A5, '1, "SCRATCH");
  check_rw(IRQ_ENABLE, 32'hFFFF_0000, 32'h0000_FFFF, "IRQ_ENABLE");
  for (int i = 0; i < 8; i++)
    check_rw(TBL_DATA + 20'(4 * i), 32'hA5F0_0F5A ^ 32'(i), '1, $sformatf("TBL_DATA[%0d]", i));
  check_rw(TBL_TABLE, 32'hFFFF_FF5A, 32'h0000_00FF, "TBL_TABLE");
  check_rw(TBL_INDEX, 32'hFFFF_A5C3, 32'h0000_FFFF, "TBL_INDEX");

  // Time. INCR_FRAC reads the fraction in use, so the written one shows only
  // after the INCR_NS write that applies it.
  check_rw(TIME + 'h01C, 32'h15A5_A5A5, 32'h3FFF_FFFF, "PPS_WIDTH");
  check_rw(TIME + 'h020, 32'h2A5A_5A5A, 32'h3FFF_FFFF, "SET_NS");
  check_rw(TIME + 'h024, 32'hA5A5_5A5A, '1, "SET_SEC_LO");
  check_rw(TIME + 'h028, 32'h0000_A5C3, 32'h0000_FFFF, "SET_SEC_HI");
  check_rw(TIME + 'h030, 32'h2A5A_5A5A, 32'h3FFF_FFFF, "STEP_NS", 1'b0);
  check_rw(TIME + 'h030, 32'h0A5A_5A5A, 32'h3FFF_FFFF, "STEP_NS", 1'b0);
  check_rw(TIME + 'h034, 32'hA5A5_5A5A, '1, "STEP_SEC_LO");
  check_rw(TIME + 'h038, 32'h8000_A5C3, 32'h8000_FFFF, "STEP_SEC_HI");
  check_rw(TIME_CONTROL, 32'h0000_0006, 32'h0000_0007, "time CONTROL", 1'b0);
  wr(TIME_CONTROL, 32'h1, "time CONTROL");
  wr(TIME + 'h014, 32'h1234_5678, "INCR_FRAC");
  expect_rd(TIME + 'h014, 32'hC71C71C7, "INCR_FRAC before the INCR_NS write");
  wr(TIME + 'h010, 32'h2, "INCR_NS");
  expect_rd(TIME + 'h014, 32'h1234_5678, "INCR_FRAC after the INCR_NS write");
  expect_rd(TIME + 'h010, 32'h2, "INCR_NS");
  wr(TIME + 'h014, 32'hC71C71C7, "INCR_FRAC");
  wr(TIME + 'h010, 32'h2, "INCR_NS");
  expect_rd(TIME + 'h014, 32'hC71C71C7, "INCR_FRAC restored");

  // Forwarding
  check_rw(FWD + 'h004, 32'hFFFF_9100, 32'h0000_FFFF, "S_TPID", 1'b0);
  check_rw(FWD + 'h008, 32'hFFFF_A5C3, 32'h0000_FFFF, "LINK_LOCAL_TRAP");
  check_rw(FWD + 'h010, 32'hFFFF_FFFF, port_mask, "UC_FLOOD_MASK", 1'b0);
  check_rw(FWD + 'h014, 32'hFFFF_FFFF, port_mask, "MC_FLOOD_MASK", 1'b0);
  check_rw(FWD + 'h018, 32'hFFFF_FFFF, port_mask, "BC_MASK", 1'b0);
  check_rw(FWD + 'h020, 32'h0155_AAAA, '1, "AGE_TIME", 1'b0);
  for (int p = 0; p < N_PORTS; p++) begin
    check_rw(FWD + 20'h100 + 20'(4 * p), 32'hFFF5_ABC5, 32'h000F_7FFF, $sformatf("PORT_CFG[%0d]", p
             ));
    check_rw(FWD + 20'h200 + 20'(4 * p), 32'hFF05_39C1, 32'h00FF_FFFF, $sformatf("PCP_MAP[%0d]", p
             ));
  end

  // Store: counts keep their low 13 bits
  check_rw(STORE + 'h014, 32'hFFFF_E0A5, 32'h0000_1FFF, "CELL_POOL");
  check_rw(STORE + 'h01C, 32'hFFFF_E0A5, 32'h0000_1FFF, "ENTRY_POOL");
  check_rw(STORE + 'h024, 32'hFFFF_FF5A, 32'h0000_00FF, "SCHED");
  for (int c = 0; c < 8; c++) begin
    check_rw(STORE + 20'h040 + 20'(4 * c), 32'h0000_0A5C ^ 32'(c), 32'h0000_1FFF, $sformatf(
             "CELL_RESERVE[%0d]", c));
    check_rw(STORE + 20'h060 + 20'(4 * c), 32'h0000_0A5C ^ 32'(c), 32'h0000_1FFF, $sformatf(
             "CELL_LIMIT[%0d]", c));
    check_rw(STORE + 20'h080 + 20'(4 * c), 32'h0000_0A5C ^ 32'(c), 32'h0000_1FFF, $sformatf(
             "ENTRY_RESERVE[%0d]", c));
    check_rw(STORE + 20'h0A0 + 20'(4 * c), 32'h0000_0A5C ^ 32'(c), 32'h0000_1FFF, $sformatf(
             "ENTRY_LIMIT[%0d]", c));
  end

  // Egress. The slope width is not given, so the pattern fits 24 bits.
  for (int p = 0; p < N_LINE; p++)
    check_rw(EGRESS + 20'(4 * p), 32'hFFFF_FF5A, 32'h0000_00FF, $sformatf("LANE_MAP[%0d]", p));
  for (int p = 0; p < N_PORTS; p++)
    check_rw(EGRESS + 20'h040 + 20'(4 * p), 32'hFFFF_FFA5, 32'h0000_00FF, $sformatf(
             "CBS_ENABLE[%0d]", p));
  for (int q = 0; q < N_QUEUES; q++) begin
    check_rw(EGRESS + 20'h400 + 20'(16 * q), 32'h0005_8E38 ^ 32'(q), '1, $sformatf(
             "IDLE_SLOPE[%0d]", q), 1'b0);
    check_rw(EGRESS + 20'h404 + 20'(16 * q), 32'hFF2A_5A5A ^ 32'(q), 32'h007F_FFFF, $sformatf(
             "HI_CREDIT[%0d]", q));
    check_rw(EGRESS + 20'h408 + 20'(16 * q), 32'hFF55_A5A5 ^ 32'(q), 32'h007F_FFFF, $sformatf(
             "LO_CREDIT[%0d]", q));
  end

  // Statistics. CONTROL bit 1 would arm a snapshot, so only bit 0 is toggled.
  check_rw(STATS_CONTROL, 32'h0000_0001, 32'h0000_0003, "stats CONTROL", 1'b0);
  check_rw(STATS + 'h010, 32'h2A5A_5A5A, 32'h3FFF_FFFF, "SNAP_TIME_NS");
  check_rw(STATS + 'h014, 32'hA5A5_5A5A, '1, "SNAP_TIME_SEC_LO");
  check_rw(STATS + 'h018, 32'hFFFF_A5C3, 32'h0000_FFFF, "SNAP_TIME_SEC_HI");
  check_rw(STATS_SELECT, 32'(N_RECORDS - 1), '1, "SELECT", 1'b0);
  check_rw(STATS_SELECT, 32'(N_STREAMS + 1), '1, "SELECT", 1'b0);
  wr(STATS_SELECT, 32'(N_STREAMS - 1), "SELECT");
  expect_slverr_wr(STATS_SELECT, 32'(N_RECORDS), "SELECT past the last record");
  expect_rd(STATS_SELECT, 32'(N_STREAMS - 1), "SELECT after a refused write");
endtask

// ERROR RESPONSES
task automatic check_unmapped_offsets(input logic [19:0] base, input int offsets[],
                                      input string unit);
  foreach (offsets[i]) begin
    expect_slverr_rd(base + 20'(offsets[i]), $sformatf("%s offset %03h", unit, offsets[i]));
    expect_slverr_wr(base + 20'(offsets[i]), 32'h1, $sformatf("%s offset %03h", unit, offsets[i]));
  end
endtask

task automatic check_unmapped();
  // Regions 10 to 15, port regions past the last line port, bits 19:16 above 1
  for (int r = 10; r < 16; r++) begin
    expect_slverr_rd(20'(r) << 12, $sformatf("region %0d", r));
    expect_slverr_wr((20'(r) << 12) + 20'h10, 32'h1, $sformatf("region %0d", r));
  end
  for (int p = N_LINE; p < 16; p++) begin
    expect_slverr_rd(port_region(p), $sformatf("port region %0d", p));
    expect_slverr_rd(port_region(p) + 20'hFFC, $sformatf("port region %0d top", p));
    expect_slverr_wr(port_region(p) + 20'h4, 32'hFFFF_FFFF, $sformatf("port region %0d", p));
  end
  for (int b = 2; b < 16; b++) begin
    expect_slverr_rd(20'(b) << 16, $sformatf("block %0d", b));
    expect_slverr_wr((20'(b) << 16) + 20'h010, 32'h1, $sformatf("block %0d", b));
  end
  // SCRATCH is unchanged by the refused writes that alias its offset
  expect_rd(SCRATCH, 0, "SCRATCH after refused writes");

  // Global offsets not decoded, and read-only registers
  check_unmapped_offsets(
      GLOBAL, '{'h014, 'h018, 'h01C, 'h02C, 'h030, 'h0FC, 'h130, 'h13C, 'h160, 'hFFC}, "global");
  expect_slverr_wr(ID, 32'h0, "ID");
  expect_slverr_wr(VERSION, 32'h0, "VERSION");
  expect_slverr_wr(VARIANT, 32'h0, "VARIANT");
  expect_slverr_wr(CORE_STATUS, 32'h0, "CORE_STATUS");
  expect_slverr_wr(IRQ_RAW, 32'hFFFF, "IRQ_RAW");
  expect_slverr_wr(TBL_STATUS, 32'h0, "TBL_STATUS");
  expect_slverr_wr(TBL_RESULT, 32'h1, "TBL_RESULT[0]");
  expect_rd(ID, 32'h4D544E53, "ID after a refused write");
  expect_rd(VARIANT, {16'h0, 8'(N_LINE), 8'(VARIANT_CODE)}, "VARIANT after a refused write");
  expect_slverr_wr(TBL_COMMAND, 32'h5, "TBL_COMMAND operation 5");
  expect_slverr_wr(TBL_COMMAND, 32'h7, "TBL_COMMAND operation 7");

  // Time
  check_unmapped_offsets(TIME, '{'h02C, 'h03C, 'h070, 'h100, 'hFFC}, "time");
  expect_slverr_wr(TIME_NS, 32'h1, "TIME_NS");
  expect_slverr_wr(TIME + 'h048, 32'h1, "STEP_AT_NS");
  expect_slverr_wr(TIME_COMMAND, 32'h3, "time COMMAND 3");
  expect_rd(TIME_STATUS, 32'h2, "time STATUS after a refused command", 32'h0000_0003);
  wr(TIME_STATUS, 32'h2, "time STATUS");
  expect_rd(TIME_STATUS, 32'h0, "time STATUS after clearing REFUSED", 32'h0000_0003);

  // Forwarding. Its section ignores writes to read-only registers, so only
  // the value is checked there.
  check_unmapped_offsets(FWD, '{'h00C, 'h01C, 'h038, 'h0FC, 'h300, 'hFFC}, "forwarding");
  expect_slverr_rd(FWD + 20'h100 + 20'(4 * N_PORTS), "PORT_CFG past the host port");
  expect_slverr_rd(FWD + 20'h200 + 20'(4 * N_PORTS), "PCP_MAP past the host port");
  begin
    logic [1:0] resp;
    axil_write(FWD + 'h030, 32'h5, resp);
    expect_rd(FWD + 'h030, 0, "FDB_ENTRIES after a write");
    if (resp !== RESP_OKAY && resp !== RESP_SLVERR)
      fail($sformatf("write FDB_ENTRIES: response %0d", resp));
    if (resp !== RESP_SLVERR)
      $display(
          "NOTE write to read-only forwarding FDB_ENTRIES answered %0d (global rule says SLVERR)",
          resp
      );
  end

  // Store
  check_unmapped_offsets(STORE, '{'h02C, 'h030, 'h03C, 'h0C0, 'h0FC, 'h118, 'h11C, 'hFFC}, "store");
  expect_slverr_rd(STORE + 20'h100 + 20'(32 * N_PORTS), "DROPS past the host port");
  expect_slverr_rd(STORE + 20'h400 + 20'(4 * N_QUEUES), "QUEUE_USE past the host port");
  expect_slverr_rd(STORE + 20'h600 + 20'(4 * N_QUEUES), "RESERVE_USE past the host port");
  expect_slverr_wr(FREE_CELLS, 32'h1, "FREE_CELLS");
  expect_slverr_wr(STORE + 'h010, 32'h1, "HELD_CELLS");
  expect_slverr_wr(STORE + 'h400, 32'h1, "QUEUE_USE[0][0]");
  expect_rd(FREE_CELLS, N_CELLS, "FREE_CELLS after a refused write");

  // Egress
  check_unmapped_offsets(EGRESS, '{'h154, 'h158, 'h1FC, 'h3FC, 'hFFC}, "egress");
  expect_slverr_rd(EGRESS + 20'(4 * N_LINE), "LANE_MAP of the host port");
  expect_slverr_rd(EGRESS + 20'h040 + 20'(4 * N_PORTS), "CBS_ENABLE past the host port");
  expect_slverr_rd(EGRESS + 20'h080 + 20'(4 * N_PORTS), "PROJECTION past the host port");
  expect_slverr_rd(EGRESS + 20'h200 + 20'(4 * N_QUEUES), "QUEUE_LENGTH past the host port");
  expect_slverr_rd(EGRESS + 20'h400 + 20'(16 * N_QUEUES), "IDLE_SLOPE past the host port");
  expect_slverr_wr(EGRESS + 'h080, 32'h1, "PROJECTION[0]");
  expect_slverr_wr(EGR_STATUS, 32'h1, "egress STATUS");
  expect_slverr_wr(FREE_ENTRIES, 32'h1, "FREE_ENTRIES");
  expect_slverr_wr(EGRESS + 'h40C, 32'h1, "CREDIT[0]");
  expect_rd(FREE_ENTRIES, N_QENTRIES, "FREE_ENTRIES after a refused write");

  // Statistics
  check_unmapped_offsets(STATS, '{'h01C, 'h028, 'h0FC, 'h148, 'h180, 'h1D8, 'hFFC}, "statistics");
  expect_slverr_wr(SNAP_COUNT, 32'h1, "SNAP_COUNT");
  expect_slverr_wr(STATS + 'h024, 32'h1, "GEOMETRY");
  expect_slverr_wr(STATS + 'h100, 32'h1, "RECEIVED");
  expect_slverr_wr(LAT_AVG, 32'h1, "LAT_AVG");
endtask

// TABLES AFTER READINESS
task automatic check_tables();
  int no_tables[] = '{'h00, 'h05, 'h0F, 'h13, 'h1F, 'h21, 'h30, 'h3F, 'h40, 'hFF};
  logic [255:0] entry;
  logic [255:0] vlan_all = '0;
  vlan_all[10:0]  = 11'(PORT_MASK);
  vlan_all[26:16] = 11'(PORT_MASK);

  // VLAN 1 after the sweep holds every port as member and untagged
  table_command(TABLE_VLAN, 1, OP_READ, '0);
  table_wait(ST_OK, 1, "VLAN read of VID 1");
  expect_result(vlan_all, "VLAN 1 after reset");
  table_command(TABLE_VLAN, 100, OP_READ, '0, 1'b0);
  table_wait(ST_OK, 100, "VLAN read of VID 100");
  expect_result('0, "VLAN 100 after reset");

  // Write then read back through the shadow entry, with bits above the
  // port mask and outside the fields written as ones
  entry = '1;
  entry[10:0] = 11'h5A5;
  entry[26:16] = 11'h2C3;
  table_command(TABLE_VLAN, 100, OP_WRITE, entry);
  table_wait(ST_OK, 100, "VLAN write of VID 100");
  expect_rd(TBL_COMMAND, OP_WRITE, "TBL_COMMAND after a WRITE");
  for (int i = 0; i < 8; i++) wr(TBL_DATA + 20'(4 * i), 32'h0, "TBL_DATA");
  table_command(TABLE_VLAN, 100, OP_READ, '0, 1'b0);
  table_wait(ST_OK, 100, "VLAN read back of VID 100");
  expect_rd(TBL_COMMAND, OP_READ, "TBL_COMMAND after a READ");
  entry = '0;
  entry[10:0] = 11'h5A5 & 11'(PORT_MASK);
  entry[26:16] = 11'h2C3 & 11'(PORT_MASK);
  expect_result(entry, "VLAN 100 read back");
  table_command(TABLE_VLAN, 100, OP_WRITE, '0);
  table_wait(ST_OK, 100, "VLAN 100 cleared");

  // Indexes out of range and numbers that no table has
  table_command(TABLE_VLAN, 'h1000, OP_READ, '0, 1'b0);
  table_wait(ST_BAD_INDEX, -1, "VLAN read of index 0x1000", 20_000);
  table_command(TABLE_STREAM_CFG, N_STREAMS - 1, OP_READ, '0, 1'b0);
  table_wait(ST_OK, N_STREAMS - 1, "stream configuration of the last handle");
  table_command(TABLE_STREAM_CFG, N_STREAMS, OP_READ, '0, 1'b0);
  table_wait(ST_BAD_INDEX, -1, "stream configuration past the last handle");
  // Stream table, destination table, way 0 of the last set and the one past it
  table_command(TABLE_STREAM_ID, N_STREAM_SETS - 1, OP_READ, '0, 1'b0);
  table_wait(ST_OK, N_STREAM_SETS - 1, "stream table, last set");
  if (N_STREAM_SETS < 1024) begin
    table_command(TABLE_STREAM_ID, N_STREAM_SETS, OP_READ, '0, 1'b0);
    table_wait(ST_BAD_INDEX, -1, "stream table, set past the last");
  end
  table_command(TABLE_STREAM_ID, 'h1000 | 31, OP_READ, '0, 1'b0);
  table_wait(ST_OK, 'h1000 | 31, "stream CAM entry 31");
  table_command(TABLE_FDB, 'hFFF, OP_READ, '0, 1'b0);
  table_wait(ST_OK, 'hFFF, "FDB last entry");
  foreach (no_tables[i]) begin
    int number = no_tables[i];
    for (int w = 0; w < 8; w++) wr(TBL_DATA + 20'(4 * w), 32'hFFFF_FFFF, "TBL_DATA");
    table_command(number, 'h0ABC, OP_READ, '0, 1'b0);
    table_wait(ST_BAD_TABLE, 'h0ABC, $sformatf("table %02h", number));
    expect_result('0, $sformatf("result of table %02h", number));
  end
endtask
