// MAC merge receive testbench body, one per interface width.

`timescale 1ns / 1ps

module mm_rx_bench #(
    parameter bit XGMII = 1'b0,
    parameter string NAME = "gmii"
) (
    output logic done_o,
    output int unsigned errors_o
);
  import mtn_pkg::*;
  import mtn_mac_pkg::*;
  import mac_tb_pkg::*;

  localparam realtime LINE_PERIOD = XGMII ? 6.4ns : 8.0ns;
  localparam int unsigned BYTES = XGMII ? 8 : 1;
  localparam int unsigned DEPTH = 16;
  localparam int unsigned SPACE_W = $clog2(DEPTH) + 1;

  // Codes of IEEE 802.3 Table 99-1, typed in again here
  localparam byte unsigned SFD = 8'hD5;
  localparam byte unsigned SMD_V = 8'h07;
  localparam byte unsigned SMD_R = 8'h19;
  localparam byte unsigned SMD_S[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
  localparam byte unsigned SMD_C[4] = '{8'h61, 8'h52, 8'h9E, 8'h2A};
  localparam byte unsigned FRAG[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};

  // CLOCK, RESET, TIME
  logic clk = 1'b0;
  // Resets start high and fall at time zero, so that asserting them is an edge
  logic rst_n = 1'b1;
  int unsigned edge_count = 0;
  ptp_time_t now;

  always #(LINE_PERIOD / 2) clk = !clk;
  always @(posedge clk) edge_count <= edge_count + 1;

  always_comb begin
    now    = '0;
    now.ns = 30'(edge_count);
  end

  // PINS
  logic [        7:0] gmii_rxd = '0;
  logic               gmii_rx_dv = 1'b0;
  logic               gmii_rx_er = 1'b0;
  logic [       63:0] xgmii_rxd = {8{8'h07}};
  logic [        7:0] xgmii_rxc = 8'hFF;

  // DECODER
  logic               start;
  ts_t                start_ts;
  smd_t               start_smd;
  logic               beat_valid;
  logic [8*BYTES-1:0] beat_data;
  logic [        3:0] beat_bytes;
  logic               frame_end;
  logic               end_error;
  logic               align_error;
  logic               symbol_error;
  logic               smd_error;

  if (XGMII) begin : g_xgmii
    logic local_fault;
    logic remote_fault;
    mtn_xgmii_rx u_decoder (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .time_i        (now),
        .rxd_i         (xgmii_rxd),
        .rxc_i         (xgmii_rxc),
        .start_o       (start),
        .start_ts_o    (start_ts),
        .start_smd_o   (start_smd),
        .beat_valid_o  (beat_valid),
        .beat_data_o   (beat_data),
        .beat_bytes_o  (beat_bytes),
        .end_o         (frame_end),
        .end_error_o   (end_error),
        .align_error_o (align_error),
        .symbol_error_o(symbol_error),
        .smd_error_o   (smd_error),
        .local_fault_o (local_fault),
        .remote_fault_o(remote_fault)
    );
  end else begin : g_gmii
    mtn_gmii_rx u_decoder (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .time_i        (now),
        .rxd_i         (gmii_rxd),
        .rx_dv_i       (gmii_rx_dv),
        .rx_er_i       (gmii_rx_er),
        .start_o       (start),
        .start_ts_o    (start_ts),
        .start_smd_o   (start_smd),
        .beat_valid_o  (beat_valid),
        .beat_data_o   (beat_data),
        .beat_bytes_o  (beat_bytes),
        .end_o         (frame_end),
        .end_error_o   (end_error),
        .align_error_o (align_error),
        .symbol_error_o(symbol_error),
        .smd_error_o   (smd_error)
    );
  end

  // MAC RECEIVE
  rx_config_t config_value = '{max_length: LEN_W'(1522), pause_enable: 1'b0};
  logic core_ready = 1'b1;
  logic [1:0] lane_valid;
  lane_word_t [1:0] lane_word;
  logic [1:0] lane_ready;
  logic [1:0][SPACE_W-1:0] lane_space;
  logic [1:0] lane_active = 2'b11;
  mm_rx_verify_t verify;
  logic [RX_EVENTS-1:0] events;
  logic [15:0] octets;
  logic pause_valid;
  logic [15:0] pause_quanta;

  mtn_mac_rx #(
      .BYTES     (BYTES),
      .FIFO_DEPTH(DEPTH)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .config_i        (config_value),
      .core_ready_i    (core_ready),
      .start_i         (start),
      .start_smd_i     (start_smd),
      .start_ts_i      (start_ts),
      .beat_valid_i    (beat_valid),
      .beat_data_i     (beat_data),
      .beat_bytes_i    (beat_bytes),
      .end_i           (frame_end),
      .end_error_i     (end_error),
      .smd_error_i     (smd_error),
      .lane_valid_o    (lane_valid[0]),
      .lane_word_o     (lane_word[0]),
      .lane_ready_i    (lane_ready[0]),
      .lane_space_i    (lane_space[0]),
      .lane_active_i   (lane_active[0]),
      .preempt_valid_o (lane_valid[1]),
      .preempt_word_o  (lane_word[1]),
      .preempt_ready_i (lane_ready[1]),
      .preempt_space_i (lane_space[1]),
      .preempt_active_i(lane_active[1]),
      .verify_o        (verify),
      .pause_valid_o   (pause_valid),
      .pause_quanta_o  (pause_quanta),
      .events_o        (events),
      .octets_o        (octets)
  );

  // BOOKKEEPING
  int unsigned errors = 0;

  task automatic fail(input string message);
    $error("%s %s", NAME, message);
    errors++;
  endtask

  // LANE FIFO MODELS AND CORE READER
  // Each lane holds DEPTH words. The reader takes a word per lane with a
  // probability in percent, and rebuilds frames from the words.
  lane_word_t  lane_fifo          [2][$];
  int unsigned read_percent = 100;

  typedef struct {
    bytes_t data;
    bit error;
    int unsigned length;
    ts_t ts;
  } received_t;

  received_t received  [2] [$];
  bytes_t    building  [2];
  bit        open_frame[2];
  ts_t       open_ts   [2];

  always @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (!rst_n || !lane_active[lane]) begin
        lane_fifo[lane].delete();
        open_frame[lane] = 1'b0;
      end else begin
        if (lane_valid[lane]) begin
          if (lane_fifo[lane].size() >= DEPTH) fail($sformatf("lane %0d written while full", lane));
          lane_fifo[lane].push_back(lane_word[lane]);
        end
        if (lane_fifo[lane].size() > 0 && ($urandom % 100) < read_percent) begin
          lane_word_t word;
          word = lane_fifo[lane].pop_front();
          if (word.sof) begin
            if (open_frame[lane]) fail($sformatf("lane %0d sof inside a frame", lane));
            open_frame[lane] = 1'b1;
            building[lane].delete();
            open_ts[lane] = ts_t'(word.side[TS_W-1:0]);
          end
          if (!open_frame[lane]) begin
            fail($sformatf("lane %0d word outside a frame", lane));
          end else begin
            int unsigned count;
            count = word.eof ? int'(word.last_bytes) + 1 : 16;
            for (int index = 0; index < count; index++)
            building[lane].push_back(word.data[8*index+:8]);
            if (word.eof) begin
              rx_status_t status;
              received_t  frame;
              status = rx_status_t'(word.side[$bits(rx_status_t)-1:0]);
              if (word.sof) fail($sformatf("lane %0d sof and eof in one word", lane));
              frame.data   = building[lane];
              frame.error  = status.eop_error;
              frame.length = status.length;
              frame.ts     = open_ts[lane];
              received[lane].push_back(frame);
              open_frame[lane] = 1'b0;
            end
          end
        end
      end
      lane_ready[lane] <= (lane_fifo[lane].size() < DEPTH);
      lane_space[lane] <= SPACE_W'(DEPTH - lane_fifo[lane].size());
    end
  end

  initial begin
    lane_ready = 2'b11;
    lane_space = {SPACE_W'(DEPTH), SPACE_W'(DEPTH)};
  end

  // EVENT COUNTS
  int unsigned seen_events[RX_EVENTS];
  longint unsigned seen_octets = 0;
  int unsigned seen_align = 0;
  int unsigned seen_verify = 0;
  int unsigned seen_respond = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < RX_EVENTS; index++) if (events[index]) seen_events[index]++;
      seen_octets += octets;
      if (align_error) seen_align++;
      if (verify.verify) seen_verify++;
      if (verify.respond) seen_respond++;
    end
  end

  // LINK PARTNER
  // Packets are queued as symbols. The driver sends one byte (GMII) or one
  // column (XGMII) per clock. A marked symbol is the first byte after the
  // delimiter, and the edge that samples it at the pins gives the expected
  // timestamp.
  typedef struct {
    byte unsigned value;
    bit control;
    bit error;
    int mark;
  } symbol_t;

  symbol_t     symbols       [$];
  int unsigned mark_ns       [int];
  int          next_mark = 0;

  function automatic symbol_t data_symbol(byte unsigned value);
    return '{value: value, control: 1'b0, error: 1'b0, mark: -1};
  endfunction

  function automatic symbol_t control_symbol(byte unsigned value);
    return '{value: value, control: 1'b1, error: 1'b0, mark: -1};
  endfunction

  task automatic queue_gap(int unsigned count);
    repeat (count) symbols.push_back(control_symbol(8'h07));
  endtask

  // One packet: preamble, delimiter (and frag count octet), body. The body
  // holds the data and its mCRC or FCS.
  task automatic queue_packet(input byte unsigned delimiter, input int frag_octet,
                              input bytes_t body, input int error_at, input bit lane4,
                              output int mark);
    int preamble;
    mark = next_mark++;
    preamble = (frag_octet >= 0) ? 6 : 7;
    if (XGMII) begin
      if (lane4) while (symbols.size() % 8 != 4) symbols.push_back(control_symbol(8'h07));
      else while (symbols.size() % 8 != 0) symbols.push_back(control_symbol(8'h07));
      symbols.push_back(control_symbol(8'hFB));
      repeat (preamble - 1) symbols.push_back(data_symbol(8'h55));
    end else begin
      repeat (preamble) symbols.push_back(data_symbol(8'h55));
    end
    symbols.push_back(data_symbol(delimiter));
    if (frag_octet >= 0) symbols.push_back(data_symbol(8'(frag_octet)));
    foreach (body[index]) begin
      symbol_t item;
      item = data_symbol(body[index]);
      if (index == 0) item.mark = mark;
      if (index == error_at) begin
        if (XGMII) item = control_symbol(8'hFE);
        else item.error = 1'b1;
      end
      symbols.push_back(item);
    end
    if (XGMII) symbols.push_back(control_symbol(8'hFD));
    queue_gap((XGMII ? 5 : 8) + $urandom % 10);
  endtask

  always @(posedge clk) begin
    if (XGMII) begin
      logic [63:0] data;
      logic [ 7:0] control;
      data    = {8{8'h07}};
      control = 8'hFF;
      for (int lane = 0; lane < 8; lane++) begin
        if (symbols.size() > 0) begin
          symbol_t item;
          item = symbols.pop_front();
          data[8*lane+:8] = item.value;
          control[lane] = item.control;
          // A start on lane 4 is stamped 3.2 ns after its column, the wire
          // time of lane 4, whatever the bench's clock period
          if (item.mark >= 0) mark_ns[item.mark] = edge_count + 2 + (lane >= 4 ? 3 : 0);
        end
      end
      xgmii_rxd <= data;
      xgmii_rxc <= control;
    end else begin
      if (symbols.size() > 0) begin
        symbol_t item;
        item = symbols.pop_front();
        gmii_rxd   <= item.value;
        gmii_rx_dv <= !item.control;
        gmii_rx_er <= item.error;
        if (item.mark >= 0) mark_ns[item.mark] = edge_count + 2;
      end else begin
        gmii_rxd   <= 8'h00;
        gmii_rx_dv <= 1'b0;
        gmii_rx_er <= 1'b0;
      end
    end
  end

  task automatic wait_sent();
    while (symbols.size() > 0) @(posedge clk);
    repeat (8) @(posedge clk);
  endtask

  // MAC MERGE CODING
  // The mCRC is the FCS of every frame byte sent so far, with its first two
  // octets on the wire complemented.
  function automatic bytes_t crc_octets(bytes_t frame_so_far, bit merge_crc);
    logic   [31:0] value;
    bytes_t        result;
    value = crc32(frame_so_far);
    for (int index = 0; index < 4; index++) begin
      result.push_back(value[8*index+:8] ^ ((merge_crc && index < 2) ? 8'hFF : 8'h00));
    end
    return result;
  endfunction

  // REFERENCE MODEL
  // Written from the receive rules of the specification. It follows every
  // packet on the wire and predicts counters and lane deliveries.
  typedef enum {
    PKT_EXPRESS,
    PKT_START,
    PKT_CONTINUE,
    PKT_VERIFY,
    PKT_RESPOND,
    PKT_UNKNOWN
  } packet_kind_e;

  typedef struct {
    packet_kind_e kind;
    int frame;
    int count;  // frag count code index, -1 for a bad code
    bytes_t body;
    bit symbol_error;
  } packet_t;

  typedef struct {
    bytes_t data;
    bit good;
    int mark;
  } expected_t;

  expected_t       expected                [        2] [$];
  int unsigned     want_events             [RX_EVENTS];
  longint unsigned want_octets = 0;
  int unsigned     want_align = 0;
  int unsigned     want_verify = 0;
  int unsigned     want_respond = 0;

  bit              model_assembling = 1'b0;
  int              model_frame;
  int              model_next_count;
  bytes_t          model_data;
  int              model_mark;
  bit              model_drop;

  function automatic bit ends_with(bytes_t body, bytes_t tail);
    if (body.size() < 4) return 1'b0;
    for (int index = 0; index < 4; index++)
    if (body[body.size()-4+index] != tail[index]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void model_abort();
    want_events[RX_EV_ASSEMBLY_ERROR]++;
    if (!model_drop) expected[1].push_back('{data: model_data, good: 1'b0, mark: model_mark});
    model_assembling = 1'b0;
  endfunction

  function automatic void model_fragment(packet_t packet);
    bytes_t payload;
    bytes_t so_far;
    if (packet.body.size() >= 4) payload = packet.body[0:packet.body.size()-5];
    so_far = model_data;
    foreach (payload[index]) so_far.push_back(payload[index]);
    if (packet.symbol_error || packet.body.size() < 64
        || so_far.size() + 4 > int'(config_value.max_length) || so_far.size() > MAX_STORED_BYTES) begin
      model_data = so_far;
      model_abort();
    end else if (ends_with(packet.body, crc_octets(so_far, 1'b1))) begin
      model_data = so_far;
    end else if (ends_with(packet.body, crc_octets(so_far, 1'b0))) begin
      model_data = so_far;
      want_events[RX_EV_ASSEMBLY_OK]++;
      if (model_drop) begin
        want_events[RX_EV_NOT_READY]++;
      end else begin
        want_events[RX_EV_GOOD]++;
        want_octets += so_far.size() + 4;
        expected[1].push_back('{data: so_far, good: 1'b1, mark: model_mark});
      end
      model_assembling = 1'b0;
    end else begin
      model_data = so_far;
      model_abort();
    end
  endfunction

  function automatic void model_packet(packet_t packet, int mark);
    unique case (packet.kind)
      PKT_EXPRESS: begin
        want_events[RX_EV_GOOD]++;
        want_octets += packet.body.size();
        expected[0].push_back('{data: packet.body[0:packet.body.size()-5], good: 1'b1, mark: mark
                              });
      end
      PKT_START: begin
        if (model_assembling) model_abort();
        model_assembling = 1'b1;
        model_frame      = packet.frame;
        model_next_count = 0;
        model_data.delete();
        model_mark = mark;
        model_drop = !core_ready;
        model_fragment(packet);
      end
      PKT_CONTINUE: begin
        if (!model_assembling) begin
          want_events[RX_EV_SMD_ERROR]++;
        end else if (packet.frame != model_frame || packet.count != model_next_count) begin
          model_abort();
        end else begin
          want_events[RX_EV_FRAGMENT]++;
          model_next_count = (model_next_count + 1) % 4;
          model_fragment(packet);
        end
      end
      PKT_VERIFY, PKT_RESPOND: begin
        bytes_t zeros;
        repeat (60) zeros.push_back(8'h00);
        if (!packet.symbol_error && packet.body.size() == 64 && ends_with(
                packet.body, crc_octets(packet.body[0:59], 1'b1)
            )) begin
          if (packet.kind == PKT_VERIFY) want_verify++;
          else want_respond++;
        end
      end
      PKT_UNKNOWN: begin
        want_events[RX_EV_SMD_ERROR]++;
        want_align++;
      end
    endcase
  endfunction

  // Sends one packet and runs it through the model
  task automatic send(packet_t packet, bit lane4 = 1'b0);
    byte unsigned delimiter;
    int           frag_octet;
    int           mark;
    int           error_at;
    frag_octet = -1;
    unique case (packet.kind)
      PKT_EXPRESS: delimiter = SFD;
      PKT_START: delimiter = SMD_S[packet.frame];
      PKT_CONTINUE: begin
        delimiter  = SMD_C[packet.frame];
        frag_octet = (packet.count >= 0) ? FRAG[packet.count] : 8'h55 ^ 8'hFF;
      end
      PKT_VERIFY: delimiter = SMD_V;
      PKT_RESPOND: delimiter = SMD_R;
      default: delimiter = 8'h57;
    endcase
    error_at = packet.symbol_error ? packet.body.size() / 2 : -1;
    queue_packet(delimiter, frag_octet, packet.body, error_at, lane4, mark);
    model_packet(packet, mark);
  endtask

  // PACKET BUILDERS
  function automatic packet_t express_packet(int unsigned length);
    return
    '{
        kind: PKT_EXPRESS,
        frame: 0,
        count: 0,
        body: with_fcs(make_frame(length, 16'h0800)),
        symbol_error: 1'b0
    }
    ;
  endfunction

  function automatic packet_t verify_packet(bit respond);
    packet_t packet;
    bytes_t  tail;
    packet.kind = respond ? PKT_RESPOND : PKT_VERIFY;
    packet.frame = 0;
    packet.count = 0;
    packet.symbol_error = 1'b0;
    repeat (60) packet.body.push_back(8'h00);
    tail = crc_octets(packet.body, 1'b1);
    foreach (tail[k]) packet.body.push_back(tail[k]);
    return packet;
  endfunction

  // Splits a frame into fragments of the given data sizes, the last taking
  // the rest. Every fragment but the last ends with the mCRC.
  function automatic void fragments_of(bytes_t frame, int unsigned sizes[$], int frame_number,
                                       ref packet_t packets[$]);
    int unsigned position;
    bytes_t      so_far;
    position = 0;
    packets.delete();
    for (int index = 0; index <= sizes.size(); index++) begin
      packet_t packet;
      int unsigned size;
      bit last;
      last = (index == sizes.size());
      size = last ? frame.size() - position : sizes[index];
      packet.kind = (index == 0) ? PKT_START : PKT_CONTINUE;
      packet.frame = frame_number;
      packet.count = (index == 0) ? 0 : (index - 1) % 4;
      packet.symbol_error = 1'b0;
      packet.body.delete();
      for (int offset = 0; offset < size; offset++) begin
        packet.body.push_back(frame[position+offset]);
        so_far.push_back(frame[position+offset]);
      end
      position += size;
      begin
        bytes_t tail;
        tail = crc_octets(so_far, !last);
        foreach (tail[k]) packet.body.push_back(tail[k]);
      end
      packets.push_back(packet);
    end
  endfunction

  // Random legal fragment sizes: every fragment carries at least 60 data
  // bytes, the last one included
  function automatic void random_sizes(int unsigned length, int unsigned max_pieces,
                                       ref int unsigned sizes[$]);
    int unsigned left;
    sizes.delete();
    left = length;
    while (sizes.size() + 1 < max_pieces && left >= 120 && ($urandom % 4) != 0) begin
      int unsigned size;
      size = 60 + $urandom % (left - 120 + 1);
      if (size > 200) size = 60 + $urandom % 141;
      sizes.push_back(size);
      left -= size;
    end
  endfunction

  // CHECKS
  task automatic check_all(input string what);
    int unsigned wait_cycles;
    wait_sent();
    wait_cycles = 0;
    while ((lane_fifo[0].size() > 0 || lane_fifo[1].size() > 0) && wait_cycles < 2000) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (20) @(posedge clk);

    // Express lane: exact frames in order
    while (received[0].size() > 0) begin
      received_t frame;
      frame = received[0].pop_front();
      if (expected[0].size() == 0) begin
        fail($sformatf("%s: unexpected express frame of %0d bytes", what, frame.data.size()));
        continue;
      end
      begin
        expected_t want;
        want = expected[0].pop_front();
        if (frame.error || frame.data != want.data || frame.length != want.data.size())
          fail($sformatf(
               "%s: express frame differs (%0d bytes, want %0d)",
               what,
               frame.data.size(),
               want.data.size()
               ));
        if (frame.ts.ns != 30'(mark_ns[want.mark]))
          fail($sformatf(
               "%s: express timestamp %0d, want %0d", what, frame.ts.ns, mark_ns[want.mark]));
      end
    end
    if (expected[0].size() != 0)
      fail($sformatf("%s: %0d express frames missing", what, expected[0].size()));

    // Preemptable lane: good assemblies exact, bad ones absent or closed
    // with eop_error on a prefix of their data
    while (received[1].size() > 0) begin
      received_t frame;
      bit        matched;
      frame   = received[1].pop_front();
      matched = 1'b0;
      while (!matched && expected[1].size() > 0) begin
        expected_t want;
        want = expected[1].pop_front();
        if (want.good) begin
          if (frame.error || frame.data != want.data || frame.length != want.data.size())
            fail($sformatf(
                 "%s: reassembled frame differs (%0d bytes err %0d, want %0d)",
                 what,
                 frame.data.size(),
                 frame.error,
                 want.data.size()
                 ));
          if (frame.ts.ns != 30'(mark_ns[want.mark]))
            fail($sformatf(
                 "%s: preemptable timestamp %0d, want %0d", what, frame.ts.ns, mark_ns[want.mark]));
          matched = 1'b1;
        end else if (frame.error) begin
          // A closed frame has at least four words and starts as the assembly
          bit prefix;
          prefix = (frame.data.size() >= 64) && (frame.length == frame.data.size());
          for (int index = 0; index < 16; index++) begin
            if (index >= want.data.size() || frame.data[index] != want.data[index]) prefix = 1'b0;
          end
          if (prefix) matched = 1'b1;
        end
      end
      if (!matched)
        fail($sformatf(
             "%s: unexpected preemptable frame of %0d bytes, error %0d",
             what,
             frame.data.size(),
             frame.error
             ));
    end
    foreach (expected[1][index]) begin
      if (expected[1][index].good) fail($sformatf("%s: a reassembled frame is missing", what));
    end
    expected[1].delete();

    // Counters
    for (int index = 0; index < RX_EVENTS; index++) begin
      if (seen_events[index] != want_events[index])
        fail($sformatf(
             "%s: event %0d counted %0d, want %0d",
             what,
             index,
             seen_events[index],
             want_events[index]
             ));
    end
    if (seen_octets != want_octets)
      fail($sformatf("%s: octets %0d, want %0d", what, seen_octets, want_octets));
    if (seen_align != want_align)
      fail($sformatf("%s: alignment errors %0d, want %0d", what, seen_align, want_align));
    if (seen_verify != want_verify || seen_respond != want_respond)
      fail($sformatf(
           "%s: verify %0d respond %0d, want %0d %0d",
           what,
           seen_verify,
           seen_respond,
           want_verify,
           want_respond
           ));
    $display("%s %s: checked", NAME, what);
  endtask

  // SCENARIOS
  task automatic run_express_and_whole();
    for (int index = 0; index < 12; index++) begin
      send(express_packet(60 + $urandom % 140), 1'($urandom));
      begin
        packet_t packets[$];
        int unsigned no_cuts[$];
        fragments_of(make_frame(60 + $urandom % 300, 16'h88F7), no_cuts, $urandom % 4, packets);
        send(packets[0], 1'($urandom));
      end
    end
    check_all("express and whole preemptable frames");
  endtask

  task automatic run_fragmented(int unsigned frames);
    for (int index = 0; index < frames; index++) begin
      packet_t     packets[$];
      int unsigned sizes  [$];
      int unsigned length;
      length = 60 + $urandom % 1459;
      random_sizes(length, 8, sizes);
      fragments_of(make_frame(length, 16'h0800), sizes, $urandom % 4, packets);
      foreach (packets[k]) begin
        send(packets[k], 1'($urandom));
        if (k + 1 < packets.size())
          repeat ($urandom % 3) send(express_packet(60 + $urandom % 100), 1'($urandom));
      end
    end
    check_all("fragmented frames with express frames between fragments");
  endtask

  task automatic run_count_wrap();
    packet_t     packets[$];
    int unsigned sizes  [$];
    repeat (9) sizes.push_back(60 + $urandom % 8);
    fragments_of(make_frame(1000, 16'h0800), sizes, 2, packets);
    foreach (packets[k]) send(packets[k]);
    check_all("frag count wrapping modulo 4");
  endtask

  task automatic run_verify();
    packet_t packet;
    bytes_t  zeros;
    repeat (60) zeros.push_back(8'h00);
    packet = '{kind: PKT_VERIFY, frame: 0, count: 0, body: zeros, symbol_error: 1'b0};
    begin
      bytes_t tail;
      tail = crc_octets(zeros, 1'b1);
      foreach (tail[k]) packet.body.push_back(tail[k]);
    end
    send(packet);
    packet.kind = PKT_RESPOND;
    send(packet, 1'b1);
    // Bad mCRC, an FCS instead of the mCRC, a long one, a symbol error
    packet.body[63] ^= 8'h10;
    send(packet);
    packet.kind = PKT_VERIFY;
    packet.body = with_fcs(zeros);
    send(packet);
    begin
      bytes_t longer;
      bytes_t tail;
      repeat (61) longer.push_back(8'h00);
      tail = crc_octets(longer, 1'b1);
      foreach (tail[k]) longer.push_back(tail[k]);
      packet.body = longer;
      send(packet);
    end
    packet.body = zeros;
    begin
      bytes_t tail;
      tail = crc_octets(zeros, 1'b1);
      foreach (tail[k]) packet.body.push_back(tail[k]);
    end
    packet.symbol_error = 1'b1;
    send(packet);
    packet.symbol_error = 1'b0;
    send(packet, 1'b1);
    check_all("verify and respond mPackets");
  endtask

  // Three-fragment frame with one fault, then a good frame
  typedef enum {
    FAULT_LONE_CONTINUATION,
    FAULT_COUNT,
    FAULT_BAD_COUNT_CODE,
    FAULT_FRAME_NUMBER,
    FAULT_MCRC_FIRST,
    FAULT_MCRC_MIDDLE,
    FAULT_FCS_LAST,
    FAULT_SHORT,
    FAULT_SHORT_FIRST,
    FAULT_NEW_START,
    FAULT_SYMBOL,
    FAULT_STALE_WRAP,
    FAULT_UNKNOWN_SMD,
    FAULT_OVERSIZE,
    FAULT_NOT_READY
  } fault_e;

  task automatic run_fault(fault_e fault, bit check = 1'b1);
    packet_t     packets   [$];
    int unsigned sizes     [$];
    bytes_t      frame;
    int unsigned saved_max;
    saved_max = config_value.max_length;
    sizes = '{100, 90};
    if (fault == FAULT_SHORT) sizes = '{100, 40};
    if (fault == FAULT_SHORT_FIRST) sizes = '{40, 100};
    frame = make_frame(300, 16'h0800);
    fragments_of(frame, sizes, 1, packets);
    unique case (fault)
      FAULT_LONE_CONTINUATION: packets.delete(0);
      FAULT_COUNT: packets[1].count = 1;
      FAULT_BAD_COUNT_CODE: packets[1].count = -1;
      FAULT_FRAME_NUMBER: packets[1].frame = 3;
      FAULT_MCRC_FIRST: packets[0].body[packets[0].body.size()-1] ^= 8'h01;
      FAULT_MCRC_MIDDLE: packets[1].body[10] ^= 8'h80;
      FAULT_FCS_LAST: packets[2].body[packets[2].body.size()-2] ^= 8'h04;
      FAULT_SYMBOL: packets[1].symbol_error = 1'b1;
      FAULT_STALE_WRAP: begin
        // The protocol model's counterexample: the tail of this frame is lost,
        // so are three whole frames, and the start of the fifth, which has
        // the same frame number. Its continuation matches in frame number and
        // frag count and must fail on the CRC.
        packet_t later[$];
        fragments_of(make_frame(300, 16'h0800), sizes, 1, later);
        packets[1] = later[1];
        packets[2] = later[2];
      end
      FAULT_OVERSIZE: begin
        config_value.max_length = LEN_W'(200);
        repeat (4) @(posedge clk);
      end
      FAULT_NOT_READY: core_ready = 1'b0;
      default: ;
    endcase
    if (fault == FAULT_UNKNOWN_SMD) begin
      packet_t unknown;
      unknown = express_packet(80);
      unknown.kind = PKT_UNKNOWN;
      send(unknown);
      send(unknown, 1'b1);
    end
    foreach (packets[k]) begin
      send(packets[k], 1'($urandom));
      if (k == 0 && fault == FAULT_NOT_READY) begin
        wait_sent();
        core_ready = 1'b1;
      end
      if (k == 0 && fault == FAULT_NEW_START) begin
        packet_t others[$];
        int unsigned no_cuts[$];
        fragments_of(make_frame(150, 16'h0800), no_cuts, 1, others);
        send(others[0]);
      end
    end
    if (fault == FAULT_OVERSIZE) begin
      wait_sent();
      config_value.max_length = LEN_W'(saved_max);
      repeat (4) @(posedge clk);
    end
    begin
      int unsigned more[$];
      more = '{70};
      fragments_of(make_frame(200, 16'h0800), more, 0, packets);
      foreach (packets[k]) send(packets[k]);
    end
    if (fault == FAULT_SHORT_FIRST && check) begin
      // Two words were out when the fragment failed, so one filler word and
      // the closing word follow them
      bit padded;
      wait_sent();
      repeat (50) @(posedge clk);
      padded = 1'b0;
      foreach (received[1][index]) begin
        if (received[1][index].error && received[1][index].data.size() == 64) padded = 1'b1;
      end
      if (!padded) fail("no closing frame of four words after a short first fragment");
    end
    if (check) check_all(fault.name());
  endtask

  // Random mix of everything above but the setting changes, checked once
  task automatic run_random(int unsigned steps, bit check = 1'b1);
    for (int step = 0; step < steps; step++) begin
      int unsigned pick;
      pick = $urandom % 10;
      if (pick < 3) begin
        send(express_packet(60 + $urandom % 200), 1'($urandom));
      end else if (pick < 7) begin
        packet_t     packets[$];
        int unsigned sizes  [$];
        int unsigned length;
        length = 60 + $urandom % 600;
        random_sizes(length, 6, sizes);
        fragments_of(make_frame(length, 16'h0800), sizes, $urandom % 4, packets);
        foreach (packets[k]) begin
          send(packets[k], 1'($urandom));
          if ($urandom % 3 == 0) send(express_packet(60 + $urandom % 60), 1'($urandom));
          if ($urandom % 8 == 0) send(verify_packet(1'($urandom)), 1'($urandom));
        end
      end else begin
        run_fault(fault_e'($urandom % (FAULT_UNKNOWN_SMD + 1)), 1'b0);
      end
    end
    if (check) check_all("random mix");
  endtask

  // The core stops reading while two preemptable frames arrive: the first
  // is cut with eop_error, the second dropped at its start, both counted as
  // overflows. Two more frames after the core reads again arrive whole.
  task automatic run_backpressure();
    packet_t     packets[$];
    int unsigned sizes  [$];
    expected_t   kept   [$];
    for (int index = 0; index < 4; index++) begin
      if (index == 0) read_percent = 0;
      if (index == 2) begin
        wait_sent();
        read_percent = 100;
        repeat (40) @(posedge clk);
      end
      sizes = '{200, 200};
      fragments_of(make_frame(700, 16'h0800), sizes, index % 4, packets);
      foreach (packets[k]) send(packets[k]);
    end
    wait_sent();
    repeat (100) @(posedge clk);
    if (received[1].size() != 3 || !received[1][0].error || received[1][0].data.size() < 64)
      fail($sformatf(
           "backpressure: %0d frames on the preemptable lane, want a cut one and two",
           received[1].size()
           ));
    else received[1].delete(0);
    // Whole frames are the last two of the model
    for (int index = 2; index < 4 && index < expected[1].size(); index++)
      kept.push_back(expected[1][index]);
    expected[1] = kept;
    want_events[RX_EV_OVERFLOW] += 2;
    check_all("backpressure on the preemptable lane");
  endtask

  // Both lanes flush between two fragments, as after a core reset. The
  // assembly goes on but is never written, and counts as not ready.
  task automatic run_flush();
    packet_t     packets[$];
    int unsigned sizes  [$];
    sizes = '{150, 100};
    fragments_of(make_frame(400, 16'h0800), sizes, 0, packets);
    send(packets[0]);
    wait_sent();
    lane_active <= 2'b00;
    repeat (6) @(posedge clk);
    lane_active <= 2'b11;
    model_drop = 1'b1;
    expected[1].delete();
    send(packets[1]);
    send(express_packet(90));
    send(packets[2]);
    sizes = '{80};
    fragments_of(make_frame(250, 16'h0800), sizes, 1, packets);
    foreach (packets[k]) send(packets[k], 1'b1);
    check_all("lane flush in mid-assembly");
  endtask

  // Reset of the rx side in mid-assembly: nothing half-built survives, and
  // the next frame is whole
  task automatic run_reset();
    packet_t     packets      [$];
    int unsigned sizes        [$];
    bytes_t      frame;
    int unsigned align_before;
    // Zero data after the header, so that the rest of the fragment cut by
    // the reset holds no delimiter code
    frame = make_frame(400, 16'h0800);
    for (int index = 14; index < 400; index++) frame[index] = 8'h00;
    sizes = '{120, 140};
    fragments_of(frame, sizes, 2, packets);
    send(packets[0]);
    send(packets[1]);
    while (symbols.size() > 100) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    align_before = seen_align;
    rst_n <= 1'b1;
    wait_sent();
    repeat (20) @(posedge clk);
    foreach (received[1][index]) begin
      if (!received[1][index].error) fail("rx reset: a frame of the cut assembly was delivered");
    end
    if (seen_align - align_before != (XGMII ? 0 : 1))
      fail($sformatf(
           "rx reset: %0d alignment errors for the cut fragment", seen_align - align_before));
    // The line side forgets the assembly and the counts of the cut
    // fragment, so the model takes the counters as they are
    model_assembling = 1'b0;
    expected[1].delete();
    received[1].delete();
    for (int index = 0; index < RX_EVENTS; index++) want_events[index] = seen_events[index];
    want_octets = seen_octets;
    want_align  = seen_align;
    send(packets[2]);  // orphan continuation after the reset
    sizes = '{64};
    fragments_of(make_frame(200, 16'h0800), sizes, 3, packets);
    foreach (packets[k]) send(packets[k]);
    check_all("rx reset in mid-fragment");
  endtask

  // Random mix under random reading rates and lane flushes. Counters and
  // cut frames are not predicted here: every frame that arrives without
  // eop_error must be one the model expects, in order, and no assertion may
  // fire. A clean run follows to show that nothing is left behind.
  task automatic run_chaos(int unsigned steps);
    bit stop;
    stop = 1'b0;
    fork
      begin
        while (!stop) begin
          repeat (50 + $urandom % 400) @(posedge clk);
          read_percent = 20 + $urandom % 81;
          if ($urandom % 3 == 0) begin
            lane_active <= 2'b00;
            repeat (2 + $urandom % 8) @(posedge clk);
            lane_active <= 2'b11;
          end
        end
      end
      begin
        run_random(steps, 1'b0);
        stop = 1'b1;
      end
    join
    read_percent = 100;
    lane_active <= 2'b11;
    wait_sent();
    repeat (200) @(posedge clk);
    for (int lane = 0; lane < 2; lane++) begin
      int position;
      int cut;
      position = 0;
      cut = 0;
      foreach (received[lane][index]) if (received[lane][index].error) cut++;
      $display("%s chaos: lane %0d took %0d frames, %0d of them cut, %0d expected", NAME, lane,
               received[lane].size(), cut, expected[lane].size());
      foreach (received[lane][index]) begin
        bit found;
        if (received[lane][index].error) continue;
        found = 1'b0;
        while (!found && position < expected[lane].size()) begin
          if (expected[lane][position].good
              && expected[lane][position].data == received[lane][index].data)
            found = 1'b1;
          position++;
        end
        if (!found)
          fail($sformatf(
               "chaos: lane %0d frame of %0d bytes not expected",
               lane,
               received[lane][index].data.size()
               ));
      end
      received[lane].delete();
      expected[lane].delete();
    end
    for (int index = 0; index < RX_EVENTS; index++) want_events[index] = seen_events[index];
    want_octets = seen_octets;
    want_align = seen_align;
    want_verify = seen_verify;
    want_respond = seen_respond;
    model_assembling = 1'b0;
    begin
      packet_t lone;
      lone = express_packet(100);
      send(lone);
    end
    run_fragmented(10);
  endtask

  // MAIN
  initial begin
    done_o = 1'b0;
    rst_n  = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    run_express_and_whole();
    run_fragmented(30);
    run_count_wrap();
    run_verify();
    for (int fault = 0; fault <= FAULT_NOT_READY; fault++) run_fault(fault_e'(fault));
    read_percent = XGMII ? 65 : 30;
    run_fragmented(20);
    read_percent = 100;
    run_random(60);
    run_chaos(80);
    run_backpressure();
    run_flush();
    run_reset();

    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
