// Register header values checked against the cell switch at its AXI4-Lite port.

module tb_regs_header;
  timeunit 1ns; timeprecision 1ps;

  localparam string TB_NAME = "tb_regs_header";
  localparam int N_GMII = 8;
  localparam int N_XGMII = 2;
  localparam int N_LINE = N_GMII + N_XGMII;
  localparam int N_CELLS = 4096;
  localparam int N_QENTRIES = 4096;
  localparam int N_STREAMS = 1024;
  localparam int N_LANES = 2 * N_LINE + 1;
  localparam int N_CLASSES = 8;
  localparam int NUM_STATS_REASONS = 10;
  localparam longint WATCHDOG_CYCLES = 200_000;
  localparam int READY_TIMEOUT = 20_000;

  // CLOCKS AND RESETS
  logic clk = 1'b0;
  logic gmii_clk = 1'b0;
  logic xgmii_clk = 1'b0;
  logic rst_n;
  logic line_rst_n;
  always #1.389 clk = ~clk;
  always #4.0 gmii_clk = ~gmii_clk;
  always #3.2 xgmii_clk = ~xgmii_clk;

  // BUS
  logic [19:0] axil_awaddr;
  logic axil_awvalid;
  logic axil_awready;
  logic [31:0] axil_wdata;
  logic [3:0] axil_wstrb;
  logic axil_wvalid;
  logic axil_wready;
  logic [1:0] axil_bresp;
  logic axil_bvalid;
  logic axil_bready;
  logic [19:0] axil_araddr;
  logic axil_arvalid;
  logic axil_arready;
  logic [31:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic axil_rvalid;
  logic axil_rready;
  logic irq;
  logic pps;
  logic [1:0] capture;
  int errors;

  // Line ports and host port idle
  logic [N_GMII-1:0][7:0] gmii_txd;
  logic [N_GMII-1:0] gmii_tx_en;
  logic [N_GMII-1:0] gmii_tx_er;
  logic [N_XGMII-1:0][63:0] xgmii_txd;
  logic [N_XGMII-1:0][7:0] xgmii_txc;
  logic [63:0] m_axis_tdata;
  logic [7:0] m_axis_tkeep;
  logic m_axis_tvalid;
  logic m_axis_tlast;
  logic s_axis_tready;

  mtn_cell_switch dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .gmii_rx_clk_i   ({N_GMII{gmii_clk}}),
      .gmii_rx_rst_ni  ({N_GMII{line_rst_n}}),
      .gmii_rxd_i      ('0),
      .gmii_rx_dv_i    ('0),
      .gmii_rx_er_i    ('0),
      .gmii_tx_clk_i   (gmii_clk),
      .gmii_tx_rst_ni  ({N_GMII{line_rst_n}}),
      .gmii_txd_o      (gmii_txd),
      .gmii_tx_en_o    (gmii_tx_en),
      .gmii_tx_er_o    (gmii_tx_er),
      .xgmii_rx_clk_i  ({N_XGMII{xgmii_clk}}),
      .xgmii_rx_rst_ni ({N_XGMII{line_rst_n}}),
      .xgmii_rxd_i     ({N_XGMII{64'h0707_0707_0707_0707}}),
      .xgmii_rxc_i     ({N_XGMII{8'hFF}}),
      .xgmii_tx_clk_i  (xgmii_clk),
      .xgmii_tx_rst_ni ({N_XGMII{line_rst_n}}),
      .xgmii_txd_o     (xgmii_txd),
      .xgmii_txc_o     (xgmii_txc),
      .s_axis_tdata_i  ('0),
      .s_axis_tkeep_i  ('0),
      .s_axis_tvalid_i (1'b0),
      .s_axis_tlast_i  (1'b0),
      .s_axis_tready_o (s_axis_tready),
      .m_axis_tdata_o  (m_axis_tdata),
      .m_axis_tkeep_o  (m_axis_tkeep),
      .m_axis_tvalid_o (m_axis_tvalid),
      .m_axis_tlast_o  (m_axis_tlast),
      .m_axis_tready_i (1'b1),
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

  `include "topregs_axil.svh"
  `include "mtn_regs_header.svh"

  // WATCHDOG
  longint cycles;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d core cycles", cycles);
  end

  // ADDRESSES
  function automatic logic [19:0] region_base(string region, int port);
    case (region)
      "time": return 20'(MTN_TIME_BASE);
      "tsfifo": return 20'(MTN_TSFIFO_BASE);
      "fwd": return 20'(MTN_FWD_BASE);
      "store": return 20'(MTN_STORE_BASE);
      "egress": return 20'(MTN_EGRESS_BASE);
      "stats": return 20'(MTN_STATS_BASE);
      "port": return 20'(`MTN_PORT_BASE(port));
      default: begin
        errors++;
        $error("no base address for region %s", region);
        return 20'hFFFFF;
      end
    endcase
  endfunction

  // Index ranges of the register arrays, as the specification gives them
  function automatic void array_range(input string name, output int first0, output int count0,
                                      output int count1);
    first0 = 0;
    count1 = 1;
    case (name)
      "MTN_TIME_CAP_NS", "MTN_TIME_CAP_SEC_LO", "MTN_TIME_CAP_SEC_HI", "MTN_TIME_CAP_STATUS":
      count0 = MTN_TIME_CAPTURES;
      "MTN_FWD_PORT_CFG", "MTN_FWD_PCP_MAP": count0 = N_LINE + 1;
      "MTN_STORE_CELL_RESERVE", "MTN_STORE_CELL_LIMIT", "MTN_STORE_ENTRY_RESERVE",
          "MTN_STORE_ENTRY_LIMIT":
      count0 = N_CLASSES;
      "MTN_STORE_DROPS": begin
        count0 = N_LINE + 1;
        count1 = MTN_STORE_DROP_REASONS;
      end
      "MTN_STORE_QUEUE_USE", "MTN_STORE_RESERVE_USE": begin
        count0 = N_LINE + 1;
        count1 = N_CLASSES;
      end
      "MTN_EGRESS_LANE_MAP", "MTN_EGRESS_PROJECTION", "MTN_EGRESS_SENT", "MTN_EGRESS_DROPPED":
      count0 = N_LINE;
      "MTN_EGRESS_CBS_ENABLE": count0 = N_LINE + 1;
      "MTN_EGRESS_QUEUE_LENGTH", "MTN_EGRESS_IDLE_SLOPE", "MTN_EGRESS_HI_CREDIT",
          "MTN_EGRESS_LO_CREDIT", "MTN_EGRESS_CREDIT":
      count0 = N_CLASSES * (N_LINE + 1);
      "MTN_STATS_DROPPED": begin
        first0 = 1;
        count0 = NUM_STATS_REASONS;
      end
      default: begin
        errors++;
        $error("no index range for the register array %s", name);
        count0 = 0;
      end
    endcase
  endfunction

  // CHECKS
  int words_read;
  int resets_checked;
  int registers_seen;
  int arrays_seen;

  // Reads one register (both words of a wide one), which must answer OKAY,
  // and compares it with its reset value when the header gives one.
  task automatic check_word(input string name, input logic [19:0] address,
                            input header_reg_t entry);
    logic [31:0] data;
    rd(address, data, name);
    words_read++;
    if (entry.has_reset) begin
      resets_checked++;
      if (data !== entry.reset)
        fail(
            $sformatf(
            "%s (%05h) after reset: %08h, header reset value %08h", name, address, data, entry.reset
            ));
    end
    if (entry.wide) begin
      rd(address + 20'h4, data, {name, " high word"});
      words_read++;
      if (entry.has_reset && data !== '0)
        fail($sformatf("%s high word (%05h) after reset: %08h, expected 0", name, address + 4, data
             ));
    end
  endtask

  task automatic check_entry(input header_reg_t entry);
    int ports = (entry.region == "port") ? N_LINE : 1;
    for (int port = 0; port < ports; port++) begin
      logic [19:0] base = region_base(entry.region, port);
      string where = (entry.region == "port") ? $sformatf("port %0d ", port) : "";
      if (entry.args == 0) begin
        check_word({where, entry.name}, base + entry.offset[19:0], entry);
      end else begin
        int first0, count0, count1;
        array_range(entry.name, first0, count0, count1);
        for (int index0 = first0; index0 < first0 + count0; index0++) begin
          for (int index1 = 0; index1 < count1; index1++) begin
            logic [31:0] offset = header_array_offset(entry.name, index0, index1);
            string label = (entry.args == 1) ? $sformatf(
                "%s%s(%0d)", where, entry.name, index0
            ) : $sformatf(
                "%s%s(%0d, %0d)", where, entry.name, index0, index1
            );
            check_word(label, base + offset[19:0], entry);
          end
        end
      end
    end
  endtask

  // Registers with a reset value go first, because some reads latch or pop
  // (TIME_NS latches the seconds and the fraction).
  task automatic check_header(input bit with_reset);
    header_reg_t registers[$];
    header_reg_t arrays[$];
    header_registers(registers);
    header_arrays(arrays);
    foreach (registers[i]) begin
      if (registers[i].has_reset != with_reset) continue;
      check_entry(registers[i]);
      registers_seen++;
    end
    foreach (arrays[i]) begin
      if (arrays[i].has_reset != with_reset) continue;
      check_entry(arrays[i]);
      arrays_seen++;
    end
  endtask

  task automatic wait_core_ready();
    logic [31:0] status;
    int polls = 0;
    do begin
      rd(20'(MTN_GLOBAL_BASE + MTN_CORE_STATUS), status, "CORE_STATUS");
      polls++;
      repeat (20) @(posedge clk);
    end while ((status & MTN_CORE_STATUS_READY) == 0 && polls * 20 < READY_TIMEOUT);
    if ((status & MTN_CORE_STATUS_READY) == 0)
      fail($sformatf("core not ready %0d cycles after reset", READY_TIMEOUT));
  endtask

  // MAIN
  initial begin
    errors = 0;
    capture = '0;

    // Resets fall before the first clock edge, after time zero, so every
    // asynchronous reset sees an edge whatever state the registers start in
    rst_n = 1'b1;
    line_rst_n = 1'b1;
    #0.5ns;
    rst_n = 1'b0;
    line_rst_n = 1'b0;
    repeat (20) @(posedge clk);
    line_rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    wait_core_ready();
    check_header(1'b1);
    check_header(1'b0);

    if (registers_seen != HEADER_REGISTERS || arrays_seen != HEADER_ARRAYS)
      fail($sformatf(
           "checked %0d of %0d registers and %0d of %0d arrays",
           registers_seen,
           HEADER_REGISTERS,
           arrays_seen,
           HEADER_ARRAYS
           ));
    if (resets_checked == 0 || words_read == 0) fail("no register was read");
    $display("%0d words read, %0d reset values compared, %0d errors", words_read, resets_checked,
             errors);
    if (errors == 0) $display("PASS %s", TB_NAME);
    $finish;
  end
endmodule
