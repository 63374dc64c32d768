// Test sequence of the top-level register tests, included in a testbench module
// after topregs_axil.svh and topregs_checks.svh.

localparam longint WATCHDOG_CYCLES = 400_000;

longint cycles;
always @(posedge clk) begin
  cycles <= cycles + 1;
  if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d core cycles", cycles);
end

// BUS RULES
// The slave offers nothing while the core is in reset, and a response stays
// stable until it is taken.

// The reset rule is checked from the second clock edge of the power-on reset.
// The synchronized core reset can start low with no falling edge, and then a
// flop behind it keeps its random start state until the first clock edge in
// simulation, although the reset level clears it at once in silicon.
bit power_on_edge_seen = 1'b0;
always @(posedge clk) begin
  if (!rst_n) power_on_edge_seen <= 1'b1;
end

assert property (@(posedge clk) power_on_edge_seen && !rst_n |-> !axil_awready && !axil_wready
                 && !axil_arready && !axil_bvalid && !axil_rvalid)
else fail("AXI4-Lite ready or valid high during the core reset");

assert property (@(posedge clk) power_on_edge_seen && !rst_n |-> !s_axis_tready)
else fail("AXI4-Stream tready high during the core reset");

assert property (@(posedge clk) disable iff (!rst_n)
                 axil_bvalid && !axil_bready |=> axil_bvalid && $stable(
    axil_bresp
))
else fail("B changed or fell before BREADY");

assert property (@(posedge clk) disable iff (!rst_n)
                 axil_rvalid && !axil_rready |=> axil_rvalid && $stable(
    axil_rresp
) && $stable(
    axil_rdata
))
else fail("R changed or fell before RREADY");

// RESET
// Asserts the core reset after a clock edge and releases it after some cycles.
// The release edge can carry a read or a write of the first cycle.
task automatic core_reset(input int length);
  @(posedge clk);
  rst_n <= 1'b0;
  axil_awvalid <= 1'b0;
  axil_wvalid <= 1'b0;
  axil_arvalid <= 1'b0;
  repeat (length) @(posedge clk);
endtask

// Releases the reset and presents a read in the same cycle. Returns the
// number of edges from the release to the edge that took the address.
task automatic release_with_read(input logic [19:0] addr, input logic [31:0] want,
                                 input string name);
  rst_n <= 1'b1;
  read_at_release(addr, want, name);
endtask

// A read presented in the cycle in which the caller releases a reset
task automatic read_at_release(input logic [19:0] addr, input logic [31:0] want,
                               input string name);
  logic [31:0] data;
  logic [1:0] resp;
  int edges = 0;
  axil_araddr <= addr;
  axil_arvalid <= 1'b1;
  do begin
    @(posedge clk);
    edges++;
  end while (axil_arready !== 1'b1 && edges < 100);
  axil_arvalid <= 1'b0;
  $display("NOTE read of %s presented with the reset release was taken at edge %0d", name, edges);
  if (edges > 4)
    fail($sformatf("read presented with the reset release taken only at edge %0d", edges));
  r_get(data, resp);
  reads_checked++;
  if (resp !== RESP_OKAY || data !== want)
    fail($sformatf(
         "first read after reset, %s: %08h response %0d, expected %08h OKAY", name, data, resp, want
         ));
endtask

task automatic release_with_write(input logic [19:0] addr, input logic [31:0] data,
                                  input string name);
  rst_n <= 1'b1;
  write_at_release(addr, data, name);
endtask

// A write presented in the cycle in which the caller releases a reset
task automatic write_at_release(input logic [19:0] addr, input logic [31:0] data,
                                input string name);
  logic [1:0] resp;
  int edges = 0;
  bit address_done;
  bit data_done;
  axil_awaddr <= addr;
  axil_awvalid <= 1'b1;
  axil_wdata <= data;
  axil_wstrb <= 4'hF;
  axil_wvalid <= 1'b1;
  do begin
    @(posedge clk);
    edges++;
    if (axil_awvalid && axil_awready === 1'b1) begin
      address_done = 1'b1;
      axil_awvalid <= 1'b0;
    end
    if (axil_wvalid && axil_wready === 1'b1) begin
      data_done = 1'b1;
      axil_wvalid <= 1'b0;
    end
  end while (!(address_done && data_done) && edges < 100);
  $display("NOTE write of %s presented with the reset release was taken at edge %0d", name, edges);
  if (edges > 4)
    fail($sformatf("write presented with the reset release taken only at edge %0d", edges));
  b_get(resp);
  if (resp !== RESP_OKAY) fail($sformatf("first write after reset, %s: response %0d", name, resp));
endtask

task automatic wait_core_ready(input string what);
  logic [31:0] status;
  int polls = 0;
  do begin
    rd(CORE_STATUS, status, "CORE_STATUS");
    if (++polls > 5_000) begin
      fail($sformatf("%s: core not ready after %0d polls", what, polls));
      return;
    end
  end while (status[0] !== 1'b1);
  $display("NOTE core ready %s after %0d polls, cycle %0d", what, polls, cycles);
endtask

// Responses that no access waited for
task automatic check_no_stray_responses(input string what);
  axil_bready <= 1'b1;
  axil_rready <= 1'b1;
  repeat (300) @(posedge clk);
  axil_bready <= 1'b0;
  axil_rready <= 1'b0;
  @(posedge clk);
  if (b_seen != b_taken)
    fail($sformatf("%s: %0d write responses given, %0d expected", what, b_seen, b_taken));
  if (r_seen != r_taken)
    fail($sformatf("%s: %0d read responses given, %0d expected", what, r_seen, r_taken));
  b_seen = b_taken;
  r_seen = r_taken;
endtask

// EARLY CHECKS
// Everything here runs before the units finish their sweeps.
task automatic check_before_ready();
  logic [ 31:0] data;
  logic [255:0] ones = '1;

  expect_slverr_wr(STATS_COMMAND, 32'h1, "snapshot command before initialization");
  expect_rd(CORE_STATUS, 0, "CORE_STATUS");
  expect_rd(IRQ_STATUS, 0, "IRQ_STATUS");
  expect_rd(IRQ_RAW, 0, "IRQ_RAW");
  expect_rd(FWD_STATUS, 0, "forwarding STATUS");
  expect_rd(STORE_STATUS, 0, "store STATUS");
  expect_rd(FREE_LOW, N_CELLS, "FREE_LOW");
  expect_rd(EGR_STATUS, 0, "egress STATUS");
  rd(FREE_CELLS, data, "FREE_CELLS");
  if (data >= N_CELLS) fail($sformatf("FREE_CELLS %0d before the free list is built", data));
  rd(FREE_ENTRIES, data, "FREE_ENTRIES");
  if (data >= N_QENTRIES) fail($sformatf("FREE_ENTRIES %0d before the sweep ends", data));
  check_global_reset_values();

  // A table nobody owns completes at once, also before the core is ready
  table_command('h40, 'h1234, OP_READ, ones);
  expect_rd(TBL_STATUS, {16'h1234, 9'h0, 3'(ST_BAD_TABLE), 4'b0010},
            "TBL_STATUS of table 0x40 before ready");
  expect_result('0, "result of table 0x40 before ready");
  expect_rd(TBL_COMMAND, OP_READ, "TBL_COMMAND");

  // A command of an owned table waits for readiness, and the interface refuses writes
  table_command(TABLE_VLAN, 1, OP_READ, '0, 1'b0);
  expect_rd(CORE_STATUS, 0, "CORE_STATUS while a command waits");
  expect_rd(TBL_STATUS, 32'h1, "TBL_STATUS while waiting for readiness", 32'h0000_0003);
  expect_slverr_wr(TBL_DATA, 32'h0, "TBL_DATA[0] while busy");
  expect_slverr_wr(TBL_TABLE, 32'h1, "TBL_TABLE while busy");
  expect_slverr_wr(TBL_INDEX, 32'h2, "TBL_INDEX while busy");
  expect_slverr_wr(TBL_COMMAND, 32'h1, "TBL_COMMAND while busy");
  expect_rd(TBL_DATA, 32'hFFFF_FFFF, "TBL_DATA[0] after a refused write");
  expect_rd(TBL_TABLE, TABLE_VLAN, "TBL_TABLE after a refused write");
  expect_rd(TBL_INDEX, 1, "TBL_INDEX after a refused write");
  check_time_reset_values();
endtask

// The VLAN 1 read issued before readiness and the unit states after the sweeps
task automatic check_after_ready();
  logic [255:0] vlan_all = '0;
  logic [ 31:0] data;
  vlan_all[10:0]  = 11'(PORT_MASK);
  vlan_all[26:16] = 11'(PORT_MASK);
  table_wait(ST_OK, 1, "VLAN 1 read issued before readiness");
  expect_result(vlan_all, "VLAN 1 read issued before readiness");
  expect_rd(FWD_STATUS, 1, "forwarding STATUS after the sweep");
  expect_rd(STORE_STATUS, 32'h3, "store STATUS after the sweep");
  expect_rd(FREE_CELLS, N_CELLS, "FREE_CELLS after the sweep");
  expect_rd(EGR_STATUS, 1, "egress STATUS after the sweep");
  expect_rd(FREE_ENTRIES, N_QENTRIES, "FREE_ENTRIES after the sweep");
  expect_rd(STATS_STATUS, 32'h4, "statistics STATUS after initialization");
  rd(IRQ_STATUS, data, "IRQ_STATUS");
  if (data[IRQ_CORE_READY] !== 1'b1)
    fail($sformatf("IRQ_STATUS %08h without CORE_READY after readiness", data));
  if (data[IRQ_TABLE_DONE] !== 1'b1)
    fail($sformatf("IRQ_STATUS %08h without TABLE_DONE after two commands", data));
  if (irq !== 1'b0) fail("irq_o high with IRQ_ENABLE zero");
endtask

// INTERRUPTS
task automatic expect_irq(input logic want, input string what);
  if (irq !== want) fail($sformatf("irq_o %b, expected %b: %s", irq, want, what));
endtask

task automatic check_interrupts();
  logic [31:0] status;
  logic [31:0] raw;

  // Clearing every bit leaves exactly the sources that are high
  wr(IRQ_ENABLE, 0, "IRQ_ENABLE");
  wr(IRQ_STATUS, 32'hFFFF, "IRQ_STATUS");
  rd(IRQ_RAW, raw, "IRQ_RAW");
  rd(IRQ_STATUS, status, "IRQ_STATUS");
  if (raw[IRQ_TABLE_DONE] !== 1'b0) fail("IRQ_RAW shows TABLE_DONE, an internal source");
  if (raw[31:10] !== '0) fail($sformatf("IRQ_RAW %08h has bits above 9", raw));
  if (status !== raw)
    fail($sformatf("IRQ_STATUS %08h after clearing all, IRQ_RAW %08h", status, raw));
  $display("NOTE IRQ_RAW %08h with the core ready and idle", raw);

  // TABLE_DONE, a pulse
  table_command(TABLE_VLAN, 1, OP_READ, '0, 1'b0);
  table_wait(ST_OK, 1, "VLAN read for TABLE_DONE");
  expect_rd(IRQ_STATUS, 32'h1, "IRQ_STATUS after a table command", 32'h1);
  expect_irq(1'b0, "TABLE_DONE set but not enabled");
  wr(IRQ_ENABLE, (32'h1 << IRQ_SNAPSHOT_DONE) | (32'h1 << 9), "IRQ_ENABLE");
  repeat (2) @(posedge clk);
  expect_irq(1'b0, "TABLE_DONE set, other bits enabled");
  wr(IRQ_ENABLE, 32'h1 << IRQ_TABLE_DONE, "IRQ_ENABLE");
  repeat (2) @(posedge clk);
  expect_irq(1'b1, "TABLE_DONE set and enabled");
  wr(IRQ_STATUS, 32'h0, "IRQ_STATUS");
  expect_rd(IRQ_STATUS, 32'h1, "IRQ_STATUS after writing zero", 32'h1);
  expect_irq(1'b1, "TABLE_DONE after writing zero");
  wr(IRQ_STATUS, 32'h1, "IRQ_STATUS");
  expect_irq(1'b0, "TABLE_DONE when the clearing write was answered");
  expect_rd(IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing TABLE_DONE", 32'h1);

  // CAPTURE0, a level: the bit cannot be cleared while the FIFO holds a stamp
  wr(TIME_CONTROL, 32'h3, "time CONTROL");
  @(posedge clk);
  capture[0] <= 1'b1;
  repeat (20) @(posedge clk);
  capture[0] <= 1'b0;
  repeat (20) @(posedge clk);
  expect_rd(IRQ_RAW, 32'h1 << IRQ_CAPTURE0, "IRQ_RAW with a capture stamp", 32'h1 << IRQ_CAPTURE0);
  expect_rd(IRQ_STATUS, 32'h1 << IRQ_CAPTURE0, "IRQ_STATUS with a capture stamp",
            32'h1 << IRQ_CAPTURE0);
  expect_rd(CAP0_STATUS, 32'h1, "CAP0_STATUS with one stamp", 32'h0000_FF07);
  wr(IRQ_ENABLE, 32'h1 << IRQ_CAPTURE0, "IRQ_ENABLE");
  repeat (2) @(posedge clk);
  expect_irq(1'b1, "CAPTURE0 set and enabled");
  wr(IRQ_STATUS, 32'h1 << IRQ_CAPTURE0, "IRQ_STATUS");
  expect_rd(IRQ_STATUS, 32'h1 << IRQ_CAPTURE0, "IRQ_STATUS cleared while CAPTURE0 is high",
            32'h1 << IRQ_CAPTURE0);
  expect_irq(1'b1, "CAPTURE0 still high");
  expect_rd(CAP0_NS, 32'h8000_0000, "CAP0_NS valid bit", 32'h8000_0000);
  expect_rd(IRQ_RAW, 32'h0, "IRQ_RAW after the stamp was read", 32'h1 << IRQ_CAPTURE0);
  wr(IRQ_STATUS, 32'h1 << IRQ_CAPTURE0, "IRQ_STATUS");
  expect_irq(1'b0, "CAPTURE0 when the clearing write was answered");
  expect_rd(IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing CAPTURE0", 32'h1 << IRQ_CAPTURE0);
  expect_rd(CAP0_NS, 32'h0, "CAP0_NS of an empty FIFO");
  wr(TIME_CONTROL, 32'h1, "time CONTROL");

  // SNAPSHOT_DONE, a pulse, with the snapshot's own done bit and count
  wr(IRQ_ENABLE, 32'h1 << IRQ_SNAPSHOT_DONE, "IRQ_ENABLE");
  wr(STATS_COMMAND, 32'h1, "statistics COMMAND");
  begin
    logic [31:0] stats_status;
    int polls = 0;
    do begin
      rd(STATS_STATUS, stats_status, "statistics STATUS");
    end while (stats_status[1] !== 1'b1 &&
    ++polls
    < 2_000);
    if (stats_status !== 32'h6)
      fail($sformatf("statistics STATUS %08h after a snapshot, expected 6", stats_status));
  end
  expect_rd(SNAP_COUNT, 1, "SNAP_COUNT after one snapshot");
  expect_rd(IRQ_STATUS, 32'h1 << IRQ_SNAPSHOT_DONE, "IRQ_STATUS after a snapshot",
            32'h1 << IRQ_SNAPSHOT_DONE);
  expect_rd(IRQ_RAW, 32'h0, "IRQ_RAW after the snapshot pulse", 32'h1 << IRQ_SNAPSHOT_DONE);
  expect_irq(1'b1, "SNAPSHOT_DONE set and enabled");
  wr(STATS_STATUS, 32'h2, "statistics STATUS");
  expect_rd(STATS_STATUS, 32'h4, "statistics STATUS after clearing done");
  wr(IRQ_STATUS, 32'h1 << IRQ_SNAPSHOT_DONE, "IRQ_STATUS");
  expect_irq(1'b0, "SNAPSHOT_DONE when the clearing write was answered");

  // CORE_READY follows the same rule as every source
  wr(IRQ_STATUS, 32'h1 << IRQ_CORE_READY, "IRQ_STATUS");
  rd(IRQ_RAW, raw, "IRQ_RAW");
  rd(IRQ_STATUS, status, "IRQ_STATUS");
  if (status[IRQ_CORE_READY] !== raw[IRQ_CORE_READY])
    fail($sformatf(
         "CORE_READY status %b after clearing, source %b",
         status[IRQ_CORE_READY],
         raw[IRQ_CORE_READY]
         ));
  wr(IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
  repeat (2) @(posedge clk);
  expect_irq(1'b0, "nothing enabled");
endtask

// CHANNEL ORDER AND BACKPRESSURE
task automatic check_channels();
  logic [1:0] resp;
  logic [1:0] read_resp;
  logic [31:0] data;
  bit first_response_taken;

  // Write address before data, data before address
  fork
    aw_put(SCRATCH);
    begin
      repeat (6) @(posedge clk);
      w_put(32'h1111_0001);
    end
  join
  b_get(resp);
  if (resp !== RESP_OKAY) fail("write with AW before W not OKAY");
  expect_rd(SCRATCH, 32'h1111_0001, "SCRATCH after AW before W");
  fork
    begin
      repeat (6) @(posedge clk);
      aw_put(SCRATCH);
    end
    w_put(32'h2222_0002);
  join
  b_get(resp);
  if (resp !== RESP_OKAY) fail("write with W before AW not OKAY");
  expect_rd(SCRATCH, 32'h2222_0002, "SCRATCH after W before AW");

  // Data waiting long for an unmapped address: refused, nothing written
  fork
    begin
      repeat (12) @(posedge clk);
      aw_put(20'h0A010);
    end
    w_put(32'h3333_0003);
  join
  b_get(resp);
  if (resp !== RESP_SLVERR) fail("late AW to region 10 not SLVERR");
  expect_rd(SCRATCH, 32'h2222_0002, "SCRATCH after a refused write");

  // A read is served while a write waits for its data
  fork
    aw_put(SCRATCH);
    begin
      axil_read(SCRATCH, data, read_resp);
      if (data !== 32'h2222_0002 || read_resp !== RESP_OKAY)
        fail($sformatf("read while a write waits for data: %08h response %0d", data, read_resp));
      w_put(32'h4444_0004);
    end
  join
  b_get(resp);
  expect_rd(SCRATCH, 32'h4444_0004, "SCRATCH after the waiting write");

  // Read and write outstanding together. The kind not served last goes first.
  expect_rd(ID, 32'h4D544E53, "ID");
  fork
    aw_put(SCRATCH);
    w_put(32'h5555_0005);
    ar_put(SCRATCH);
  join
  fork
    b_get(resp);
    r_get(data, read_resp);
  join
  if (data !== 32'h5555_0005)
    fail($sformatf("read and write together after a read: read %08h, expected the new value", data
         ));
  wr(SCRATCH, 32'h6666_0006, "SCRATCH");
  fork
    aw_put(SCRATCH);
    w_put(32'h7777_0007);
    ar_put(SCRATCH);
  join
  fork
    b_get(resp);
    r_get(data, read_resp);
  join
  if (data !== 32'h6666_0006)
    fail($sformatf("read and write together after a write: read %08h, expected the old value", data
         ));
  expect_rd(SCRATCH, 32'h7777_0007, "SCRATCH after the pair");

  // B held: reads go on, and a second write does not start until B is taken
  first_response_taken = 1'b0;
  fork
    aw_put(SCRATCH);
    w_put(32'h8888_0008);
  join
  fork
    begin
      b_get(resp, 80);
      first_response_taken = 1'b1;
    end
    begin
      repeat (4) @(posedge clk);
      axil_read(SCRATCH, data, read_resp);
      if (first_response_taken) fail("B hold too short for the test");
      if (data !== 32'h8888_0008)
        fail($sformatf("read while B is held: %08h, expected %08h", data, 32'h8888_0008));
      fork
        aw_put(SCRATCH);
        w_put(32'h9999_0009);
      join
      if (!first_response_taken) begin
        axil_read(SCRATCH, data, read_resp);
        if (data !== 32'h8888_0008)
          fail($sformatf("second write started before the first B was taken: read %08h", data));
      end else $display("NOTE second write address and data taken only after the first B");
    end
  join
  b_get(resp);
  if (resp !== RESP_OKAY) fail("second write after a held B not OKAY");
  expect_rd(SCRATCH, 32'h9999_0009, "SCRATCH after the held B");

  // R held: data stays, and a write is served meanwhile
  ar_put(SCRATCH);
  fork
    r_get(data, read_resp, 60);
    begin
      repeat (3) @(posedge clk);
      wr(SCRATCH, 32'hAAAA_000A, "SCRATCH while R is held");
    end
  join
  if (data !== 32'h9999_0009)
    fail($sformatf("held read returned %08h, expected %08h", data, 32'h9999_0009));
  expect_rd(SCRATCH, 32'hAAAA_000A, "SCRATCH after the held R");

  // Back-to-back reads with RREADY low, then taken
  for (int i = 0; i < 4; i++) begin
    ar_put(ID);
    r_get(data, read_resp, i * 7);
    if (data !== 32'h4D544E53) fail($sformatf("held read of ID returned %08h", data));
  end
  wr(SCRATCH, 32'h0, "SCRATCH");
endtask

// RESETS IN MID-ACCESS
task automatic check_reset_mid_access();
  logic [31:0] data;

  // A read waits for the divider when the core reset comes
  wr(SCRATCH, 32'hC0DE_0001, "SCRATCH");
  ar_put(LAT_AVG);
  repeat (5) @(posedge clk);
  core_reset(8);
  release_with_read(ID, 32'h4D544E53, "ID after a reset during a read");
  expect_rd(SCRATCH, 32'h0, "SCRATCH after the second core reset");

  // A write waits for the statistics initialization when the core reset comes
  fork
    aw_put(STATS_SELECT);
    w_put(32'h5);
  join
  repeat (10) @(posedge clk);
  if (axil_bvalid === 1'b1) $display("NOTE SELECT write answered before the reset");
  core_reset(5);
  release_with_write(SCRATCH, 32'hC0DE_0002, "SCRATCH after a reset during a write");
  expect_rd(SCRATCH, 32'hC0DE_0002, "SCRATCH written in the first cycle");
  expect_rd(CORE_STATUS, 0, "CORE_STATUS after the third reset");
  expect_rd(STATS_SELECT, 0, "SELECT after a write cut by reset");
  check_no_stray_responses("after resets in mid-access");
  wait_core_ready("after the third reset");
  expect_rd(STATS_SELECT, 0, "SELECT after readiness");
  expect_rd(VARIANT, {16'h0, 8'(N_LINE), 8'(VARIANT_CODE)}, "VARIANT after the third reset");
  table_command(TABLE_VLAN, 1, OP_READ, '0);
  table_wait(ST_OK, 1, "VLAN 1 after the third reset");
  expect_rd(TBL_RESULT, PORT_MASK, "VLAN 1 members after the third reset", 32'h7FF);
  expect_rd(FREE_CELLS, N_CELLS, "FREE_CELLS after the third reset");
endtask

// RESETS OF ONE PORT SIDE
// The port registers sit in the core domain, so a read or a write presented
// in the cycle in which an rx or tx reset of the port ends is answered as
// usual. While the side is in reset its STATUS bit reads out of service.
task automatic check_port_side_resets();
  int ports[$];
  ports.push_back(0);
  if (N_LINE > N_GMII) ports.push_back(N_GMII);
  foreach (ports[i]) begin
    int p;
    logic [19:0] base;
    p = ports[i];
    base = port_region(p);
    for (int side = 0; side < 2; side++) begin
      string what;
      logic [31:0] status;
      int polls;
      what = $sformatf("port %0d after its %s reset", p, side ? "tx" : "rx");
      wr(base + 'h004, 32'd1600 + 32'(4 * p + side), {what, " MAX_LENGTH"});

      // Read in the first cycle
      @(posedge clk);
      if (side) port_tx_reset[p] <= 1'b1;
      else port_rx_reset[p] <= 1'b1;
      repeat (40) @(posedge clk);
      expect_rd(base + 'h01C, side ? 32'h08 : 32'h10, {what, " STATUS in reset"}, 32'h18);
      @(posedge clk);
      if (side) port_tx_reset[p] <= 1'b0;
      else port_rx_reset[p] <= 1'b0;
      read_at_release(base + 'h004, 32'd1600 + 32'(4 * p + side), {what, " MAX_LENGTH"});

      // Write in the first cycle
      @(posedge clk);
      if (side) port_tx_reset[p] <= 1'b1;
      else port_rx_reset[p] <= 1'b1;
      repeat (40) @(posedge clk);
      if (side) port_tx_reset[p] <= 1'b0;
      else port_rx_reset[p] <= 1'b0;
      write_at_release(base + 'h010, 32'h0000_0123 + 32'(side), {what, " XON_THRESHOLD"});
      expect_rd(base + 'h010, 32'h0000_0123 + 32'(side), {what, " XON_THRESHOLD written"});

      // Both sides back in service
      polls = 0;
      do rd(base + 'h01C, status, "port STATUS");
      while (status[4:3] !== 2'b11 && ++polls < 100);
      if (status[4:3] !== 2'b11)
        fail($sformatf("%s: STATUS %08h, a side stays out of service", what, status));
      wr(base + 'h004, 32'd1522, {what, " MAX_LENGTH back"});
      wr(base + 'h010, 32'h0, {what, " XON_THRESHOLD back"});
    end
  end
  check_no_stray_responses("after port side resets");
endtask

// MAIN
initial begin
  // Resets fall after time zero, so every asynchronous reset sees an edge
  // whatever state the registers start in
  errors = 0;
  rst_n = 1'b1;
  line_rst_n = 1'b1;
  capture = '0;
  #1ns;
  rst_n = 1'b0;
  line_rst_n = 1'b0;
  repeat (20) @(posedge clk);
  line_rst_n <= 1'b1;
  repeat (10) @(posedge clk);

  not_checked.push_back(
      "port COUNTER_CLEAR reads: the register is write-only and the value of a read is not given");
  not_checked.push_back(
      "port STATUS reset value 0 for bits 3 and 4: the sides return to service before the first access");
  not_checked.push_back(
      "TIME_FRAC after a TIME_NS read, CAPn_SEC_* after a pop: values depend on the running time");
  not_checked.push_back(
      "FREE_CELLS and FREE_ENTRIES exact reset value 0: the sweeps run from the first cycle, so the test only checks that they are below full");

  release_with_read(STATS_STATUS, 32'h0, "statistics STATUS");
  check_before_ready();
  wait_core_ready("after the first reset");
  check_after_ready();
  check_fwd_reset_values();
  check_store_reset_values();
  check_egress_reset_values();
  check_stats_reset_values();
  check_tsfifo_reset_values();
  check_port_reset_values();
  check_read_write();
  check_port_read_write();
  check_unmapped();
  check_tables();
  check_interrupts();
  check_channels();
  check_no_stray_responses("after the channel checks");
  check_port_side_resets();
  check_reset_mid_access();

  foreach (not_checked[i]) $display("NOT CHECKED %s", not_checked[i]);
  $display("%0d register reads checked, %0d errors", reads_checked, errors);
  if (errors == 0) $display("PASS %s", TB_NAME);
  $finish;
end
