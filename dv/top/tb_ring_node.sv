// One drive bridge of the test ring with its end station and its AXI4-Lite host.

module tb_ring_node #(
    parameter int  NODE         = 0,
    parameter int  N_NODES      = 3,
    parameter real TX_PERIOD_NS = 8.0
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic [1:0]      rx_clk,
    input  logic [1:0][7:0] rxd,
    input  logic [1:0]      rx_dv,
    input  logic [1:0]      rx_er,
    output logic            tx_clk,
    output logic [1:0][7:0] txd,
    output logic [1:0]      tx_en,
    output logic [1:0]      tx_er
);
  timeunit 1ns; timeprecision 1ps;

  localparam int VARIANT_CODE = 1;
  localparam int N_GMII = 2;
  localparam int N_LINE = N_GMII;
  localparam int N_CELLS = 512;
  localparam int N_QENTRIES = 512;
  localparam int N_STREAMS = 128;
  localparam int N_STREAM_SETS = 64;
  localparam int N_LANES = 2 * N_LINE + 1;
  localparam int HOST = N_LINE;

  typedef byte unsigned bytes_t[$];

  `include "topregs_bus.svh"

  initial begin
    tx_clk = 1'b0;
    #(TX_PERIOD_NS * (0.13 + 0.29 * NODE));
    forever #(TX_PERIOD_NS / 2.0) tx_clk = !tx_clk;
  end

  // END STATION SIDE
  logic [63:0] s_axis_tdata;
  logic [7:0] s_axis_tkeep;
  logic s_axis_tvalid;
  logic s_axis_tlast;
  logic s_axis_tready;
  logic [63:0] m_axis_tdata;
  logic [7:0] m_axis_tkeep;
  logic m_axis_tvalid;
  logic m_axis_tlast;
  logic m_axis_tready;

  mtn_drive_bridge dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .gmii_rx_clk_i   (rx_clk),
      .gmii_rx_rst_ni  ({N_GMII{rst_n}}),
      .gmii_rxd_i      (rxd),
      .gmii_rx_dv_i    (rx_dv),
      .gmii_rx_er_i    (rx_er),
      .gmii_tx_clk_i   (tx_clk),
      .gmii_tx_rst_ni  ({N_GMII{rst_n}}),
      .gmii_txd_o      (txd),
      .gmii_tx_en_o    (tx_en),
      .gmii_tx_er_o    (tx_er),
      .s_axis_tdata_i  (s_axis_tdata),
      .s_axis_tkeep_i  (s_axis_tkeep),
      .s_axis_tvalid_i (s_axis_tvalid),
      .s_axis_tlast_i  (s_axis_tlast),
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

  `include "topregs_axil.svh"
  `include "topregs_checks.svh"

  // The end station has no capture source.
  initial capture = '0;

  // STREAMS OF THE RING
  // Stream k is talked by node k and heard by the node two hops further on
  // port 1, so each node talks one stream, hears one and relays one.
  localparam int VID = 100;
  localparam logic [19:0] FRER = 20'h08000;
  localparam int TABLE_FRER_STREAM = 'h10;
  localparam int TABLE_FRER_SEQ = 'h11;
  localparam int TABLE_FRER_IND = 'h12;
  localparam int OP_INSERT = 2;
  localparam int OP_LOOKUP = 4;
  localparam int HANDLE_BASE = 5;

  function automatic int talker_of(int k);
    return k;
  endfunction

  function automatic int listener_of(int k);
    return (k + 2) % N_NODES;
  endfunction

  function automatic logic [47:0] station(int node);
    return 48'h02_00_00_00_00_01 | (48'(node) << 8);
  endfunction

  // Group address of stream k, which the forwarding tables send on
  function automatic logic [47:0] stream_address(int k);
    return 48'h01_00_5E_00_00_10 + 48'(k);
  endfunction

  // NODE SETUP
  task automatic configure(input int tick_cycles, input int latent_period);
    logic [255:0] entry;
    logic [31:0] data;
    int polls;
    polls = 0;
    do rd(CORE_STATUS, data, "CORE_STATUS"); while (data[0] !== 1'b1 && ++polls < 5_000);
    if (data[0] !== 1'b1) fail($sformatf("node %0d: core not ready", NODE));

    entry = '0;
    entry[10:0] = 11'b111;
    table_command(TABLE_VLAN, VID, OP_WRITE, entry);
    table_wait(ST_OK, VID, "VLAN write");

    for (int k = 0; k < N_NODES; k++) begin
      bit listener;
      bit talker;
      int handle;
      listener = listener_of(k) == NODE;
      talker = talker_of(k) == NODE;
      handle = HANDLE_BASE + k;

      // static destination, both ring ports and the listener's host
      entry = '0;
      entry[47:0] = stream_address(k);
      entry[59:48] = 12'(VID);
      entry[106:96] = listener ? 11'b111 : 11'b011;
      entry[126] = 1'b1;
      table_command(TABLE_FDB, 0, OP_INSERT, entry);
      table_wait(ST_OK, -1, $sformatf("node %0d: FDB insert for stream %0d", NODE, k));
      if (!listener && !talker) continue;

      entry = '0;
      entry[47:0] = stream_address(k);
      entry[59:48] = 12'(VID);
      entry[105:96] = 10'(handle);
      table_command(TABLE_STREAM_ID, 0, OP_INSERT, entry);
      table_wait(ST_OK, -1, $sformatf("node %0d: stream %0d identification", NODE, k));

      entry = '0;
      if (talker) begin
        entry[10:0] = 11'b100;
        entry[16] = 1'b1;
        entry[42:32] = 11'b011;
        entry[74:64] = 11'b011;
      end else begin
        entry[17] = 1'b1;
        entry[18] = 1'b1;
        entry[58:48] = 11'b100;
        entry[90:80] = 11'b100;
        entry[105:96] = 10'(k);
        entry[115:112] = 4'd1;
      end
      table_command(TABLE_FRER_STREAM, handle, OP_WRITE, entry);
      table_wait(ST_OK, handle, $sformatf("node %0d: replication entry of stream %0d", NODE, k));
      if (talker) continue;

      // Individual records run the match algorithm and the sequence record the
      // vector algorithm with latent detection. A vector individual record
      // would take every copy as rogue after a break longer than its history,
      // until its reset timeout.
      for (int r = 0; r < 3; r++) begin
        entry = '0;
        entry[0] = r != 2;
        entry[13:8] = 6'd16;
        entry[43:32] = 12'd50;
        if (r == 2) begin
          entry[17] = 1'b1;
          entry[23:20] = 4'd2;
          entry[63:48] = 16'd4;
          entry[207:192] = 16'(latent_period);
        end
        table_command(r == 2 ? TABLE_FRER_SEQ : TABLE_FRER_IND, r == 2 ? k : 2 * handle + r,
                      OP_WRITE, entry);
        table_wait(ST_OK, -1, $sformatf("node %0d: recovery record %0d of stream %0d", NODE, r, k));
      end
    end

    wr(FRER + 'h004, 32'(tick_cycles), "TICK_CYCLES");
  endtask

  // Port mask of the FDB entry for a MAC in the ring VLAN, 0 when absent.
  task automatic fdb_ports(input logic [47:0] mac, output logic [10:0] ports, output bit found);
    logic [255:0] key;
    logic [31:0] status;
    logic [31:0] word;
    int polls;
    key = '0;
    key[47:0] = mac;
    key[59:48] = 12'(VID);
    table_command(TABLE_FDB, 0, OP_LOOKUP, key);
    polls = 0;
    do rd(TBL_STATUS, status, "TBL_STATUS"); while (status[0] !== 1'b0 && ++polls < 20_000);
    found = status[6:4] == 3'(ST_OK);
    rd(TBL_RESULT + 20'h00C, word, "TBL_RESULT[3]");
    ports = found ? word[10:0] : '0;
  endtask

  task automatic recovery_counters(input int table_number, input int index,
                                   output logic [31:0] counters[8]);
    table_command(table_number, index | 'h8000, OP_READ, '0);
    table_wait(ST_OK, -1, $sformatf("node %0d: recovery counters", NODE));
    for (int i = 0; i < 8; i++) rd(TBL_RESULT + 20'(4 * i), counters[i], "TBL_RESULT");
  endtask

  // END STATION
  // Frames leave behind one header beat that asks for normal forwarding.
  bytes_t to_send[$];
  int unsigned sent;

  initial begin
    s_axis_tdata = '0;
    s_axis_tkeep = '0;
    s_axis_tvalid = 1'b0;
    s_axis_tlast = 1'b0;
    sent = 0;
    forever begin
      bytes_t frame;
      bytes_t beat_bytes;
      wait (to_send.size() != 0);
      frame = to_send.pop_front();
      beat_bytes = '{8{8'h00}};
      foreach (frame[i]) beat_bytes.push_back(frame[i]);
      @(posedge clk);
      while (beat_bytes.size() != 0) begin
        logic [63:0] data;
        logic [ 7:0] keep;
        data = '0;
        keep = '0;
        for (int i = 0; i < 8 && beat_bytes.size() != 0; i++) begin
          data[8*i+:8] = beat_bytes.pop_front();
          keep[i] = 1'b1;
        end
        s_axis_tdata  <= data;
        s_axis_tkeep  <= keep;
        s_axis_tlast  <= beat_bytes.size() == 0;
        s_axis_tvalid <= 1'b1;
        do @(posedge clk); while (s_axis_tready !== 1'b1);
      end
      s_axis_tvalid <= 1'b0;
      s_axis_tlast  <= 1'b0;
      sent++;
    end
  end

  // Frames to the end station, the two header beats removed
  bytes_t received[$];
  logic [63:0] received_header[$];
  bytes_t partial;
  int beat_count;

  initial m_axis_tready = 1'b0;
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      partial.delete();
      beat_count = 0;
    end else if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
      if (beat_count == 0) received_header.push_back(m_axis_tdata);
      if (beat_count >= 2)
        for (int i = 0; i < 8; i++) if (m_axis_tkeep[i]) partial.push_back(m_axis_tdata[8*i+:8]);
      beat_count++;
      if (m_axis_tlast === 1'b1) begin
        received.push_back(partial);
        partial.delete();
        beat_count = 0;
      end
    end
    m_axis_tready <= ($urandom % 4) != 0;
  end

endmodule
