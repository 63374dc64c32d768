// Port MAC testbench body, shared by the GMII and XGMII tops.

`timescale 1ns / 1ps

module mac_bench #(
    parameter bit XGMII = 1'b0,
    parameter string NAME = "tb_mac_gmii",
    parameter string CASES = "all"  // all, merge_reset or xoff_preempt
);
  import mtn_pkg::*;
  import mac_tb_pkg::*;

  localparam realtime CORE_HALF = 1.389ns;
  localparam realtime LINE_PERIOD = XGMII ? 6.4ns : 8.0ns;
  localparam int unsigned BYTES_PER_CYCLE = XGMII ? 8 : 1;
  localparam int unsigned TX_FIFO_DEPTH = 32;
  localparam int unsigned PORT_INDEX = 3;
  localparam int unsigned WATCHDOG_NS = 8_000_000;
  localparam logic [47:0] SOURCE_MAC = 48'h02_11_22_33_44_55;

  // COUNTER OFFSETS
  localparam logic [15:0] REG_RX_FRAMES = 16'h100;
  localparam logic [15:0] REG_RX_OCTETS = 16'h104;
  localparam logic [15:0] REG_RX_FCS = 16'h10C;
  localparam logic [15:0] REG_RX_SYMBOL = 16'h110;
  localparam logic [15:0] REG_RX_RUNT = 16'h114;
  localparam logic [15:0] REG_RX_OVERSIZE = 16'h118;
  localparam logic [15:0] REG_RX_ALIGN = 16'h11C;
  localparam logic [15:0] REG_RX_PAUSE = 16'h120;
  localparam logic [15:0] REG_RX_NOT_READY = 16'h124;
  localparam logic [15:0] REG_RX_OVERFLOW = 16'h128;
  localparam logic [15:0] REG_TX_FRAMES = 16'h180;
  localparam logic [15:0] REG_TX_OCTETS = 16'h184;
  localparam logic [15:0] REG_TX_PAUSE = 16'h18C;
  localparam logic [15:0] REG_TX_UNDERRUN = 16'h190;
  localparam logic [15:0] REG_TX_FRAGMENTS = 16'h194;
  localparam logic [15:0] REG_TX_HOLDS = 16'h198;
  localparam logic [15:0] REG_TX_LATE = 16'h19C;
  localparam logic [15:0] REG_MM_CONTROL = 16'h024;
  localparam logic [15:0] REG_MM_VERIFY_TIME = 16'h028;
  localparam logic [15:0] REG_MM_VERIFY_LIMIT = 16'h02C;
  localparam logic [15:0] REG_MM_STATUS = 16'h030;

  // CLOCKS AND RESETS
  logic clk = 1'b0;
  logic rx_clk = 1'b0;
  logic tx_clk = 1'b0;
  // Resets start high and fall at once, so that asserting them is an edge
  logic rst_n = 1'b1;
  logic rx_rst_n = 1'b1;
  logic tx_rst_n = 1'b1;

  always #(CORE_HALF) clk = !clk;
  // The partner's clock runs 100 ppm fast against the local transmit clock
  always #(LINE_PERIOD / 2 * 0.9999) rx_clk = !rx_clk;
  always #(LINE_PERIOD / 2) tx_clk = !tx_clk;

  // Master time follows simulation time, so it is the wire time itself
  time_bcast_t bcast = '0;
  always @(posedge clk) bcast.now.ns <= 30'($realtime / 1ns);

  function automatic real ts_ns(ts_t stamp);
    return real'(stamp.ns);
  endfunction

  // DUT
  logic                                           core_ready = 1'b0;
  reg_req_t                                       req = '0;
  reg_rsp_t                                       rsp;
  logic       [CELL_W:0]                          buffer_use = '0;
  logic                                           irq_error;
  logic                                           mm_hold = 1'b0;
  gate_gen_t                                      gate_generation = '0;
  logic                                           preempt_active;
  logic                                           irq_merge;
  logic       [     1:0]                          rx_valid;
  lane_word_t [     1:0]                          rx_word;
  logic       [     1:0]                          rx_ready = 2'b11;
  logic                                           rx_flush;
  logic       [RX_LOST_W-1:0]                     rx_lost;
  logic       [     1:0]                          tx_valid = '0;
  lane_word_t [     1:0]                          tx_word = '0;
  logic       [     1:0]                          tx_ready;
  logic       [     1:0][$clog2(TX_FIFO_DEPTH):0] tx_space;
  logic                                           tx_active;
  logic                                           tx_flush;
  logic                                           txrec_valid;
  tx_record_t                                     txrec;
  logic                                           txrec_ready = 1'b1;
  logic                                           tx_written_valid;
  logic       [     1:0][                    3:0] tx_written;
  logic       [     7:0]                          gmii_rxd = '0;
  logic                                           gmii_rx_dv = 1'b0;
  logic                                           gmii_rx_er = 1'b0;
  logic       [    63:0]                          xgmii_rxd = {8{8'h07}};
  logic       [     7:0]                          xgmii_rxc = 8'hFF;
  logic       [     7:0]                          gmii_txd;
  logic                                           gmii_tx_en;
  logic                                           gmii_tx_er;
  logic       [    63:0]                          xgmii_txd;
  logic       [     7:0]                          xgmii_txc;

`include "port_dut.svh"

  // BOOKKEEPING
  int unsigned errors = 0;

  task automatic fail(input string message);
    $error("%s", message);
    errors++;
  endtask

  initial begin
    #(WATCHDOG_NS * 1ns);
    $fatal(1, "%s: watchdog expired", NAME);
  end

  int unsigned error_interrupts = 0;
  always @(posedge clk) if (rst_n && irq_error) error_interrupts++;

  // Counter model
  int unsigned want_rx_frames = 0;
  longint unsigned want_rx_octets = 0;
  int unsigned want_rx_fcs = 0;
  int unsigned want_rx_symbol = 0;
  int unsigned want_rx_runt = 0;
  int unsigned want_rx_oversize = 0;
  int unsigned want_rx_align = 0;
  int unsigned want_rx_pause = 0;
  int unsigned want_rx_not_ready = 0;
  int unsigned want_rx_overflow = 0;
  int unsigned want_tx_frames = 0;
  longint unsigned want_tx_octets = 0;
  int unsigned want_tx_pause = 0;
  int unsigned want_tx_underrun = 0;

`include "port_reg_access.svh"

  task automatic reg_expect(input logic [15:0] address, input logic [31:0] want, input string what);
    logic [31:0] value;
    reg_access(1'b0, address, '0, value);
    if (value !== want)
      fail($sformatf("%s: register %h reads %h, expected %h", what, address, value, want));
  endtask

  // RECEIVE PARTNER
  // Frames are queued as symbols; the driver sends one byte (GMII) or one
  // column (XGMII) per partner clock. A marked symbol is the first byte after
  // the SFD, and its sampling edge is the expected timestamp.
  typedef struct {
    byte unsigned value;
    bit control;
    bit error;  // GMII rx_er with this byte
    int mark;  // frame number on the first byte after the SFD, else -1
  } symbol_t;

  symbol_t rx_symbols    [$];
  realtime mark_time     [int];
  int      next_mark = 0;

  localparam byte unsigned IDLE_CHAR = 8'h07;

  function automatic symbol_t data_symbol(byte unsigned value);
    return '{value: value, control: 1'b0, error: 1'b0, mark: -1};
  endfunction

  function automatic symbol_t control_symbol(byte unsigned value);
    return '{value: value, control: 1'b1, error: 1'b0, mark: -1};
  endfunction

  // Gap symbols: GMII idles are control symbols with rx_dv low
  task automatic queue_gap(int unsigned count);
    repeat (count) rx_symbols.push_back(control_symbol(IDLE_CHAR));
  endtask

  // One frame onto the symbol queue, returning its frame number. For XGMII
  // the start goes on the next lane 0 or 4, or on lane 4 when asked.
  task automatic queue_frame(input bytes_t frame_bytes, output int mark, input int error_at = -1,
                             input bit force_lane4 = 0, input bit bad_sfd = 0);
    mark = next_mark++;
    if (XGMII) begin
      if (force_lane4) begin
        while (rx_symbols.size() % 8 != 4) rx_symbols.push_back(control_symbol(IDLE_CHAR));
      end else begin
        while (rx_symbols.size() % 4 != 0) rx_symbols.push_back(control_symbol(IDLE_CHAR));
      end
      rx_symbols.push_back(control_symbol(8'hFB));
      repeat (6) rx_symbols.push_back(data_symbol(8'h55));
    end else begin
      repeat (7) rx_symbols.push_back(data_symbol(8'h55));
    end
    rx_symbols.push_back(data_symbol(bad_sfd ? 8'h57 : 8'hD5));
    foreach (frame_bytes[index]) begin
      symbol_t item;
      item = data_symbol(frame_bytes[index]);
      if (index == 0) item.mark = mark;
      if (index == error_at) begin
        if (XGMII) item = control_symbol(8'hFE);
        else item.error = 1'b1;
      end
      rx_symbols.push_back(item);
    end
    if (XGMII) rx_symbols.push_back(control_symbol(8'hFD));
  endtask

  always @(posedge rx_clk) begin
    if (XGMII) begin
      logic [63:0] data;
      logic [ 7:0] control;
      data = {8{8'h07}};
      control = 8'hFF;
      if (rx_symbols.size() > 0) begin
        for (int lane = 0; lane < 8; lane++) begin
          if (rx_symbols.size() > 0) begin
            symbol_t item;
            item = rx_symbols.pop_front();
            data[8*lane+:8] = item.value;
            control[lane] = item.control;
            // A lane is 0.8 ns of wire time after the one before it
            if (item.mark >= 0) mark_time[item.mark] = $realtime + LINE_PERIOD + lane * 0.8ns;
          end
        end
      end
      xgmii_rxd <= data;
      xgmii_rxc <= control;
    end else begin
      if (rx_symbols.size() > 0) begin
        symbol_t item;
        item = rx_symbols.pop_front();
        gmii_rxd   <= item.value;
        gmii_rx_dv <= !item.control;
        gmii_rx_er <= item.error;
        if (item.mark >= 0) mark_time[item.mark] = $realtime + LINE_PERIOD;
      end else begin
        gmii_rxd   <= 8'h00;
        gmii_rx_dv <= 1'b0;
        gmii_rx_er <= 1'b0;
      end
    end
  end

  task automatic wait_rx_sent();
    while (rx_symbols.size() > 0) @(posedge rx_clk);
    repeat (4) @(posedge rx_clk);
  endtask

  // Expected deliveries to the core
  typedef struct {
    bytes_t data;
    bit error;
    int mark;
  } delivery_t;

  delivery_t rx_expected[$];

  // One frame sent by the partner, with its expected effect
  typedef enum {
    SEND_GOOD,
    SEND_BAD_FCS,
    SEND_SYMBOL_ERROR,
    SEND_RUNT,
    SEND_OVERSIZE,
    SEND_PAUSE,
    SEND_NOT_READY,
    SEND_ALIGN
  } rx_kind_e;

  int unsigned max_length = 1522;

  task automatic send_rx(bytes_t data, rx_kind_e kind, bit force_lane4 = 0);
    bytes_t frame_bytes;
    int     error_at;
    bit     delivered;
    int     mark;
    frame_bytes = with_fcs(data);
    error_at = -1;
    if (kind == SEND_BAD_FCS) frame_bytes[frame_bytes.size()-1] ^= 8'h01;
    if (kind == SEND_SYMBOL_ERROR) error_at = frame_bytes.size() / 2;
    if (kind == SEND_ALIGN) begin
      queue_frame(frame_bytes, mark, -1, force_lane4, 1);
      queue_gap(12);
      want_rx_align++;
      return;
    end
    queue_frame(frame_bytes, mark, error_at, force_lane4);
    queue_gap(12);

    // Frames longer than 64 bytes with FCS are streamed before their end is
    // known, so errors then reach the core as eop_error
    delivered = (kind == SEND_GOOD) || ((kind == SEND_BAD_FCS || kind == SEND_SYMBOL_ERROR
                                        || kind == SEND_OVERSIZE) && frame_bytes.size() > 64);
    if (delivered) rx_expected.push_back('{data: data, error: (kind != SEND_GOOD), mark: mark});
    unique case (kind)
      SEND_GOOD: begin
        want_rx_frames++;
        want_rx_octets += frame_bytes.size();
      end
      SEND_PAUSE: begin
        want_rx_frames++;
        want_rx_octets += frame_bytes.size();
        want_rx_pause++;
      end
      SEND_BAD_FCS: want_rx_fcs++;
      SEND_SYMBOL_ERROR: want_rx_symbol++;
      SEND_RUNT: want_rx_runt++;
      SEND_OVERSIZE: want_rx_oversize++;
      SEND_NOT_READY: want_rx_not_ready++;
      default: ;
    endcase
  endtask

  // CORE SIDE OF THE RX LANES
  bytes_t      rx_partial;
  bit          rx_in_frame = 0;
  ts_t         rx_ts;
  int unsigned rx_delivered = 0;
  bit          rx_random_ready = 0;
  bit          rx_hold = 0;  // core reads nothing
  bit          rx_loose = 0;  // deliveries are collected, not matched in order
  bytes_t      rx_loose_good                                                   [$];
  int unsigned rx_loose_errors = 0;
  int unsigned rx_words = 0;  // words of the frame being delivered
  int unsigned rx_word_limit = 128;  // words that the length limit lets through
  int unsigned rx_longest_cut = 0;  // most words of a frame delivered with an error
  real         rx_stamp_error  [int];  // stamp less wire time, ns, by frame number

  always @(posedge clk) begin
    rx_ready[0] <= !rx_hold && (rx_random_ready ? 1'($urandom_range(0, 3) != 0) : 1'b1);
    rx_ready[1] <= 1'b1;
    if (rx_flush) begin
      rx_in_frame = 0;
      rx_partial.delete();
    end
    if (rx_valid[1] && rx_ready[1]) fail("preemptable rx lane carried a word");
    if (rx_valid[0] && rx_ready[0]) begin
      lane_word_t word;
      word = rx_word[0];
      if (word.sof) begin
        if (rx_in_frame) fail("sof inside a frame");
        rx_in_frame = 1;
        rx_partial.delete();
        rx_ts = ts_t'(word.side[$bits(ts_t)-1:0]);
        rx_words = 0;
        if (word.eof) fail("sof and eof in one word");
      end else if (!rx_in_frame) begin
        fail("word outside a frame");
      end
      for (int index = 0; index < 16; index++) begin
        if (!word.eof || index <= word.last_bytes) rx_partial.push_back(word.data[8*index+:8]);
      end
      rx_words++;
      if (rx_words > rx_word_limit)
        fail($sformatf("rx frame past %0d words, the length limit", rx_word_limit));
      if (word.eof && rx_in_frame) begin
        rx_status_t status;
        delivery_t  want;
        status = rx_status_t'(word.side[$bits(rx_status_t)-1:0]);
        if (status.eop_error && rx_words > rx_longest_cut) rx_longest_cut = rx_words;
        rx_in_frame = 0;
        rx_delivered++;
        if (rx_loose) begin
          if (status.eop_error) rx_loose_errors++;
          else rx_loose_good.push_back(rx_partial);
        end else if (rx_expected.size() == 0) begin
          fail("frame delivered that was not expected");
        end else begin
          want = rx_expected.pop_front();
          if (status.eop_error !== want.error) begin
            fail($sformatf(
                 "rx eop_error %0b, expected %0b (length %0d)",
                 status.eop_error,
                 want.error,
                 want.data.size()
                 ));
          end else if (!want.error) begin
            if (status.length != want.data.size()) begin
              fail($sformatf("rx length %0d, expected %0d", status.length, want.data.size()));
            end
            if (rx_partial != want.data)
              fail($sformatf("rx data differs, length %0d", want.data.size()));
            if (mark_time.exists(want.mark))
              rx_stamp_error[want.mark] = ts_ns(rx_ts) - mark_time[want.mark] / 1ns;
            if (!mark_time.exists(want.mark)) fail("no wire time for a timestamp");
            else if (ts_ns(
                    rx_ts
                ) < mark_time[want.mark] / 1ns - LINE_PERIOD / 1ns || ts_ns(
                    rx_ts
                ) > mark_time[want.mark] / 1ns + LINE_PERIOD / 1ns) begin
              fail($sformatf(
                   "rx timestamp %0.1f ns, wire time %0.1f ns",
                   ts_ns(
                       rx_ts
                   ),
                   mark_time[want.mark] / 1ns
                   ));
            end
          end
        end
      end
    end
  end

  task automatic wait_rx_drained();
    wait_rx_sent();
    repeat (60) @(posedge clk);
    if (rx_expected.size() != 0)
      fail($sformatf("%0d rx frames never delivered", rx_expected.size()));
    rx_expected.delete();
  endtask

  // TX LANES FROM THE CORE
  lane_word_t tx_queue[2][$];
  typedef struct {
    bytes_t frame_bytes;  // expected bytes after the SFD, FCS included
    bit preempt;
  } tx_expect_t;
  tx_expect_t tx_expected[$];
  bit tx_feed_enable = 1;

  task automatic send_tx(bytes_t data, tx_edit_t edit, bit preempt = 0, bit expect_wire = 1,
                         latest_start_t latest = '0);
    int unsigned words;
    edit.length = LEN_W'(data.size());
    words = (data.size() + 15) / 16;
    for (int word_index = 0; word_index < words; word_index++) begin
      lane_word_t word;
      word = '0;
      word.sof = (word_index == 0);
      word.eof = (word_index == words - 1);
      word.last_bytes = 4'(data.size() - 1);
      for (int index = 0; index < 16; index++) begin
        if (16 * word_index + index < data.size())
          word.data[8*index+:8] = data[16*word_index+index];
      end
      if (word.sof) word.side = 64'(edit);
      if (word_index == 1) word.side = 64'(latest);
      tx_queue[preempt].push_back(word);
    end
    if (expect_wire) begin
      tx_expected.push_back('{frame_bytes: with_fcs(pad60(edit_frame(data, edit))),
                            preempt: preempt});
    end
  endtask

  always @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (tx_valid[lane] && tx_ready[lane]) void'(tx_queue[lane].pop_front());
    end
    for (int lane = 0; lane < 2; lane++) begin
      // The queue head is popped above for a word accepted in this cycle
      tx_valid[lane] <= tx_feed_enable && tx_queue[lane].size() > 0;
      if (tx_queue[lane].size() > 0) tx_word[lane] <= tx_queue[lane][0];
    end
  end

  // TRANSMIT MONITOR
  // Every packet on the wire is collected with the time of each byte and
  // then decoded as an mPacket: preamble, SMD (and fragment count), data and
  // CRC. Fragments are reassembled here from the definitions of IEEE 802.3
  // clause 99, with their CRCs computed by the reference CRC.
  typedef struct {
    bytes_t      frame_bytes;
    bit          error;
    bit          preempt;          // came as SMD-S or SMD-C mPackets
    int unsigned fragments;
    realtime     first_byte_time;
    realtime     start_time;
    realtime     end_time;
    int unsigned gap_before;       // bytes since the previous packet
  } seen_t;

  // One packet on the wire, in order, for the interleaving checks
  typedef struct {
    byte unsigned smd;
    int unsigned  data_bytes;  // mData without CRC
    realtime      start_time;
  } packet_log_t;

  seen_t       tx_seen                                                [$];
  packet_log_t wire_log                                               [$];
  bytes_t      tx_collect;
  realtime     tx_collect_time                                        [$];
  bit          tx_collecting = 0;
  bit          tx_error_seen = 0;
  realtime     tx_start_time;
  int unsigned tx_idle_bytes = 0;
  bit          tx_ignore_partial = 0;
  int unsigned remote_fault_sets = 0;
  int unsigned verify_seen = 0;
  int unsigned respond_seen = 0;
  realtime     verify_times                                           [$];

  // Reassembly state of the link partner model
  bit          assembling = 0;
  seen_t       assembly;
  int          frame_number = -1;  // n of the last SMD-S
  int unsigned next_fragment = 0;
  int unsigned most_fragments = 0;
  int unsigned min_fragment_data = 60;  // from the addFragSize in use

  function automatic int smd_start_index(byte unsigned value);
    byte unsigned codes[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
    foreach (codes[index]) if (codes[index] == value) return index;
    return -1;
  endfunction

  function automatic int smd_continue_index(byte unsigned value);
    byte unsigned codes[4] = '{8'h61, 8'h52, 8'h9E, 8'h2A};
    foreach (codes[index]) if (codes[index] == value) return index;
    return -1;
  endfunction

  // mCRC: the FCS of the bytes so far with its first two octets complemented
  function automatic bytes_t with_mcrc(bytes_t data);
    bytes_t result;
    result = with_fcs(data);
    result[data.size()] ^= 8'hFF;
    result[data.size()+1] ^= 8'hFF;
    return result;
  endfunction

  // Data part of a packet, CRC removed
  function automatic bytes_t strip_crc(bytes_t payload);
    bytes_t result;
    for (int index = 0; index + 4 < payload.size(); index++) result.push_back(payload[index]);
    return result;
  endfunction

  function automatic bit crc_matches(bytes_t data, bytes_t payload, bit masked);
    bytes_t want;
    want = masked ? with_mcrc(data) : with_fcs(data);
    for (int index = 0; index < 4; index++) begin
      if (payload.size() < 4 || want[data.size()+index] != payload[payload.size()-4+index])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic push_seen(seen_t item);
    item.gap_before = tx_idle_bytes;
    tx_seen.push_back(item);
  endtask

  // Decode one collected packet
  task automatic finish_packet(realtime end_time);
    int unsigned  preamble;
    int unsigned  want_preamble;
    int unsigned  position;
    byte unsigned smd;
    int           start_index;
    int           continue_index;
    int           count_index;
    bytes_t       payload;
    bytes_t       data;
    realtime      data_time;

    tx_collecting = 0;
    preamble = 0;
    while (preamble < tx_collect.size() && tx_collect[preamble] == 8'h55) preamble++;
    if (preamble >= tx_collect.size()) begin
      if (!tx_error_seen) fail("packet without a delimiter");
      tx_idle_bytes = 0;
      return;
    end
    smd = tx_collect[preamble];
    position = preamble + 1;
    start_index = smd_start_index(smd);
    continue_index = smd_continue_index(smd);
    count_index = -1;
    if (continue_index >= 0 && position < tx_collect.size()) begin
      count_index = smd_start_index(tx_collect[position]);
      position++;
    end
    want_preamble = (XGMII ? 6 : 7) - ((continue_index >= 0) ? 1 : 0);
    if (preamble != want_preamble)
      fail($sformatf("preamble of %0d bytes before SMD %h", preamble, smd));
    data_time = (position < tx_collect_time.size()) ? tx_collect_time[position] : end_time;
    for (int index = position; index < tx_collect.size(); index++)
      payload.push_back(tx_collect[index]);
    data = strip_crc(payload);
    wire_log.push_back('{smd: smd, data_bytes: data.size(), start_time: tx_start_time});

    if (tx_error_seen) begin
      // An aborted packet ends any assembly. An aborted SMD-S still uses up
      // its frame number.
      seen_t item;
      if (start_index >= 0) begin
        if (frame_number >= 0 && start_index != (frame_number + 1) % 4)
          fail($sformatf("SMD-S%0d after SMD-S%0d", start_index, frame_number));
        frame_number = start_index;
      end
      item = '{
          frame_bytes: payload,
          error: 1,
          preempt: (start_index >= 0 || continue_index >= 0),
          fragments: 1,
          first_byte_time: data_time,
          start_time: tx_start_time,
          end_time: end_time,
          gap_before: 0
      };
      if (assembling && continue_index >= 0) begin
        item.start_time = assembly.start_time;
        item.first_byte_time = assembly.first_byte_time;
      end
      assembling = 0;
      push_seen(item);
    end else if (smd == 8'hD5) begin
      seen_t item;
      item = '{
          frame_bytes: payload,
          error: 0,
          preempt: 0,
          fragments: 1,
          first_byte_time: data_time,
          start_time: tx_start_time,
          end_time: end_time,
          gap_before: 0
      };
      push_seen(item);
    end else if (smd == 8'h07 || smd == 8'h19) begin
      bytes_t zeros;
      repeat (60) zeros.push_back(8'h00);
      if (payload != with_mcrc(zeros))
        fail($sformatf("verify or respond mPacket %h malformed", smd));
      if (smd == 8'h07) begin
        verify_seen++;
        verify_times.push_back(tx_start_time);
      end else begin
        respond_seen++;
      end
    end else if (start_index >= 0) begin
      if (assembling) fail("SMD-S before the final fragment of the previous frame");
      if (frame_number >= 0 && start_index != (frame_number + 1) % 4)
        fail($sformatf("SMD-S%0d after SMD-S%0d", start_index, frame_number));
      frame_number = start_index;
      assembly = '{
          frame_bytes: data,
          error: 0,
          preempt: 1,
          fragments: 1,
          first_byte_time: data_time,
          start_time: tx_start_time,
          end_time: end_time,
          gap_before: tx_idle_bytes
      };
      if (crc_matches(data, payload, 0)) begin
        assembly.frame_bytes = payload;
        tx_seen.push_back(assembly);
      end else if (crc_matches(data, payload, 1)) begin
        assembling = 1;
        next_fragment = 0;
        if (data.size() < min_fragment_data)
          fail($sformatf("first fragment of %0d data bytes", data.size()));
      end else begin
        fail("SMD-S mPacket with neither FCS nor mCRC");
      end
    end else if (continue_index >= 0) begin
      if (!assembling) fail("SMD-C without an assembly");
      else if (continue_index != frame_number) fail("SMD-C of another frame");
      else if (count_index != next_fragment % 4)
        fail($sformatf("fragment count %0d, expected %0d", count_index, next_fragment % 4));
      else begin
        bytes_t whole;
        whole = assembly.frame_bytes;
        foreach (data[index]) whole.push_back(data[index]);
        assembly.frame_bytes = whole;
        assembly.fragments++;
        assembly.end_time = end_time;
        next_fragment++;
        if (crc_matches(whole, payload, 0)) begin
          if (data.size() + 4 < 64)
            fail($sformatf("final fragment of %0d data bytes", data.size()));
          assembly.frame_bytes = with_fcs(whole);
          if (assembly.fragments > most_fragments) most_fragments = assembly.fragments;
          assembling = 0;
          tx_seen.push_back(assembly);
        end else if (crc_matches(whole, payload, 1)) begin
          if (data.size() < min_fragment_data)
            fail($sformatf("continuation fragment of %0d data bytes", data.size()));
        end else begin
          fail("SMD-C mPacket with neither FCS nor mCRC");
          assembling = 0;
        end
      end
    end else begin
      fail($sformatf("unknown SMD %h", smd));
    end
    tx_idle_bytes = 0;
  endtask

  task automatic collect_byte(byte unsigned value);
    tx_collect.push_back(value);
    tx_collect_time.push_back($realtime - LINE_PERIOD);
  endtask

  task automatic start_packet();
    if (tx_idle_bytes < (XGMII ? 9 : 12))
      fail($sformatf("gap of %0d bytes before a packet", tx_idle_bytes));
    tx_collecting = 1;
    tx_collect.delete();
    tx_collect_time.delete();
    tx_error_seen = 0;
    tx_start_time = $realtime - LINE_PERIOD;
  endtask

  // Data lanes 1..3 of a remote fault ordered set
  function automatic bit fault_lanes_ok(int lane, byte unsigned value);
    return (lane % 4 == 3) ? (value == 8'h02) : (value == 8'h00);
  endfunction

  always @(posedge tx_clk) begin
    if (!tx_rst_n) begin
      // The frame count restarts from SMD-S0 after a tx reset
      tx_collecting = 0;
      assembling = 0;
      frame_number = 3;
    end else if (!XGMII) begin
      if (gmii_tx_en) begin
        if (!tx_collecting) start_packet();
        if (gmii_tx_er) tx_error_seen = 1;
        collect_byte(gmii_txd);
      end else begin
        if (gmii_tx_er) fail("tx_er outside a frame");
        if (tx_collecting) finish_packet($realtime - LINE_PERIOD);
        tx_idle_bytes++;
      end
    end else begin
      for (int lane = 0; lane < 8; lane++) begin
        byte unsigned value;
        bit control;
        value   = xgmii_txd[8*lane+:8];
        control = xgmii_txc[lane];
        if (!tx_collecting) begin
          if (control && value == 8'hFB) begin
            if (lane != 0 && lane != 4) fail("start not on lane 0 or 4");
            start_packet();
          end else if (control && value == 8'h9C && lane % 4 == 0) begin
            remote_fault_sets++;
            tx_idle_bytes++;
          end else begin
            if (!(control && value == 8'h07) && !(lane % 4 != 0 && !control && fault_lanes_ok(
                    lane, value
                ))) begin
              fail("unexpected character between frames");
            end
            tx_idle_bytes++;
          end
        end else if (control && value == 8'hFE) begin
          tx_error_seen = 1;
        end else if (control && value == 8'hFD) begin
          finish_packet($realtime - LINE_PERIOD);
          tx_idle_bytes = 1;
        end else if (control) begin
          fail("unexpected control character in a frame");
        end else begin
          collect_byte(value);
        end
      end
    end
  end

  // Records returned to the core
  tx_record_t records[$];
  always @(posedge clk) if (txrec_valid && txrec_ready) records.push_back(txrec);

  // Compare every seen data frame with the next expected one, PAUSE frames
  // go to their own list
  bytes_t pause_seen[$];
  realtime pause_seen_time[$];
  int unsigned tx_checked = 0;

  task automatic check_tx(bit check_gap);
    while (tx_seen.size() > 0) begin
      seen_t seen;
      seen = tx_seen.pop_front();
      if (seen.frame_bytes.size() >= 14 && seen.frame_bytes[0] == 8'h01 && seen.frame_bytes[1] == 8'h80
          && seen.frame_bytes[12] == 8'h88 && seen.frame_bytes[13] == 8'h08) begin
        pause_seen.push_back(seen.frame_bytes);
        pause_seen_time.push_back(seen.start_time);
        if (!fcs_ok(seen.frame_bytes)) fail("PAUSE frame with a bad FCS");
        continue;
      end
      if (tx_ignore_partial) begin
        tx_ignore_partial = 0;
        continue;
      end
      if (tx_expected.size() == 0) begin
        fail("frame transmitted that was not expected");
        continue;
      end
      begin
        tx_expect_t want;
        int         pick;
        // Lanes complete in any order against each other, each in its own
        // order. Frames of either lane go out with the SFD while preemption
        // is off, so those are matched by content.
        pick = -1;
        foreach (tx_expected[index]) begin
          if (pick < 0 && (seen.preempt ? tx_expected[index].preempt
                                        : tx_expected[index].frame_bytes == seen.frame_bytes))
            pick = index;
        end
        if (pick < 0) pick = 0;
        want = tx_expected[pick];
        tx_expected.delete(pick);
        tx_checked++;
        if (seen.error) fail("transmitted frame carries an error");
        if (seen.frame_bytes != want.frame_bytes) begin
          fail($sformatf(
               "transmitted frame differs: %0d bytes, expected %0d",
               seen.frame_bytes.size(),
               want.frame_bytes.size()
               ));
        end
        if (!fcs_ok(seen.frame_bytes)) fail("transmitted FCS is wrong");
        if (check_gap && tx_checked > 1) begin
          if (!XGMII && seen.gap_before < 12) fail($sformatf("gap of %0d bytes", seen.gap_before));
          if (XGMII && (seen.gap_before < 9 || seen.gap_before > 15)) begin
            fail($sformatf("gap of %0d bytes", seen.gap_before));
          end
        end
        // The record crosses to the core a few cycles after the frame ends
        for (int wait_cycles = 0; wait_cycles < 40 && records.size() == 0; wait_cycles++) begin
          @(posedge clk);
        end
        if (records.size() == 0) fail("no tx record for a transmitted copy");
        else begin
          tx_record_t record;
          record = records.pop_front();
          if (!record.sent || record.preempt != want.preempt) fail("tx record fields wrong");
          if (ts_ns(
                  record.egress_ts
              ) < seen.first_byte_time / 1ns - LINE_PERIOD / 1ns || ts_ns(
                  record.egress_ts
              ) > seen.first_byte_time / 1ns + LINE_PERIOD / 1ns) begin
            fail($sformatf(
                 "egress timestamp %0.1f ns, wire %0.1f ns",
                 ts_ns(
                     record.egress_ts
                 ),
                 seen.first_byte_time / 1ns
                 ));
          end
        end
        want_tx_frames++;
        want_tx_octets += seen.frame_bytes.size();
      end
    end
  endtask

  task automatic wait_tx_done();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 400) begin
      @(posedge tx_clk);
      if (tx_queue[0].size() == 0 && tx_queue[1].size() == 0 && !tx_collecting) quiet++;
      else quiet = 0;
    end
    repeat (20) @(posedge clk);
    check_tx(1'b0);
    if (tx_expected.size() != 0) fail($sformatf("%0d tx frames never sent", tx_expected.size()));
    tx_expected.delete();
  endtask

  // COUNTER CHECK
  task automatic check_counters(input string where);
    logic [31:0] low;
    repeat (100) @(posedge clk);
    reg_expect(REG_RX_FRAMES, want_rx_frames, {where, " rx frames"});
    reg_access(1'b0, REG_RX_OCTETS, '0, low);
    if (low != want_rx_octets[31:0])
      fail($sformatf("%s rx octets %0d, expected %0d", where, low, want_rx_octets));
    reg_expect(REG_RX_OCTETS + 16'h4, want_rx_octets[63:32], {where, " rx octets high"});
    reg_expect(REG_RX_FCS, want_rx_fcs, {where, " rx FCS errors"});
    reg_expect(REG_RX_SYMBOL, want_rx_symbol, {where, " rx symbol errors"});
    reg_expect(REG_RX_RUNT, want_rx_runt, {where, " rx runts"});
    reg_expect(REG_RX_OVERSIZE, want_rx_oversize, {where, " rx oversize"});
    reg_expect(REG_RX_ALIGN, want_rx_align, {where, " rx alignment"});
    reg_expect(REG_RX_PAUSE, want_rx_pause, {where, " rx pause"});
    reg_expect(REG_RX_NOT_READY, want_rx_not_ready, {where, " rx not ready"});
    reg_expect(REG_RX_OVERFLOW, want_rx_overflow, {where, " rx overflow"});
    reg_expect(REG_TX_FRAMES, want_tx_frames + want_tx_pause, {where, " tx frames"});
    reg_access(1'b0, REG_TX_OCTETS, '0, low);
    if (low != want_tx_octets[31:0])
      fail($sformatf("%s tx octets %0d, expected %0d", where, low, want_tx_octets));
    reg_expect(REG_TX_PAUSE, want_tx_pause, {where, " tx pause"});
    reg_expect(REG_TX_UNDERRUN, want_tx_underrun, {where, " tx underruns"});
  endtask

  // A core reset clears every counter
  function automatic void clear_counts();
    want_rx_frames = 0;
    want_rx_octets = 0;
    want_rx_fcs = 0;
    want_rx_symbol = 0;
    want_rx_runt = 0;
    want_rx_oversize = 0;
    want_rx_align = 0;
    want_rx_pause = 0;
    want_rx_not_ready = 0;
    want_rx_overflow = 0;
    want_tx_frames = 0;
    want_tx_octets = 0;
    want_tx_pause = 0;
    want_tx_underrun = 0;
  endfunction

  // SCENARIOS
  tx_edit_t keep_edit;

  task automatic reset_all();
    #0.5ns;
    rst_n = 1'b0;
    rx_rst_n = 1'b0;
    tx_rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(posedge rx_clk) rx_rst_n <= 1'b1;
    @(posedge tx_clk) tx_rst_n <= 1'b1;
    @(posedge clk) rst_n <= 1'b1;
  endtask

  localparam logic [15:0] READ_ONLY_WORDS[5] = '{16'h01C, 16'h100, 16'h104, 16'h110, 16'h180};

  task automatic scenario_registers();
    // Access in the first cycle after reset, then the reset values
    reg_expect(16'h000, 32'h0, "control reset value");
    reg_expect(16'h004, 32'd1522, "max length reset value");
    reg_expect(16'h008, 32'hFFFF, "quanta reset value");
    reg_expect(16'h00C, 32'h1FFF, "xoff threshold reset value");
    reg_expect(16'h010, 32'h0, "xon threshold reset value");
    reg_write(16'h014, SOURCE_MAC[31:0]);
    reg_write(16'h018, 32'(SOURCE_MAC[47:32]));
    reg_expect(16'h014, SOURCE_MAC[31:0], "source address low");
    reg_expect(16'h018, 32'(SOURCE_MAC[47:32]), "source address high");
    begin
      logic [31:0] value;
      req.valid <= 1'b0;
      @(posedge clk);
      req.valid <= 1'b1;
      req.write <= 1'b0;
      req.addr  <= 16'h040;
      do @(posedge clk); while (!rsp.ready);
      if (!rsp.error) fail("unmapped port register answered without error");
      req.valid <= 1'b0;
      value = rsp.rdata;
    end

    // Writes to read-only words are refused and change nothing
    foreach (READ_ONLY_WORDS[i]) begin
      logic [31:0] old_value;
      bit refused;
      reg_access(1'b0, READ_ONLY_WORDS[i], '0, old_value);
      write_refused(READ_ONLY_WORDS[i], 32'hFFFF_FFFF, refused);
      if (!refused)
        fail($sformatf("write to read-only register %h answered without error", READ_ONLY_WORDS[i]
             ));
      // STATUS follows the port, so only the counters are compared
      if (READ_ONLY_WORDS[i] != 16'h01C)
        reg_expect(READ_ONLY_WORDS[i], old_value, "read-only register after a refused write");
    end
    begin
      bit refused;
      write_refused(16'h1004, 32'd64, refused);
      if (!refused) fail("write outside the region answered without error");
      reg_expect(16'h004, 32'd1522, "max length after a refused write");
    end
  endtask

  // A write that must end with an error
  task automatic write_refused(input logic [15:0] address, input logic [31:0] data,
                               output bit refused);
    req.valid <= 1'b0;
    @(posedge clk);
    req.valid <= 1'b1;
    req.write <= 1'b1;
    req.addr  <= address;
    req.wdata <= data;
    req.wstrb <= 4'hF;
    do @(posedge clk); while (!rsp.ready);
    refused = rsp.error;
    req.valid <= 1'b0;
  endtask

  task automatic scenario_rx_good();
    // Every length from 60 to 100 bytes meets every end position in a word
    for (int length = 60; length <= 100; length++) send_rx(make_frame(length, 16'h0800), SEND_GOOD);
    for (int index = 0; index < 12; index++) begin
      send_rx(make_frame($urandom_range(60, 300), 16'h0800), SEND_GOOD);
    end
    send_rx(make_frame(1518, 16'h8100), SEND_GOOD);
    send_rx(make_frame(60, 16'h0800), SEND_GOOD);
    wait_rx_drained();
  endtask

  task automatic scenario_rx_errors();
    send_rx(make_frame(200, 16'h0800), SEND_BAD_FCS);
    send_rx(make_frame(60, 16'h0800), SEND_BAD_FCS);
    send_rx(make_frame(300, 16'h0800), SEND_SYMBOL_ERROR);
    send_rx(make_frame(59, 16'h0800), SEND_RUNT);
    send_rx(make_frame(20, 16'h0800), SEND_RUNT);
    send_rx(make_frame(1600, 16'h0800), SEND_OVERSIZE);
    send_rx(make_frame(100, 16'h0800), SEND_ALIGN);
    queue_gap(12);
    send_rx(make_frame(100, 16'h0800), SEND_GOOD);
    wait_rx_drained();
    check_counters("after rx errors");
  endtask

  task automatic scenario_rx_back_to_back();
    // Minimum frames at line rate with the minimum gap, core reading at random
    rx_random_ready = 1;
    for (int index = 0; index < 40; index++) begin
      bytes_t data;
      int     mark;
      data = make_frame(60, 16'h0800);
      queue_frame(with_fcs(data), mark);
      queue_gap(XGMII ? 5 : 12);
      rx_expected.push_back('{data: data, error: 1'b0, mark: mark});
      want_rx_frames++;
      want_rx_octets += 64;
    end
    wait_rx_drained();
    // Mixed sizes at the minimum gap
    for (int index = 0; index < 20; index++) begin
      bytes_t data;
      int     mark;
      data = make_frame($urandom_range(60, 1518), 16'h0800);
      queue_frame(with_fcs(data), mark);
      queue_gap(XGMII ? 5 : 12);
      rx_expected.push_back('{data: data, error: 1'b0, mark: mark});
      want_rx_frames++;
      want_rx_octets += data.size() + 4;
    end
    wait_rx_drained();
    rx_random_ready = 0;
  endtask

  task automatic scenario_xgmii_lanes();
    // Start on lane 4, and every terminate lane from both start lanes
    for (int start4 = 0; start4 < 2; start4++) begin
      for (int extra = 0; extra < 8; extra++) begin
        send_rx(make_frame(60 + extra, 16'h0800), SEND_GOOD, bit'(start4));
      end
    end
    wait_rx_drained();
  endtask

  // The replica's offset from the master is common to frames sent close
  // together, so lane 4 starts must show the same mean error as lane 0 starts.
  task automatic scenario_lane4_stamp();
    int  marks [2][$];
    real mean  [2];
    for (int pair = 0; pair < 64; pair++) begin
      for (int start4 = 0; start4 < 2; start4++) begin
        marks[start4].push_back(next_mark);
        send_rx(make_frame(64 + 8 * (pair % 4), 16'h0800), SEND_GOOD, bit'(start4));
      end
    end
    wait_rx_drained();
    for (int start4 = 0; start4 < 2; start4++) begin
      mean[start4] = 0.0;
      foreach (marks[start4][index]) begin
        if (!rx_stamp_error.exists(marks[start4][index])) fail("lane stamp frame not checked");
        else mean[start4] += rx_stamp_error[marks[start4][index]] / marks[start4].size();
      end
    end
    $display("%s: mean stamp error %0.2f ns from lane 0, %0.2f ns from lane 4", NAME, mean[0],
             mean[1]);
    if (mean[1] - mean[0] > 1.6 || mean[1] - mean[0] < -1.6)
      fail($sformatf("lane 4 stamps %0.2f ns off lane 0 stamps", mean[1] - mean[0]));
  endtask

  task automatic scenario_tx_basic();
    keep_edit = '0;
    for (int index = 0; index < 10; index++)
      send_tx(make_frame($urandom_range(60, 400), 16'h0800), keep_edit);
    send_tx(make_frame(1518, 16'h0800), keep_edit);
    send_tx(make_frame(100, 16'h0800), keep_edit, 1'b1);
    wait_tx_done();
  endtask

  // Frames of the given sizes back to back; the starts must be spaced by
  // the line rate with the 12-byte average gap, within one column
  task automatic tx_run(int unsigned sizes[$]);
    realtime span;
    real     line_cycles;
    keep_edit   = '0;
    tx_checked  = 0;
    line_cycles = 0.0;
    foreach (sizes[index]) begin
      send_tx(make_frame(sizes[index], 16'h0800), keep_edit);
      if (index < sizes.size() - 1)
        line_cycles += real'(8 + sizes[index] + 4 + 12) / BYTES_PER_CYCLE;
    end
    while (tx_seen.size() < sizes.size()) @(posedge tx_clk);
    span = tx_seen[sizes.size()-1].start_time - tx_seen[0].start_time;
    if (span / LINE_PERIOD > line_cycles + 1.0 || span / LINE_PERIOD < line_cycles - 1.0) begin
      fail($sformatf(
           "back-to-back frames took %0.1f line cycles, line rate is %0.1f",
           span / LINE_PERIOD,
           line_cycles
           ));
    end
    check_tx(1'b1);
    if (tx_expected.size() != 0) fail("back-to-back frames missing");
  endtask

  task automatic scenario_tx_back_to_back();
    int unsigned sizes[$];
    repeat (40) sizes.push_back(60);
    tx_run(sizes);
    sizes.delete();
    repeat (40) sizes.push_back($urandom_range(60, 75));
    tx_run(sizes);
    sizes.delete();
    repeat (12) sizes.push_back($urandom_range(60, 1518));
    tx_run(sizes);
  endtask

  // WORD AFTER THE LAST RAM READ
  // A lane's next word is written in the cycle after the core-side FIFO has
  // read the lane's last queued word, while that word is still in the RAM's
  // read register. It must leave behind that word. This is done on each lane
  // for a word in the middle of a copy and for the first word of the next.
  task automatic wait_last_ram_read(int unsigned lane);
    for (int cycle = 0; cycle < 20000; cycle++) begin
      @(negedge clk);
      if (dut.u_tx_lanes.ram_read && dut.u_tx_lanes.ram_read_lane == 1'(lane) &&
          !dut.u_tx_lanes.to_ram[lane] &&
          dut.u_tx_lanes.write_ptr_q[lane] == dut.u_tx_lanes.read_ptr_q[lane] + 1'b1)
        return;
    end
    fail("last read: the core-side FIFO never read its last word");
  endtask

  task automatic scenario_tx_last_read();
    int unsigned hits;
    hits = 0;
    keep_edit = '0;
    for (int lane = 0; lane < 2; lane++) begin
      for (int boundary = 0; boundary < 2; boundary++) begin
        send_tx(make_frame(1000, 16'h0800), keep_edit, 1'(lane));
        if (boundary) begin
          while (tx_queue[lane].size() > 0) @(negedge clk);
        end else begin
          while (tx_queue[lane].size() > 12) @(negedge clk);
          tx_feed_enable = 0;
        end
        wait_last_ram_read(lane);
        if (boundary) send_tx(make_frame(200, 16'h0800), keep_edit, 1'(lane));
        tx_feed_enable = 1;
        @(negedge clk);
        if (tx_valid[lane] && tx_ready[lane] && dut.u_tx_lanes.in_flight[lane]) hits++;
        wait_tx_done();
      end
    end
    if (hits != 4)
      fail($sformatf("last read: %0d of 4 words written in the cycle after the read", hits));
  endtask

  task automatic scenario_rx_overflow();
    int unsigned sent;
    logic [31:0] overflow;
    sent = 6;
    rx_loose = 1;
    rx_hold = 1;
    rx_loose_good.delete();
    rx_loose_errors = 0;
    for (int index = 0; index < sent; index++) begin
      bytes_t data;
      int     mark;
      data = make_frame(300, 16'h0800);
      queue_frame(with_fcs(data), mark);
      queue_gap(12);
      want_rx_frames++;
      want_rx_octets += 304;
    end
    wait_rx_sent();
    repeat (20) @(posedge clk);
    rx_hold = 0;
    repeat (200) @(posedge clk);
    // Every good frame is delivered whole or counted as a lane overflow, and
    // a cut frame is both delivered with eop_error and counted
    repeat (100) @(posedge clk);
    reg_access(1'b0, REG_RX_OVERFLOW, '0, overflow);
    if (overflow == 0) fail("no lane overflow with the core stalled");
    if (rx_loose_good.size() + overflow - want_rx_overflow != sent) begin
      fail($sformatf(
           "%0d whole and %0d overflows for %0d frames",
           rx_loose_good.size(),
           overflow - want_rx_overflow,
           sent
           ));
    end
    if (rx_loose_errors > overflow - want_rx_overflow) fail("cut frames not counted as overflow");
    foreach (rx_loose_good[index])
      if (rx_loose_good[index].size() != 300) fail("overflow left a short frame");
    want_rx_overflow = overflow;
    rx_loose = 0;
    // Traffic resumes
    send_rx(make_frame(90, 16'h0800), SEND_GOOD);
    wait_rx_drained();
  endtask

  task automatic scenario_idle_errors();
    symbol_t item;
    queue_gap(4);
    if (XGMII) begin
      while (rx_symbols.size() % 8 != 0) rx_symbols.push_back(control_symbol(IDLE_CHAR));
      rx_symbols.push_back(control_symbol(8'hFE));
      queue_gap(15);
      // A start on lane 2 is an alignment error and its frame is ignored
      while (rx_symbols.size() % 8 != 2) rx_symbols.push_back(control_symbol(IDLE_CHAR));
      rx_symbols.push_back(control_symbol(8'hFB));
      repeat (6) rx_symbols.push_back(data_symbol(8'h55));
      rx_symbols.push_back(data_symbol(8'hD5));
      repeat (70) rx_symbols.push_back(data_symbol(8'h11));
      rx_symbols.push_back(control_symbol(8'hFD));
      queue_gap(12);
      want_rx_align++;
    end else begin
      // False carrier
      item = control_symbol(8'h0E);
      item.error = 1'b1;
      rx_symbols.push_back(item);
      queue_gap(12);
    end
    want_rx_symbol++;
    send_rx(make_frame(70, 16'h0800), SEND_GOOD);
    wait_rx_drained();
    check_counters("after idle errors");
  endtask

  // Local fault from the partner: remote fault goes back and frames wait
  task automatic scenario_link_fault();
    logic [31:0] status;
    remote_fault_sets = 0;
    for (int column = 0; column < 60; column++) begin
      rx_symbols.push_back(control_symbol(8'h9C));
      rx_symbols.push_back(data_symbol(8'h00));
      rx_symbols.push_back(data_symbol(8'h00));
      rx_symbols.push_back(data_symbol(8'h01));
      repeat (4) rx_symbols.push_back(control_symbol(IDLE_CHAR));
    end
    repeat (20) @(posedge rx_clk);
    keep_edit = '0;
    send_tx(make_frame(100, 16'h0800), keep_edit);
    repeat (10) @(posedge clk);
    reg_access(1'b0, 16'h01C, '0, status);
    if (!status[1]) fail("local fault not shown in the status register");
    wait_rx_sent();
    if (tx_seen.size() != 0) fail("frame sent while a local fault was received");
    if (remote_fault_sets == 0) fail("no remote fault sent back");
    wait_tx_done();
    reg_access(1'b0, 16'h01C, '0, status);
    if (status[1]) fail("local fault still shown after it cleared");

    // Remote fault from the partner: idle goes back and frames wait
    remote_fault_sets = 0;
    for (int column = 0; column < 60; column++) begin
      rx_symbols.push_back(control_symbol(8'h9C));
      rx_symbols.push_back(data_symbol(8'h00));
      rx_symbols.push_back(data_symbol(8'h00));
      rx_symbols.push_back(data_symbol(8'h02));
      repeat (4) rx_symbols.push_back(control_symbol(IDLE_CHAR));
    end
    repeat (20) @(posedge rx_clk);
    send_tx(make_frame(100, 16'h0800), keep_edit);
    repeat (10) @(posedge clk);
    reg_access(1'b0, 16'h01C, '0, status);
    if (!status[2]) fail("remote fault not shown in the status register");
    wait_rx_sent();
    if (tx_seen.size() != 0) fail("frame sent while a remote fault was received");
    if (remote_fault_sets != 0) fail("remote fault answered with fault ordered sets");
    wait_tx_done();
  endtask

  task automatic scenario_max_length();
    // A shorter limit cuts a longer frame; the limit itself is still good
    reg_write(16'h004, 200);
    repeat (60) @(posedge clk);
    send_rx(make_frame(196, 16'h0800), SEND_GOOD);
    send_rx(make_frame(197, 16'h0800), SEND_OVERSIZE);
    wait_rx_drained();
    reg_write(16'h004, 1522);
    repeat (60) @(posedge clk);
    check_counters("after length limit");
  endtask

  // The limit register keeps at most 2,048 bytes with FCS, so a jumbo frame
  // reaches the core cut to 32 cells at most, and the next frame is good.
  task automatic scenario_jumbo();
    logic [31:0] value;
    reg_write(16'h004, 9000);
    reg_read(16'h004, value);
    if (value != 2048) fail($sformatf("MAX_LENGTH reads %0d after a write of 9000", value));
    reg_write(16'h004, 32'h0001_0100);
    reg_read(16'h004, value);
    if (value != 2048) fail($sformatf("MAX_LENGTH reads %0d after a write of 0x10100", value));
    reg_write(16'h004, 2047);
    reg_read(16'h004, value);
    if (value != 2047) fail($sformatf("MAX_LENGTH reads %0d after a write of 2047", value));
    reg_write(16'h004, 2048);
    repeat (60) @(posedge clk);
    rx_word_limit = 128;
    rx_longest_cut = 0;
    send_rx(make_frame(2044, 16'h0800), SEND_GOOD);
    send_rx(make_frame(2045, 16'h0800), SEND_OVERSIZE);
    for (int extra = 0; extra < 8; extra++) begin
      send_rx(make_frame(2046 + extra, 16'h0800), SEND_OVERSIZE);
    end
    send_rx(make_frame(8996, 16'h0800), SEND_OVERSIZE);
    send_rx(make_frame(9596, 16'h0800), SEND_OVERSIZE);
    send_rx(make_frame(100, 16'h0800), SEND_GOOD);
    wait_rx_drained();
    if (rx_longest_cut == 0) fail("no jumbo frame reached the core");
    // A lower limit cuts at the word that holds its last byte
    reg_write(16'h004, 1000);
    repeat (60) @(posedge clk);
    rx_word_limit = (1000 + 15) / 16;
    send_rx(make_frame(8996, 16'h0800), SEND_OVERSIZE);
    send_rx(make_frame(996, 16'h0800), SEND_GOOD);
    wait_rx_drained();
    rx_word_limit = 128;
    reg_write(16'h004, 1522);
    repeat (60) @(posedge clk);
    check_counters("after jumbo frames");
  endtask

  // RESET WITH THE TX PATH FULL
  // One copy is on the wire, the next sits in the tag editor, and more fill
  // the crossing, the core-side FIFO and the sideband FIFO when one side is
  // reset. The copies queued during the reset are written from the first
  // cycle of service and must leave with their own bytes and edits.
  task automatic scenario_tx_path_reset(bit core_side);
    tx_edit_t edit;
    bytes_t first_copy;
    int first_active;
    int first_taken;
    edit = '0;
    first_copy = make_frame(100, 16'h0800);
    send_tx(first_copy, edit, 0, 0);
    for (int index = 0; index < 8; index++) begin
      edit.vlan_op = VLAN_INSERT;
      edit.vid = vid_t'(100 + index);
      send_tx(make_frame(60 + 16 * index, 16'h0800), edit, 0, 0);
    end
    while (!tx_collecting) @(posedge tx_clk);
    repeat (72 / BYTES_PER_CYCLE) @(posedge tx_clk);
    @(posedge clk);
    if (dut.u_tx_lanes.count_q[0] == 0) fail("path reset: core-side FIFO empty");
    if (dut.u_tx_lanes.cross_space[0] == (XGMII ? 8 : 4)) fail("path reset: crossing empty");
    if (dut.u_tx_lanes.side_space[0] == 8) fail("path reset: sideband FIFO empty");
    if (dut.u_mac_tx.u_express_editor.header_q == 0) fail("path reset: tag editor empty");
    tx_feed_enable = 0;
    if (core_side) begin
      rst_n <= 1'b0;
      repeat (10) @(posedge clk);
      rst_n <= 1'b1;
    end else begin
      @(posedge tx_clk) tx_rst_n <= 1'b0;
      repeat (4) @(posedge tx_clk);
      tx_rst_n <= 1'b1;
    end
    for (int cycles = 0; cycles < 100 && tx_active; cycles++) @(posedge clk);
    if (tx_active) fail("path reset: tx lanes stayed in service");
    tx_queue[0].delete();
    edit.vlan_op = VLAN_INSERT;
    edit.vid = vid_t'(900);
    send_tx(make_frame(120, 16'h88B5), edit);
    edit.vlan_op = VLAN_KEEP;
    send_tx(make_frame(64, 16'h88B6), edit);
    tx_feed_enable = 1;
    first_active = -1;
    first_taken = -1;
    for (int cycle = 0; cycle < 20000 && first_taken < 0; cycle++) begin
      @(posedge clk);
      if (tx_active && first_active < 0) first_active = cycle;
      if (tx_valid[0] && tx_ready[0]) first_taken = cycle;
    end
    if (first_active < 0 || first_taken != first_active)
      fail($sformatf("path reset: first word taken in cycle %0d, service from cycle %0d",
                     first_taken, first_active));
    // The copy on the wire at a core reset ends with an error, or whole and
    // with no record when only its padding or FCS was left
    while (tx_queue[0].size() > 0) @(posedge tx_clk);
    repeat (3000 / BYTES_PER_CYCLE) @(posedge tx_clk);
    if (tx_seen.size() > 0 && (tx_seen[0].error ||
                               tx_seen[0].frame_bytes == with_fcs(pad60(first_copy))))
      void'(tx_seen.pop_front());
    wait_tx_done();
    if (records.size() != 0) fail("path reset: a record left over");
  endtask

  task automatic scenario_counter_clear();
    logic [31:0] value;
    reg_write(16'h020, 32'h1);
    for (logic [15:0] address = 16'h100; address <= 16'h128; address += 16'h4) begin
      reg_access(1'b0, address, '0, value);
      if (value != 0) fail($sformatf("counter %h reads %0d after a clear", address, value));
    end
    for (logic [15:0] address = 16'h180; address <= 16'h190; address += 16'h4) begin
      reg_access(1'b0, address, '0, value);
      if (value != 0) fail($sformatf("counter %h reads %0d after a clear", address, value));
    end
  endtask

  task automatic scenario_tag_edits();
    bytes_t bases[3];
    bases[0] = make_frame(80, 16'h0800);
    bases[1] = insert_bytes(make_frame(80, 16'h0800), 12, '{8'h81, 8'h00, 8'h20, 8'h05});
    bases[2] = insert_bytes(
        insert_bytes(
            make_frame(80, 16'h0800), 12, '{8'hF1, 8'hC1, 8'h00, 8'h00, 8'h12, 8'h34}
        ),
        12,
        '{8'h88, 8'hA8, 8'h40, 8'h07}
    );
    for (int base = 0; base < 3; base++) begin
      for (int vlan = 0; vlan < 4; vlan++) begin
        for (int rtag = 0; rtag < 3; rtag++) begin
          tx_edit_t edit;
          edit = '0;
          edit.vlan_op = vlan_op_e'(vlan);
          edit.rtag_op = rtag_op_e'(rtag);
          edit.vid = 12'($urandom);
          edit.pcp = 3'($urandom);
          edit.dei = 1'($urandom);
          edit.rtag_seq = 16'($urandom);
          send_tx(bases[base], edit);
        end
      end
    end
    // A 60-byte frame that loses its tag is padded again
    begin
      tx_edit_t edit;
      edit = '0;
      edit.vlan_op = VLAN_STRIP;
      send_tx(insert_bytes(make_frame(56, 16'h0800), 12, '{8'h81, 8'h00, 8'h00, 8'h09}), edit);
    end
    wait_tx_done();
  endtask

  task automatic scenario_pause_rx();
    realtime pause_end;
    realtime first_after;
    realtime frame_end;
    bytes_t pause_bytes;
    int pause_mark;
    int unsigned quanta;
    quanta = XGMII ? 400 : 60;
    reg_write(16'h000, 32'h1);
    repeat (40) @(posedge clk);
    pause_bytes = pause_frame(48'h02_AA_BB_CC_DD_EE, 16'(quanta));
    pause_mark  = next_mark;
    send_rx(pause_bytes, SEND_PAUSE);
    wait_rx_sent();
    pause_end = $realtime;
    keep_edit = '0;
    for (int index = 0; index < 3; index++) send_tx(make_frame(100, 16'h0800), keep_edit);
    while (tx_seen.size() < 3) @(posedge tx_clk);
    first_after = tx_seen[0].start_time;
    // The pause counts from the end of the PAUSE frame, plus the crossing
    frame_end = mark_time[pause_mark] + (with_fcs(pause_bytes).size() - 1) * LINE_PERIOD /
        BYTES_PER_CYCLE;
    if (first_after - frame_end < quanta * 512 * 1ns / (XGMII ? 10 : 1)) begin
      fail($sformatf(
           "transmit resumed %0.1f ns after the end of the PAUSE, pause time is %0.1f ns",
           (first_after - frame_end) / 1ns,
           quanta * 512.0 / (XGMII ? 10 : 1)
           ));
    end
    if (first_after - pause_end > quanta * 512 * 1ns / (XGMII ? 10 : 1) + 400ns) begin
      fail($sformatf("transmit resumed only %0.1f ns after PAUSE", (first_after - pause_end) / 1ns
           ));
    end
    check_tx(1'b0);

    // XON releases a pause at once
    send_rx(pause_frame(48'h02_AA_BB_CC_DD_EE, 16'hFFFF), SEND_PAUSE);
    wait_rx_sent();
    send_tx(make_frame(100, 16'h0800), keep_edit);
    repeat (500) @(posedge tx_clk);
    if (tx_seen.size() != 0) fail("frame sent during a long pause");
    send_rx(pause_frame(48'h02_AA_BB_CC_DD_EE, 16'h0000), SEND_PAUSE);
    wait_tx_done();
    reg_write(16'h000, 32'h0);
  endtask

  // The PAUSE ends while one copy is on the wire and the first words of the
  // next copy already sit in the tag editor, which must still hold back.
  task automatic scenario_pause_editor();
    realtime pause_end;
    realtime pause_time;
    realtime frame_end;
    bytes_t pause_bytes;
    int pause_mark;
    int unsigned quanta;
    quanta = XGMII ? 400 : 60;
    pause_time = quanta * 512 * 1ns / (XGMII ? 10 : 1);
    reg_write(16'h000, 32'h1);
    repeat (40) @(posedge clk);
    keep_edit = '0;
    send_tx(make_frame(1500, 16'h0800), keep_edit);
    send_tx(make_frame(100, 16'h0800), keep_edit);
    while (!tx_collecting) @(posedge tx_clk);
    // The PAUSE frame and its preamble take 72 bytes on the wire. It ends
    // just past the reaction time before the end of the first copy, by which
    // time the editor holds the next copy's first two words.
    #((1512 - 72) * 8 * 1ns / (XGMII ? 10 : 1) - (XGMII ? 80ns : 300ns));
    pause_bytes = pause_frame(48'h02_AA_BB_CC_DD_EE, 16'(quanta));
    pause_mark  = next_mark;
    send_rx(pause_bytes, SEND_PAUSE);
    wait_rx_sent();
    pause_end = $realtime;
    if (tx_seen.size() != 0) fail("first copy ended before the PAUSE was received");
    while (tx_seen.size() < 2) @(posedge tx_clk);
    // The PAUSE time starts up to ten line cycles after the wire time of the
    // last FCS byte, and no earlier
    frame_end = mark_time[pause_mark] + (with_fcs(pause_bytes).size() - 1) * LINE_PERIOD /
        BYTES_PER_CYCLE;
    if (tx_seen[1].start_time - frame_end < pause_time) begin
      fail($sformatf(
           "held copy started %0.1f ns after the end of the PAUSE, pause time is %0.1f ns",
           (tx_seen[1].start_time - frame_end) / 1ns,
           pause_time / 1ns
           ));
    end
    if (tx_seen[1].start_time - pause_end > pause_time + 400ns) begin
      fail($sformatf("copy held in the editor started only %0.1f ns after PAUSE",
                     (tx_seen[1].start_time - pause_end) / 1ns));
    end
    wait_tx_done();
    reg_write(16'h000, 32'h0);
  endtask

  task automatic scenario_pause_tx();
    int unsigned quanta;
    realtime first_time;
    quanta = 40;
    reg_write(16'h008, quanta);
    reg_write(16'h00C, 100);
    reg_write(16'h010, 50);
    reg_write(16'h000, 32'h2);
    pause_seen.delete();
    pause_seen_time.delete();
    buffer_use = 99;
    repeat (200) @(posedge tx_clk);
    check_tx(1'b0);
    if (pause_seen.size() != 0) fail("PAUSE sent below the XOFF threshold");
    buffer_use = 120;
    // Hold the level for about two refresh periods
    repeat (quanta * 512 / (XGMII ? 64 : 8) + 200) @(posedge tx_clk);
    check_tx(1'b0);
    if (pause_seen.size() < 2)
      fail($sformatf("%0d XOFF frames while congested, expected 2 or more", pause_seen.size()));
    else begin
      if (pause_seen[0] != with_fcs(pause_frame(SOURCE_MAC, 16'(quanta))))
        fail("XOFF frame content wrong");
      if (pause_seen_time[1] - pause_seen_time[0] < (quanta / 2) * 512 * 1ns / (XGMII ? 10 : 1) - 100ns
          || pause_seen_time[1] - pause_seen_time[0] > (quanta / 2) * 512 * 1ns / (XGMII ? 10 : 1) + 400ns) begin
        fail($sformatf(
             "XOFF refreshed after %0.1f ns", (pause_seen_time[1] - pause_seen_time[0]) / 1ns));
      end
    end
    want_tx_pause += pause_seen.size();
    pause_seen.delete();
    buffer_use = 60;
    repeat (100) @(posedge tx_clk);
    check_tx(1'b0);
    if (pause_seen.size() != 0) fail("PAUSE sent above the XON threshold");
    buffer_use = 50;
    repeat (200) @(posedge tx_clk);
    check_tx(1'b0);
    if (pause_seen.size() != 1) fail($sformatf("%0d XON frames, expected 1", pause_seen.size()));
    else if (pause_seen[0] != with_fcs(pause_frame(SOURCE_MAC, 16'h0)))
      fail("XON frame content wrong");
    want_tx_pause += pause_seen.size();
    want_tx_octets += 64 * want_tx_pause;
    pause_seen.delete();
    reg_write(16'h000, 32'h0);
    buffer_use = 0;
  endtask

  task automatic scenario_not_ready();
    core_ready = 1'b0;
    repeat (20) @(posedge clk);
    for (int index = 0; index < 3; index++) begin
      send_rx(make_frame(120, 16'h0800), SEND_NOT_READY);
    end
    wait_rx_sent();
    core_ready = 1'b1;
    repeat (20) @(posedge clk);
    send_rx(make_frame(120, 16'h0800), SEND_GOOD);
    wait_rx_drained();
    check_counters("after core not ready");
  endtask

  // An rx reset of four rx cycles, with the flush pulses counted over the
  // core cycles of the window
  task automatic pulse_rx_reset(input int unsigned window, output int unsigned flushes);
    flushes = 0;
    fork
      begin
        rx_rst_n <= 1'b0;
        repeat (4) @(posedge rx_clk);
        rx_rst_n <= 1'b1;
      end
      begin
        repeat (window) begin
          @(posedge clk);
          if (rx_flush) flushes++;
        end
      end
    join
  endtask

  task automatic scenario_rx_reset();
    bytes_t data;
    int unsigned flushes;
    int mark;
    // No preamble, SFD or SMD value inside, so the tail after the reset is
    // one alignment error on GMII and ignored on XGMII
    data = make_frame(600, 16'h0800);
    foreach (data[index]) if (starts_packet(data[index])) data[index] = 8'h00;
    queue_frame(with_fcs(data), mark);
    queue_gap(12);
    // Reset the receive side in the middle of the frame
    repeat (200 / BYTES_PER_CYCLE + 40) @(posedge rx_clk);
    pulse_rx_reset(400, flushes);
    if (flushes != 1) fail($sformatf("%0d rx flush pulses after an rx reset, expected 1", flushes));
    wait_rx_sent();
    if (!XGMII) want_rx_align++;
    // Settings return to the port after the reset, then traffic resumes
    repeat (40) @(posedge clk);
    send_rx(make_frame(200, 16'h0800), SEND_GOOD);
    send_rx(make_frame(60, 16'h0800), SEND_GOOD);
    wait_rx_drained();
  endtask

  // RESETS WITH THE WHOLE RX PATH FILLED
  // Five complete frames of 7 entries each fill the output buffer (3 entries
  // with the sideband register) and the express half of the core-side RAM
  // exactly, so the first words of the next frame and its sideband entry wait
  // in the crossing FIFOs when the reset comes.
  localparam int unsigned RX_LANE_ENTRIES = 32;

  function automatic int unsigned rx_ram_count();
    logic [5:0] count;  // pointers of a 32-entry half
    count = dut.u_rx_crossing.u_core.wr_ptr_q[0] - dut.u_rx_crossing.u_core.rd_ptr_q[0];
    return int'(count);
  endfunction

  task automatic fill_rx_path(input bit expect_frames);
    bytes_t data;
    int mark;
    int unsigned sizes[5] = '{70, 70, 70, 70, 70};
    int unsigned cycles;
    rx_hold = 1;
    foreach (sizes[index]) begin
      if (expect_frames) begin
        send_rx(make_frame(sizes[index], 16'h0800), SEND_GOOD);
      end else begin
        queue_frame(with_fcs(make_frame(sizes[index], 16'h0800)), mark);
        queue_gap(12);
      end
    end
    // No preamble, SFD or SMD value inside, so the tail after an rx reset is
    // one alignment error on GMII and ignored on XGMII
    data = make_frame(600, 16'h0800);
    foreach (data[index]) if (starts_packet(data[index])) data[index] = 8'h00;
    queue_frame(with_fcs(data), mark);
    queue_gap(12);
    cycles = 0;
    while (!(rx_ram_count() == RX_LANE_ENTRIES && dut.u_rx_crossing.side_valid[0] &&
             dut.u_rx_crossing.data_valid[0]) && cycles < 20000) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles == 20000) fail("rx path never held frames in the RAM and the crossing at once");
  endtask

  task automatic scenario_rx_reset_full();
    int unsigned flushes;
    fill_rx_path(1'b1);
    flushes = 0;
    fork
      begin
        @(posedge rx_clk) rx_rst_n <= 1'b0;
        repeat (4) @(posedge rx_clk);
        rx_rst_n <= 1'b1;
        // First core cycle after the reset: a register access
        @(posedge clk);
        reg_expect(16'h004, 32'd1522, "max length in the first cycle after an rx reset");
        // The complete frames stay in the RAM through the flush handshake,
        // and the core takes them only then
        repeat (300) @(posedge clk);
        if (rx_ram_count() != RX_LANE_ENTRIES)
          fail($sformatf("%0d RAM entries left after an rx reset, expected %0d", rx_ram_count(),
                         RX_LANE_ENTRIES));
        rx_hold = 0;
      end
      begin
        repeat (1000) begin
          @(posedge clk);
          if (rx_flush) flushes++;
        end
      end
    join
    if (flushes != 1) fail($sformatf("%0d rx flush pulses after an rx reset, expected 1", flushes));
    wait_rx_sent();
    if (!XGMII) want_rx_align++;
    repeat (40) @(posedge clk);
    send_rx(make_frame(200, 16'h0800), SEND_GOOD);
    send_rx(make_frame(60, 16'h0800), SEND_GOOD);
    wait_rx_drained();
    check_counters("after an rx reset with the rx path full");
  endtask

  // RX RESET SWEEP
  // Both crossing FIFOs of a lane take the same rx reset through identical
  // synchronizers, so in simulation they leave and rejoin service in the
  // same core cycle. The sweep cannot skew them by a cycle.
  longint unsigned core_cycle = 0;
  int unsigned     cross_sofs = 0;  // sof words into the express crossing
  int unsigned     cross_eofs = 0;
  longint unsigned cross_sof_cycle;
  longint unsigned cross_eof_cycle;
  int unsigned     ram_sofs = 0;  // sof words into the express half of the RAM
  int unsigned     lost_frames = 0;  // ended frames that the port reports lost
  int unsigned     ram_eofs = 0;
  longint unsigned data_flush_cycle;

  always @(posedge clk) begin
    core_cycle <= core_cycle + 1;
    if (rx_lost != 0 && !rx_flush) fail("rx lost count outside a flush pulse");
    lost_frames += int'(rx_lost);
    if (dut.u_rx_crossing.u_core.write_grant[0] && !dut.u_rx_crossing.u_core.write_side[0]) begin
      if (dut.u_rx_crossing.data_word[0].sof) ram_sofs++;
      if (dut.u_rx_crossing.data_word[0].eof) ram_eofs++;
    end
    if (dut.u_rx_crossing.data_flush[0]) data_flush_cycle = core_cycle;
  end

  always @(posedge rx_clk) begin
    if (dut.u_rx_crossing.lane_valid_i[0] && dut.u_rx_crossing.lane_ready_o[0]) begin
      if (dut.u_rx_crossing.lane_word_i[0].sof) begin
        cross_sofs++;
        cross_sof_cycle = core_cycle;
      end
      if (dut.u_rx_crossing.lane_word_i[0].eof) begin
        cross_eofs++;
        cross_eof_cycle = core_cycle;
      end
    end
  end

  // A GMII carrier whose first byte is one of these is taken as a packet
  function automatic bit starts_packet(byte unsigned value);
    byte unsigned codes[12] = '{8'h55, 8'hD5, 8'hE6, 8'h4C, 8'h7F, 8'hB3, 8'h61, 8'h52, 8'h9E, 8'h2A,
                                8'h07, 8'h19};
    foreach (codes[index]) if (value == codes[index]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bytes_t no_preamble_frame(int unsigned length);
    bytes_t data;
    data = make_frame(length, 16'h0800);
    foreach (data[index]) if (starts_packet(data[index])) data[index] = 8'h00;
    return data;
  endfunction

  // Frames whose eof word reached the RAM are complete and must arrive in
  // order, and the two frames sent after the flush must carry their own
  // lengths and timestamps.
  task automatic sweep_check(input string where, input bytes_t sent[2], input int unsigned flushes,
                             input int unsigned complete, input int unsigned ended,
                             input int unsigned lost);
    int unsigned next;
    if (flushes != 1) fail($sformatf("%s: %0d rx flush pulses, expected 1", where, flushes));
    if (rx_loose_good.size() + lost != ended)
      fail($sformatf("%s: %0d frames delivered and %0d counted lost of %0d ended", where,
                     rx_loose_good.size(), lost, ended));
    if (rx_loose_errors != 0)
      fail($sformatf("%s: %0d frames with an error", where, rx_loose_errors));
    if (rx_loose_good.size() != complete)
      fail(
          $sformatf(
          "%s: %0d frames delivered, %0d complete in the RAM", where, rx_loose_good.size(), complete
          ));
    next = 0;
    foreach (rx_loose_good[index]) begin
      while (next < 2 && rx_loose_good[index] != sent[next]) next++;
      if (next == 2)
        fail($sformatf("%s: frame %0d delivered differs from every frame sent", where, index));
      next++;
    end
    rx_loose = 0;
    rx_loose_good.delete();
    if (!XGMII) begin
      repeat (40) @(posedge clk);
    end
    send_rx(make_frame(100, 16'h0800), SEND_GOOD);
    send_rx(make_frame(64, 16'h0800), SEND_GOOD);
    wait_rx_drained();
  endtask

  // One frame start or end with the rx reset asserted delay core cycles
  // after the first frame's sof word entered the crossing. Without a reset
  // it returns the distance to the edge.
  task automatic sweep_edge(input bit at_end, input bit with_reset, input int unsigned delay,
                            output int unsigned distance);
    bytes_t      sent            [2];
    int          mark;
    int unsigned sofs;
    int unsigned eofs;
    int unsigned ram_eofs_before;
    int unsigned lost_before;
    int unsigned flushes;
    string       where;
    sent[0]  = make_frame(70, 16'h0800);
    sent[1]  = no_preamble_frame(300);
    rx_loose = 1;
    rx_loose_good.delete();
    rx_loose_errors = 0;
    sofs = cross_sofs;
    eofs = cross_eofs;
    ram_eofs_before = ram_eofs;
    lost_before = lost_frames;
    foreach (sent[index]) begin
      queue_frame(with_fcs(sent[index]), mark);
      queue_gap(12);
    end
    while (cross_sofs == sofs) @(posedge clk);
    distance = 0;
    if (!with_reset) begin
      while (at_end ? cross_eofs == eofs : cross_sofs == sofs + 1) begin
        @(posedge clk);
        distance++;
      end
      wait_rx_sent();
      repeat (60) @(posedge clk);
      if (rx_loose_good.size() != 2 || rx_loose_good[0] != sent[0] || rx_loose_good[1] != sent[1])
        fail("rx reset sweep: frames without a reset not delivered");
      rx_loose = 0;
      rx_loose_good.delete();
      return;
    end
    repeat (delay) @(posedge clk);
    pulse_rx_reset(400, flushes);
    wait_rx_sent();
    repeat (60) @(posedge clk);
    where = $sformatf("rx reset %0d cycles after a sof, %s", delay, at_end ? "end" : "start");
    sweep_check(where, sent, flushes, ram_eofs - ram_eofs_before, cross_eofs - eofs,
                lost_frames - lost_before);
  endtask

  // The core is held with a complete frame and the next frame's first words
  // in the RAM, the rx reset comes, and the core is let go release cycles
  // after it, so that the read of the cut frame's first entries meets the
  // flush at some release.
  task automatic sweep_stalled(input int unsigned release_delay, output int unsigned flush_delay);
    bytes_t          sent            [2];
    int              mark;
    int unsigned     sofs;
    int unsigned     ram_eofs_before;
    int unsigned     eofs;
    int unsigned     lost_before;
    int unsigned     flushes;
    longint unsigned reset_cycle;
    sent[0]  = make_frame(70, 16'h0800);
    sent[1]  = no_preamble_frame(300);
    rx_loose = 1;
    rx_loose_good.delete();
    rx_loose_errors = 0;
    rx_hold = 1;
    sofs = ram_sofs;
    ram_eofs_before = ram_eofs;
    eofs = cross_eofs;
    lost_before = lost_frames;
    foreach (sent[index]) begin
      queue_frame(with_fcs(sent[index]), mark);
      queue_gap(12);
    end
    while (ram_sofs < sofs + 2) @(posedge clk);
    reset_cycle = core_cycle;
    data_flush_cycle = 0;
    flushes = 0;
    fork
      begin
        rx_rst_n <= 1'b0;
        repeat (4) @(posedge rx_clk);
        rx_rst_n <= 1'b1;
      end
      begin
        repeat (release_delay) @(posedge clk);
        rx_hold = 0;
      end
      begin
        repeat (release_delay + 400) begin
          @(posedge clk);
          if (rx_flush) flushes++;
        end
      end
    join
    rx_hold = 0;
    flush_delay = int'(data_flush_cycle - reset_cycle);
    wait_rx_sent();
    repeat (60) @(posedge clk);
    sweep_check($sformatf("rx reset with the core let go %0d cycles after it", release_delay), sent,
                flushes, ram_eofs - ram_eofs_before, cross_eofs - eofs, lost_frames - lost_before);
  endtask

  // Five frames fill the express half with the core held, and two short
  // frames end on the wire behind them, so an rx reset flushes ended frames
  // from the crossing. Each ended frame is delivered, counted lost by the
  // port or counted as a lane overflow.
  task automatic scenario_rx_reset_lost();
    bytes_t      sent           [$];
    int          mark;
    int unsigned lost_before;
    int unsigned flushes;
    logic [31:0] overflow_before;
    logic [31:0] overflow;
    reg_access(1'b0, REG_RX_OVERFLOW, '0, overflow_before);
    rx_loose = 1;
    rx_loose_good.delete();
    rx_loose_errors = 0;
    rx_hold = 1;
    lost_before = lost_frames;
    for (int index = 0; index < 7; index++) begin
      sent.push_back(make_frame(index < 5 ? 70 : 60, 16'h0800));
      queue_frame(with_fcs(sent[index]), mark);
      queue_gap(12);
    end
    wait_rx_sent();
    repeat (20) @(posedge clk);
    flushes = 0;
    fork
      begin
        rx_rst_n <= 1'b0;
        repeat (4) @(posedge rx_clk);
        rx_rst_n <= 1'b1;
        repeat (300) @(posedge clk);
        rx_hold = 0;
      end
      begin
        repeat (800) begin
          @(posedge clk);
          if (rx_flush) flushes++;
        end
      end
    join
    repeat (60) @(posedge clk);
    reg_access(1'b0, REG_RX_OVERFLOW, '0, overflow);
    if (flushes != 1) fail($sformatf("%0d rx flush pulses after an rx reset, expected 1", flushes));
    if (lost_frames == lost_before) fail("no ended frame counted lost by an rx reset");
    if (rx_loose_good.size() + (lost_frames - lost_before) + (overflow - overflow_before) != 7)
      fail($sformatf("%0d frames delivered, %0d lost and %0d overflows of 7 ended",
                     rx_loose_good.size(), lost_frames - lost_before, overflow - overflow_before));
    foreach (rx_loose_good[index])
      if (rx_loose_good[index] != sent[index])
        fail($sformatf("frame %0d delivered out of order", index));
    rx_loose = 0;
    rx_loose_good.delete();
    send_rx(make_frame(100, 16'h0800), SEND_GOOD);
    wait_rx_drained();
  endtask

  task automatic scenario_rx_reset_sweep();
    int unsigned distance;
    int unsigned flush_delay;
    int unsigned ignored;
    for (int at_end = 0; at_end < 2; at_end++) begin
      sweep_edge(1'(at_end), 1'b0, 0, distance);
      for (int offset = -12; offset <= 12; offset++) begin
        if (int'(distance) + offset >= 0) begin
          sweep_edge(1'(at_end), 1'b1, int'(distance) + offset, ignored);
        end
      end
    end
    sweep_stalled(400, flush_delay);
    for (int offset = -16; offset <= 2; offset++) begin
      if (int'(flush_delay) + offset >= 0) sweep_stalled(int'(flush_delay) + offset, ignored);
    end
  endtask

  // LINE RESETS AFTER ENDED FRAMES
  // The rx reset is stepped in eighths of a line period, and the tx reset in
  // quarters, over the first ten line periods after a frame end, so that it
  // meets the frame's increment on its way to the core at some step.
  localparam int unsigned STEPS_PER_PERIOD = 8;
  localparam int unsigned RESET_STEPS = 10 * STEPS_PER_PERIOD;
  localparam string RX_COUNT_RULE =
      "a frame that ended before an rx reset and was delivered is counted";
  localparam string TX_COUNT_RULE =
      "a tx reset cuts only the frame on the wire, frames sent whole are counted";
  localparam string ONCE_RULE = "a frame is counted once";

  event        rx_end_sampled;  // rx_dv low (GMII) or a terminate (XGMII) at the pins
  bit          rx_pin_carrier = 0;
  event        tx_end_sampled;  // last FCS byte (GMII) or the terminate (XGMII) at the pins
  bytes_t      tx_pin_packet;  // bytes after the start, preamble included
  bit          tx_pin_open = 0;
  int unsigned tx_pin_length = 0;  // GMII packet bytes up to the last FCS byte

  always @(posedge rx_clk) begin
    if (XGMII) begin
      for (int lane = 0; lane < 8; lane++)
      if (xgmii_rxc[lane] && xgmii_rxd[8*lane+:8] == 8'hFD) ->rx_end_sampled;
    end else begin
      if (rx_pin_carrier && !gmii_rx_dv) ->rx_end_sampled;
      rx_pin_carrier = gmii_rx_dv;
    end
  end

  always @(posedge tx_clk) begin
    if (XGMII) begin
      for (int lane = 0; lane < 8; lane++) begin
        if (xgmii_txc[lane] && xgmii_txd[8*lane+:8] == 8'hFB) begin
          tx_pin_packet.delete();
          tx_pin_open = 1;
        end else if (xgmii_txc[lane] && xgmii_txd[8*lane+:8] == 8'hFD) begin
          if (tx_pin_open) ->tx_end_sampled;
          tx_pin_open = 0;
        end else if (tx_pin_open && !xgmii_txc[lane]) begin
          tx_pin_packet.push_back(xgmii_txd[8*lane+:8]);
        end
      end
    end else if (gmii_tx_en) begin
      tx_pin_packet.push_back(gmii_txd);
      if (tx_pin_packet.size() == tx_pin_length) ->tx_end_sampled;
    end else begin
      tx_pin_packet.delete();
    end
  end

  typedef struct {
    logic [31:0] frames;
    logic [63:0] octets;
    logic [31:0] errors;
  } count_read_t;

  task automatic read_counts(input logic [15:0] frames_address, input logic [15:0] octets_address,
                             input logic [15:0] errors_address, output count_read_t counts);
    reg_access(1'b0, frames_address, '0, counts.frames);
    reg_access(1'b0, octets_address, '0, counts.octets[31:0]);
    reg_access(1'b0, octets_address + 16'h4, '0, counts.octets[63:32]);
    reg_access(1'b0, errors_address, '0, counts.errors);
  endtask

  function automatic string count_range(longint unsigned low, longint unsigned high);
    return (low == high) ? $sformatf("%0d", low) : $sformatf("%0d to %0d", low, high);
  endfunction

  task automatic wait_flush(input bit tx_side, input string where);
    int unsigned cycles;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!(tx_side ? tx_flush : rx_flush) && cycles < 2000);
    if (cycles == 2000) fail($sformatf("%s: no %s flush pulse", where, tx_side ? "tx" : "rx"));
    repeat (60) @(posedge clk);
  endtask

  // Two frames 12 byte times apart, and an rx reset of 50 ns asserted step
  // eighths of a line period after the second one has ended at the pins.
  // The frames are 64 to 71 bytes with FCS, or the second one 100 to 124
  // bytes when long. With bad_fcs the long frame has a wrong FCS, and it is
  // long enough to reach the core with eop_error on either width.
  task automatic rx_reset_after_end(input int unsigned step, input bit long_second,
                                    input bit bad_fcs);
    bytes_t          sent              [2];
    bytes_t          on_wire           [2];
    bytes_t          last;
    int              mark;
    int unsigned     interrupts_before;
    int unsigned     delivered;
    int unsigned     delivered_bad;
    int unsigned     good_sent;
    longint unsigned want_octets;
    longint unsigned most_octets;
    count_read_t     earlier;
    count_read_t     later;
    string           where;

    where = $sformatf("rx reset %0.3f line periods after two frames ended",
                      real'(step) / STEPS_PER_PERIOD);
    if (bad_fcs) where = {where, ", the second long with a bad FCS"};
    else if (long_second) where = {where, ", the second long"};
    wait_rx_sent();
    rx_loose = 1;
    rx_loose_good.delete();
    rx_loose_errors = 0;
    read_counts(REG_RX_FRAMES, REG_RX_OCTETS, REG_RX_FCS, earlier);
    interrupts_before = error_interrupts;

    sent[0] = make_frame($urandom_range(60, 67), 16'h0800);
    sent[1] = make_frame(long_second ? $urandom_range(96, 120) : $urandom_range(60, 67), 16'h0800);
    foreach (sent[index]) begin
      on_wire[index] = with_fcs(sent[index]);
      if (bad_fcs && index == 1) on_wire[index][on_wire[index].size()-1] ^= 8'h01;
      queue_frame(on_wire[index], mark);
      queue_gap(12);
    end
    repeat (2) @(rx_end_sampled);
    #(step * LINE_PERIOD / STEPS_PER_PERIOD);
    rx_rst_n <= 1'b0;
    #50ns;
    @(posedge rx_clk) rx_rst_n <= 1'b1;
    wait_flush(1'b0, where);
    wait_rx_sent();
    repeat (100) @(posedge clk);

    // Frames at the core
    delivered   = 0;
    good_sent   = bad_fcs ? 1 : 2;
    want_octets = 0;
    most_octets = 0;
    for (int index = 0; index < good_sent; index++) begin
      most_octets += on_wire[index].size();
      foreach (rx_loose_good[seen]) begin
        if (rx_loose_good[seen] == sent[index]) begin
          delivered++;
          want_octets += on_wire[index].size();
        end
      end
    end
    delivered_bad = rx_loose_errors;
    if (rx_loose_good.size() != delivered || delivered_bad > 2 - good_sent)
      fail($sformatf("%s: %0d good and %0d bad frames delivered, %0d of them sent", where,
                     rx_loose_good.size(), delivered_bad, delivered));

    // A frame that the reset kept from the core may or may not have been
    // counted, since the reset can meet it in the MAC or in the lane.
    read_counts(REG_RX_FRAMES, REG_RX_OCTETS, REG_RX_FCS, later);
    if (later.frames - earlier.frames < delivered || later.frames - earlier.frames > good_sent)
      fail($sformatf("%s: RX_FRAMES advanced by %0d, expected %s (%s)", where,
                     later.frames - earlier.frames, count_range(delivered, good_sent),
                     RX_COUNT_RULE));
    if (later.octets - earlier.octets < want_octets || later.octets - earlier.octets > most_octets)
      fail($sformatf("%s: RX_OCTETS advanced by %0d, expected %s (%s)", where,
                     later.octets - earlier.octets, count_range(want_octets, most_octets),
                     RX_COUNT_RULE));
    if (later.errors - earlier.errors < delivered_bad ||
        later.errors - earlier.errors > 2 - good_sent)
      fail($sformatf("%s: RX_FCS_ERRORS advanced by %0d, expected %s (%s)", where,
                     later.errors - earlier.errors, count_range(delivered_bad, 2 - good_sent),
                     RX_COUNT_RULE));
    if (error_interrupts - interrupts_before != later.errors - earlier.errors)
      fail($sformatf("%s: %0d error interrupts for %0d FCS errors counted (%s)", where,
                     error_interrupts - interrupts_before, later.errors - earlier.errors,
                     "irq_error_o pulses when an error counter advances"));

    // One more frame adds itself alone
    last = make_frame(100, 16'h0800);
    queue_frame(with_fcs(last), mark);
    queue_gap(12);
    wait_rx_sent();
    repeat (100) @(posedge clk);
    if (rx_loose_good.size() != delivered + 1 || rx_loose_good[rx_loose_good.size()-1] != last)
      fail($sformatf("%s: frame after the reset not delivered", where));
    earlier = later;
    read_counts(REG_RX_FRAMES, REG_RX_OCTETS, REG_RX_FCS, later);
    if (later.frames - earlier.frames != 1 || later.octets - earlier.octets != 104 ||
        later.errors != earlier.errors)
      fail($sformatf("%s: a frame after it advanced RX_FRAMES by %0d, RX_OCTETS by %0d and %s (%s)",
                     where, later.frames - earlier.frames, later.octets - earlier.octets,
                     $sformatf("RX_FCS_ERRORS by %0d, expected 1, 104 and 0",
                               later.errors - earlier.errors), ONCE_RULE));
    rx_loose = 0;
    rx_loose_good.delete();
    rx_loose_errors = 0;
  endtask

  task automatic scenario_rx_reset_after_end();
    for (int step = 1; step <= RESET_STEPS; step++) begin
      rx_reset_after_end(step, 1'b0, 1'b0);
      rx_reset_after_end(step, 1'b1, 1'b0);
      rx_reset_after_end(step, 1'b1, 1'b1);
    end
  endtask

  // Two copies of 64 to 71 bytes with FCS back to back, and a tx reset of
  // 60 ns asserted step eighths of a line period after the partner has
  // sampled the second one whole
  task automatic tx_reset_after_end(input int unsigned step);
    bytes_t      data;
    bytes_t      want;
    bytes_t      packet;
    int unsigned preamble;
    count_read_t earlier;
    count_read_t later;
    string       where;

    where = $sformatf("tx reset %0.3f line periods after two copies ended",
                      real'(step) / STEPS_PER_PERIOD);
    keep_edit = '0;
    read_counts(REG_TX_FRAMES, REG_TX_OCTETS, REG_TX_UNDERRUN, earlier);
    data = make_frame($urandom_range(60, 67), 16'h0800);
    want = with_fcs(data);
    preamble = XGMII ? 7 : 8;
    tx_pin_length = preamble + want.size();
    send_tx(data, keep_edit, 0, 0);
    send_tx(data, keep_edit, 0, 0);
    repeat (2) @(tx_end_sampled);
    packet = tx_pin_packet;
    if (step > 0) #(step * LINE_PERIOD / STEPS_PER_PERIOD);
    tx_rst_n <= 1'b0;
    #60ns;
    @(posedge tx_clk) tx_rst_n <= 1'b1;
    if (packet.size() != preamble + want.size() || packet[preamble:packet.size()-1] != want)
      fail($sformatf("%s: second copy not seen whole before the reset", where));
    wait_flush(1'b1, where);
    if (tx_seen.size() == 0 || tx_seen[0].error || tx_seen[0].frame_bytes != want)
      fail($sformatf("%s: first copy not sent whole", where));
    tx_seen.delete();
    records.delete();

    read_counts(REG_TX_FRAMES, REG_TX_OCTETS, REG_TX_UNDERRUN, later);
    if (later.frames - earlier.frames != 2)
      fail($sformatf("%s: TX_FRAMES advanced by %0d, expected 2 (%s)", where,
                     later.frames - earlier.frames, TX_COUNT_RULE));
    if (later.octets - earlier.octets != 2 * want.size())
      fail($sformatf("%s: TX_OCTETS advanced by %0d, expected %0d (%s)", where,
                     later.octets - earlier.octets, 2 * want.size(), TX_COUNT_RULE));
    if (later.errors != earlier.errors)
      fail($sformatf("%s: TX_UNDERRUNS advanced by %0d, expected 0 (%s)", where,
                     later.errors - earlier.errors, TX_COUNT_RULE));

    // One more copy adds itself alone
    earlier = later;
    data = make_frame(100, 16'h0800);
    tx_pin_length = preamble + 104;
    send_tx(data, keep_edit, 0, 0);
    @(tx_end_sampled);
    if (tx_pin_packet[preamble:tx_pin_packet.size()-1] != with_fcs(data))
      fail($sformatf("%s: copy after the reset not sent whole", where));
    repeat (100) @(posedge clk);
    tx_seen.delete();
    records.delete();
    read_counts(REG_TX_FRAMES, REG_TX_OCTETS, REG_TX_UNDERRUN, later);
    if (later.frames - earlier.frames != 1 || later.octets - earlier.octets != 104)
      fail($sformatf("%s: a copy after it advanced TX_FRAMES by %0d and TX_OCTETS by %0d, %s (%s)",
                     where, later.frames - earlier.frames, later.octets - earlier.octets,
                     "expected 1 and 104", ONCE_RULE));
  endtask

  task automatic scenario_tx_reset_after_end();
    for (int step = 0; step <= RESET_STEPS; step += 2) tx_reset_after_end(step);
    tx_pin_length = 0;
  endtask

  task automatic scenario_core_reset_full();
    int unsigned words_during;
    logic [31:0] overflows;
    fill_rx_path(1'b0);
    // The sixth frame overflows a few line clocks after its first words
    // reach the core side, as close to the reset as the write side takes to
    // leave service. Reset once its overflow has been counted, so that the
    // count is cleared with the others and the case has one outcome.
    for (int polls = 0; polls < 200; polls++) begin
      reg_access(1'b0, REG_RX_OVERFLOW, '0, overflows);
      if (overflows == want_rx_overflow + 1) break;
    end
    if (overflows != want_rx_overflow + 1) fail("sixth frame never counted as an rx overflow");
    words_during = 0;
    fork
      begin
        @(posedge clk) rst_n <= 1'b0;
        repeat (10) @(posedge clk);
        rst_n <= 1'b1;
      end
      begin
        rx_hold = 0;
        repeat (11) begin
          @(posedge clk);
          if (rst_n === 1'b0 && rx_valid !== 2'b00) words_during++;
        end
      end
    join
    // First cycle after reset: a register access
    reg_expect(16'h004, 32'd1522, "max length in the first cycle after a core reset");
    if (words_during != 0) fail($sformatf("rx lane valid in %0d cycles of a core reset",
                                          words_during));
    rx_in_frame = 0;
    wait_rx_sent();
    if (rx_ram_count() != 0) fail("core-side RAM not empty after a core reset");
    clear_counts();
    want_rx_not_ready = 1;
    repeat (100) @(posedge clk);
    reg_write(16'h014, SOURCE_MAC[31:0]);
    reg_write(16'h018, 32'(SOURCE_MAC[47:32]));
    send_rx(make_frame(300, 16'h0800), SEND_GOOD);
    send_rx(make_frame(60, 16'h0800), SEND_GOOD);
    wait_rx_drained();
    check_counters("after a core reset with the rx path full");
  endtask

  task automatic scenario_tx_reset();
    int unsigned flushes;
    bit went_inactive;
    keep_edit = '0;
    send_tx(make_frame(1500, 16'h0800), keep_edit, 0, 0);
    send_tx(make_frame(200, 16'h0800), keep_edit, 0, 0);
    // Reset in the middle of the first frame
    while (!tx_collecting) @(posedge tx_clk);
    repeat (300 / BYTES_PER_CYCLE) @(posedge tx_clk);
    flushes = 0;
    went_inactive = 0;
    fork
      begin
        @(posedge tx_clk) tx_rst_n <= 1'b0;
        tx_feed_enable = 0;
        repeat (4) @(posedge tx_clk);
        tx_rst_n <= 1'b1;
      end
      begin
        repeat (300) begin
          @(posedge clk);
          if (tx_flush) flushes++;
          if (!tx_active) went_inactive = 1;
        end
      end
    join
    tx_queue[0].delete();
    tx_feed_enable = 1;
    if (flushes != 1) fail($sformatf("%0d tx flush pulses after a tx reset, expected 1", flushes));
    if (!went_inactive) fail("tx side stayed active through its reset");
    if (!tx_active) fail("tx side not back in service");
    tx_seen.delete();
    if (records.size() != 0) fail("record returned for a copy lost in a tx reset");
    repeat (40) @(posedge clk);
    send_tx(make_frame(200, 16'h0800), keep_edit);
    send_tx(make_frame(64, 16'h0800), keep_edit);
    wait_tx_done();
  endtask

  task automatic scenario_underrun();
    lane_word_t words[$];
    bytes_t data;
    keep_edit = '0;
    data = make_frame(400, 16'h0800);
    send_tx(data, keep_edit, 0, 0);
    // Hold back the tail of the copy so the MAC runs dry
    for (int index = 0; index < 20; index++) words.push_back(tx_queue[0].pop_back());
    while (!tx_collecting) @(posedge tx_clk);
    while (tx_collecting) @(posedge tx_clk);
    while (words.size() > 0) tx_queue[0].push_back(words.pop_back());
    repeat (200) @(posedge tx_clk);
    repeat (20) @(posedge clk);
    if (tx_seen.size() != 1) fail("underrun frame not seen on the wire");
    else if (!tx_seen[0].error && fcs_ok(tx_seen[0].frame_bytes))
      fail("underrun frame ended without an error");
    tx_seen.delete();
    if (records.size() != 1) fail("no record for the underrun copy");
    else if (records.pop_front().sent) fail("underrun copy reported as sent");
    want_tx_underrun++;
    send_tx(make_frame(100, 16'h0800), keep_edit);
    wait_tx_done();
  endtask

  task automatic scenario_core_reset();
    bytes_t data;
    int mark;
    data = make_frame(800, 16'h0800);
    queue_frame(with_fcs(data), mark);
    queue_gap(12);
    repeat (100 / BYTES_PER_CYCLE + 30) @(posedge rx_clk);
    @(posedge clk) rst_n <= 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    // First cycle after reset: a register access
    reg_expect(16'h004, 32'd1522, "max length after core reset");
    rx_in_frame = 0;
    wait_rx_sent();
    clear_counts();
    want_rx_not_ready = 1;
    repeat (100) @(posedge clk);
    reg_write(16'h014, SOURCE_MAC[31:0]);
    reg_write(16'h018, 32'(SOURCE_MAC[47:32]));
    send_rx(make_frame(300, 16'h0800), SEND_GOOD);
    wait_rx_drained();
    keep_edit = '0;
    send_tx(make_frame(300, 16'h0800), keep_edit);
    wait_tx_done();
    check_counters("after core reset");
  endtask

  // Both frames end while the core is held in reset, so their drops are
  // counted only after it
  task automatic scenario_core_reset_long();
    int mark;
    queue_frame(with_fcs(make_frame(400, 16'h0800)), mark);
    queue_gap(12);
    queue_frame(with_fcs(make_frame(100, 16'h0800)), mark);
    queue_gap(12);
    repeat (100 / BYTES_PER_CYCLE + 30) @(posedge rx_clk);
    @(posedge clk) rst_n <= 1'b0;
    wait_rx_sent();
    repeat (200) @(posedge clk);
    rst_n <= 1'b1;
    rx_in_frame = 0;
    clear_counts();
    want_rx_not_ready = 2;
    repeat (100) @(posedge clk);
    reg_write(16'h014, SOURCE_MAC[31:0]);
    reg_write(16'h018, 32'(SOURCE_MAC[47:32]));
    send_rx(make_frame(300, 16'h0800), SEND_GOOD);
    wait_rx_drained();
    check_counters("after frames that ended in a core reset");
  endtask

  // Core reset in the middle of a transmitted copy
  task automatic scenario_core_reset_tx();
    keep_edit = '0;
    send_tx(make_frame(1500, 16'h0800), keep_edit, 0, 0);
    send_tx(make_frame(200, 16'h0800), keep_edit, 0, 0);
    while (!tx_collecting) @(posedge tx_clk);
    repeat (300 / BYTES_PER_CYCLE) @(posedge tx_clk);
    @(posedge clk) rst_n <= 1'b0;
    core_ready = 1'b0;
    tx_feed_enable = 0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    tx_queue[0].delete();
    tx_feed_enable = 1;

    // The core has forgotten both copies. A new copy written before the core
    // is ready must wait for it.
    repeat (100) @(posedge clk);
    send_tx(make_frame(100, 16'h0800), keep_edit);
    repeat (2000 / BYTES_PER_CYCLE) begin
      @(posedge tx_clk);
      if (tx_collecting && tx_seen.size() > 0) fail("copy started before the core was ready");
    end
    if (tx_seen.size() != 1)
      fail($sformatf("%0d frames seen around a core reset, expected the cut one", tx_seen.size()));
    else if (!tx_seen[0].error) fail("frame cut by a core reset ended without an error");
    tx_seen.delete();
    if (records.size() != 0) fail("record returned for a copy taken before a core reset");
    records.delete();

    clear_counts();
    want_tx_underrun = 1;
    core_ready = 1'b1;
    wait_tx_done();
    check_counters("after core reset in a tx frame");
  endtask


  // MAC MERGE
  localparam logic [2:0] STATUS_DISABLED = 3'd0;
  localparam logic [2:0] STATUS_INITIAL = 3'd1;
  localparam logic [2:0] STATUS_VERIFYING = 3'd2;
  localparam logic [2:0] STATUS_SUCCEEDED = 3'd3;
  localparam logic [2:0] STATUS_FAILED = 3'd4;

  int unsigned merge_interrupts = 0;
  always @(posedge clk) if (rst_n && irq_merge) merge_interrupts++;

  task automatic set_merge(bit enable, bit verify_disable, int unsigned add_frag_size,
                           int unsigned verify_time = 1, int unsigned verify_limit = 3);
    reg_write(REG_MM_VERIFY_TIME, verify_time);
    reg_write(REG_MM_VERIFY_LIMIT, verify_limit);
    reg_write(REG_MM_CONTROL, {28'h0, 2'(add_frag_size), verify_disable, enable});
    min_fragment_data = 64 * (1 + add_frag_size) - 4;
  endtask

  task automatic wait_active(bit want, input string what);
    for (int cycles = 0; cycles < 400 && preempt_active !== want; cycles++) @(posedge clk);
    if (preempt_active !== want) fail($sformatf("%s: preempt_active stays %b", what, !want));
  endtask

  task automatic expect_status(logic [2:0] verify, bit active, input string what);
    reg_expect(REG_MM_STATUS, {28'h0, active, verify}, what);
  endtask

  // Packet kinds in the wire log from index first on: E, S, C, V, R
  function automatic string wire_kinds(int unsigned first);
    string kinds;
    kinds = "";
    for (int index = first; index < wire_log.size(); index++) begin
      byte unsigned smd;
      smd = wire_log[index].smd;
      if (smd == 8'hD5) kinds = {kinds, "E"};
      else if (smd_start_index(smd) >= 0) kinds = {kinds, "S"};
      else if (smd_continue_index(smd) >= 0) kinds = {kinds, "C"};
      else if (smd == 8'h07) kinds = {kinds, "V"};
      else if (smd == 8'h19) kinds = {kinds, "R"};
      else kinds = {kinds, "?"};
    end
    return kinds;
  endfunction

  // Wait until the preemptable frame has its first bytes on the wire
  task automatic wait_on_wire();
    while (!tx_collecting) @(posedge tx_clk);
  endtask

  // A long preemptable frame cut by one express frame, at every addFragSize.
  // The express frame is queued when the preemptable one starts, so it waits
  // at the MAC before the minimum fragment is reached on GMII.
  task automatic scenario_preempt_fragments();
    keep_edit = '0;
    for (int add_frag_size = 0; add_frag_size < 4; add_frag_size++) begin
      int unsigned first;
      set_merge(1, 1, add_frag_size);
      wait_active(1, "verify disabled");
      expect_status(STATUS_DISABLED, 1, "status with verify disabled");
      first = wire_log.size();
      send_tx(make_frame(1200, 16'h0800), keep_edit, 1);
      wait_on_wire();
      send_tx(make_frame(100, 16'h0800), keep_edit, 0);
      wait_tx_done();
      if (wire_kinds(first) != "SEC") begin
        fail($sformatf("addFragSize %0d: packets %s, expected SEC", add_frag_size, wire_kinds(first)
             ));
      end else begin
        int unsigned cut;
        cut = wire_log[first].data_bytes;
        if (XGMII && cut % 8 != 0) fail($sformatf("XGMII fragment of %0d bytes", cut));
        if (!XGMII && add_frag_size > 0 && cut != min_fragment_data)
          fail($sformatf("GMII first fragment %0d bytes, minimum %0d", cut, min_fragment_data));
      end
    end
  endtask

  // Three express frames in a row between two fragments
  task automatic scenario_express_burst();
    int unsigned first;
    keep_edit = '0;
    set_merge(1, 1, 0);
    wait_active(1, "verify disabled");
    first = wire_log.size();
    send_tx(make_frame(1500, 16'h0800), keep_edit, 1);
    wait_on_wire();
    repeat (3) send_tx(make_frame($urandom_range(60, 200), 16'h0800), keep_edit, 0);
    wait_tx_done();
    if (wire_kinds(first) != "SEEEC")
      fail($sformatf("express burst: packets %s, expected SEEEC", wire_kinds(first)));
  endtask

  // A preemptable frame too short to fragment keeps the wire, one byte more
  // is enough
  task automatic scenario_too_short();
    int unsigned first;
    keep_edit = '0;
    set_merge(1, 1, 0);
    wait_active(1, "verify disabled");
    first = wire_log.size();
    send_tx(make_frame(119, 16'h0800), keep_edit, 1);
    wait_on_wire();
    send_tx(make_frame(64, 16'h0800), keep_edit, 0);
    wait_tx_done();
    if (wire_kinds(first) != "SE")
      fail($sformatf("123-byte frame: packets %s, expected SE", wire_kinds(first)));
    if (XGMII) return;
    first = wire_log.size();
    send_tx(make_frame(120, 16'h0800), keep_edit, 1);
    wait_on_wire();
    send_tx(make_frame(64, 16'h0800), keep_edit, 0);
    wait_tx_done();
    if (wire_kinds(first) != "SEC")
      fail($sformatf("124-byte frame: packets %s, expected SEC", wire_kinds(first)));
  endtask

  // Hold stops the preemptable MAC at its next legal point, release resumes
  task automatic scenario_hold();
    int unsigned first;
    keep_edit = '0;
    set_merge(1, 1, 1);
    wait_active(1, "verify disabled");
    repeat (100) @(posedge clk);
    first = wire_log.size();
    @(posedge clk) mm_hold <= 1'b1;
    holds_applied++;
    send_tx(make_frame(800, 16'h0800), keep_edit, 1);
    repeat (3000 / 3) @(posedge clk);
    if (wire_log.size() != first || tx_collecting) fail("preemptable frame started during a hold");
    @(posedge clk) mm_hold <= 1'b0;
    wait_on_wire();
    repeat ((XGMII ? 300 : 250) / BYTES_PER_CYCLE) @(posedge tx_clk);
    @(posedge clk) mm_hold <= 1'b1;
    holds_applied++;
    send_tx(make_frame(80, 16'h0800), keep_edit, 0);
    repeat (6000 / 3) @(posedge clk);
    check_tx(1'b0);
    if (wire_kinds(first) != "SE")
      fail($sformatf("hold: packets %s before release, expected SE", wire_kinds(first)));
    @(posedge clk) mm_hold <= 1'b0;
    wait_tx_done();
    if (wire_kinds(first) != "SEC")
      fail($sformatf("hold: packets %s, expected SEC", wire_kinds(first)));
  endtask


  // Preemptable frames back to back with express frames and holds at random
  // times. The monitor checks every mPacket, the lane order and the records.
  int unsigned holds_applied = 0;

  task automatic scenario_preempt_random(int unsigned frames);
    keep_edit = '0;
    set_merge(1, 1, $urandom_range(0, 3));
    wait_active(1, "verify disabled");
    repeat (100) @(posedge clk);
    for (int index = 0; index < frames; index++)
      send_tx(make_frame($urandom_range(60, 1518), 16'h0800), keep_edit, 1);
    fork
      begin
        for (int index = 0; index < frames; index++) begin
          repeat ($urandom_range(50, 3000) / BYTES_PER_CYCLE) @(posedge tx_clk);
          repeat ($urandom_range(
              1, 3
          ))
          send_tx(make_frame($urandom_range(60, 300), 16'h0800), keep_edit, 0);
        end
      end
      begin
        repeat (frames / 2) begin
          repeat ($urandom_range(400, 8000) / BYTES_PER_CYCLE) @(posedge tx_clk);
          @(posedge clk) mm_hold <= 1'b1;
          holds_applied++;
          repeat ($urandom_range(100, 3000) / BYTES_PER_CYCLE) @(posedge tx_clk);
          @(posedge clk) mm_hold <= 1'b0;
        end
      end
    join
    wait_tx_done();
    set_merge(0, 0, 0);
    wait_active(0, "preemption off");
  endtask


  // Express frames arriving all through one long preemptable frame cut it
  // again and again, so the fragment count wraps
  task automatic scenario_many_fragments();
    int unsigned fragments_before;
    keep_edit = '0;
    set_merge(1, 1, 0);
    wait_active(1, "verify disabled");
    most_fragments = 0;
    send_tx(make_frame(1518, 16'h0800), keep_edit, 1);
    wait_on_wire();
    repeat (10) begin
      repeat (150 / BYTES_PER_CYCLE) @(posedge tx_clk);
      send_tx(make_frame(60, 16'h0800), keep_edit, 0);
    end
    wait_tx_done();
    if (most_fragments < 6)
      fail($sformatf("1518-byte frame sent in %0d fragments only", most_fragments));
  endtask

  // tx reset while a preemptable frame waits between fragments: the next
  // frames are whole and the frame count starts again
  task automatic scenario_reset_between_fragments();
    int unsigned first;
    keep_edit = '0;
    set_merge(1, 1, 0);
    wait_active(1, "verify disabled");
    send_tx(make_frame(1500, 16'h0800), keep_edit, 1, 0);
    wait_on_wire();
    repeat (200 / BYTES_PER_CYCLE) @(posedge tx_clk);
    @(posedge clk) mm_hold <= 1'b1;
    repeat (3000 / 3) @(posedge clk);
    if (!assembling) fail("held frame not suspended between fragments");
    @(posedge tx_clk) tx_rst_n <= 1'b0;
    tx_feed_enable = 0;
    repeat (4) @(posedge tx_clk);
    tx_rst_n <= 1'b1;
    mm_hold  <= 1'b0;
    repeat (300) @(posedge clk);
    tx_queue[1].delete();
    tx_feed_enable = 1;
    records.delete();
    tx_seen.delete();
    wait_active(1, "after a tx reset");
    first = wire_log.size();
    send_tx(make_frame(300, 16'h0800), keep_edit, 1);
    send_tx(make_frame(100, 16'h0800), keep_edit, 0);
    wait_tx_done();
    if (wire_kinds(first) != "ES" && wire_kinds(first) != "SE")
      fail($sformatf("after a tx reset: packets %s", wire_kinds(first)));
    set_merge(0, 0, 0);
    wait_active(0, "preemption off");
  endtask


  // An underrun in a continuation fragment ends the frame with an error and a
  // record that is not sent
  task automatic scenario_fragment_underrun();
    lane_word_t words   [$];
    bytes_t     express;
    keep_edit = '0;
    set_merge(1, 1, 0);
    wait_active(1, "verify disabled");
    records.delete();
    send_tx(make_frame(1000, 16'h0800), keep_edit, 1, 0);
    for (int index = 0; index < 30; index++) words.push_back(tx_queue[1].pop_back());
    wait_on_wire();
    express = make_frame(100, 16'h0800);
    send_tx(express, keep_edit, 0, 0);
    while (!(tx_seen.size() == 2)) @(posedge tx_clk);
    while (words.size() > 0) tx_queue[1].push_back(words.pop_back());
    repeat (200) @(posedge tx_clk);
    repeat (40) @(posedge clk);
    if (tx_seen[0].error || tx_seen[0].preempt || tx_seen[0].frame_bytes != with_fcs(express))
      fail("express frame between fragments wrong");
    if (!tx_seen[1].error || !tx_seen[1].preempt)
      fail("underrun in a fragment ended without an error");
    if (records.size() != 2)
      fail($sformatf("%0d records around a fragment underrun", records.size()));
    else begin
      if (!records[0].sent || records[0].preempt) fail("express record wrong");
      if (records[1].sent || !records[1].preempt || records[1].late)
        fail("record of a frame cut by an underrun wrong");
    end
    want_tx_frames++;
    want_tx_octets += tx_seen[0].frame_bytes.size();
    want_tx_underrun++;
    tx_seen.delete();
    records.delete();
  endtask

  // A received PAUSE holds new frames of both MACs but not the rest of a
  // frame that was cut
  task automatic scenario_pause_between_fragments();
    int unsigned first;
    int unsigned quanta;
    realtime     pause_end;
    keep_edit = '0;
    quanta = XGMII ? 400 : 60;
    set_merge(1, 1, 0);
    wait_active(1, "verify disabled");
    reg_write(16'h000, 32'h1);
    first = wire_log.size();
    send_tx(make_frame(1500, 16'h0800), keep_edit, 1);
    wait_on_wire();
    @(posedge clk) mm_hold <= 1'b1;
    holds_applied++;
    wait (!tx_collecting);
    send_rx(pause_frame(48'h02_AA_BB_CC_DD_EE, 16'(quanta)), SEND_PAUSE);
    wait_rx_sent();
    pause_end = $realtime + quanta * 512 * 1ns / (XGMII ? 10 : 1);
    send_tx(make_frame(100, 16'h0800), keep_edit, 0);
    send_tx(make_frame(200, 16'h0800), keep_edit, 1);
    repeat (20) @(posedge clk);
    @(posedge clk) mm_hold <= 1'b0;
    while ($realtime < pause_end + 1us) @(posedge clk);
    wait_tx_done();
    reg_write(16'h000, 32'h0);
    if (wire_kinds(first) != "SCES")
      fail($sformatf("PAUSE between fragments: packets %s, expected SCES", wire_kinds(first)));
    else begin
      if (wire_log[first+1].start_time > pause_end - 200ns)
        fail("continuation waited for the PAUSE time");
      if (wire_log[first+2].start_time < pause_end - 200ns)
        fail("express frame started during the PAUSE time");
    end
  endtask

  // An underrun in the first fragment of a preemptable frame, with no
  // express frame to cut it
  task automatic scenario_first_fragment_underrun();
    lane_word_t  words[$];
    int unsigned first;
    int          number;
    keep_edit = '0;
    set_merge(1, 1, 0);
    wait_active(1, "verify disabled");
    records.delete();
    first = wire_log.size();
    send_tx(make_frame(1000, 16'h0800), keep_edit, 1, 0);
    for (int index = 0; index < 30; index++) words.push_back(tx_queue[1].pop_back());
    wait_on_wire();
    while (tx_collecting) @(posedge tx_clk);
    number = frame_number;
    while (words.size() > 0) tx_queue[1].push_back(words.pop_back());
    repeat (200) @(posedge tx_clk);
    repeat (40) @(posedge clk);
    if (wire_kinds(first) != "S")
      fail($sformatf("first fragment underrun: packets %s, expected S", wire_kinds(first)));
    if (tx_seen.size() != 1) fail($sformatf("%0d frames seen around a first fragment underrun",
                                            tx_seen.size()));
    else if (!tx_seen[0].error || !tx_seen[0].preempt)
      fail("underrun in a first fragment ended without an error");
    if (records.size() != 1)
      fail($sformatf("%0d records for a first fragment underrun", records.size()));
    else if (records[0].sent || !records[0].preempt || records[0].late)
      fail("record of a first fragment cut by an underrun wrong");
    want_tx_underrun++;
    tx_seen.delete();
    records.delete();

    // The rest of the copy is dropped, the next frame takes the next number
    first = wire_log.size();
    send_tx(make_frame(200, 16'h0800), keep_edit, 1);
    wait_tx_done();
    if (wire_kinds(first) != "S")
      fail($sformatf("after a first fragment underrun: packets %s, expected S", wire_kinds(first)));
    else if (smd_start_index(wire_log[first].smd) != (number + 1) % 4)
      fail($sformatf("SMD-S%0d after the cut SMD-S%0d", smd_start_index(wire_log[first].smd),
                     number));
    set_merge(0, 0, 0);
    wait_active(0, "preemption off");
  endtask

  // XOFF refresh while preemptable frames are cut by express frames. Each
  // refresh waits for the packet on the wire, so it may be late by the
  // longest run of packets ahead of it, taken as 3,000 byte times.
  task automatic scenario_pause_refresh_preempting();
    int unsigned quanta;
    realtime     half;
    realtime     full;
    realtime     late_bound;
    realtime     congested_at;
    realtime     stop_at;
    int unsigned first;
    int unsigned xoff_count;
    int unsigned between_fragments;
    realtime     fragment_gaps[$];  // open assemblies, start and end of each wait
    quanta = XGMII ? 1000 : 200;
    half = (quanta / 2) * 512 * 1ns / (XGMII ? 10 : 1);
    full = quanta * 512 * 1ns / (XGMII ? 10 : 1);
    late_bound = 3000 * 8ns / (XGMII ? 10 : 1);
    keep_edit = '0;
    set_merge(1, 1, $urandom_range(0, 3));
    wait_active(1, "verify disabled");
    reg_write(16'h008, quanta);
    reg_write(16'h00C, 100);
    reg_write(16'h010, 50);
    reg_write(16'h000, 32'h2);
    check_tx(1'b0);
    pause_seen.delete();
    pause_seen_time.delete();
    first = wire_log.size();
    for (int index = 0; index < 4; index++)
      send_tx(make_frame($urandom_range(600, 1518), 16'h0800), keep_edit, 1);
    wait_on_wire();
    @(posedge clk) buffer_use = 120;
    congested_at = $realtime;
    stop_at = congested_at + 3 * half + half / 2;
    fork
      // preemptable frames kept queued
      while ($realtime < stop_at) begin
        if (tx_queue[1].size() < 100)
          send_tx(make_frame($urandom_range(300, 1518), 16'h0800), keep_edit, 1);
        @(posedge clk);
      end
      // express frames at random times
      while ($realtime < stop_at) begin
        repeat ($urandom_range(500, 3000) / BYTES_PER_CYCLE) @(posedge tx_clk);
        send_tx(make_frame($urandom_range(60, 200), 16'h0800), keep_edit, 0);
      end
      // waits between fragments, from the monitor's assembly state
      begin
        bit was_assembling;
        was_assembling = 0;
        while ($realtime < stop_at) begin
          @(posedge tx_clk);
          if (assembling != was_assembling) fragment_gaps.push_back($realtime);
          was_assembling = assembling;
        end
        if (was_assembling) fragment_gaps.push_back($realtime);
      end
    join
    buffer_use = 50;
    wait_tx_done();
    xoff_count = 0;
    between_fragments = 0;
    foreach (pause_seen[index]) begin
      if (index == pause_seen.size() - 1) begin
        if (pause_seen[index] != with_fcs(pause_frame(SOURCE_MAC, 16'h0)))
          fail("XON after preemption: content wrong");
      end else begin
        xoff_count++;
        if (pause_seen[index] != with_fcs(pause_frame(SOURCE_MAC, 16'(quanta))))
          fail($sformatf("XOFF %0d while preempting: content wrong", index));
        if (index == 0 && pause_seen_time[0] > congested_at + late_bound + 1us)
          fail($sformatf("first XOFF %0.1f ns after congestion",
                         (pause_seen_time[0] - congested_at) / 1ns));
        if (index > 0) begin
          realtime interval;
          interval = pause_seen_time[index] - pause_seen_time[index-1];
          $display("%s: XOFF %0d started %0.1f ns after the previous one", NAME, index,
                   interval / 1ns);
          if (interval < half - 100ns || interval > half + late_bound || interval >= full)
            fail($sformatf("XOFF %0d refreshed after %0.1f ns, half the quanta is %0.1f ns",
                           index, interval / 1ns, half / 1ns));
        end
        for (int gap = 0; gap + 1 < fragment_gaps.size(); gap += 2) begin
          if (pause_seen_time[index] > fragment_gaps[gap] &&
              pause_seen_time[index] < fragment_gaps[gap+1])
            between_fragments++;
        end
      end
    end
    if (pause_seen.size() == 0) fail("no PAUSE frame while preempting");
    if (xoff_count < 3)
      fail($sformatf("%0d XOFF frames over three refresh periods, expected 3 or more", xoff_count));
    $display("%s: %0d XOFF frames while preempting, %0d of them between fragments, %0d packets",
             NAME, xoff_count, between_fragments, wire_log.size() - first);
    if (pause_seen.size() != 0)
      $display("%s: first XOFF %0.1f ns after congestion", NAME,
               (pause_seen_time[0] - congested_at) / 1ns);
    want_tx_pause += pause_seen.size();
    want_tx_octets += 64 * pause_seen.size();
    pause_seen.delete();
    pause_seen_time.delete();
    reg_write(16'h000, 32'h0);
    buffer_use = 0;
    check_counters("after XOFF refresh while preempting");
    set_merge(0, 0, 0);
    wait_active(0, "preemption off");
  endtask

  // Core reset while a held preemptable frame waits between fragments. The
  // frame is given up with no record and no count, the hold released during
  // the reset resumes nothing, and the next SMD-S takes the next number.
  task automatic scenario_core_reset_between_fragments();
    int unsigned first;
    int          number;
    logic [31:0] value;
    keep_edit = '0;
    set_merge(1, 1, 0);
    wait_active(1, "verify disabled");
    records.delete();
    send_tx(make_frame(1500, 16'h0800), keep_edit, 1, 0);
    wait_on_wire();
    repeat (200 / BYTES_PER_CYCLE) @(posedge tx_clk);
    @(posedge clk) mm_hold <= 1'b1;
    repeat (3000 / 3) @(posedge clk);
    if (!assembling) fail("held frame not suspended between fragments");
    number = frame_number;
    first = wire_log.size();
    @(posedge clk) rst_n <= 1'b0;
    core_ready = 1'b0;
    tx_feed_enable = 0;
    repeat (5) @(posedge clk);
    mm_hold <= 1'b0;
    repeat (5) @(posedge clk);

    // A register read in the first cycle after the reset
    rst_n <= 1'b1;
    req   <= '{valid: 1'b1, write: 1'b0, addr: 16'h004, wdata: '0, wstrb: 4'hF};
    do @(posedge clk); while (!rsp.ready);
    if (rsp.error || rsp.rdata != 32'd1522)
      fail($sformatf("max length read %h (error %b) in the first cycle after a core reset",
                     rsp.rdata, rsp.error));
    req.valid <= 1'b0;
    reg_access(1'b0, REG_MM_CONTROL, '0, value);
    if (value != 0) fail($sformatf("merge control %h after a core reset", value));
    tx_queue[1].delete();
    tx_feed_enable = 1;

    // Nothing leaves before the core is ready, and the held frame never ends
    repeat (4000 / BYTES_PER_CYCLE) begin
      @(posedge tx_clk);
      if (tx_collecting) fail("packet on the wire before the core was ready");
    end
    if (wire_log.size() != first)
      fail($sformatf("packets %s after a core reset between fragments", wire_kinds(first)));
    if (records.size() != 0) fail("record returned for a frame given up in a core reset");
    records.delete();
    tx_seen.delete();
    clear_counts();
    core_ready = 1'b1;
    reg_write(16'h014, SOURCE_MAC[31:0]);
    reg_write(16'h018, 32'(SOURCE_MAC[47:32]));
    set_merge(1, 1, 0);
    wait_active(1, "after a core reset");

    // The partner drops its open assembly when the next SMD-S arrives
    assembling = 0;
    send_tx(make_frame(100, 16'h0800), keep_edit, 0);
    wait_tx_done();
    send_tx(make_frame(300, 16'h0800), keep_edit, 1);
    wait_tx_done();
    if (wire_kinds(first) != "ES")
      fail($sformatf("after a core reset between fragments: packets %s, expected ES",
                     wire_kinds(first)));
    else if (smd_start_index(wire_log[first+1].smd) != (number + 1) % 4)
      fail($sformatf("SMD-S%0d after the given-up SMD-S%0d",
                     smd_start_index(wire_log[first+1].smd), number));
    check_counters("after a core reset between fragments");
    reg_expect(REG_TX_FRAGMENTS, 0, "continuation mPackets after a core reset");
    reg_expect(REG_TX_HOLDS, 0, "holds after a core reset");
    set_merge(0, 0, 0);
    wait_active(0, "preemption off");
  endtask

  // A hold does nothing while preemption is not active
  task automatic scenario_hold_inactive();
    int unsigned first;
    keep_edit = '0;
    set_merge(0, 0, 0);
    wait_active(0, "preemption off");
    repeat (100) @(posedge clk);
    first = wire_log.size();
    @(posedge clk) mm_hold <= 1'b1;
    send_tx(make_frame(300, 16'h0800), keep_edit, 1);
    wait_tx_done();
    @(posedge clk) mm_hold <= 1'b0;
    if (wire_kinds(first) != "E")
      fail($sformatf("hold without preemption: packets %s", wire_kinds(first)));
  endtask

  // mPackets sent by the link partner: preamble, SMD, 60 zero bytes, mCRC
  task automatic queue_merge_packet(byte unsigned smd);
    bytes_t zeros;
    bytes_t packet;
    repeat (60) zeros.push_back(8'h00);
    packet = with_mcrc(zeros);
    if (XGMII) begin
      while (rx_symbols.size() % 4 != 0) rx_symbols.push_back(control_symbol(IDLE_CHAR));
      rx_symbols.push_back(control_symbol(8'hFB));
      repeat (6) rx_symbols.push_back(data_symbol(8'h55));
    end else begin
      repeat (7) rx_symbols.push_back(data_symbol(8'h55));
    end
    rx_symbols.push_back(data_symbol(smd));
    foreach (packet[index]) rx_symbols.push_back(data_symbol(packet[index]));
    if (XGMII) rx_symbols.push_back(control_symbol(8'hFD));
    queue_gap(12);
  endtask

  // Verify handshake with a partner that answers, one that never answers,
  // and an answer to the partner's own verify
  task automatic scenario_verify();
    int unsigned interrupts;
    int unsigned verifies;
    realtime     sent_at;
    interrupts = merge_interrupts;
    verifies   = verify_seen;
    set_merge(1, 0, 0, 1, 3);
    for (int cycles = 0; cycles < 2000 && verify_seen == verifies; cycles++) @(posedge tx_clk);
    if (verify_seen != verifies + 1) fail("no verify mPacket sent");
    expect_status(STATUS_VERIFYING, 0, "status while verifying");
    if (preempt_active) fail("preemption active before verification");
    queue_merge_packet(8'h19);
    wait_rx_sent();
    wait_active(1, "after a respond mPacket");
    expect_status(STATUS_SUCCEEDED, 1, "status after a respond mPacket");
    if (merge_interrupts < interrupts + 2) fail("no merge interrupt on verify status changes");

    // The partner verifies and gets an answer
    verifies = respond_seen;
    queue_merge_packet(8'h07);
    wait_rx_sent();
    for (int cycles = 0; cycles < 400 && respond_seen == verifies; cycles++) @(posedge tx_clk);
    if (respond_seen != verifies + 1) fail("verify mPacket of the partner not answered");

    // One attempt of 1 ms without an answer fails
    verifies = verify_seen;
    set_merge(1, 0, 0, 1, 1);
    for (int cycles = 0; cycles < 2000 && verify_seen == verifies; cycles++) @(posedge tx_clk);
    sent_at = $realtime;
    wait_active(0, "after a new setting");
    #(1.1ms);
    expect_status(STATUS_FAILED, 0, "status without an answer");
    if (verify_seen != verifies + 1)
      fail($sformatf("%0d verify mPackets for one attempt", verify_seen - verifies));
    set_merge(0, 0, 0);
    repeat (200) @(posedge clk);
    expect_status(STATUS_INITIAL, 0, "status with preemption off");
  endtask

  // Copies whose latest start has passed are read and dropped, with a late
  // record in lane order
  task automatic scenario_late();
    int unsigned   first;
    latest_start_t past;
    latest_start_t future;
    set_merge(1, 1, 0);
    keep_edit = '0;
    past = '{gen: '0, valid: 1'b1, epoch: '0, sec: '0, ns: 30'($realtime / 1ns) - 30'd200};
    future = '{gen: '0, valid: 1'b1, epoch: '0, sec: '0, ns: 30'($realtime / 1ns) + 30'd200000};
    records.delete();
    first = wire_log.size();
    send_tx(make_frame(300, 16'h0800), keep_edit, 0, 0, past);
    send_tx(make_frame(300, 16'h0800), keep_edit, 1, 0, past);
    repeat (400) @(posedge clk);
    if (records.size() != 2) fail($sformatf("%0d records for two late copies", records.size()));
    else begin
      foreach (records[index]) begin
        if (records[index].sent || !records[index].late)
          fail("late copy returned a record without late set");
      end
      if (records[0].preempt == records[1].preempt) fail("late records of one lane only");
    end
    if (wire_log.size() != first || tx_collecting) fail("late copy sent");
    records.delete();
    // Another epoch is late as well, a copy in time goes out
    past = future;
    past.epoch = 16'd1;
    send_tx(make_frame(200, 16'h0800), keep_edit, 1, 0, past);
    repeat (300) @(posedge clk);
    if (records.size() != 1 || !records[0].late) fail("copy of another epoch not late");
    records.delete();
    send_tx(make_frame(200, 16'h0800), keep_edit, 0, 1, future);
    send_tx(make_frame(200, 16'h0800), keep_edit, 1, 1, future);
    wait_tx_done();
    // A copy of an older gate generation is late on either lane, bounded or
    // not, and one of the new generation goes out
    records.delete();
    first = wire_log.size();
    @(posedge clk) gate_generation <= 15'd1;
    repeat (200) @(posedge clk);
    future = '{gen: '0, valid: 1'b1, epoch: '0, sec: '0, ns: 30'($realtime / 1ns) + 30'd200000};
    past = '0;
    send_tx(make_frame(200, 16'h0800), keep_edit, 0, 0, future);
    send_tx(make_frame(200, 16'h0800), keep_edit, 1, 0, past);
    repeat (300) @(posedge clk);
    if (records.size() != 2) fail($sformatf("%0d records for two copies of an old generation",
                                            records.size()));
    else begin
      foreach (records[index]) begin
        if (records[index].sent || !records[index].late)
          fail("copy of an old gate generation not late");
      end
    end
    if (wire_log.size() != first || tx_collecting) fail("copy of an old gate generation sent");
    records.delete();
    future.gen = 15'd1;
    past.gen = 15'd1;
    send_tx(make_frame(200, 16'h0800), keep_edit, 0, 1, future);
    send_tx(make_frame(200, 16'h0800), keep_edit, 1, 1, past);
    wait_tx_done();
    @(posedge clk) gate_generation <= '0;
    repeat (200) @(posedge clk);
    set_merge(0, 0, 0);
    wait_active(0, "preemption off");
  endtask

  initial begin
    bytes_t check_value;
    check_value = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    if (crc32(check_value) != 32'hCBF4_3926) fail("reference CRC misses the standard check value");

    reset_all();
    scenario_registers();
    core_ready = 1'b1;
    repeat (50) @(posedge clk);

    // The reset cases of the MAC merge run as tests of their own
    if (CASES != "all") begin
      if (CASES == "merge_reset") begin
        $display("%s: underrun in a first fragment", NAME);
        scenario_first_fragment_underrun();
        $display("%s: core reset between fragments", NAME);
        scenario_core_reset_between_fragments();
      end else if (CASES == "xoff_preempt") begin
        $display("%s: XOFF refresh while preempting", NAME);
        scenario_pause_refresh_preempting();
      end else begin
        fail($sformatf("unknown case list %s", CASES));
      end
      if (errors == 0) $display("PASS %s", NAME);
      else $error("%s: %0d errors", NAME, errors);
      $finish;
    end

    $display("%s: rx good frames", NAME);
    scenario_rx_good();
    if (error_interrupts != 0) fail("error interrupt without an error");
    $display("%s: rx errors", NAME);
    scenario_rx_errors();
    if (error_interrupts == 0) fail("no error interrupt after receive errors");
    $display("%s: rx back to back", NAME);
    scenario_rx_back_to_back();
    if (XGMII) begin
      $display("%s: start and terminate lanes", NAME);
      scenario_xgmii_lanes();
      $display("%s: lane 4 stamps", NAME);
      scenario_lane4_stamp();
    end
    $display("%s: idle errors", NAME);
    scenario_idle_errors();
    $display("%s: length limit", NAME);
    scenario_max_length();
    $display("%s: jumbo frames", NAME);
    scenario_jumbo();
    $display("%s: rx lane overflow", NAME);
    scenario_rx_overflow();
    $display("%s: tx frames", NAME);
    scenario_tx_basic();
    $display("%s: tx back to back", NAME);
    scenario_tx_back_to_back();
    $display("%s: word after the last RAM read", NAME);
    scenario_tx_last_read();
    $display("%s: tag edits", NAME);
    scenario_tag_edits();
    check_counters("after tag edits");
    $display("%s: PAUSE received", NAME);
    scenario_pause_rx();
    $display("%s: PAUSE with the next copy in the editor", NAME);
    scenario_pause_editor();
    $display("%s: PAUSE sent", NAME);
    scenario_pause_tx();
    check_counters("after pause");
    if (XGMII) begin
      $display("%s: link fault", NAME);
      scenario_link_fault();
    end
    $display("%s: core not ready", NAME);
    scenario_not_ready();
    $display("%s: rx reset", NAME);
    scenario_rx_reset();
    $display("%s: rx reset with the rx path full", NAME);
    scenario_rx_reset_full();
    $display("%s: tx reset", NAME);
    scenario_tx_reset();
    $display("%s: underrun", NAME);
    scenario_underrun();
    check_counters("after resets");
    // The sweep runs ahead of the core reset, which clears the counters that
    // the reset tails of the sweep leave uncertain
    $display("%s: rx reset swept over frame starts and ends", NAME);
    scenario_rx_reset_sweep();
    $display("%s: rx reset with ended frames in the crossing", NAME);
    scenario_rx_reset_lost();
    $display("%s: core reset", NAME);
    scenario_core_reset();
    $display("%s: core reset with the rx path full", NAME);
    scenario_core_reset_full();
    $display("%s: frames that end in a core reset", NAME);
    scenario_core_reset_long();
    $display("%s: core reset in a tx frame", NAME);
    scenario_core_reset_tx();

    begin
      logic [31:0] base_fragments;
      logic [31:0] base_holds;
      logic [31:0] base_late;
      int unsigned first_packet;
      int unsigned continuations;
      reg_access(1'b0, REG_TX_FRAGMENTS, '0, base_fragments);
      reg_access(1'b0, REG_TX_HOLDS, '0, base_holds);
      reg_access(1'b0, REG_TX_LATE, '0, base_late);
      first_packet = wire_log.size();
      $display("%s: preemption at every addFragSize", NAME);
      scenario_preempt_fragments();
      $display("%s: express burst between fragments", NAME);
      scenario_express_burst();
      $display("%s: preemptable frame too short to fragment", NAME);
      scenario_too_short();
      $display("%s: hold and release", NAME);
      scenario_hold();
      $display("%s: late copies", NAME);
      scenario_late();
      $display("%s: many fragments", NAME);
      scenario_many_fragments();
      $display("%s: underrun in a fragment", NAME);
      scenario_fragment_underrun();
      $display("%s: PAUSE between fragments", NAME);
      scenario_pause_between_fragments();
      $display("%s: hold without preemption", NAME);
      scenario_hold_inactive();
      $display("%s: random preemption", NAME);
      scenario_preempt_random(XGMII ? 40 : 16);
      $display("%s: verify", NAME);
      scenario_verify();
      check_counters("after MAC merge");
      continuations = 0;
      for (int index = first_packet; index < wire_log.size(); index++)
      if (smd_continue_index(wire_log[index].smd) >= 0) continuations++;
      $display("%s: %0d continuation mPackets, longest frame in %0d fragments", NAME,
               continuations, most_fragments);
      reg_expect(REG_TX_FRAGMENTS, base_fragments + continuations, "continuation mPackets sent");
      reg_expect(REG_TX_HOLDS, base_holds + holds_applied, "holds");
      reg_expect(REG_TX_LATE, base_late + 5, "late copies");
    end
    $display("%s: tx reset between fragments", NAME);
    scenario_reset_between_fragments();

    $display("%s: tx reset with the tx path full", NAME);
    scenario_tx_path_reset(1'b0);
    $display("%s: core reset with the tx path full", NAME);
    scenario_tx_path_reset(1'b1);

    $display("%s: counter clear", NAME);
    scenario_counter_clear();

    // Last, because Verilator stops at the first error, and coverage runs
    // these benches there
    $display("%s: rx reset a few line periods after frames ended", NAME);
    scenario_rx_reset_after_end();
    $display("%s: tx reset a few line periods after copies ended", NAME);
    scenario_tx_reset_after_end();

    if (errors == 0) $display("PASS %s", NAME);
    else $error("%s: %0d errors", NAME, errors);
    $finish;
  end

endmodule
