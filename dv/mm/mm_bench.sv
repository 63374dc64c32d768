// MAC merge testbench body, shared by the GMII and XGMII tops.

`timescale 1ns / 1ps

module mm_bench #(
    parameter bit XGMII = 1'b0,
    parameter string NAME = "tb_mac_merge_gmii",
    parameter bit MODEL = 1'b0  // the port is the testbench's own model
);
  import mtn_pkg::*;
  import mtn_mac_pkg::*;
  import mm_tb_pkg::*;

  localparam realtime CORE_HALF = 1.389ns;
  localparam realtime LINE_PERIOD = XGMII ? 6.4ns : 8.0ns;
  localparam realtime OCTET_TIME = LINE_PERIOD / (XGMII ? 8 : 1);
  localparam int unsigned CUT_GRAIN = XGMII ? 8 : 1;  // octets between preemption points
  localparam int unsigned TX_FIFO_DEPTH = 32;
  localparam int unsigned WATCHDOG_MS = 60;

  // An express copy or a hold is taken as seen by the transmitter this
  // long after its last word entered the lane or the hold input rose. It
  // covers the lane and level crossings and the framer pipeline.
  localparam realtime SEEN_AFTER = (XGMII ? 8 : 16) * LINE_PERIOD + 12 * 2 * CORE_HALF;

  // Frames reach their rx lane this soon after their last octet, express
  // frames also between the fragments of a preemptable frame
  localparam realtime RX_DELIVERY_BOUND = 200ns;

  localparam int VERIFY_TIME_MS = 1;
  localparam int VERIFY_LIMIT = 3;

  // CLOCKS AND RESETS
  logic clk = 1'b0;
  logic rx_clk = 1'b0;
  logic tx_clk = 1'b0;
  logic rst_n = 1'b1;
  logic rx_rst_n = 1'b1;
  logic tx_rst_n = 1'b1;

  always #(CORE_HALF) clk = !clk;
  // The partner's clock runs 100 ppm fast against the local transmit clock
  always #(LINE_PERIOD / 2 * 0.9999) rx_clk = !rx_clk;
  always #(LINE_PERIOD / 2) tx_clk = !tx_clk;

  // Master time follows simulation time, so it is the wire time itself
  time_bcast_t bcast = '0;
  always @(posedge clk) bcast.now.ns <= 30'(longint'($realtime / 1ns));

  // PORT
  logic                                           core_ready = 1'b0;
  logic       [CELL_W:0]                          buffer_use = '0;
  reg_req_t                                       req = '0;
  reg_rsp_t                                       rsp;
  logic                                           irq_error;
  logic       [     1:0]                          rx_valid;
  lane_word_t [     1:0]                          rx_word;
  logic       [     1:0]                          rx_ready;
  logic                                           rx_flush;
  logic       [     1:0]                          tx_valid = '0;
  lane_word_t [     1:0]                          tx_word = '0;
  logic       [     1:0]                          tx_ready;
  logic       [     1:0][$clog2(TX_FIFO_DEPTH):0] tx_space;
  logic                                           tx_active;
  logic                                           tx_flush;
  logic                                           txrec_valid;
  tx_record_t                                     txrec;
  logic                                           txrec_ready;
  logic                                           mm_hold = 1'b0;
  logic                                           preempt_active;
  logic                                           irq_merge;
  logic       [     7:0]                          gmii_rxd;
  logic                                           gmii_rx_dv;
  logic                                           gmii_rx_er;
  logic       [    63:0]                          xgmii_rxd;
  logic       [     7:0]                          xgmii_rxc;
  logic       [     7:0]                          gmii_txd;
  logic                                           gmii_tx_en;
  logic                                           gmii_tx_er;
  logic       [    63:0]                          xgmii_txd;
  logic       [     7:0]                          xgmii_txc;

  mm_port #(
      .XGMII        (XGMII),
      .TX_FIFO_DEPTH(TX_FIFO_DEPTH)
  ) u_port (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .core_ready_i    (core_ready),
      .reg_req_i       (req),
      .reg_rsp_o       (rsp),
      .time_bcast_i    (bcast),
      .buffer_use_i    (buffer_use),
      .irq_error_o     (irq_error),
      .rx_valid_o      (rx_valid),
      .rx_word_o       (rx_word),
      .rx_ready_i      (rx_ready),
      .rx_flush_o      (rx_flush),
      .tx_valid_i      (tx_valid),
      .tx_word_i       (tx_word),
      .tx_ready_o      (tx_ready),
      .tx_space_o      (tx_space),
      .tx_active_o     (tx_active),
      .tx_flush_o      (tx_flush),
      .txrec_valid_o   (txrec_valid),
      .txrec_o         (txrec),
      .txrec_ready_i   (txrec_ready),
      .mm_hold_i       (mm_hold),
      .preempt_active_o(preempt_active),
      .irq_merge_o     (irq_merge),
      .rx_clk_i        (rx_clk),
      .rx_rst_ni       (rx_rst_n),
      .gmii_rxd_i      (gmii_rxd),
      .gmii_rx_dv_i    (gmii_rx_dv),
      .gmii_rx_er_i    (gmii_rx_er),
      .xgmii_rxd_i     (xgmii_rxd),
      .xgmii_rxc_i     (xgmii_rxc),
      .tx_clk_i        (tx_clk),
      .tx_rst_ni       (tx_rst_n),
      .gmii_txd_o      (gmii_txd),
      .gmii_tx_en_o    (gmii_tx_en),
      .gmii_tx_er_o    (gmii_tx_er),
      .xgmii_txd_o     (xgmii_txd),
      .xgmii_txc_o     (xgmii_txc)
  );

  mm_partner #(
      .XGMII      (XGMII),
      .LINE_PERIOD(LINE_PERIOD)
  ) u_partner (
      .rx_clk_i    (rx_clk),
      .gmii_rxd_o  (gmii_rxd),
      .gmii_rx_dv_o(gmii_rx_dv),
      .gmii_rx_er_o(gmii_rx_er),
      .xgmii_rxd_o (xgmii_rxd),
      .xgmii_rxc_o (xgmii_rxc),
      .tx_clk_i    (tx_clk),
      .monitor_en_i(tx_rst_n),
      .gmii_txd_i  (gmii_txd),
      .gmii_tx_en_i(gmii_tx_en),
      .gmii_tx_er_i(gmii_tx_er),
      .xgmii_txd_i (xgmii_txd),
      .xgmii_txc_i (xgmii_txc)
  );

  // BOOKKEEPING
  int unsigned errors = 0;
  bit          trace = 0;  // +mm_trace prints the copies offered and every packet sent

  function automatic void fail(string message);
    $error("%s: %s at %0.1f ns", NAME, message, $realtime / 1ns);
    errors++;
  endfunction

  initial begin
    #(WATCHDOG_MS * 1ms);
    $fatal(1, "%s: watchdog expired", NAME);
  end

  int unsigned merge_interrupts = 0;
  always @(posedge clk) if (rst_n && irq_merge) merge_interrupts++;

  // Counters the testbench expects, from its own stimulus
  int unsigned want_assembly_errors = 0;
  int unsigned want_smd_errors = 0;
  int unsigned want_assembly_ok = 0;
  int unsigned want_frag_rx = 0;
  int unsigned want_frag_tx = 0;
  int unsigned want_holds = 0;
  int unsigned want_late = 0;
  int unsigned want_rx_frames = 0;
  longint unsigned want_rx_octets = 0;

`include "port_reg_access.svh"

  task automatic reg_expect(input logic [15:0] address, input logic [31:0] want, input string what);
    logic [31:0] value;
    reg_read(address, value);
    if (value !== want)
      fail($sformatf("%s: register %h reads %0d, expected %0d", what, address, value, want));
  endtask

  task automatic read_status(output verify_status_e verify, output bit active);
    logic [31:0] value;
    reg_read(MM_REG_STATUS, value);
    verify = verify_status_e'(value[2:0]);
    active = value[3];
  endtask

  task automatic expect_status(input verify_status_e want, input bit want_active,
                               input string what);
    verify_status_e verify;
    bit active;
    read_status(verify, active);
    if (verify != want || active != want_active)
      fail($sformatf(
           "%s: verify status %s active %0b, expected %s active %0b",
           what,
           verify.name(),
           active,
           want.name(),
           want_active
           ));
    repeat (12) @(posedge clk);
    if (preempt_active !== want_active)
      fail($sformatf("%s: preempt_active_o %0b, expected %0b", what, preempt_active, want_active));
  endtask

  // Settings: bit 0 pEnable, bit 1 disableVerify, bits 3:2 addFragSize
  int add_frag_size = 0;

  task automatic configure(bit enable, bit disable_verify, int add_frag);
    add_frag_size = add_frag;
    reg_write(MM_REG_CONTROL, 32'({add_frag[1:0], disable_verify, enable}));
  endtask

  // Waits up to the given time for the verify status, polling the register
  task automatic wait_status(input verify_status_e want, input realtime limit, input string what);
    verify_status_e verify;
    bit active;
    realtime deadline;
    deadline = $realtime + limit;
    do begin
      read_status(verify, active);
      if (verify == want) return;
      repeat (200) @(posedge clk);
    end while ($realtime < deadline);
    fail($sformatf(
         "%s: verify status %s after %0.1f us, expected %s",
         what,
         verify.name(),
         limit / 1us,
         want.name()
         ));
  endtask

  // TRANSMIT SIDE: COPIES FROM THE CORE
  typedef struct {
    bytes_t  data;        // as sent without FCS, padded
    bit      preempt;
    bit      late;        // expected back as a late record, never on the wire
    realtime offered;     // last word taken by the lane
    realtime wire_time;   // timestamp point on the wire
    bit      seen;
    bit      alone;       // express copy offered with no other waiting
    int      late_words;  // words of the late express copies just ahead, read and dropped first
  } copy_t;

  copy_t copies[int];
  int    next_copy = 0;
  int    lane_wire[2][$];     // copies expected on the wire, per lane in order
  int    lane_records[2][$];  // copies expected in records, per lane in order

  typedef struct {
    lane_word_t word;
    int         copy;
    bit         last;
  } feed_t;

  feed_t tx_queue[2][$];
  bit    tx_feed_enable = 1;
  bit    core_jitter = 0;
  int    late_words_ahead = 0;

  // One copy into its lane; a latest start goes in word 1. The tag edits
  // are those of the port MAC's reference model.
  task automatic send_tx(bytes_t data, bit preempt, latest_start_t latest = '0, bit late = 0,
                         tx_edit_t edit = '0);
    int unsigned words;
    int          id;
    bytes_t      on_wire;
    id = next_copy++;
    edit.length = LEN_W'(data.size());
    on_wire = bytes_t'(mac_tb_pkg::pad60(mac_tb_pkg::edit_frame(mac_tb_pkg::bytes_t'(data), edit)));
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
      if (word_index == 0) word.side = 64'(edit);
      if (word_index == 1) word.side = 64'(latest);
      tx_queue[preempt].push_back('{word: word, copy: id, last: word.eof});
    end
    copies[id] = '{
        data: on_wire,
        preempt: preempt,
        late: late,
        offered: 0,
        wire_time: 0,
        seen: 0,
        alone: 0,
        late_words: 0
    };
    if (!preempt && late) late_words_ahead += words;
    if (!preempt && !late) begin
      copies[id].late_words = late_words_ahead;
      late_words_ahead = 0;
    end
    if (!late) lane_wire[preempt].push_back(id);
    lane_records[preempt].push_back(id);
    if (late) want_late++;
  endtask

  always @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (tx_valid[lane] && tx_ready[lane]) begin
        feed_t item;
        item = tx_queue[lane].pop_front();
        if (item.last) begin
          copies[item.copy].offered = $realtime;
          copies[item.copy].alone   = lane == 0 && lane_wire[0].size() == 1;
        end
        if (trace && item.last)
          $display(
              "%0.1f ns offered frame %0d on lane %0d%s",
              $realtime / 1ns,
              frame_number(
                  copies[item.copy].data
              ),
              lane,
              copies[item.copy].late ? ", late" : ""
          );
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      tx_valid[lane] <= tx_feed_enable && tx_queue[lane].size() > 0
                        && !(core_jitter && $urandom_range(
          0, 2
      ) == 0);
      if (tx_queue[lane].size() > 0) tx_word[lane] <= tx_queue[lane][0].word;
    end
  end

  // With jitter the core side pauses at random on the tx lanes, the record
  // port and the rx lanes
  always @(posedge clk) begin
    txrec_ready <= !(core_jitter && $urandom_range(0, 1) == 0);
    rx_ready <= core_jitter ? 2'($urandom_range(0, 3)) | 2'($urandom_range(0, 3)) : 2'b11;
  end

  bit expect_active = 0;  // fragments allowed: verification succeeded or disabled
  realtime pause_from = 0;  // received PAUSE time as the wire must show it
  realtime pause_to = 0;

  // HOLD
  realtime hold_rise[$];
  realtime hold_fall[$];  // one behind hold_rise while the hold is on

  task automatic set_hold(bit value);
    @(posedge clk);
    if (value && !mm_hold) begin
      hold_rise.push_back($realtime);
      if (expect_active) want_holds++;
    end
    if (!value && mm_hold) hold_fall.push_back($realtime);
    mm_hold <= value;
  endtask

  // TRANSMIT CHECKER
  // Every packet from the port is checked against the byte rules of the
  // standard, reassembled and matched with the copy expected next.
  bit tx_open = 0;
  int tx_open_copy;
  int tx_frame_count;
  int tx_last_frame_count = 3;  // the first frame after a tx reset is number 0
  int tx_next_frag;
  logic [31:0] tx_state;
  int unsigned tx_sent;  // octets of the open frame already checked
  realtime tx_open_stamp;
  int unsigned verifies_seen = 0;
  int unsigned responds_seen = 0;
  int unsigned responds_in_frame = 0;  // sent between two fragments
  bytes_t pauses_sent[$];  // PAUSE frames of the port
  int unsigned pauses_in_frame = 0;
  realtime respond_starts[$];
  realtime verify_starts[$];
  int unsigned tx_packets_first = 1;  // the next packet follows a reset or idle start

  function automatic bit data_equal(bytes_t seen, bytes_t want, int unsigned first);
    if (first + seen.size() > want.size()) return 0;
    foreach (seen[index]) if (seen[index] != want[first+index]) return 0;
    return 1;
  endfunction

  // An express copy is ready once its last word is in the lane. One behind
  // late copies is ready only after they were found late at a packet
  // boundary, no earlier than the end of the packet before, and their words
  // were read and dropped, taken here at one word a tx cycle.
  realtime last_packet_end = 0;

  function automatic realtime ready_time(copy_t copy);
    realtime after_drop;
    after_drop = last_packet_end + copy.late_words * LINE_PERIOD;
    if (copy.late_words > 0 && after_drop > copy.offered) return after_drop + SEEN_AFTER;
    return copy.offered + SEEN_AFTER;
  endfunction

  // The last octet a fragment may carry, given the express copies waiting
  // and the holds: the first legal preemption point after each was seen
  function automatic int unsigned allowed_end(mpacket_t packet, int unsigned length,
                                              int unsigned first);
    int unsigned limit;
    limit = length;
    // Only the next express copy can request a cut
    for (int index = 0; index < lane_wire[0].size() && index < 1; index++) begin
      copy_t   copy;
      realtime seen_at;
      copy = copies[lane_wire[0][index]];
      if (copy.offered == 0) continue;
      seen_at = ready_time(copy);
      if (seen_at < packet.end_time) limit = min_cut(limit, packet, length, first, seen_at);
    end
    // A hold binds a fragment only if it lasts past the fragment's end
    foreach (hold_rise[index]) begin
      realtime seen_at;
      seen_at = hold_rise[index] + SEEN_AFTER;
      if (index < hold_fall.size() && hold_fall[index] <= packet.end_time) continue;
      if (seen_at < packet.end_time) limit = min_cut(limit, packet, length, first, seen_at);
    end
    return limit;
  endfunction

  function automatic int unsigned min_cut(int unsigned limit, mpacket_t packet, int unsigned length,
                                          int unsigned first, realtime seen_at);
    int unsigned reached;
    int unsigned cut;
    reached = first;
    if (seen_at > packet.first_time)
      reached = first + int'((seen_at - packet.first_time) / OCTET_TIME) + 1;
    cut = earliest_cut(length, first, reached, add_frag_size, CUT_GRAIN);
    return (cut < limit) ? cut : limit;
  endfunction

  // Worst time from the last word of an express copy to the end of the
  // fragment cut for it, over fragments cut past their minimum size, where
  // the cut shows when the transmitter saw the copy
  realtime cut_reaction_worst = 0;

  function automatic void note_reaction(mpacket_t packet, int unsigned first);
    copy_t   copy;
    realtime reaction;
    if (lane_wire[0].size() == 0 || packet.data.size() <= min_frag_data(add_frag_size) + CUT_GRAIN)
      return;
    copy = copies[lane_wire[0][0]];
    if (copy.offered == 0 || copy.late_words > 0 || copy.offered < packet.first_time) return;
    reaction = packet.first_time + packet.data.size() * OCTET_TIME - copy.offered;
    if (reaction > cut_reaction_worst) cut_reaction_worst = reaction;
  endfunction

  // No preemptable packet may start while an express copy has waited or a
  // hold has been on for longer than the crossing
  function automatic void check_start_allowed(mpacket_t packet);
    for (int index = 0; index < lane_wire[0].size() && index < 1; index++) begin
      copy_t copy;
      copy = copies[lane_wire[0][index]];
      if (packet.start_time > pause_from - SEEN_AFTER && packet.start_time < pause_to + SEEN_AFTER)
        continue;
      if (copy.offered != 0 && ready_time(copy) < packet.start_time)
        fail($sformatf(
             "preemptable %s packet started %0.1f ns after express frame %0d was offered",
             kind_name(
                 packet.kind
             ),
             (packet.start_time - copy.offered) / 1ns,
             frame_number(
                 copy.data
             )
             ));
    end
    if (!expect_active) return;
    foreach (hold_rise[index]) begin
      if (hold_rise[index] + SEEN_AFTER < packet.start_time
          && (index >= hold_fall.size() || hold_fall[index] > packet.start_time))
        fail($sformatf("preemptable %s packet started during a hold", kind_name(packet.kind)));
    end
  endfunction

  // No new frame starts inside a received PAUSE time
  function automatic void check_pause(mpacket_t packet);
    if (packet.start_time > pause_from && packet.start_time < pause_to)
      fail($sformatf(
           "%s packet started %0.1f ns into a PAUSE time",
           kind_name(
               packet.kind
           ),
           (packet.start_time - pause_from) / 1ns
           ));
  endfunction

  // Worst wait of an express copy from its last word to its first octet
  // after the SFD, with only preemptable traffic ahead
  realtime         express_wait_worst = 0;

  int              done_order             [$];  // sent copies in the order they ended
  int unsigned     want_tx_frames = 0;
  longint unsigned want_tx_octets = 0;

  function automatic void copy_done(int id, realtime stamp);
    copies[id].seen = 1;
    copies[id].wire_time = stamp;
    done_order.push_back(id);
    want_tx_frames++;
    want_tx_octets += copies[id].data.size() + 4;
    if (!copies[id].preempt && copies[id].alone && stamp - copies[id].offered > express_wait_worst)
      express_wait_worst = stamp - copies[id].offered;
  endfunction

  function automatic bit is_pause_frame(bytes_t data);
    logic [47:0] destination;
    if (data.size() != 60) return 0;
    for (int index = 0; index < 6; index++) destination[47-8*index-:8] = data[index];
    return destination == 48'h0180_C200_0001 && data[12] == 8'h88 && data[13] == 8'h08;
  endfunction

  function automatic void check_tx_packet(mpacket_t packet);
    int unsigned want_preamble;
    if (trace)
      $display(
          "%0.1f ns tx %s count %0d frag %0d, %0d octets (frame %0d) %0.1f to %0.1f ns, gap %0d",
          $realtime / 1ns,
          kind_name(
              packet.kind
          ),
          packet.frame_count,
          packet.frag_count,
          packet.data.size(),
          frame_number(
              packet.data
          ),
          packet.start_time / 1ns,
          packet.end_time / 1ns,
          packet.gap_before
      );
    if (packet.error) fail($sformatf("%s packet with an error", kind_name(packet.kind)));
    want_preamble = (packet.kind == MP_CONTINUE) ? 6 : 7;
    if (packet.kind == MP_UNKNOWN) begin
      fail("packet with an unknown delimiter");
      return;
    end
    if (packet.preamble != want_preamble)
      fail($sformatf(
           "%s packet with %0d preamble octets, expected %0d",
           kind_name(
               packet.kind
           ),
           packet.preamble,
           want_preamble
           ));
    if (!tx_packets_first) begin
      if (!XGMII && packet.gap_before < 12)
        fail($sformatf(
             "gap of %0d octets before a %s packet", packet.gap_before, kind_name(packet.kind)));
      if (XGMII && packet.gap_before < 9)
        fail($sformatf(
             "gap of %0d octets before a %s packet", packet.gap_before, kind_name(packet.kind)));
    end
    tx_packets_first = 0;

    case (packet.kind)
      MP_VERIFY: begin
        if (!verify_ok(packet)) fail("malformed verify mPacket");
        verifies_seen++;
        verify_starts.push_back(packet.start_time);
        if (tx_open) fail("verify sent while a preemptable frame was open");
      end
      MP_RESPOND: begin
        if (!verify_ok(packet)) fail("malformed respond mPacket");
        responds_seen++;
        respond_starts.push_back(packet.start_time);
        if (tx_open) responds_in_frame++;
      end
      MP_EXPRESS: begin
        if (packet.trailer != fcs32(packet.data)) fail("express packet with a bad FCS");
        // PAUSE frames of the port go through the express MAC
        if (is_pause_frame(packet.data)) begin
          pauses_sent.push_back(packet.data);
          if (tx_open) pauses_in_frame++;
          want_tx_frames++;
          want_tx_octets += 64;
          return;
        end
        check_pause(packet);
        if (lane_wire[0].size() > 0 && packet.data == copies[lane_wire[0][0]].data) begin
          copy_done(lane_wire[0].pop_front(), packet.first_time);
        end else if (lane_wire[1].size() > 0 && packet.data == copies[lane_wire[1][0]].data) begin
          if (expect_active) fail("preemptable copy sent with SMD-E while preemption was active");
          if (tx_open) fail("preemptable copy started while another was open");
          check_start_allowed(packet);
          copy_done(lane_wire[1].pop_front(), packet.first_time);
        end else begin
          fail($sformatf(
               "express packet of %0d octets (frame %0d) matches no copy expected next",
               packet.data.size(),
               frame_number(
                   packet.data
               )
               ));
        end
      end
      MP_START: begin
        bytes_t want;
        if (!expect_active) fail("SMD-S sent while preemption was not active");
        if (tx_open) fail("SMD-S sent before the open frame ended");
        if (packet.frame_count != (tx_last_frame_count + 1) % 4)
          fail($sformatf(
               "SMD-S%0d after a frame with count %0d", packet.frame_count, tx_last_frame_count));
        tx_last_frame_count = packet.frame_count;
        check_start_allowed(packet);
        check_pause(packet);
        if (lane_wire[1].size() == 0) begin
          fail("SMD-S with no preemptable copy expected");
          tx_open = 0;
          return;
        end
        tx_open_copy = lane_wire[1][0];
        want = copies[tx_open_copy].data;
        if (!data_equal(packet.data, want, 0))
          fail($sformatf("SMD-S fragment data differs from frame %0d", frame_number(want)));
        tx_state = crc_step(CRC_START, packet.data);
        tx_open_stamp = packet.first_time;
        if (packet.trailer == fcs_of_state(tx_state)) begin
          if (packet.data.size() != want.size()) fail("SMD-S frame ended with an FCS too early");
          copy_done(lane_wire[1].pop_front(), tx_open_stamp);
        end else if (packet.trailer == mcrc_of_state(tx_state)) begin
          if (packet.data.size() < min_frag_data(add_frag_size))
            fail($sformatf(
                 "first fragment of %0d octets under the minimum of %0d",
                 packet.data.size(),
                 min_frag_data(
                     add_frag_size
                 )
                 ));
          if (want.size() - packet.data.size() < FINAL_MIN_DATA)
            fail($sformatf(
                 "first fragment left %0d octets, under a minimum frame",
                 want.size() - packet.data.size()
                 ));
          if (packet.data.size() % CUT_GRAIN != 0)
            fail($sformatf(
                 "first fragment cut after %0d octets, off the %0d-octet grid",
                 packet.data.size(),
                 CUT_GRAIN
                 ));
          if (packet.data.size() > allowed_end(packet, want.size(), 0))
            fail($sformatf(
                 "first fragment ran to %0d octets past a preemption point at %0d",
                 packet.data.size(),
                 allowed_end(
                     packet, want.size(), 0
                 )
                 ));
          note_reaction(packet, 0);
          tx_open = 1;
          tx_frame_count = packet.frame_count;
          tx_next_frag = 0;
          tx_sent = packet.data.size();
        end else begin
          fail("SMD-S fragment ends with neither FCS nor mCRC");
        end
      end
      MP_CONTINUE: begin
        bytes_t want;
        if (!tx_open) begin
          fail("SMD-C with no open frame");
          return;
        end
        want_frag_tx++;
        check_start_allowed(packet);
        want = copies[tx_open_copy].data;
        if (packet.frame_count != tx_frame_count)
          fail($sformatf("SMD-C%0d in frame with SMD-S%0d", packet.frame_count, tx_frame_count));
        if (packet.frag_count != tx_next_frag)
          fail($sformatf("fragment count %0d, expected %0d", packet.frag_count, tx_next_frag));
        tx_next_frag = (tx_next_frag + 1) % 4;
        if (!data_equal(packet.data, want, tx_sent))
          fail($sformatf(
               "continuation data differs from frame %0d at octet %0d", frame_number(want), tx_sent
               ));
        tx_state = crc_step(tx_state, packet.data);
        if (packet.trailer == fcs_of_state(tx_state)) begin
          if (tx_sent + packet.data.size() != want.size())
            fail("final fragment ended with an FCS too early");
          if (packet.data.size() < FINAL_MIN_DATA)
            fail($sformatf("final fragment of %0d octets", packet.data.size()));
          tx_open = 0;
          copy_done(lane_wire[1].pop_front(), tx_open_stamp);
        end else if (packet.trailer == mcrc_of_state(tx_state)) begin
          if (!expect_active) fail("frame cut again after preemption stopped being active");
          if (packet.data.size() < min_frag_data(add_frag_size))
            fail($sformatf(
                 "continuation of %0d octets under the minimum of %0d",
                 packet.data.size(),
                 min_frag_data(
                     add_frag_size
                 )
                 ));
          if (want.size() - tx_sent - packet.data.size() < FINAL_MIN_DATA)
            fail("continuation left less than a minimum frame");
          if ((tx_sent + packet.data.size()) % CUT_GRAIN != 0)
            fail($sformatf(
                 "continuation cut after frame octet %0d, off the %0d-octet grid",
                 tx_sent + packet.data.size(),
                 CUT_GRAIN
                 ));
          if (expect_active && tx_sent + packet.data.size() > allowed_end(
                  packet, want.size(), tx_sent
              ))
            fail($sformatf(
                 "continuation ran to octet %0d past a preemption point at %0d",
                 tx_sent + packet.data.size(),
                 allowed_end(
                     packet, want.size(), tx_sent
                 )
                 ));
          note_reaction(packet, tx_sent);
          tx_sent += packet.data.size();
        end else begin
          fail("continuation ends with neither FCS nor mCRC");
          tx_open = 0;
        end
      end
      default: ;
    endcase
  endfunction

  always @(posedge tx_clk) begin
    while (u_partner.received.size() > 0) begin
      mpacket_t packet;
      packet = u_partner.received.pop_front();
      check_tx_packet(packet);
      last_packet_end = packet.end_time;
    end
  end

  // Records: one per copy, in each lane's order, the egress stamp within a
  // line period of the wire
  tx_record_t records[$];
  always @(posedge clk) if (rst_n && txrec_valid && txrec_ready) records.push_back(txrec);

  initial begin
    forever begin
      tx_record_t record;
      int         id;
      wait (records.size() > 0);
      record = records.pop_front();
      if (lane_records[record.preempt].size() == 0) begin
        fail($sformatf("tx record on lane %0d with no copy expected", record.preempt));
        continue;
      end
      id = lane_records[record.preempt].pop_front();
      if (copies[id].late) begin
        if (record.sent || !record.late) fail("late copy returned without sent 0 and late 1");
        continue;
      end
      if (!record.sent || record.late)
        fail($sformatf("record of a sent copy has sent %0b late %0b", record.sent, record.late));
      for (int wait_cycles = 0; wait_cycles < 2000 && !copies[id].seen; wait_cycles++)
      @(posedge clk);
      if (!copies[id].seen) begin
        fail("tx record returned for a copy never seen on the wire");
        continue;
      end
      if (done_order.size() == 0 || done_order[0] != id)
        fail($sformatf(
             "record of frame %0d out of the order in which copies ended",
             frame_number(
                 copies[id].data
             )
             ));
      foreach (done_order[index]) begin
        if (done_order[index] == id) begin
          done_order.delete(index);
          break;
        end
      end
      if (real'(record.egress_ts.ns) < copies[id].wire_time / 1ns - LINE_PERIOD / 1ns
          || real'(record.egress_ts.ns) > copies[id].wire_time / 1ns + LINE_PERIOD / 1ns)
        fail($sformatf(
             "egress timestamp %0d ns, wire %0.1f ns (lane %0d)",
             record.egress_ts.ns,
             copies[id].wire_time / 1ns,
             record.preempt
             ));
    end
  end

  int unsigned format_errors_seen = 0;

  task automatic wait_tx_done(input string what, input realtime limit = 200us);
    realtime deadline;
    deadline = $realtime + limit;
    while ((tx_queue[0].size() > 0 || tx_queue[1].size() > 0 || lane_wire[0].size() > 0
            || lane_wire[1].size() > 0) && $realtime < deadline)
      @(posedge tx_clk);
    repeat (400) @(posedge clk);
    if (u_partner.u_monitor.format_errors != format_errors_seen) begin
      fail($sformatf(
           "%s: %0d line format errors, the last: %s",
           what,
           u_partner.u_monitor.format_errors - format_errors_seen,
           u_partner.u_monitor.last_format_error
           ));
      format_errors_seen = u_partner.u_monitor.format_errors;
    end
    if (lane_wire[0].size() + lane_wire[1].size() > 0) begin
      fail($sformatf(
           "%s: %0d express and %0d preemptable copies never sent",
           what,
           lane_wire[0].size(),
           lane_wire[1].size()
           ));
      lane_wire[0].delete();
      lane_wire[1].delete();
      tx_queue[0].delete();
      tx_queue[1].delete();
    end
    if (lane_records[0].size() + lane_records[1].size() > 0) begin
      fail($sformatf(
           "%s: %0d tx records missing", what, lane_records[0].size() + lane_records[1].size()));
      lane_records[0].delete();
      lane_records[1].delete();
    end
  endtask

  // RECEIVE SIDE: LANES TO THE CORE
  typedef struct {
    bytes_t      data;
    int          mark;            // partner's mark of the timestamp octet
    int          express_before;  // lane 0 deliveries due before this one
    int          last_mark;       // mark of the final fragment
    int unsigned last_octets;     // octets of the final fragment after its mark
  } rx_expect_t;

  rx_expect_t  rx_expected           [2]           [$];
  int unsigned rx_delivered          [2] = '{0, 0};
  int unsigned rx_bad_allowed        [2] = '{0, 0};
  int unsigned rx_bad_seen           [2] = '{0, 0};
  int unsigned rx_express_queued = 0;
  bytes_t      rx_partial            [2];
  bit          rx_in_frame           [2] = '{0, 0};
  ts_t         rx_ts                 [2];

  always @(posedge clk) begin
    // A flush ends the partial frames of an rx reset
    if (rx_flush) rx_in_frame = '{0, 0};
    for (int lane = 0; lane < 2; lane++) begin
      if (rx_valid[lane] && rx_ready[lane]) begin
        lane_word_t word;
        word = rx_word[lane];
        if (word.sof) begin
          if (rx_in_frame[lane]) fail($sformatf("sof inside a frame on rx lane %0d", lane));
          rx_in_frame[lane] = 1;
          rx_partial[lane].delete();
          rx_ts[lane] = ts_t'(word.side[$bits(ts_t)-1:0]);
        end else if (!rx_in_frame[lane]) begin
          fail($sformatf("word outside a frame on rx lane %0d", lane));
        end
        for (int index = 0; index < 16; index++)
        if (!word.eof || index <= word.last_bytes)
          rx_partial[lane].push_back(word.data[8*index+:8]);
        if (word.eof && rx_in_frame[lane]) begin
          rx_status_t status;
          status = rx_status_t'(word.side[$bits(rx_status_t)-1:0]);
          rx_in_frame[lane] = 0;
          if (status.eop_error) begin
            rx_bad_seen[lane]++;
            if (rx_bad_seen[lane] > rx_bad_allowed[lane])
              fail($sformatf("frame closed with eop_error on rx lane %0d, none expected", lane));
          end else begin
            check_rx_frame(lane, rx_partial[lane], status);
          end
        end
      end
    end
  end

  function automatic void check_rx_frame(int lane, bytes_t data, rx_status_t status);
    rx_expect_t want;
    realtime    wire_at;
    if (rx_expected[lane].size() == 0) begin
      fail($sformatf(
           "frame %0d of %0d octets on rx lane %0d, none expected",
           frame_number(
               data
           ),
           data.size(),
           lane
           ));
      return;
    end
    want = rx_expected[lane].pop_front();
    rx_delivered[lane]++;
    if (data != want.data) begin
      fail($sformatf(
           "rx lane %0d delivered frame %0d (%0d octets), expected frame %0d (%0d)",
           lane,
           frame_number(
               data
           ),
           data.size(),
           frame_number(
               want.data
           ),
           want.data.size()
           ));
      return;
    end
    if (status.length != data.size())
      fail($sformatf("rx length %0d for %0d octets", status.length, data.size()));
    wire_at = u_partner.mark_time(want.mark);
    if (real'(rx_ts[lane].ns) < wire_at / 1ns - LINE_PERIOD / 1ns
        || real'(rx_ts[lane].ns) > wire_at / 1ns + LINE_PERIOD / 1ns)
      fail($sformatf(
           "rx lane %0d timestamp %0d ns, wire %0.1f ns", lane, rx_ts[lane].ns, wire_at / 1ns));
    if (lane == 1 && rx_delivered[0] < want.express_before)
      fail($sformatf(
           "preemptable frame %0d delivered before the express frames sent inside it",
           frame_number(
               data
           )
           ));
    begin
      realtime last_octet;
      last_octet = u_partner.mark_time(want.last_mark) + want.last_octets * OCTET_TIME;
      // The model writes a frame only once it has ended, so a long frame
      // ahead in the lane and a core reading every other cycle delay it
      if (MODEL) last_octet += 2 * 96 * 4 * CORE_HALF;
      if ($realtime > last_octet + RX_DELIVERY_BOUND)
        fail($sformatf(
             "frame %0d reached lane %0d %0.1f ns after its last octet",
             frame_number(
                 data
             ),
             lane,
             ($realtime - last_octet) / 1ns
             ));
    end
  endfunction

  task automatic wait_rx_done(input string what);
    u_partner.wait_sent();
    for (int cycles = 0; cycles < 4000; cycles++) begin
      if (rx_expected[0].size() == 0 && rx_expected[1].size() == 0) break;
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    if (rx_expected[0].size() + rx_expected[1].size() > 0) begin
      fail($sformatf(
           "%s: %0d express and %0d preemptable frames never delivered",
           what,
           rx_expected[0].size(),
           rx_expected[1].size()
           ));
      rx_expected[0].delete();
      rx_expected[1].delete();
    end
  endtask

  // PARTNER STIMULUS
  int frame_serial = 0;
  int partner_frame_count = 0;

  function automatic bytes_t new_frame(int unsigned length);
    return make_frame(length, frame_serial++);
  endfunction

  task automatic rx_express(bytes_t data);
    int mark;
    u_partner.send_express(data, mark);
    rx_express_queued++;
    want_rx_frames++;
    want_rx_octets += data.size() + 4;
    rx_expected[0].push_back('{data: data, mark: mark, express_before: 0, last_mark: mark,
                             last_octets: data.size() + 4});
  endtask

  typedef enum {
    INJECT_NONE,
    INJECT_NO_START,     // the SMD-S fragment is lost
    INJECT_FRAG_COUNT,   // a continuation skips a fragment count
    INJECT_FRAME_COUNT,  // a continuation carries another frame count
    INJECT_BAD_MCRC,     // a non-final continuation has a wrong mCRC
    INJECT_BAD_FCS,      // the final fragment has a wrong FCS
    INJECT_SHORT,        // a non-final continuation under 60 octets
    INJECT_NO_FINAL,     // the final fragment is lost, the next frame starts
    INJECT_NO_MIDDLE,    // a continuation is lost
    INJECT_SYMBOL,       // a symbol error inside a continuation
    INJECT_FRAG_CODE,    // a frag count octet that is none of the four codes
    INJECT_LONG          // more data octets than the length limit allows
  } inject_e;

  // Legal preemption points at random, with the partner's own fragment size
  function automatic void random_cuts(int unsigned length, int add_frag, int unsigned most,
                                      ref int unsigned cuts[$]);
    int unsigned first;
    cuts.delete();
    first = 0;
    while (cuts.size() < most) begin
      int unsigned low;
      int unsigned high;
      low  = first + min_frag_data(add_frag);
      high = length - FINAL_MIN_DATA;
      if (low > high) break;
      if (high > low + 200) high = low + 200;
      first = $urandom_range(low, high);
      cuts.push_back(first);
    end
  endfunction

  // One preemptable frame from the partner, with express frames between its
  // fragments and at most one fault. at is the fragment index that a fault
  // hits (1 is the first continuation).
  task automatic rx_preemptable(bytes_t frame, int unsigned cuts[$], int express_between,
                                inject_e inject = INJECT_NONE, int at = 1);
    fragment_t pieces        [$];
    int        marks         [$];
    int        continuations;
    fragment_frame(frame, partner_frame_count, cuts, pieces);
    partner_frame_count = (partner_frame_count + 1) % 4;
    continuations = pieces.size() - 1;
    case (inject)
      INJECT_FRAG_COUNT: pieces[at].frag_count = (pieces[at].frag_count + 1) % 4;
      INJECT_FRAME_COUNT: pieces[at].frame_count = (pieces[at].frame_count + 1) % 4;
      INJECT_FRAG_CODE: pieces[at].frag_count = 99;
      INJECT_BAD_MCRC, INJECT_BAD_FCS: pieces[at].trailer ^= 32'h0100_0000;
      default: ;
    endcase
    foreach (pieces[index]) begin
      int mark;
      if (inject == INJECT_NO_START && index == 0) continue;
      if (inject == INJECT_NO_FINAL && index == pieces.size() - 1) continue;
      if (inject == INJECT_NO_MIDDLE && index == at) continue;
      u_partner.send_fragment(
          pieces[index], mark,
          (inject == INJECT_SYMBOL && index == at) ? 8 + pieces[index].data.size() / 2 : -1);
      marks.push_back(mark);
      if (index < pieces.size() - 1)
        repeat (express_between) rx_express(new_frame($urandom_range(60, 200)));
    end

    // Expected effect, from the reassembly rules of the specification. A
    // continuation counts as a fragment when its SMD-C is accepted.
    case (inject)
      INJECT_NONE: begin
        rx_expected[1].push_back('{data: frame, mark: marks[0],
                                 express_before: rx_express_queued,
                                 last_mark: marks[marks.size()-1],
                                 last_octets: pieces[pieces.size()-1].data.size() + 4});
        want_frag_rx += continuations;
        want_assembly_ok++;
        want_rx_frames++;
        want_rx_octets += frame.size() + 4;
      end
      INJECT_NO_START: want_smd_errors += continuations;
      INJECT_FRAG_COUNT, INJECT_FRAME_COUNT, INJECT_FRAG_CODE: begin
        want_frag_rx += at - 1;
        want_assembly_errors++;
        want_smd_errors += continuations - at;
        rx_bad_allowed[1]++;
      end
      INJECT_BAD_MCRC, INJECT_SHORT, INJECT_BAD_FCS, INJECT_SYMBOL, INJECT_LONG: begin
        want_frag_rx += at;
        want_assembly_errors++;
        want_smd_errors += continuations - at;
        rx_bad_allowed[1]++;
      end
      INJECT_NO_FINAL: begin
        // Counted when the next SMD-S arrives
        want_frag_rx += continuations - 1;
        want_assembly_errors++;
        rx_bad_allowed[1]++;
      end
      INJECT_NO_MIDDLE: begin
        // The next continuation has the wrong count, and any later are alone
        want_frag_rx += at - 1;
        want_assembly_errors++;
        want_smd_errors += continuations - at - 1;
        rx_bad_allowed[1]++;
      end
      default: ;
    endcase
  endtask

  task automatic check_rx_counters(input string what, input bit with_fragments = 1);
    logic [31:0] low;
    repeat (200) @(posedge clk);
    reg_expect(MM_REG_RX_FRAMES, want_rx_frames, {what, ": frames received"});
    reg_read(MM_REG_RX_OCTETS, low);
    if (low != want_rx_octets[31:0])
      fail($sformatf("%s: %0d octets received, expected %0d", what, low, want_rx_octets));
    reg_expect(MM_REG_ASSEMBLY_ERRORS, want_assembly_errors, {what, ": assembly errors"});
    reg_expect(MM_REG_SMD_ERRORS, want_smd_errors, {what, ": SMD errors"});
    reg_expect(MM_REG_ASSEMBLY_OK, want_assembly_ok, {what, ": assemblies OK"});
    if (with_fragments) reg_expect(MM_REG_FRAG_RX, want_frag_rx, {what, ": fragments received"});
  endtask

  task automatic check_tx_counters(input string what);
    logic [31:0] low;
    repeat (200) @(posedge clk);
    reg_expect(MM_REG_TX_FRAMES, want_tx_frames, {what, ": frames sent"});
    reg_read(MM_REG_TX_OCTETS, low);
    if (low != want_tx_octets[31:0])
      fail($sformatf("%s: %0d octets sent, expected %0d", what, low, want_tx_octets));
    reg_expect(MM_REG_FRAG_TX, want_frag_tx, {what, ": fragments sent"});
    reg_expect(MM_REG_HOLDS, want_holds, {what, ": holds"});
    reg_expect(MM_REG_LATE, want_late, {what, ": late copies"});
  endtask

  task automatic clear_counters();
    reg_write(MM_REG_COUNTER_CLEAR, 32'h1);
    want_assembly_errors = 0;
    want_smd_errors = 0;
    want_assembly_ok = 0;
    want_frag_rx = 0;
    want_frag_tx = 0;
    want_holds = 0;
    want_late = 0;
    want_tx_frames = 0;
    want_tx_octets = 0;
    want_rx_frames = 0;
    want_rx_octets = 0;
  endtask

  `include "mm_scenarios.svh"

endmodule
