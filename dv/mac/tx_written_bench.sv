// Records lost in a tx reset: the port's written count and the tracker's outcome per copy.

`timescale 1ns / 1ps

module tx_written_bench #(
    parameter bit XGMII = 1'b0,
    parameter string NAME = "tb_tx_written_gmii"
);
  import mtn_pkg::*;
  import mac_tb_pkg::*;

  localparam realtime CORE_HALF = 1.389ns;
  localparam realtime LINE_PERIOD = XGMII ? 6.4ns : 8.0ns;
  localparam int unsigned TX_FIFO_DEPTH = 32;
  localparam int unsigned PORT_INDEX = 0;
  localparam int unsigned ROUNDS = 24;
  localparam int unsigned WATCHDOG_NS = 20_000_000;
  localparam int unsigned ROUND_TIMEOUT = 40_000;  // core cycles
  localparam int unsigned MOST_PER_LANE = 6;  // below the tracker's 8 pending copies

  // CLOCKS AND RESETS
  logic clk = 1'b0;
  logic tx_clk = 1'b0;
  logic rx_clk = 1'b0;
  logic rst_n = 1'b1;
  logic tx_rst_n = 1'b1;
  logic rx_rst_n = 1'b1;

  always #(CORE_HALF) clk = !clk;
  always #(LINE_PERIOD / 2) tx_clk = !tx_clk;
  always #(LINE_PERIOD / 2) rx_clk = !rx_clk;

  time_bcast_t bcast = '0;
  always @(posedge clk) bcast.now.ns <= 30'($realtime / 1ns);

  // PORT
  logic                                           core_ready = 1'b0;
  reg_req_t                                       req = '0;
  reg_rsp_t                                       rsp;
  logic       [     1:0]                          rx_valid;
  lane_word_t [     1:0]                          rx_word;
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
  logic                                           tx_written_valid;
  logic       [     1:0][                    3:0] tx_written;
  logic                                           irq_error;
  logic       [CELL_W:0]                          buffer_use = '0;
  logic                                           mm_hold = 1'b0;
  gate_gen_t                                      gate_generation = '0;
  logic       [     1:0]                          rx_ready = 2'b11;
  logic       [     7:0]                          gmii_rxd = '0;
  logic                                           gmii_rx_dv = 1'b0;
  logic                                           gmii_rx_er = 1'b0;
  logic       [    63:0]                          xgmii_rxd = {8{8'h07}};
  logic       [     7:0]                          xgmii_rxc = 8'hFF;
  logic                                           preempt_active;
  logic                                           irq_merge;
  logic       [     7:0]                          gmii_txd;
  logic                                           gmii_tx_en;
  logic                                           gmii_tx_er;
  logic       [    63:0]                          xgmii_txd;
  logic       [     7:0]                          xgmii_txc;

`include "port_dut.svh"

  // TRACKER
  // Port 0 is the port under test and port 1 stays idle. Holding the
  // release claim keeps the tracker from taking records, so they stay in
  // the crossing.
  logic                          pend_valid = 1'b0;
  lane_t                         pend_lane = '0;
  copy_t                         pend_copy = '0;
  logic                          rel_claim = 1'b0;
  logic       [1:0]              tracker_txrec_ready;
  logic       [1:0]              flush_busy;
  logic                          sev_valid;
  stat_event_t                   sev;
  logic       [1:0][31:0]        unused_port_counts;
  logic       [2:0][31:0]        sent_count;
  logic       [2:0][31:0]        drop_count;

  /* verilator lint_off PINCONNECTEMPTY */
  mtn_tx_tracker #(
      .N_LINE_PORTS(2),
      .N_GMII      (XGMII ? 0 : 2)
  ) u_tracker (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .pend_valid_i      (pend_valid),
      .pend_lane_i       (pend_lane),
      .pend_copy_i       (pend_copy),
      .pend_class_i      ('0),
      .pend_close_i      ('0),
      .pend_return_i     (1'b0),
      .pending_full_o    (),
      .txrec_valid_i     ({1'b0, txrec_valid}),
      .txrec_i           ({tx_record_t'('0), txrec}),
      .txrec_ready_o     (tracker_txrec_ready),
      .tx_flush_i        ({1'b0, tx_flush}),
      .tx_written_valid_i({1'b0, tx_written_valid}),
      .tx_written_i      ({8'h00, tx_written}),
      .tx_sent_i         ({16'h0000, dut.tx_sent_o}),
      .flush_busy_o      (flush_busy),
      .ret_valid_o       (),
      .ret_length_o      (),
      .ret_classes_o     (),
      .ret_take_i        (1'b0),
      .ret_take_lane_i   ('0),
      .ret_take_class_i  ('0),
      .ret_drop_i        (1'b0),
      .ret_copy_o        (),
      .drop_valid_i      (1'b0),
      .drop_lane_i       ('0),
      .drop_class_i      ('0),
      .drop_copy_i       ('0),
      .drop_return_i     (1'b0),
      .discard_valid_i   (1'b0),
      .discard_port_i    ('0),
      .discard_class_i   ('0),
      .discard_copy_i    ('0),
      .discard_room_o    (),
      .host_sent_valid_i (1'b0),
      .host_sent_copy_i  ('0),
      .host_sent_ts_i    ('0),
      .host_sent_ready_o (),
      .sel_valid_i       (1'b0),
      .sel_lane_i        ('0),
      .sel_bytes_i       ('0),
      .refund_valid_o    (),
      .refund_queue_o    (),
      .refund_bytes_o    (),
      .done_valid_o      (),
      .done_queue_o      (),
      .rel_claim_i       (rel_claim),
      .rel_valid_o       (),
      .rel_o             (),
      .sev_valid_o       (sev_valid),
      .sev_o             (sev),
      .sev_ready_i       (1'b1),
      .tsev_valid_o      (),
      .tsev_o            (),
      .lane_projection_o (),
      .projection_o      (),
      .sent_count_o      (sent_count),
      .drop_count_o      (drop_count),
      .late_count_o      (unused_port_counts),
      .too_long_count_o  (),
      .overrun_count_o   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign txrec_ready = tracker_txrec_ready[0];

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

  typedef struct {
    int unsigned lane;
    int unsigned length;       // bytes before the FCS
    bit          pending;      // first word taken by the lane FIFO
    bit          on_wire;      // every byte and the FCS left
    bit          has_event;
    stat_event_t event_seen;
    bit          after_flush;  // the event came after the round's flush pulse
    bit          late;         // its latest start has passed, so the MAC returns it late
    bit          recorded;     // its record is in the model's sent history
  } copy_info_t;

  copy_info_t  copies          [int unsigned];
  int unsigned round_ids       [$];
  int unsigned next_id = 1;
  int unsigned wire_since_flush[2];
  int unsigned flushes = 0;
  bit          flush_seen = 0;
  bit          ignore_wire = 0;
  int unsigned total_sent = 0;
  int unsigned total_dropped = 0;
  int unsigned total_lost_sent = 0;
  int unsigned total_taken_sent = 0;
  int unsigned largest_written = 0;
  int unsigned second_flushes = 0;  // while the first walk waits
  int unsigned total_lost_late = 0;  // late copies whose record a tx reset took
  int unsigned late_written[2] = '{0, 0};  // late records written since the flush
  bit          sent_history[2][$];  // sent bit of every record written, oldest first
  int unsigned sent_checks = 0;

  // LANE FEED
  // One word per cycle over both lanes, as the read engine feeds them, and
  // only while the port is in service and no flush walk is running.
  typedef struct {
    lane_word_t  word;
    int unsigned id;
  } queued_word_t;

  queued_word_t tx_queue[2][$];
  int unsigned  feed_lane = 0;

  function automatic copy_info_t info_of(int unsigned lane, int unsigned length);
    copy_info_t info;
    info.lane = lane;
    info.length = length;
    info.pending = 1'b0;
    info.on_wire = 1'b0;
    info.has_event = 1'b0;
    info.event_seen = '0;
    info.after_flush = 1'b0;
    info.late = 1'b0;
    info.recorded = 1'b0;
    return info;
  endfunction

  task automatic queue_copy(int unsigned lane, int unsigned length, bit late = 1'b0);
    bytes_t      data;
    tx_edit_t    edit;
    int unsigned words;
    int unsigned id;
    id = next_id++;
    data = make_frame(length, 16'h0800);
    data[14] = 8'(id >> 8);
    data[15] = 8'(id);
    edit = '0;
    edit.length = LEN_W'(length);
    words = (length + 15) / 16;
    for (int word_index = 0; word_index < words; word_index++) begin
      lane_word_t word;
      word = '0;
      word.sof = (word_index == 0);
      word.eof = (word_index == words - 1);
      word.last_bytes = 4'(length - 1);
      for (int index = 0; index < 16; index++) begin
        if (16 * word_index + index < length) word.data[8*index+:8] = data[16*word_index+index];
      end
      if (word.sof) word.side = 64'(edit);
      // A latest start in another epoch is late whatever the time
      if (late && word_index == 1)
        word.side = 64'(latest_start_t'{gen: '0, valid: 1'b1, epoch: '1, sec: '0, ns: '0});
      tx_queue[lane].push_back('{word: word, id: id});
    end
    copies[id] = info_of(lane, length);
    copies[id].late = late;
    round_ids.push_back(id);
  endtask

  always @(posedge clk) begin
    pend_valid <= 1'b0;
    for (int lane = 0; lane < 2; lane++) begin
      if (tx_valid[lane] && tx_ready[lane]) begin
        queued_word_t item;
        item = tx_queue[lane].pop_front();
        if (item.word.sof) begin
          copy_t copy;
          copy = '0;
          copy.wire_length = LEN_W'(copies[item.id].length);
          copy.stream_valid = 1'b1;
          copy.stream = stream_t'(item.id);
          copy.ingress_ts.ns = NS_W'(item.id);
          pend_valid <= 1'b1;
          pend_lane <= lane_t'(lane);
          pend_copy <= copy;
          copies[item.id].pending = 1'b1;
        end
      end
    end
    tx_valid <= '0;
    if (rst_n && tx_active && !tx_flush && !flush_busy[0]) begin
      int unsigned lane;
      lane = feed_lane;
      if (tx_queue[lane].size() == 0) lane = 1 - lane;
      // The word accepted in this cycle was popped above
      if (tx_queue[lane].size() > 0) begin
        tx_valid[lane] <= 1'b1;
        tx_word[lane]  <= tx_queue[lane][0].word;
      end
      feed_lane = $urandom_range(0, 1);
    end
  end

  // WIRE MONITOR
  // A copy left the wire when all its bytes and its FCS went out with no
  // error. A frame cut by a reset is shorter or ends without a terminate.
  bytes_t      frame_bytes;
  bit          collecting = 0;
  bit          in_preamble = 0;
  bit          frame_bad = 0;
  bit          frame_counts = 0;

  task automatic frame_start();
    frame_bytes.delete();
    collecting = 1;
    frame_bad = 0;
    frame_counts = !ignore_wire;
  endtask

  task automatic frame_end(bit good);
    int unsigned id;
    collecting = 0;
    if (!good || frame_bad || frame_bytes.size() < 18 || !frame_counts) return;
    id = {frame_bytes[14], frame_bytes[15]};
    if (!copies.exists(id)) begin
      fail($sformatf("unknown copy %0d on the wire", id));
      return;
    end
    if (frame_bytes.size() != copies[id].length + 4) return;
    if (!fcs_ok(frame_bytes)) return;
    copies[id].on_wire = 1'b1;
    wire_since_flush[copies[id].lane]++;
  endtask

  always @(posedge tx_clk) begin
    if (XGMII) begin
      for (int lane = 0; lane < 8; lane++) begin
        byte unsigned value;
        bit control;
        value   = xgmii_txd[8*lane+:8];
        control = xgmii_txc[lane];
        if (collecting) begin
          if (!control) frame_bytes.push_back(value);
          else frame_end(value == 8'hFD);
        end else if (in_preamble) begin
          if (control) in_preamble = 0;
          else if (value == 8'hD5) begin
            in_preamble = 0;
            frame_start();
          end
        end else if (control && value == 8'hFB) begin
          in_preamble = 1;
        end
      end
    end else begin
      if (collecting) begin
        if (gmii_tx_en) begin
          frame_bytes.push_back(gmii_txd);
          if (gmii_tx_er) frame_bad = 1;
        end else begin
          frame_end(1'b1);
        end
      end else if (gmii_tx_en && gmii_txd == 8'hD5) begin
        frame_start();
      end
    end
  end

  // FLUSH AND EVENTS
  // At the flush pulse the count must be the records written since the
  // previous flush, which are the copies that left the wire since then.
  always @(posedge clk) begin
    if (rst_n && tx_flush) begin
      flushes++;
      flush_seen = 1;
      if (!tx_written_valid) fail("written count not valid at the flush");
      for (int lane = 0; lane < 2; lane++) begin
        if (32'(tx_written[lane]) != (wire_since_flush[lane] + late_written[lane]) % 16)
          fail($sformatf("lane %0d: written count %0d at the flush, %0d copies left the wire",
                         lane, tx_written[lane], wire_since_flush[lane] + late_written[lane]));
        if (wire_since_flush[lane] > largest_written) largest_written = wire_since_flush[lane];
        wire_since_flush[lane] = 0;
        late_written[lane] = 0;
      end
      check_sent_bits();
      ignore_wire = 0;
    end
    if (rst_n && sev_valid) begin
      int unsigned id;
      id = sev.ingress_ts.ns;
      if (!copies.exists(id) || !copies[id].pending) begin
        fail($sformatf("event for copy %0d, which the tracker never held", id));
      end else if (copies[id].has_event) begin
        fail($sformatf("second event for copy %0d", id));
      end else begin
        copies[id].has_event = 1'b1;
        copies[id].event_seen = sev;
        copies[id].after_flush = flush_seen;
      end
    end
  end

  // The records of a round follow the queue order of each lane: a copy that
  // left the wire wrote sent=1, a late copy sent=0, and a cut copy none.
  task automatic check_sent_bits();
    foreach (round_ids[index]) begin
      int unsigned id;
      id = round_ids[index];
      if (!copies[id].recorded && (copies[id].on_wire || (copies[id].late && copies[id].pending)))
      begin
        sent_history[copies[id].lane].push_back(copies[id].on_wire);
        copies[id].recorded = 1'b1;
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      int unsigned known;
      known = (sent_history[lane].size() < 8) ? sent_history[lane].size() : 8;
      for (int k = 0; k < known; k++) begin
        sent_checks++;
        if (dut.tx_sent_o[lane][k] != sent_history[lane][sent_history[lane].size()-1-k])
          fail($sformatf("lane %0d: sent bit of the record %0d before the last is %0d", lane, k,
                         dut.tx_sent_o[lane][k]));
      end
    end
  endtask

  // Outcome of every copy of a round, from the wire alone
  task automatic check_round();
    foreach (round_ids[index]) begin
      int unsigned id;
      copy_info_t  info;
      id   = round_ids[index];
      info = copies[id];
      if (!info.pending) begin
        if (info.has_event) fail($sformatf("copy %0d never held, yet has an event", id));
      end else if (!info.has_event) begin
        fail($sformatf("copy %0d has no event", id));
      end else if (info.on_wire) begin
        total_sent++;
        if (info.event_seen.kind != STAT_SENT) begin
          fail($sformatf("copy %0d left the wire but is counted as kind %0d reason %0d", id,
                         info.event_seen.kind, info.event_seen.reason));
        end else if (info.after_flush) begin
          total_lost_sent++;
          if (info.event_seen.reason != DROP_PORT_RESET ||
              info.event_seen.egress_ts.epoch != ~info.event_seen.ingress_ts.epoch)
            fail($sformatf("copy %0d: sent after the flush without the lost-record marks", id));
        end else begin
          total_taken_sent++;
          if (info.event_seen.reason != DROP_NONE ||
              info.event_seen.egress_ts.epoch != info.event_seen.ingress_ts.epoch)
            fail($sformatf("copy %0d: sent from its record with reason %0d", id,
                           info.event_seen.reason));
        end
      end else begin
        total_dropped++;
        if (info.event_seen.kind != STAT_EGRESS_DROP ||
            info.event_seen.reason != DROP_PORT_RESET)
          fail($sformatf("copy %0d never left the wire but is counted as kind %0d", id,
                         info.event_seen.kind));
        if (!info.after_flush) fail($sformatf("copy %0d dropped before the flush", id));
        if (info.late) total_lost_late++;
      end
    end
    round_ids.delete();
  endtask

  // SCENARIOS
  int unsigned hold_percent = 0;

  always @(posedge clk) rel_claim <= ($urandom_range(0, 99) < hold_percent);

  task automatic tx_reset_pulse();
    @(posedge tx_clk) tx_rst_n <= 1'b0;
    repeat ($urandom_range(1, 6)) @(posedge tx_clk);
    tx_rst_n <= 1'b1;
  endtask

  task automatic wait_flush();
    int unsigned cycles;
    cycles = 0;
    while (!flush_seen && cycles < ROUND_TIMEOUT) begin
      @(posedge clk);
      cycles++;
    end
    if (!flush_seen) fail("no flush pulse after the reset");
  endtask

  task automatic wait_events();
    int unsigned cycles;
    bit          missing;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      missing = 0;
      foreach (round_ids[index])
      if (copies[round_ids[index]].pending && !copies[round_ids[index]].has_event) missing = 1;
    end while (missing && cycles < ROUND_TIMEOUT);
    repeat (20) @(posedge clk);
  endtask

  // Copies on both lanes with records held in the crossing, then a tx reset
  // after some copies left the wire, in mid-frame or between frames. In
  // every fourth round a second tx reset follows while the release claim
  // still holds the first walk, and the records lost in the first must
  // still count as sent.
  //
  // In every eighth round some express copies are late, between copies that
  // are not, and the reset comes once every copy has been through the MAC.
  // With every record held in the crossing, the late ones are lost in the
  // flush and must count as drops.
  task automatic tx_reset_round(int unsigned round);
    int unsigned count[2];
    int unsigned target;
    int unsigned seen;
    int unsigned cycles;
    int unsigned first_flushes;
    int unsigned late_count;
    bit          twice;
    bit          with_late;
    twice = (round % 4 == 2);
    with_late = (round % 8 == 4);
    count[0] = with_late ? $urandom_range(3, MOST_PER_LANE) : $urandom_range(1, MOST_PER_LANE);
    count[1] = $urandom_range(0, MOST_PER_LANE);
    hold_percent = (round % 4 == 0 || twice) ? 100 : $urandom_range(60, 100);
    flush_seen = 0;
    late_count = 0;
    for (int lane = 0; lane < 2; lane++) begin
      for (int index = 0; index < count[lane]; index++) begin
        bit late;
        late = with_late && lane == 0 && index > 0 && index < count[0] - 1 &&
            (index == 1 || $urandom_range(0, 1) == 0);
        late_count += late;
        queue_copy(lane, $urandom_range(60, 300), late);
      end
    end
    late_written[0] = late_count;
    target = $urandom_range(1, count[0] + count[1]);
    if (with_late) target = count[0] + count[1] - late_count;
    cycles = 0;
    do begin
      @(posedge tx_clk);
      cycles++;
      seen = 0;
      foreach (round_ids[index]) if (copies[round_ids[index]].on_wire) seen++;
    end while (!(seen >= target && (collecting ? frame_bytes.size() >= 20 : (round % 3 == 0)))
               && seen < count[0] + count[1] - late_count && cycles < ROUND_TIMEOUT / 2);
    if (with_late) begin
      if (seen != target) fail("late round: a copy that is not late never left the wire");
      repeat (50) @(posedge tx_clk);
    end
    tx_reset_pulse();
    tx_queue[0].delete();
    tx_queue[1].delete();
    wait_flush();
    if (twice) begin
      first_flushes = flushes;
      repeat ($urandom_range(10, 60)) @(posedge clk);
      tx_reset_pulse();
      cycles = 0;
      while (flushes == first_flushes && cycles < ROUND_TIMEOUT) begin
        @(posedge clk);
        cycles++;
      end
      if (flushes == first_flushes) fail("no flush pulse after the second reset");
      else if (!flush_busy[0]) fail("first walk over before the second flush");
      else second_flushes++;
    end
    hold_percent = 0;
    wait_events();
    check_round();
  endtask

  // A core reset alone with records in the crossing clears the count, and
  // the flush that follows it sees none. The core forgets the copies.
  task automatic core_reset_round();
    int unsigned cycles;
    hold_percent = 100;
    flush_seen = 0;
    for (int lane = 0; lane < 2; lane++) repeat (3) queue_copy(lane, $urandom_range(60, 200));
    cycles = 0;
    while (cycles < 4000 && !(copies[round_ids[0]].on_wire && copies[round_ids[3]].on_wire)) begin
      @(posedge clk);
      cycles++;
    end
    @(posedge clk);
    #0.1ns;
    rst_n = 1'b0;
    ignore_wire = 1;
    frame_counts = 0;
    foreach (wire_since_flush[lane]) wire_since_flush[lane] = 0;
    foreach (sent_history[lane]) sent_history[lane].delete();
    core_ready = 1'b0;
    tx_queue[0].delete();
    tx_queue[1].delete();
    round_ids.delete();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    // First cycle after the reset: the count is not yet claimed valid
    @(posedge clk);
    if (tx_written_valid) fail("written count valid in the first cycle after a core reset");
    repeat (20) @(posedge clk);
    core_ready <= 1'b1;
    wait_flush();
    hold_percent = 0;
    repeat (200) @(posedge clk);
  endtask

  initial begin
    #0.5ns;
    rst_n = 1'b0;
    tx_rst_n = 1'b0;
    rx_rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(posedge tx_clk) tx_rst_n <= 1'b1;
    @(posedge rx_clk) rx_rst_n <= 1'b1;
    @(posedge clk) rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    core_ready <= 1'b1;
    flush_seen = 0;
    wait_flush();
    repeat (100) @(posedge clk);

    for (int round = 1; round <= ROUNDS; round++) begin
      tx_reset_round(round);
      if (round == ROUNDS / 2) begin
        $display("%s: core reset with records in the crossing", NAME);
        core_reset_round();
        total_sent = 0;
        total_dropped = 0;
      end
    end

    // Counts since the core reset
    if (sent_count[0] != total_sent)
      fail($sformatf("tracker counts %0d sent, %0d left the wire", sent_count[0], total_sent));
    if (drop_count[0] != total_dropped)
      fail($sformatf("tracker counts %0d dropped, expected %0d", drop_count[0], total_dropped));
    $display("%s: %0d flushes, %0d copies sent from their record, %0d sent with the record lost, %0d dropped, at most %0d records in one flush",
             NAME, flushes, total_taken_sent, total_lost_sent, total_dropped, largest_written);
    if (total_lost_sent == 0) fail("no record was lost in a tx reset");
    if (total_dropped == 0) fail("no copy was dropped by a tx reset");
    if (second_flushes == 0) fail("no second flush while a walk waited");
    $display("%s: %0d late copies dropped with their record lost, %0d sent bits checked", NAME,
             total_lost_late, sent_checks);
    if (total_lost_late == 0) fail("no late copy lost its record in a tx reset");
    if (errors == 0) $display("PASS %s", NAME);
    else $error("%s: %0d errors", NAME, errors);
    $finish;
  end

endmodule
