// Unit testbench of the AXI4-Lite register block with stand-in units.

`timescale 1ns / 1ps

module tb_regs;

  import mtn_pkg::*;

  localparam int unsigned N_LINE_PORTS = 10;
  localparam logic [7:0] VARIANT = 8'h00;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // GLOBAL OFFSETS (from the specification)
  localparam logic [19:0] ID = 20'h00000;
  localparam logic [19:0] VERSION = 20'h00004;
  localparam logic [19:0] VARIANT_REG = 20'h00008;
  localparam logic [19:0] CORE_STATUS = 20'h0000C;
  localparam logic [19:0] SCRATCH = 20'h00010;
  localparam logic [19:0] IRQ_STATUS = 20'h00020;
  localparam logic [19:0] IRQ_ENABLE = 20'h00024;
  localparam logic [19:0] IRQ_RAW = 20'h00028;
  localparam logic [19:0] TBL_DATA = 20'h00100;
  localparam logic [19:0] TBL_TABLE = 20'h00120;
  localparam logic [19:0] TBL_INDEX = 20'h00124;
  localparam logic [19:0] TBL_COMMAND = 20'h00128;
  localparam logic [19:0] TBL_STATUS = 20'h0012C;
  localparam logic [19:0] TBL_RESULT = 20'h00140;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle = 0;
  int errors = 0;

  always #1.389 clk = !clk;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  // DUT
  logic [19:0] awaddr = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;
  logic [19:0] araddr = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready = 1'b0;
  reg_req_t [NUM_REGIONS-1:1] unit_req;
  reg_rsp_t [NUM_REGIONS-1:1] unit_rsp;
  reg_req_t [N_LINE_PORTS-1:0] port_req;
  reg_rsp_t [N_LINE_PORTS-1:0] port_rsp;
  tbl_req_t [NUM_TBL_UNITS-1:0] tbl_req;
  tbl_rsp_t [NUM_TBL_UNITS-1:0] tbl_rsp;
  logic core_ready = 1'b0;
  logic [NUM_IRQ-1:0] irq_src = '0;
  logic irq;

  mtn_regs #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .VARIANT     (VARIANT)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i (awaddr),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i  (wdata),
      .s_axil_wstrb_i  (wstrb),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready),
      .s_axil_araddr_i (araddr),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready),
      .unit_req_o      (unit_req),
      .unit_rsp_i      (unit_rsp),
      .port_req_o      (port_req),
      .port_rsp_i      (port_rsp),
      .tbl_req_o       (tbl_req),
      .tbl_rsp_i       (tbl_rsp),
      .core_ready_i    (core_ready),
      .irq_src_i       (irq_src),
      .irq_o           (irq)
  );

  // STAND-IN UNITS
  // Stand-in k serves region k for k = 1..6 and line port k - 7 for k = 7..16.
  localparam int unsigned N_STANDINS = NUM_REGIONS + N_LINE_PORTS;
  int standin_writes[N_STANDINS];
  logic [11:0] standin_offset[N_STANDINS];
  logic [31:0] standin_wdata[N_STANDINS];

  for (genvar r = 1; r < NUM_REGIONS; r++) begin : g_unit
    tb_regs_unit #(
        .UNIT(r)
    ) u_unit (
        .clk_i (clk),
        .rst_ni(rst_n),
        .req_i (unit_req[r]),
        .rsp_o (unit_rsp[r])
    );
    assign standin_writes[r] = u_unit.writes;
    assign standin_offset[r] = u_unit.last_offset;
    assign standin_wdata[r]  = u_unit.last_wdata;
  end

  for (genvar p = 0; p < N_LINE_PORTS; p++) begin : g_port
    tb_regs_unit #(
        .UNIT(NUM_REGIONS + p)
    ) u_unit (
        .clk_i (clk),
        .rst_ni(rst_n),
        .req_i (port_req[p]),
        .rsp_o (port_rsp[p])
    );
    assign standin_writes[NUM_REGIONS+p] = u_unit.writes;
    assign standin_offset[NUM_REGIONS+p] = u_unit.last_offset;
    assign standin_wdata[NUM_REGIONS+p]  = u_unit.last_wdata;
  end

  assign standin_writes[0] = 0;
  assign standin_offset[0] = '0;
  assign standin_wdata[0]  = '0;

  // TABLE STAND-INS
  // Each table unit answers after a random delay with a result that depends
  // on the unit and the request, so a misrouted command shows.
  tbl_req_t last_table_req[NUM_TBL_UNITS];
  int table_reqs[NUM_TBL_UNITS];

  function automatic tbl_rsp_t table_answer(int unit, tbl_req_t req);
    tbl_rsp_t rsp;
    rsp.done   = 1'b1;
    rsp.status = req.index[0] ? TBL_NOT_FOUND : TBL_OK;
    rsp.index  = req.index ^ 16'(unit * 16'h1111);
    rsp.data   = {req.data[127:0], req.data[255:128]} ^ {8{32'(unit + 1)}};
    return rsp;
  endfunction

  for (genvar u = 0; u < NUM_TBL_UNITS; u++) begin : g_table
    int delay = -1;
    tbl_req_t held;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tbl_rsp[u] <= '0;
        delay = -1;
        table_reqs[u] = 0;
      end else begin
        tbl_rsp[u] <= '0;
        if (tbl_req[u].valid) begin
          if (delay >= 0) $error("table unit %0d: second command before the answer", u);
          if (!core_ready) $error("table unit %0d: command while the core is not ready", u);
          held = tbl_req[u];
          last_table_req[u] = tbl_req[u];
          table_reqs[u]++;
          delay = $urandom_range(1, 12);
        end else if (delay > 0) begin
          delay--;
        end else if (delay == 0) begin
          tbl_rsp[u] <= table_answer(u, held);
          delay = -1;
        end
      end
    end
  end

  // AXI4-LITE MASTER
  // order: 0 address first, 1 data first, 2 together
  task automatic axi_write(input logic [19:0] addr, input logic [31:0] data,
                           output logic [1:0] resp, input int order = -1,
                           input logic [3:0] strb = 4'hF);
    int aw_delay;
    int w_delay;
    if (order < 0) order = $urandom_range(0, 2);
    aw_delay = (order == 1) ? $urandom_range(1, 6) : 0;
    w_delay  = (order == 0) ? $urandom_range(1, 6) : 0;
    fork
      begin
        repeat (aw_delay) @(posedge clk);
        awvalid <= 1'b1;
        awaddr  <= addr;
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        repeat (w_delay) @(posedge clk);
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
        do @(posedge clk); while (!wready);
        wvalid <= 1'b0;
      end
    join
    // hold off the response for a while to check it waits
    repeat ($urandom_range(0, 4)) @(posedge clk);
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic axi_read(input logic [19:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    repeat ($urandom_range(0, 4)) @(posedge clk);
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  task automatic write_check(input logic [19:0] addr, input logic [31:0] data,
                             input logic [1:0] expected = OKAY);
    logic [1:0] resp;
    axi_write(addr, data, resp);
    if (resp !== expected) begin
      errors++;
      $error("write 0x%05h: response %0d, expected %0d", addr, resp, expected);
    end
  endtask

  task automatic read_check(input logic [19:0] addr, input logic [31:0] expected,
                            input logic [1:0] expected_resp = OKAY, input logic [31:0] mask = '1);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    if (resp !== expected_resp || ((data & mask) !== (expected & mask))) begin
      errors++;
      $error("read 0x%05h: 0x%08h response %0d, expected 0x%08h response %0d", addr, data, resp,
             expected, expected_resp);
    end
  endtask

  // EXPECTED OUTCOME OF AN ADDRESS OUTSIDE THE GLOBAL REGION
  // Returns the stand-in that serves it, or 0 when it is unmapped.
  function automatic int standin_of(logic [19:0] addr);
    if (addr[19:16] == 4'h0 && addr[15:12] >= 4'h1 && 32'(addr[15:12]) < NUM_REGIONS)
      return int'(addr[15:12]);
    if (addr[19:16] == 4'h1 && 32'(addr[15:12]) < N_LINE_PORTS)
      return NUM_REGIONS + int'(addr[15:12]);
    return 0;
  endfunction

  function automatic logic [19:0] random_unit_addr();
    logic [19:0] addr;
    addr = {$urandom()} & 20'hFFFFC;
    unique case ($urandom_range(
        0, 3
    ))
      0: addr[19:16] = 4'h0;
      1, 2: addr[19:16] = 4'h1;
      default: ;
    endcase
    if (addr[19:12] == 8'h00) addr[15:12] = 4'h3;  // the global region is checked on its own
    return addr;
  endfunction

  // A write to a mapped unit reaches exactly that stand-in with its data
  task automatic unit_write(input logic [19:0] addr, input int order);
    int k;
    int prior[N_STANDINS];
    logic [1:0] resp;
    logic [31:0] data;
    k = standin_of(addr);
    data = $urandom();
    foreach (prior[i]) prior[i] = standin_writes[i];
    axi_write(addr, data, resp, order);
    for (int i = 1; i < N_STANDINS; i++) begin
      if (standin_writes[i] != prior[i] + ((i == k) ? 1 : 0)) begin
        errors++;
        $error("write 0x%05h: stand-in %0d saw %0d writes, expected %0d", addr, i,
               standin_writes[i] - prior[i], (i == k) ? 1 : 0);
      end
    end
    if (k != 0 && !check_last_write(k, addr[11:0], data)) begin
      errors++;
      $error("write 0x%05h: wrong offset or data at stand-in %0d", addr, k);
    end
    if (resp !== ((k == 0 || addr[11]) ? SLVERR : OKAY)) begin
      errors++;
      $error("write 0x%05h: response %0d", addr, resp);
    end
  endtask

  function automatic bit check_last_write(int k, logic [11:0] offset, logic [31:0] data);
    return standin_offset[k] == offset && standin_wdata[k] == data;
  endfunction

  task automatic unit_read(input logic [19:0] addr);
    int k;
    logic [31:0] data;
    logic [1:0] resp;
    logic [31:0] expected;
    k = standin_of(addr);
    axi_read(addr, data, resp);
    expected = (k == 0 || addr[11]) ? 32'h0 : {8'(k), addr[11:0], 12'hA5C};
    if (resp !== ((k == 0 || addr[11]) ? SLVERR : OKAY) || data !== expected) begin
      errors++;
      $error("read 0x%05h: 0x%08h response %0d, expected 0x%08h", addr, data, resp, expected);
    end
  endtask

  // RESET
  task automatic check_no_ready(input string when);
    if (awready !== 1'b0 || wready !== 1'b0 || arready !== 1'b0 || bvalid !== 1'b0 ||
        rvalid !== 1'b0) begin
      errors++;
      $error("%s: AXI4-Lite ready or valid high during reset", when);
    end
  endtask

  // The read is presented with the release of reset and must be taken at
  // the second clock edge, the first one at which ready can be high.
  task automatic first_access_after_reset();
    int edges;
    logic [31:0] data;
    rst_n   <= 1'b1;
    arvalid <= 1'b1;
    araddr  <= ID;
    edges = 0;
    do begin
      @(posedge clk);
      edges++;
    end while (!arready && edges < 10);
    arvalid <= 1'b0;
    if (edges != 2) begin
      errors++;
      $error("first read after reset taken at edge %0d", edges);
    end
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    rready <= 1'b0;
    if (data !== 32'h4D54_4E53 || rresp !== OKAY) begin
      errors++;
      $error("first read after reset: 0x%08h response %0d", data, rresp);
    end
  endtask

  // The traffic is stopped by disable fork inside its own wrapper. Disabling
  // a named block instead leaves the branches forked inside the bus tasks
  // running under some simulators, and they then drive the bus after reset.
  task automatic reset_in_traffic();
    fork
      begin
        fork
          forever begin
            fork
              unit_read(random_unit_addr());
              unit_write(random_unit_addr(), -1);
            join
          end
        join_none
        repeat ($urandom_range(3, 40)) @(posedge clk);
        disable fork;
      end
    join
    rst_n <= 1'b0;
    core_ready <= 1'b0;
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    arvalid <= 1'b0;
    bready <= 1'b0;
    rready <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      check_no_ready("reset in traffic");
    end
    @(posedge clk);
    first_access_after_reset();
  endtask

  // GLOBAL REGISTERS
  task automatic test_global();
    read_check(VERSION, 32'h0001_0000);
    read_check(VARIANT_REG, {16'd0, 8'(N_LINE_PORTS), VARIANT});
    read_check(CORE_STATUS, 32'h0);
    read_check(SCRATCH, 32'h0);
    read_check(IRQ_STATUS, 32'h0);
    read_check(IRQ_ENABLE, 32'h0);
    read_check(IRQ_RAW, 32'h0);
    read_check(TBL_TABLE, 32'h0);
    read_check(TBL_INDEX, 32'h0);
    read_check(TBL_COMMAND, 32'h0);
    read_check(TBL_STATUS, 32'h0);
    for (int i = 0; i < 8; i++) begin
      read_check(TBL_DATA + 20'(4 * i), 32'h0);
      read_check(TBL_RESULT + 20'(4 * i), 32'h0);
    end
    write_check(SCRATCH, 32'hDEAD_BEEF);
    read_check(SCRATCH, 32'hDEAD_BEEF);
    write_check(SCRATCH, 32'h1234_5678);
    read_check(SCRATCH, 32'h1234_5678);
    write_check(ID, 32'h0, SLVERR);
    read_check(ID, 32'h4D54_4E53);
    write_check(TBL_STATUS, 32'h0, SLVERR);
    write_check(TBL_RESULT, 32'h0, SLVERR);
    write_check(IRQ_RAW, 32'h0, SLVERR);
    read_check(20'h00030, 32'h0, SLVERR);
    read_check(20'h00200, 32'h0, SLVERR);
    read_check(20'h00FFC, 32'h0, SLVERR);
    read_check(20'h00160, 32'h0, SLVERR);
    write_check(20'h00030, 32'h1, SLVERR);
    write_check(20'h00FFC, 32'h1, SLVERR);
    core_ready <= 1'b1;
    @(posedge clk);
    read_check(CORE_STATUS, 32'h1);
    core_ready <= 1'b0;
  endtask

  task automatic test_unmapped();
    logic [19:0] unmapped[$];
    for (int r = NUM_REGIONS; r < 16; r++) unmapped.push_back(20'(r) << 12);
    for (int p = N_LINE_PORTS; p < 16; p++) unmapped.push_back(20'h10000 | (20'(p) << 12));
    unmapped.push_back(20'h20000);
    unmapped.push_back(20'h3A004);
    unmapped.push_back(20'hF0010);
    foreach (unmapped[i]) begin
      unit_read(unmapped[i] | 20'h00100);
      unit_write(unmapped[i] | 20'h00104, -1);
    end
  endtask

  task automatic test_units();
    for (int order = 0; order < 3; order++) begin
      for (int r = 1; r < NUM_REGIONS; r++) begin
        unit_write((20'(r) << 12) | 20'h00010, order);
        unit_write((20'(r) << 12) | 20'h00804, order);  // refused by the unit
      end
      for (int p = 0; p < N_LINE_PORTS; p++) begin
        unit_write(20'h10000 | (20'(p) << 12) | 20'h00040, order);
      end
    end
    for (int r = 1; r < NUM_REGIONS; r++) begin
      unit_read((20'(r) << 12) | 20'h00010);
      unit_read((20'(r) << 12) | 20'h00FF8);
    end
    for (int p = 0; p < N_LINE_PORTS; p++) unit_read(20'h10000 | (20'(p) << 12) | 20'h00ABC);
    // reads and writes outstanding together
    repeat (300) begin
      fork
        unit_read(random_unit_addr());
        unit_write(random_unit_addr(), -1);
      join
    end
  endtask

  // INTERRUPTS
  task automatic test_interrupts();
    irq_src <= 16'h0020;
    repeat (3) @(posedge clk);
    read_check(IRQ_RAW, 32'h0020);
    irq_src <= 16'h0000;
    @(posedge clk);
    read_check(IRQ_RAW, 32'h0000);
    read_check(IRQ_STATUS, 32'h0020);
    if (irq !== 1'b0) begin
      errors++;
      $error("interrupt raised while disabled");
    end
    write_check(IRQ_ENABLE, 32'h0020);
    @(posedge clk);
    if (irq !== 1'b1) begin
      errors++;
      $error("interrupt not raised once enabled");
    end
    write_check(IRQ_STATUS, 32'h0020);
    read_check(IRQ_STATUS, 32'h0000);
    @(posedge clk);
    if (irq !== 1'b0) begin
      errors++;
      $error("interrupt still raised after its status was cleared");
    end
    // a clear while the source is high leaves the bit set
    irq_src <= 16'h0208;
    write_check(IRQ_STATUS, 32'hFFFF);
    read_check(IRQ_STATUS, 32'h0208);
    irq_src <= 16'h0000;
    write_check(IRQ_STATUS, 32'h0008);
    read_check(IRQ_STATUS, 32'h0200);
    write_check(IRQ_ENABLE, 32'h0000);
    @(posedge clk);
    if (irq !== 1'b0) begin
      errors++;
      $error("interrupt raised with every source disabled");
    end
    write_check(IRQ_STATUS, 32'hFFFF);
    read_check(IRQ_STATUS, 32'h0000);
  endtask

  // TABLES
  task automatic table_command(input logic [7:0] table_number, input logic [15:0] index,
                               input tbl_op_e op, input bit hold_core = 0);
    logic [255:0] data;
    logic [31:0] status;
    logic [1:0] resp;
    int unit;
    int prior[NUM_TBL_UNITS];
    tbl_req_t expected_req;
    tbl_rsp_t expected;
    bit owned;
    data = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    owned = table_number < 8'h40;
    unit = table_number[5:4];
    for (int i = 0; i < 8; i++) write_check(TBL_DATA + 20'(4 * i), data[32*i+:32]);
    write_check(TBL_TABLE, 32'(table_number));
    write_check(TBL_INDEX, 32'(index));
    foreach (prior[u]) prior[u] = table_reqs[u];
    core_ready <= !hold_core;
    write_check(TBL_COMMAND, 32'(op));
    if (owned) begin
      if (hold_core) begin
        read_check(TBL_STATUS, 32'h1, OKAY, 32'h3);
        // held: nothing sent, the shadow entry frozen
        repeat (50) @(posedge clk);
        write_check(TBL_DATA, 32'h0, SLVERR);
        write_check(TBL_TABLE, 32'h0, SLVERR);
        write_check(TBL_INDEX, 32'h0, SLVERR);
        write_check(TBL_COMMAND, 32'h1, SLVERR);
        read_check(TBL_STATUS, 32'h1, OKAY, 32'h3);
        foreach (prior[u]) begin
          if (table_reqs[u] != prior[u]) begin
            errors++;
            $error("table command sent before the core was ready");
          end
        end
        core_ready <= 1'b1;
      end
    end
    do axi_read(TBL_STATUS, status, resp); while (status[0]);
    if (!status[1]) begin
      errors++;
      $error("table command finished without done");
    end
    expected_req.valid = 1'b1;
    expected_req.table_id = tbl_id_e'(table_number);
    expected_req.op = op;
    expected_req.index = index;
    expected_req.data = data;
    if (owned) begin
      expected = table_answer(unit, expected_req);
      if (last_table_req[unit] !== expected_req) begin
        errors++;
        $error("table 0x%02h: unit %0d got the wrong command", table_number, unit);
      end
    end else begin
      expected = '0;
      expected.status = TBL_BAD_TABLE;
      expected.index = index;
    end
    foreach (prior[u]) begin
      if (table_reqs[u] != prior[u] + ((owned && u == unit) ? 1 : 0)) begin
        errors++;
        $error("table 0x%02h: unit %0d got %0d commands", table_number, u,
               table_reqs[u] - prior[u]);
      end
    end
    if (status[6:4] !== expected.status || status[31:16] !== expected.index) begin
      errors++;
      $error("table 0x%02h: status 0x%08h", table_number, status);
    end
    for (int i = 0; i < 8; i++) read_check(TBL_RESULT + 20'(4 * i), expected.data[32*i+:32]);
    read_check(TBL_COMMAND, 32'(op));
    read_check(IRQ_STATUS, 32'h1, OKAY, 32'h1);
    write_check(IRQ_STATUS, 32'h1);
  endtask

  task automatic test_tables();
    table_command(8'h13, 16'h0055, TBL_OP_READ, 1'b1);
    table_command(8'h01, 16'h0100, TBL_OP_WRITE);
    table_command(8'h04, 16'h0003, TBL_OP_LOOKUP);
    table_command(8'h1F, 16'hFFFF, TBL_OP_INSERT);
    table_command(8'h20, 16'h0020, TBL_OP_DELETE);
    table_command(8'h2A, 16'h1234, TBL_OP_READ);
    table_command(8'h30, 16'h0007, TBL_OP_READ);
    table_command(8'h3F, 16'h0008, TBL_OP_WRITE);
    // unowned numbers finish at once, even with the core not ready
    table_command(8'h40, 16'h0009, TBL_OP_READ, 1'b1);
    table_command(8'hFF, 16'h000A, TBL_OP_WRITE, 1'b1);
    core_ready <= 1'b1;
    write_check(TBL_COMMAND, 32'h7, SLVERR);
    for (int i = 0; i < 20; i++) begin
      table_command(8'($urandom_range(0, 8'h4F)), 16'($urandom()), tbl_op_e'($urandom_range(0, 4)),
                    $urandom_range(0, 3) == 0);
    end
  endtask

  // SEQUENCE
  initial begin
    // a falling edge, so the asynchronous reset acts from any start state
    rst_n = 1'b1;
    #0.1 rst_n = 1'b0;
    repeat (4) begin
      @(posedge clk);
      check_no_ready("power-on reset");
    end
    first_access_after_reset();
    test_global();
    test_unmapped();
    test_units();
    test_interrupts();
    test_tables();
    repeat (3) reset_in_traffic();
    test_global();
    test_units();
    if (errors == 0) $display("PASS tb_regs");
    $finish;
  end

endmodule
