// Egress testbench: buffer stand-in, link models, host ends and the checks.

module egr_bench #(
    parameter string NAME = "tb_egress",
    // 0 random, 1 tx resets, 2 shapers, 3 read underrun, 4 pending, 5 gates, 6 line rate,
    // 7 tx resets of several ports at once with the statistics input held,
    // 8 1 Gb/s express starts against best-effort express lanes of 10 Gb/s ports
    parameter int unsigned SCENARIO = 0
);

  import mtn_pkg::*;
  import egr_tb_pkg::*;

  localparam int unsigned SCENARIO_RANDOM = 0;
  localparam int unsigned SCENARIO_RESETS = 1;
  localparam int unsigned SCENARIO_SHAPERS = 2;
  localparam int unsigned SCENARIO_UNDERRUN = 3;
  localparam int unsigned SCENARIO_PENDING = 4;
  localparam int unsigned SCENARIO_GATES = 5;
  localparam int unsigned SCENARIO_LINERATE = 6;
  localparam int unsigned SCENARIO_MULTI_RESET = 7;
  localparam int unsigned SCENARIO_EXPRESS_START = 8;
  localparam int unsigned NUM_PORTS = NUM_LINE + 1;
  localparam int unsigned NUM_LANES = 2 * NUM_LINE + 1;
  localparam int unsigned HOST_LANE = 2 * NUM_LINE;
  localparam int unsigned READ_LATENCY = 3;  // request cycle to word 0, as the store
  localparam longint unsigned WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "%s: watchdog at cycle %0d", NAME, cycle);
  end

  // DUT SIGNALS
  ptp_time_t now;
  logic enq_valid;
  enqueue_t enq;
  logic rd_slot;
  logic rd_req_valid;
  cell_t rd_req_cell;
  lane_t rd_req_lane;
  logic rd_word_valid;
  logic [127:0] rd_word;
  lane_t rd_word_lane;
  logic [1:0] rd_word_index;
  cell_t rd_next;
  logic rel_valid;
  release_t rel;
  logic [2*NUM_LINE-1:0] txl_valid;
  lane_word_t [2*NUM_LINE-1:0] txl_word;
  logic [2*NUM_LINE-1:0] txl_ready;
  logic [2*NUM_LINE-1:0][5:0] txl_space;
  logic [NUM_LINE-1:0] tx_active;
  logic [NUM_LINE-1:0] tx_flush;
  logic [NUM_LINE-1:0][1:0][3:0] tx_written;
  logic [NUM_LINE-1:0][1:0][7:0] tx_sent;
  logic [NUM_LINE-1:0] txrec_valid;
  tx_record_t [NUM_LINE-1:0] txrec;
  logic [NUM_LINE-1:0] txrec_ready;
  logic [63:0] s_tdata;
  logic [7:0] s_tkeep;
  logic s_tvalid;
  logic s_tlast;
  logic s_tready;
  logic [63:0] m_tdata;
  logic [7:0] m_tkeep;
  logic m_tvalid;
  logic m_tlast;
  logic m_tready;
  logic host_valid;
  lane_word_t host_word;
  logic host_ready;
  logic sev_valid;
  stat_event_t sev;
  logic sev_ready;
  logic tsev_valid;
  ts_event_t tsev;
  tbl_req_t tbl_req;
  tbl_rsp_t tbl_rsp;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  logic init_done;
  time_bcast_t time_bcast;
  logic [NUM_LINE-1:0] preempt_active;
  logic [NUM_LINE-1:0] mm_hold;
  gate_status_t [NUM_LINE-1:0] gate_status;
  reg_req_t gate_reg_req;
  reg_rsp_t gate_reg_rsp;
  logic irq_gate_change;

  assign time_bcast = '{now: now, default: '0};
  assign preempt_active = preempt_on;
  assign gate_reg_req = '0;

  assign now = '{
          epoch: '0,
          sec: SEC_W'(ns_at(cycle) / 1_000_000_000),
          ns: 30'(ns_at(cycle) % 1_000_000_000),
          frac: '0
      };

  always @(posedge clk) begin
    for (int p = 0; p < NUM_LINE; p++) begin
      for (int c = 0; c < 8; c++) begin
        longint unsigned t;
        longint unsigned close;
        t = ns_at(cycle + 1);
        close = close_at(p, c, t);
        gate_status[p].open[c] <= (close != 0);
        if (close == 0) gate_status[p].remain[c] <= '0;
        else if (close - t >= 64'hff_ffff) gate_status[p].remain[c] <= '1;
        else gate_status[p].remain[c] <= GATE_REMAIN_W'(close - t);
      end
      gate_status[p].hold <= 1'b0;
    end
  end

  mtn_egress #(
      .N_LINE_PORTS  (NUM_LINE),
      .N_LANES       (NUM_LANES),
      .N_QENTRIES    (4096),
      .N_GMII        (NUM_GMII),
      .EXTERNAL_GATES(1'b1)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .core_ready_i      (init_done),
      .now_i             (now),
      .time_bcast_i      (time_bcast),
      .enq_valid_i       (enq_valid),
      .enq_i             (enq),
      .rd_slot_i         (rd_slot),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_cell_o     (rd_req_cell),
      .rd_req_lane_o     (rd_req_lane),
      .rd_word_valid_i   (rd_word_valid),
      .rd_word_i         (rd_word),
      .rd_word_lane_i    (rd_word_lane),
      .rd_word_index_i   (rd_word_index),
      .rd_next_i         (rd_next),
      .rel_valid_o       (rel_valid),
      .rel_o             (rel),
      .txl_valid_o       (txl_valid),
      .txl_word_o        (txl_word),
      .txl_ready_i       (txl_ready),
      .txl_space_i       (txl_space),
      .tx_active_i       (tx_active),
      .preempt_active_i  (preempt_active),
      .mm_hold_o         (mm_hold),
      .gate_status_i     (gate_status),
      .tx_flush_i        (tx_flush),
      .tx_written_valid_i('1),
      .tx_written_i      (tx_written),
      .tx_sent_i         (tx_sent),
      .txrec_valid_i     (txrec_valid),
      .txrec_i           (txrec),
      .txrec_ready_o     (txrec_ready),
      .s_axis_tdata_i    (s_tdata),
      .s_axis_tkeep_i    (s_tkeep),
      .s_axis_tvalid_i   (s_tvalid),
      .s_axis_tlast_i    (s_tlast),
      .s_axis_tready_o   (s_tready),
      .m_axis_tdata_o    (m_tdata),
      .m_axis_tkeep_o    (m_tkeep),
      .m_axis_tvalid_o   (m_tvalid),
      .m_axis_tlast_o    (m_tlast),
      .m_axis_tready_i   (m_tready),
      .host_valid_o      (host_valid),
      .host_word_o       (host_word),
      .host_ready_i      (host_ready),
      .sev_valid_o       (sev_valid),
      .sev_o             (sev),
      .sev_ready_i       (sev_ready),
      .tsev_valid_o      (tsev_valid),
      .tsev_o            (tsev),
      .tbl_req_i         (tbl_req),
      .tbl_rsp_o         (tbl_rsp),
      .reg_req_i         (reg_req),
      .reg_rsp_o         (reg_rsp),
      .gate_reg_req_i    (gate_reg_req),
      .gate_reg_rsp_o    (gate_reg_rsp),
      .irq_gate_change_o (irq_gate_change),
      .sched_classes_i   (sched_classes),
      .init_done_o       (init_done)
  );

  // LINK MODELS
  logic [NUM_LINE-1:0] reset_request = '0;
  int unsigned reset_cycles = 200;
  int unsigned discard_percent = 0;
  logic record_hold = 1'b0;

  for (genvar p = 0; p < NUM_LINE; p++) begin : g_link
    egr_link_model #(
        .PORT(p),
        .BYTES_PER_CYCLE((p < NUM_GMII) ? 0.34722 : 3.47222)
    ) u_link (
        .clk_i            (clk),
        .rst_ni           (rst_n),
        .txl_valid_i      (txl_valid[2*p+:2]),
        .txl_word_i       (txl_word[2*p+:2]),
        .txl_ready_o      (txl_ready[2*p+:2]),
        .txl_space_o      (txl_space[2*p+:2]),
        .tx_active_o      (tx_active[p]),
        .tx_flush_o       (tx_flush[p]),
        .tx_written_o     (tx_written[p]),
        .tx_sent_o        (tx_sent[p]),
        .txrec_valid_o    (txrec_valid[p]),
        .txrec_o          (txrec[p]),
        .txrec_ready_i    (txrec_ready[p]),
        .reset_request_i  (reset_request[p]),
        .reset_cycles_i   (reset_cycles),
        .discard_percent_i(discard_percent),
        .record_hold_i    (record_hold),
        .cycle_i          (cycle)
    );
  end

  // BUFFER STAND-IN
  int unsigned releases[string];
  int unsigned expected_releases[string];
  int unsigned cell_owner[int unsigned];

  // The random scenario offers no read slot until its first copies wait, as
  // the store does while it sweeps its own RAMs.
  bit slots_on = (SCENARIO != SCENARIO_RANDOM);

  function automatic string release_key(int unsigned head, int unsigned port, int unsigned tclass);
    return $sformatf("%0d:%0d:%0d", head, port, tclass);
  endfunction

  function automatic bit read_slots_on();
    return slots_on;
  endfunction

  function automatic void check_read();
    if (!cell_owner.exists(rd_req_cell)) begin
      fail($sformatf("read of free cell %0d by lane %0d", rd_req_cell, rd_req_lane));
    end
  endfunction

  function automatic void take_release();
    string key;
    key = release_key(rel.head, rel.port, rel.tclass);
    if (!releases.exists(key)) releases[key] = 0;
    releases[key]++;
    if (!frames.exists(rel.head)) begin
      fail($sformatf("release of unknown frame %0d", rel.head));
    end else begin
      frames[rel.head].references--;
      if (frames[rel.head].references == 0) begin
        foreach (frames[rel.head].cells[i]) begin
          cell_owner.delete(frames[rel.head].cells[i]);
          free_cells.push_back(frames[rel.head].cells[i]);
        end
        frames.delete(rel.head);
      end
    end
  endfunction

  // Enqueues are spaced at random, three in four cycles on average.
  function automatic bit enqueue_now();
    return $urandom_range(0, 3) != 0;
  endfunction

`include "egr_store_stand_in.svh"

  // SCHEDULING MODEL
  int unsigned model_queue[NUM_PORTS*8][$];
  int unsigned host_expected[$];
  logic [NUM_PORTS-1:0] strict_check;
  logic [7:0] sched_classes = '0;
  int unsigned outstanding = 0;
  int unsigned deq_id = 0;
  logic deq_check = 1'b0;

  // A copy that becomes the head of its queue is judged by admission from
  // the seventh cycle on, one more than the specification gives.
  localparam int unsigned HEAD_SETTLE = 7;
  longint unsigned head_since[NUM_PORTS*8];
  bit expect_discard[int unsigned];
  int unsigned discards_seen = 0;
  int unsigned returns_seen = 0;

  // ADMISSION MODEL
  // Wire bytes selected per lane and not yet accounted, kept from the
  // selections, the events and the late records.
  int unsigned lane_bytes[NUM_LANES];
  bit in_lane[int unsigned];
  int unsigned admission_checks = 0;
  longint unsigned path_ns[2] = '{1200, 2400};  // express, preemptable, as programmed

  function automatic longint unsigned wire_ns(int unsigned port, int unsigned bytes);
    return (port < NUM_GMII) ? 8 * bytes : (205 * bytes + 255) / 256;
  endfunction

  function automatic void leave_lane(int unsigned id);
    if (!in_lane.exists(id)) return;
    in_lane.delete(id);
    lane_bytes[lane_of_copy(copies[id].port, copies[id].tclass)] -= wire_bytes(copies[id].copy);
  endfunction

  // A selected copy of a gated class must end before its gate closes when it
  // starts after the bytes ahead of it and the path bound.
  function automatic void check_admission(int unsigned id, int unsigned port, int unsigned tclass,
                                          int unsigned lane);
    int unsigned need;
    int unsigned ahead;
    int unsigned hold;
    int unsigned fragment;
    longint unsigned t;
    longint unsigned close;
    longint unsigned finish;
    fragment = 64 * (add_frag_size + 1);
    hold = fragment + 83;
    need = wire_bytes(copies[id].copy);
    if (lane % 2 == 1 && preempt_on[port] && copies[id].copy.wire_length >= fragment + 60)
      need = fragment + 20;
    ahead = lane_bytes[2*port];
    if (lane % 2 == 1) ahead += lane_bytes[2*port+1];
    else if (preempt_on[port]) ahead += (lane_bytes[2*port+1] < hold) ? lane_bytes[2*port+1] : hold;
    else ahead += lane_bytes[2*port+1];
    t = ns_at(cycle);
    close = close_at(port, tclass, t);
    if (!gate_always[port][tclass]) begin
      admission_checks++;
      finish = t + wire_ns(port, ahead) + path_ns[lane%2] + wire_ns(port, need);
      if (close == 0)
        fail($sformatf(
             "copy %0d of port %0d class %0d selected with its gate closed", id, port, tclass));
      else if (finish > close)
        fail($sformatf(
             "copy %0d of port %0d class %0d admitted to end at %0d ns, close %0d ns",
             id,
             port,
             tclass,
             finish,
             close
             ));
    end
    in_lane[id] = 1'b1;
    lane_bytes[lane] += wire_bytes(copies[id].copy);
  endfunction

  function automatic bit head_waits(int unsigned queue);
    if (returned[queue].size() != 0) return 1'b0;
    return (model_queue[queue].size() != 0) && (cycle >= head_since[queue] + HEAD_SETTLE);
  endfunction

  // The model samples in the middle of the cycle, where every signal of the
  // cycle is settled. A dequeue sees the enqueues of earlier cycles only.
  always @(negedge clk) begin
    if (rst_n) begin
      // dequeue: strict priority on the lane and order per queue
      if (deq_check) begin
        if (!dut.deq_copy_valid && !dut.discard_copy_valid) fail("dequeue without its copy");
        else if (id_of(dut.deq_copy) != deq_id)
          fail($sformatf("dequeued copy %0d, expected %0d", id_of(dut.deq_copy), deq_id));
      end
      deq_check = 1'b0;
      if (dut.deq_valid || dut.deq_return) begin
        int unsigned port;
        int unsigned tclass;
        int unsigned lane;
        int unsigned queue;
        port   = dut.deq_queue >> 3;
        tclass = dut.deq_queue & 7;
        lane   = dut.deq_lane;
        queue  = port * 8 + tclass;
        if (dut.deq_return) begin
          returns_seen++;
          // The copy leaves the returned list with its outcome, not here.
          if (returned[queue].size() == 0) begin
            fail($sformatf("returned copy taken for queue %0d:%0d, none returned", port, tclass));
          end else begin
            deq_id = returned[queue][0];
            deq_check = 1'b1;
          end
        end else if (returned[queue].size() != 0) begin
          fail(
              $sformatf(
              "queue %0d:%0d taken ahead of its returned copy %0d", port, tclass, returned[queue][0]
              ));
        end else if (model_queue[queue].size() == 0) begin
          fail($sformatf("dequeue from empty queue %0d:%0d", port, tclass));
        end else begin
          deq_id = model_queue[queue].pop_front();
          head_since[queue] = cycle + 1;
          deq_check = 1'b1;
        end
        if (dut.deq_discard) begin
          expect_discard[deq_id] = 1'b1;
          discards_seen++;
        end else begin
          if (lane != lane_of_copy(port, tclass))
            fail($sformatf("copy %0d of port %0d class %0d on lane %0d", deq_id, port, tclass, lane
                 ));
          if (strict_check[port]) begin
            for (int c = 7; c > int'(tclass); c--) begin
              if (head_waits(port * 8 + c) && (lane_of_copy(port, c) == lane))
                fail($sformatf(
                     "port %0d lane %0d: class %0d chosen while class %0d waits",
                     port,
                     lane,
                     tclass,
                     c
                     ));
            end
          end
          if (port == HOST_PORT) host_expected.push_back(deq_id);
          else check_admission(deq_id, port, tclass, lane);
        end
      end
      while (late_ids.size() != 0) leave_lane(late_ids.pop_front());
      if (enq_valid) begin
        int unsigned queue;
        queue = int'(enq.port) * 8 + int'(enq.tclass);
        if (model_queue[queue].size() == 0) head_since[queue] = cycle + 1;
        model_queue[queue].push_back(id_of(enq.copy));
      end
    end
  end

  // Queue one frame with copies to the given ports, all in one class.
  function automatic int unsigned offer(int unsigned length, logic [NUM_PORTS-1:0] ports,
                                        int unsigned tclass);
    int unsigned head;
    head = new_frame(length);
    if (head == 0) return 0;
    foreach (frames[head].cells[i]) cell_owner[frames[head].cells[i]] = head;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ports[p]) begin
        copy_info_t info;
        enqueue_t e;
        string key;
        if (next_copy_id >= 65536) $fatal(1, "copy ids exhausted");
        info = make_copy(head, p, tclass, next_copy_id);
        copies[next_copy_id] = info;
        next_copy_id++;
        frames[head].references++;
        key = release_key(head, p, tclass);
        if (!expected_releases.exists(key)) expected_releases[key] = 0;
        expected_releases[key]++;
        e.port   = port_t'(p);
        e.tclass = class_t'(tclass);
        e.copy   = info.copy;
        enq_pending.push_back(e);
        outstanding++;
      end
    end
    return head;
  endfunction

  function automatic int unsigned queued_for(int unsigned port, int unsigned tclass);
    int unsigned count = 0;
    foreach (enq_pending[i])
    if (enq_pending[i].port == port && enq_pending[i].tclass == tclass) count++;
    return count;
  endfunction

  // STATISTICS READY
  // The statistics unit keeps room for two events after its ready falls, so
  // an event is accepted only if ready was high in one of the two cycles
  // before it.
  bit hold_events = 1'b0;
  int unsigned held_cycles = 0;
  int unsigned events_while_held = 0;
  logic [1:0] ready_history;

  initial begin
    sev_ready = 1'b1;
    forever begin
      @(posedge clk);
      if (hold_events && $urandom_range(0, 49) == 0) begin
        sev_ready <= 1'b0;
        repeat ($urandom_range(1, 60)) @(posedge clk);
        sev_ready <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_history <= 2'b11;
    end else begin
      ready_history <= {ready_history[0], sev_ready};
      if (!sev_ready) held_cycles++;
      if (sev_valid && ready_history == 2'b00)
        fail("event sent more than two cycles after the statistics ready fell");
      if (sev_valid && !sev_ready) events_while_held++;
    end
  end

  // EVENTS
  int unsigned aborted_drops = 0;
  int unsigned flushed_drops = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_read_engine.drop_valid_o) aborted_drops++;
    if (rst_n && dut.u_tx_tracker.walk_pop) flushed_drops++;
  end

  int unsigned lost_sent = 0;  // copies reported sent although a flush took their record
  int unsigned lost_unsent = 0;  // copies dropped whose lost record said late or discarded
  int unsigned ts_events = 0;
  int unsigned ts_expected = 0;
  ts_t host_first_beat[int unsigned];

  always @(posedge clk) begin
    if (rst_n && sev_valid) begin
      int unsigned id;
      id = sev.ingress_ts.ns;
      if (!copies.exists(id)) begin
        fail($sformatf("event for unknown copy %0d", id));
      end else if (copies[id].done) begin
        fail($sformatf("second event for copy %0d", id));
      end else begin
        copy_info_t  info;
        int unsigned queue;
        info  = copies[id];
        queue = int'(info.port) * 8 + int'(info.tclass);
        if (returned[queue].size() != 0 && returned[queue][0] == id)
          void'(returned[queue].pop_front());
        leave_lane(id);
        copies[id].done = 1'b1;
        copies_done++;
        outstanding--;
        if (sev.port != info.port) fail($sformatf("copy %0d: event port %0d", id, sev.port));
        if ((sev.stream_valid != info.copy.stream_valid) || (sev.stream != info.copy.stream))
          fail($sformatf("copy %0d: event stream", id));
        if (sev.kind == STAT_SENT) begin
          copies_sent++;
          if (info.port == HOST_PORT) begin
            if (!host_first_beat.exists(id) || (sev.egress_ts != host_first_beat[id]))
              fail($sformatf("host copy %0d: egress timestamp", id));
          end else if (info.record_lost) begin
            if (!info.sent) fail($sformatf("copy %0d: lost record said not sent, event sent", id));
            if (sev.egress_ts.epoch != ~info.copy.ingress_ts.epoch)
              fail($sformatf("copy %0d: sent after a flush, egress timestamp %h", id, sev.egress_ts
                   ));
            lost_sent++;
          end else if (!info.sent || (sev.egress_ts != info.egress_ts)) begin
            fail($sformatf("copy %0d: sent event without its tx record", id));
          end
          if (sev.ingress_ts != info.copy.ingress_ts) fail($sformatf("copy %0d: ingress ts", id));
          if (info.copy.ts_req && (info.port != HOST_PORT) && !info.record_lost) ts_expected++;
        end else if (sev.kind == STAT_EGRESS_DROP) begin
          copies_dropped++;
          if (sev.reason != (expect_discard.exists(id) ? DROP_TOO_LONG : DROP_PORT_RESET))
            fail($sformatf("copy %0d: drop reason %0d", id, sev.reason));
          if (sev.reason == DROP_TOO_LONG) check_too_long(id);
          if (info.sent) fail($sformatf("copy %0d: dropped after it was sent", id));
          if (info.record_lost) lost_unsent++;
        end else begin
          fail($sformatf("copy %0d: event kind %0d", id, sev.kind));
        end
      end
    end
    if (rst_n && tsev_valid) begin
      int unsigned id;
      ts_events++;
      id = 0;
      foreach (copies[i]) begin
        if (copies[i].sent && copies[i].copy.ts_req && (copies[i].egress_ts == tsev.ts) &&
            (copies[i].port == tsev.port))
          id = i;
      end
      if (id == 0) fail("timestamp event without a tagged copy");
      else if (!tsev.egress || !tsev.host_tagged ||
               (tsev.seq_id_or_tag != 16'(copies[id].copy.ts_tag)))
        fail($sformatf("copy %0d: timestamp event fields", id));
    end
  end

  // HOST OUTPUT
  int unsigned host_beat = 0;
  int unsigned host_id = 0;
  int unsigned host_frames = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_tready <= 1'b0;
    end else begin
      m_tready <= ($urandom_range(0, 2) != 0);
      if (m_tvalid && m_tready) begin
        if (host_beat == 0) begin
          if (host_expected.size() == 0) begin
            fail("host output without a host copy");
          end else begin
            copy_t c;
            host_id = host_expected.pop_front();
            c = copies[host_id].copy;
            if ((m_tdata[3:0] != c.src_port) || (m_tdata[7:4] != c.host_reason) ||
                (m_tdata[8] != c.stream_valid) || (m_tdata[25:16] != c.stream) ||
                (m_tdata[45:32] != c.edit.length) || (m_tkeep != 8'hff) || m_tlast)
              fail($sformatf("host copy %0d: header beat %h", host_id, m_tdata));
          end
        end else if (host_beat == 1) begin
          copy_t c;
          c = copies[host_id].copy;
          if (m_tdata != {c.ingress_ts.epoch, c.ingress_ts.sec, 2'b00, c.ingress_ts.ns})
            fail($sformatf("host copy %0d: timestamp beat %h", host_id, m_tdata));
        end else begin
          int unsigned head;
          int unsigned first;
          int unsigned length;
          head   = copies[host_id].copy.head;
          length = copies[host_id].copy.edit.length;
          first  = (host_beat - 2) * 8;
          if (host_beat == 2) host_first_beat[host_id] = ts_of(now);
          for (int b = 0; b < 8; b++) begin
            if (first + b < length) begin
              if (!m_tkeep[b] ||
              (m_tdata[8*b+:8] != copies[host_id].words[(first+b)/16][8*((first+b)%16)+:8])) begin
                fail($sformatf("host copy %0d: byte %0d", host_id, first + b));
                break;
              end
            end else if (m_tkeep[b]) begin
              fail($sformatf("host copy %0d: keep past the end", host_id));
            end
          end
          if (m_tlast != (first + 8 >= length)) fail($sformatf("host copy %0d: tlast", host_id));
        end
        host_beat = m_tlast ? 0 : host_beat + 1;
        if (m_tlast) host_frames++;
      end
    end
  end

  // HOST INPUT
  typedef struct {
    logic [63:0] beats[$];
    logic [7:0]  keeps[$];
  } host_frame_t;

  host_frame_t host_in[$];
  lane_word_t host_words[$];
  int unsigned host_in_frames = 0;
  int unsigned host_rx_expected = 0;  // frames the host rx lane must carry
  int unsigned host_rx_errors_expected = 0;
  int unsigned host_words_seen = 0;

  // Words the host rx lane must carry for a frame of the given beats.
  function automatic void expect_host_words(logic [63:0] header, host_frame_t frame);
    logic [7:0] bytes[$];
    logic error;
    int unsigned length;
    int unsigned padded;
    int unsigned words;
    host_tx_meta_t meta;
    error = 1'b0;
    meta = '{
        use_mask: header[15],
        mask: header[10:0],
        class_valid: header[19],
        tclass: header[18:16],
        ts_req: header[32],
        ts_tag: header[31:24]
    };
    foreach (frame.beats[i]) begin
      int unsigned kept;
      logic last;
      last = (i == frame.beats.size() - 1);
      if (bytes.size() >= MAX_FRAME_BYTES) begin
        for (int b = 0; b < 8; b++)
        bytes.push_back(frame.keeps[i][b] ? frame.beats[i][8*b+:8] : 8'h00);
        error = 1'b1;
        break;
      end
      kept = 0;
      for (int b = 0; b < 8; b++) if (frame.keeps[i][b]) kept = b + 1;
      if (!last && (frame.keeps[i] != 8'hff)) error = 1'b1;
      if (last && ((frame.keeps[i] == 0) || ((frame.keeps[i] & (frame.keeps[i] + 1)) != 0)))
        error = 1'b1;
      for (int b = 0; b < (last ? kept : 8); b++)
      bytes.push_back(frame.keeps[i][b] ? frame.beats[i][8*b+:8] : 8'h00);
    end
    length = bytes.size();
    padded = (length < MIN_FRAME_BYTES) ? MIN_FRAME_BYTES : length;
    while (bytes.size() < padded) bytes.push_back(8'h00);
    while (bytes.size() % 8 != 0) bytes.push_back(8'h00);
    words = (padded + 15) / 16;
    for (int w = 0; w < words; w++) begin
      lane_word_t word;
      word = '0;
      word.sof = (w == 0);
      word.eof = (w == words - 1);
      word.last_bytes = word.eof ? 4'((padded - 1) % 16) : 4'hf;
      for (int b = 0; b < 16; b++) begin
        if (w * 16 + b < bytes.size()) word.data[8*b+:8] = bytes[w*16+b];
      end
      if (word.sof) word.side = 64'(meta);
      if (word.eof) word.side = 64'({error, len_t'(padded)});
      host_words.push_back(word);
    end
    host_rx_expected++;
    if (error) host_rx_errors_expected++;
  endfunction

  task automatic send_host_frame(int unsigned length, int unsigned fault);
    host_frame_t frame;
    logic [63:0] header;
    int unsigned beats;
    header = {$urandom, $urandom};
    header[63:33] = '0;
    header[23:20] = '0;
    header[14:11] = '0;
    beats = (length + 7) / 8;
    for (int i = 0; i < beats; i++) begin
      logic [7:0] keep;
      keep = 8'hff;
      if (i == beats - 1 && (length % 8 != 0)) keep = 8'hff >> (8 - length % 8);
      frame.beats.push_back({$urandom, $urandom});
      frame.keeps.push_back(keep);
    end
    if (fault == 1) frame.keeps[beats-1] = 8'b0000_0101;  // hole in the last beat
    if (fault == 2 && beats > 2) frame.keeps[1] = 8'h0f;  // short beat inside the frame
    if (fault != 3) expect_host_words(header, frame);
    else host_rx_errors_expected++;
    @(posedge clk);
    s_tvalid <= 1'b1;
    s_tdata  <= header;
    s_tkeep  <= 8'hff;
    s_tlast  <= (fault == 3);
    @(posedge clk iff s_tready);
    if (fault != 3) begin
      foreach (frame.beats[i]) begin
        while ($urandom_range(
            0, 4
        ) == 0) begin
          s_tvalid <= 1'b0;
          @(posedge clk);
        end
        s_tvalid <= 1'b1;
        s_tdata  <= frame.beats[i];
        s_tkeep  <= frame.keeps[i];
        s_tlast  <= (i == frame.beats.size() - 1);
        @(posedge clk iff s_tready);
      end
    end
    s_tvalid <= 1'b0;
    host_in_frames++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      host_ready <= 1'b0;
    end else begin
      host_ready <= ($urandom_range(0, 3) != 0);
      if (host_valid && host_ready) begin
        host_words_seen++;
        if (host_words.size() == 0) begin
          fail("host lane word without a host frame");
        end else begin
          lane_word_t expected;
          expected = host_words.pop_front();
          if (host_word != expected)
            fail($sformatf(
                 "host lane word %0d: %h expected %h", host_words_seen, host_word, expected));
        end
      end
    end
  end

  task automatic wait_drained(longint unsigned limit);
    longint unsigned start;
    start = cycle;
    while ((outstanding != 0 || enq_pending.size() != 0) && (cycle - start < limit)) @(posedge clk);
    repeat (200) @(posedge clk);
  endtask

  // TOO LONG
  // A copy dropped as too long must not fit its class's window from an
  // empty port, or must be over the class's maximum SDU.
  int unsigned max_sdu[NUM_LINE*8];
  int unsigned too_long_seen = 0;

  function automatic void check_too_long(int unsigned id);
    copy_info_t info;
    int unsigned queue;
    real need;
    real window;
    int unsigned bytes;
    info  = copies[id];
    queue = int'(info.port) * 8 + int'(info.tclass);
    too_long_seen++;
    if (info.port >= NUM_LINE) begin
      fail($sformatf("host copy %0d dropped as too long", id));
      return;
    end
    if (max_sdu[queue] != 0 && info.copy.wire_length > max_sdu[queue]) return;
    bytes = wire_bytes(info.copy);
    if (info.preempt && preempt_on[info.port] &&
        (info.copy.wire_length >= 64 * (add_frag_size + 1) + 60))
      bytes = 64 * (add_frag_size + 1) + 20;
    need = real'(path_ns[info.preempt]) + real'(bytes) * byte_ns(info.port);
    window = gate_always[info.port][info.tclass] ? 1.0e12 :
        real'(gate_to[info.port][info.tclass] - gate_from[info.port][info.tclass]);
    if (need + 20.0 < window)
      fail($sformatf(
           "copy %0d of %0d bytes dropped as too long: needs %0.1f ns of a %0.1f ns window",
           id,
           info.copy.wire_length,
           need,
           window
           ));
  endfunction

  // Frames of random lengths offered shortly before the closes of gated
  // classes, on every port at once, with a frame of another class now and then.
  task automatic near_closes(longint unsigned cycles);
    longint unsigned stop;
    stop = cycle + cycles;
    for (int k = 0; k < NUM_LINE; k++) begin
      fork
        automatic int unsigned port = k;
        while (cycle < stop) begin
          int unsigned tclass;
          longint unsigned t;
          longint unsigned lead;
          longint unsigned close;
          tclass = $urandom_range(2, 7);
          lead = (port < NUM_GMII) ? $urandom_range(200, 20_000) : $urandom_range(100, 3000);
          t = ns_at(cycle);
          close = t - t % gate_cycle_ns[port] + gate_to[port][tclass];
          while (close <= t + lead) close += gate_cycle_ns[port];
          while (ns_at(cycle) + lead < close) @(posedge clk);
          repeat ($urandom_range(
              1, 3
          )) begin
            while (offer($urandom_range(60, 1518), 11'(1) << port, tclass) == 0) @(posedge clk);
          end
          if ($urandom_range(0, 2) == 0)
            void'(offer($urandom_range(60, 1518), 11'(1) << port, $urandom_range(0, 7)));
          while (outstanding > 1200) @(posedge clk);
        end
      join_none
    end
    wait (cycle >= stop);
  endtask

  // Pauses received on random ports hold back copies already selected, which
  // then miss their latest start.
  task automatic pauses(longint unsigned cycles);
    longint unsigned stop;
    stop = cycle + cycles;
    while (cycle < stop) begin
      int unsigned port;
      repeat ($urandom_range(2000, 8000)) @(posedge clk);
      port = $urandom_range(0, NUM_LINE - 1);
      pause_until[port] = cycle +
          ((port < NUM_GMII) ? $urandom_range(2000, 10000) : $urandom_range(500, 3000));
    end
  endtask

  // An express copy of class 7 offered shortly before its gate closes,
  // just behind a 123-byte preemptable copy that cannot be fragmented, on a
  // port that is otherwise idle (preemption active on port 1, not on port 2).
  task automatic express_behind_preemptable(int unsigned port, int unsigned preempt_class);
    for (int k = 0; k < 12; k++) begin
      longint unsigned t;
      longint unsigned close;
      longint unsigned lead;
      while (lane_bytes[2*port] != 0 || lane_bytes[2*port+1] != 0 ||
             model_queue[port*8+7].size() != 0 || model_queue[port*8+preempt_class].size() != 0)
      @(posedge clk);
      lead = $urandom_range(300, 3500) + path_ns[1];
      t = ns_at(cycle);
      close = t - t % gate_cycle_ns[port] + gate_to[port][7];
      while (close <= t + lead) close += gate_cycle_ns[port];
      while (ns_at(cycle) + lead < close) @(posedge clk);
      while (offer(123, 11'(1) << port, preempt_class) == 0) @(posedge clk);
      repeat (12) @(posedge clk);
      while (offer(60, 11'(1) << port, 7) == 0) @(posedge clk);
    end
  endtask

  // SCENARIOS
  function automatic int unsigned random_length();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 60) return $urandom_range(60, 200);
    if (pick < 90) return $urandom_range(201, 700);
    return $urandom_range(701, 1518);
  endfunction

  task automatic random_traffic(int unsigned frames, logic with_host);
    for (int f = 0; f < frames; f++) begin
      logic [NUM_PORTS-1:0] ports;
      int unsigned length;
      ports = '0;
      ports[$urandom_range(0, NUM_LINE-1)] = 1'b1;
      if ($urandom_range(0, 3) == 0) ports[$urandom_range(0, NUM_LINE-1)] = 1'b1;
      if ($urandom_range(0, 9) == 0) ports[$urandom_range(0, NUM_LINE-1)] = 1'b1;
      if (with_host && ($urandom_range(0, 5) == 0)) ports[HOST_PORT] = 1'b1;
      length = random_length();
      // Slow ports take mostly short frames, to keep the run short.
      for (int p = 0; p < NUM_GMII; p++) begin
        if (ports[p] && length > 300 && $urandom_range(0, 3) != 0) length = $urandom_range(60, 300);
      end
      while (offer(length, ports, $urandom_range(0, 7)) == 0) @(posedge clk);
      while (outstanding > 1500) @(posedge clk);
      if ($urandom_range(0, 1) == 0) @(posedge clk);
    end
  endtask

  task automatic set_lane_maps();
    for (int p = 0; p < NUM_LINE; p++) begin
      logic [7:0] map;
      map = (p % 3 == 0) ? 8'h00 : ((p % 3 == 1) ? 8'h0f : 8'h55);
      reg_write(12'h000 + 12'(4 * p), 32'(map));
      preempt_map[p] = map;
    end
  endtask

  task automatic check_end();
    logic [31:0] value;
    logic error;
    foreach (expected_releases[key]) begin
      if (!releases.exists(key) || releases[key] != expected_releases[key])
        fail($sformatf(
             "releases of %s: %0d expected %0d",
             key,
             releases.exists(
                 key
             ) ? releases[key] : 0,
             expected_releases[key]
             ));
    end
    foreach (releases[key]) begin
      if (!expected_releases.exists(key)) fail($sformatf("unexpected release %s", key));
    end
    if (frames.size() != 0) fail($sformatf("%0d frames never freed", frames.size()));
    if (free_cells.size() != NUM_CELLS - 1) fail("cells missing from the free list");
    foreach (copies[id]) if (!copies[id].done) fail($sformatf("copy %0d has no event", id));
    if (ts_events != ts_expected)
      fail($sformatf("%0d timestamp events, expected %0d", ts_events, ts_expected));
    if (host_words.size() != 0) fail($sformatf("%0d host lane words missing", host_words.size()));
    for (int q = 0; q < NUM_PORTS * 8; q++) begin
      reg_read(12'h200 + 12'(4 * q), value, error);
      if (error || value != 0) fail($sformatf("queue %0d length %0d at the end", q, value));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      reg_read(12'h080 + 12'(4 * p), value, error);
      if (error || value != 0) fail($sformatf("port %0d projection %0d at the end", p, value));
    end
    reg_read(12'h144, value, error);
    if (value != 4096) fail($sformatf("%0d free queue entries at the end", value));

    // host port counters
    reg_read(12'h148, value, error);
    if (error || value != host_rx_expected)
      fail($sformatf("HOST_RX_FRAMES %0d, expected %0d", value, host_rx_expected));
    reg_read(12'h14C, value, error);
    if (error || value != host_rx_errors_expected)
      fail($sformatf("HOST_RX_ERRORS %0d, expected %0d", value, host_rx_errors_expected));
    reg_read(12'h150, value, error);
    if (error || value != host_frames)
      fail($sformatf("HOST_TX_FRAMES %0d, expected %0d", value, host_frames));
    reg_read(12'h9fc, value, error);
    if (!error) fail("unmapped register answered without error");
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: 1'b1, addr: 16'h140, wdata: '0, wstrb: 4'hf};
    @(posedge clk iff reg_rsp.ready);
    if (!reg_rsp.error) fail("write of a read-only register answered without error");
    reg_req <= '0;
  endtask

  // FIRST READ SLOTS
  // Three 1 Gb/s express lanes wait with their first copies when the slots
  // start: lane 2 with two cells, lanes 4 and 6 with one. Every slot must
  // carry a request, the two-cell copy takes consecutive slots, and the other
  // lanes follow round robin after the last lane served.
  task automatic check_first_reads();
    int unsigned cells_left[int unsigned];
    int unsigned last_lane;
    int unsigned burst_lane;
    int unsigned burst_left;
    int unsigned slots;
    bit served_any;
    while (offer(100, 11'(1) << 1, 0) == 0) @(posedge clk);
    while (offer(60, 11'(1) << 2, 0) == 0) @(posedge clk);
    while (offer(60, 11'(1) << 3, 0) == 0) @(posedge clk);
    cells_left[2] = 2;
    cells_left[4] = 1;
    cells_left[6] = 1;
    while (enq_pending.size() != 0) @(posedge clk);
    repeat (64) @(posedge clk);
    slots_on   = 1'b1;
    served_any = 1'b0;
    burst_left = 0;
    burst_lane = 0;
    last_lane  = 0;
    slots      = 0;
    while (cells_left.size() != 0 && slots < 16) begin
      int unsigned lane;
      int unsigned expected;
      @(posedge clk);
      if (!rd_slot) continue;
      slots++;
      if (!rd_req_valid) begin
        fail($sformatf("read slot %0d offered no request while copies wait", slots));
        continue;
      end
      lane = int'(rd_req_lane);
      if (!cells_left.exists(lane)) begin
        fail($sformatf("read slot %0d served lane %0d, which has no copy", slots, lane));
        continue;
      end
      if (burst_left != 0) begin
        expected = burst_lane;
      end else if (!served_any) begin
        expected = lane;
      end else begin
        // first waiting lane after the last one served, in cyclic order
        expected = NUM_LANES;
        for (int k = 1; k <= NUM_LANES; k++) begin
          int unsigned candidate;
          candidate = (last_lane + k) % NUM_LANES;
          if (expected == NUM_LANES && cells_left.exists(candidate)) expected = candidate;
        end
      end
      if (lane != expected)
        fail($sformatf("read slot %0d served lane %0d, expected lane %0d", slots, lane, expected));
      if (burst_left != 0) begin
        burst_left--;
      end else begin
        served_any = 1'b1;
        last_lane  = lane;
        if (cells_left[lane] > 1) begin
          burst_lane = lane;
          burst_left = 1;
        end
      end
      cells_left[lane]--;
      if (cells_left[lane] == 0) cells_left.delete(lane);
    end
    if (cells_left.size() != 0) fail("first copies not read within 16 slots");
  endtask

  // EXPRESS START WAIT
  // From the selection of a copy on a 1 Gb/s express lane to its first read
  // request: 3 cycles and up to 4 to the next slot, then at most 64 slots
  // behind the other lanes (read-wait table of the egress specification).
  localparam longint unsigned EXPRESS_START_LIMIT = 7 + 64 * 4;
  // A copy counts as pending on its lane from the request of its first cell
  // until its tx record is taken. The margin covers the cycles between the
  // request and the copy's entry into the pending FIFO.
  localparam longint unsigned PENDING_MARGIN = 12;

  task automatic check_express_starts(longint unsigned stop_cycle);
    longint unsigned selected_at[NUM_LANES];
    bit waiting[NUM_LANES];
    longint unsigned pending[NUM_LANES][$];  // first-cell read of each pending copy
    longint unsigned record_at[NUM_LANES];
    longint unsigned worst = 0;
    int unsigned samples = 0;
    int unsigned held_starts = 0;
    foreach (waiting[l]) begin
      waiting[l] = 1'b0;
      record_at[l] = 0;
    end
    while (cycle < stop_cycle) begin
      @(posedge clk);
      for (int p = 0; p < NUM_LINE; p++) begin
        if (txrec_valid[p] && txrec_ready[p] && !txrec[p].preempt && pending[2*p].size() != 0)
        begin
          void'(pending[2*p].pop_front());
          record_at[2*p] = cycle;
        end
      end
      // A 1 Gb/s express start has its rank once its own earlier copies
      // have returned their records.
      if (rd_req_valid && (int'(rd_req_lane) % 2 == 0) && (int'(rd_req_lane) != HOST_LANE) &&
          frames.exists(int'(rd_req_cell))) begin
        int unsigned lane;
        bit start_waits;
        lane = int'(rd_req_lane);
        start_waits = 1'b0;
        for (int l = 0; l < 2 * NUM_GMII; l += 2) begin
          if (waiting[l] && cycle - selected_at[l] >= PENDING_MARGIN && pending[l].size() == 0 &&
              cycle - record_at[l] >= PENDING_MARGIN)
            start_waits = 1'b1;
        end
        if (lane / 2 >= NUM_GMII && pending[lane].size() != 0 &&
            cycle - pending[lane][0] >= PENDING_MARGIN) begin
          if (start_waits)
            fail($sformatf(
                     "lane %0d started a copy with %0d pending ahead of a waiting 1 Gb/s express start",
                     lane, pending[lane].size()));
          else held_starts++;
        end
        pending[lane].push_back(cycle);
      end
      if (rd_req_valid && waiting[int'(rd_req_lane)]) begin
        longint unsigned wait_cycles;
        wait_cycles = cycle - selected_at[int'(rd_req_lane)];
        waiting[int'(rd_req_lane)] = 1'b0;
        samples++;
        if (wait_cycles > worst) worst = wait_cycles;
        if (wait_cycles > EXPRESS_START_LIMIT)
          fail($sformatf("express start on lane %0d read %0d cycles after its selection, limit %0d",
                         rd_req_lane, wait_cycles, EXPRESS_START_LIMIT));
      end
      if (dut.deq_valid && !dut.deq_discard && (dut.deq_lane % 2 == 0) &&
          (dut.deq_lane / 2 < NUM_GMII)) begin
        selected_at[dut.deq_lane] = cycle;
        waiting[dut.deq_lane] = 1'b1;
      end
    end
    $display("%s: %0d 1 Gb/s express starts, worst selection to first read %0d cycles (limit %0d)",
             NAME, samples, worst, EXPRESS_START_LIMIT);
    $display("%s: %0d 10 Gb/s express lane starts behind a pending copy", NAME, held_starts);
    if (samples < 40) fail("too few 1 Gb/s express starts measured");
    if (held_starts == 0) fail("no 10 Gb/s express lane started behind a pending copy");
  endtask

  // SCHEDULED PAIR ON ONE 10G LANE
  // Port 8 gets a class 7 and a class 6 express copy in the same cycle while
  // every port carries preemptable copies at line rate. The second copy is
  // selected while the first is still pending, and its first read must
  // still come within the 10 Gb/s express start row: 3 cycles and up to 4
  // to the next slot, then 4 slots.
  localparam longint unsigned FAST_START_LIMIT = 7 + 4 * 4;

  task automatic scheduled_pair_starts();
    longint unsigned stop_cycle;
    longint unsigned selected_at = 0;
    longint unsigned worst = 0;
    bit waiting = 1'b0;
    int unsigned samples = 0;
    sched_classes = 8'hc0;
    reg_write(12'h000 + 12'(4 * 8), 32'h3f);
    reg_write(12'h000 + 12'(4 * 9), 32'h3f);
    preempt_map[8] = 8'h3f;
    preempt_map[9] = 8'h3f;
    stop_cycle = cycle + 120_000;
    for (int k = 0; k < NUM_LINE; k++) begin
      fork
        automatic int unsigned port = k;
        while (cycle < stop_cycle) begin
          if (model_queue[port*8+1].size() + queued_for(port, 1) < 6) begin
            void'(offer($urandom_range(60, 300), 11'(1) << port, 1));
          end
          @(posedge clk);
        end
      join_none
    end
    fork
      while (cycle + 4000 < stop_cycle) begin
        repeat ($urandom_range(1200, 1600)) @(posedge clk);
        void'(offer(60, 11'(1) << 8, 7));
        void'(offer(60, 11'(1) << 8, 6));
      end
    join_none
    while (cycle < stop_cycle) begin
      @(posedge clk);
      if (rd_req_valid && (int'(rd_req_lane) == 16) && waiting) begin
        longint unsigned wait_cycles;
        wait_cycles = cycle - selected_at;
        waiting = 1'b0;
        samples++;
        if (wait_cycles > worst) worst = wait_cycles;
        if (wait_cycles > FAST_START_LIMIT)
          fail($sformatf("scheduled copy on lane 16 read %0d cycles after its selection, limit %0d",
                         wait_cycles, FAST_START_LIMIT));
      end
      if (dut.deq_valid && !dut.deq_discard && (dut.deq_lane == 16)) begin
        selected_at = cycle;
        waiting = 1'b1;
      end
    end
    wait_drained(500_000);
    $display("%s: %0d scheduled starts on port 8, worst selection to first read %0d cycles (limit %0d)",
             NAME, samples, worst, FAST_START_LIMIT);
    if (samples < 120) fail("too few scheduled starts measured on port 8");
  endtask

  // Measured wire rate of one port and class between two cycles, in Mb/s.
  function automatic real measured_rate(int unsigned port, int unsigned tclass,
                                        longint unsigned from, longint unsigned to);
    longint unsigned bytes = 0;
    foreach (copies[id]) begin
      if (copies[id].sent && copies[id].port == port && copies[id].tclass == tclass &&
          copies[id].egress_ts.ns >= from && copies[id].egress_ts.ns < to)
        bytes += wire_bytes(copies[id].copy);
    end
    return real'(bytes) * 8.0 * 360.0 / real'(to - from);
  endfunction

  // Shaped classes must hold their slope within 3%, and best effort takes
  // the rest of the line.
  task automatic check_rate(int unsigned port, int unsigned tclass, real expected,
                            longint unsigned from, longint unsigned to, real below = 0.97);
    real rate;
    rate = measured_rate(port, tclass, from, to);
    $display("%s: port %0d class %0d %0.1f Mb/s, expected %0.1f", NAME, port, tclass, rate,
             expected);
    if (rate < expected * below || rate > expected * 1.03)
      fail($sformatf(
           "port %0d class %0d rate %0.1f Mb/s, expected %0.1f", port, tclass, rate, expected));
  endtask

  // Under a backlog every frame must start at the minimum gap after the one
  // before it.
  int unsigned link_late_starts[NUM_LINE];
  real link_late_bytes[NUM_LINE];
  int unsigned link_late_records[NUM_LINE];
  int unsigned link_gate_checks[NUM_LINE];
  int unsigned link_frames_sent[NUM_LINE];
  int unsigned link_overruns_min[NUM_LINE];
  int unsigned link_overruns_max[NUM_LINE];
  logic [NUM_LINE-1:0] link_count_late = '0;

  for (genvar p = 0; p < NUM_LINE; p++) begin : g_link_view
    always @(posedge clk) begin
      link_late_starts[p] = g_link[p].u_link.late_starts;
      link_late_bytes[p] = g_link[p].u_link.late_bytes;
      link_late_records[p] = g_link[p].u_link.frames_late;
      link_gate_checks[p] = g_link[p].u_link.gate_checks;
      link_frames_sent[p] = g_link[p].u_link.frames_sent;
      link_overruns_min[p] = g_link[p].u_link.overruns_min;
      link_overruns_max[p] = g_link[p].u_link.overruns_max;
      g_link[p].u_link.count_late = link_count_late[p];
    end
  end

  task automatic set_count_late(int unsigned port, logic on);
    link_count_late[port] = on;
  endtask

  function automatic int unsigned g_link_late(int unsigned port);
    return link_late_records[port];
  endfunction

  function automatic int unsigned gate_checks_total();
    int unsigned total = 0;
    for (int p = 0; p < NUM_LINE; p++) total += link_gate_checks[p];
    return total;
  endfunction

  task automatic check_back_to_back(int unsigned port);
    @(posedge clk);
    @(posedge clk);
    $display("%s: port %0d frames started late under backlog %0d, %0.1f byte times, %0d sent",
             NAME, port, link_late_starts[port], link_late_bytes[port], link_frames_sent[port]);
    if (link_late_starts[port] != 0)
      fail($sformatf(
           "port %0d: %0d frames waited for data past the gap", port, link_late_starts[port]));
  endtask

  task automatic shape(int unsigned port, int unsigned tclass, real mbps, int unsigned hi,
                       int unsigned lo);
    logic [31:0] slope;
    slope = 32'(longint'(mbps * 65536.0 / 360.0));
    reg_write(12'h400 + 12'(16 * (port * 8 + tclass)), slope);
    reg_write(12'h404 + 12'(16 * (port * 8 + tclass)), hi);
    reg_write(12'h408 + 12'(16 * (port * 8 + tclass)), lo);
  endtask

  initial begin
    logic [31:0] value;
    logic error;
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tkeep = '0;
    s_tlast = 1'b0;
    reg_req = '0;
    tbl_req = '0;
    preempt_map = '0;
    strict_check = '1;
    for (int c = 1; c < NUM_CELLS; c++) free_cells.push_back(c);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // access in the first cycle after reset
    reg_read(12'h140, value, error);
    if (error || value[0]) fail("status during the sweep");
    while (!init_done) @(posedge clk);
    reg_read(12'h140, value, error);
    if (!value[0]) fail("status after the sweep");

    // tables are not owned here
    @(posedge clk);
    tbl_req <= '{valid: 1'b1, table_id: TBL_FDB, op: TBL_OP_READ, index: 16'd7, data: '0};
    @(posedge clk);
    tbl_req <= '0;
    @(posedge clk iff tbl_rsp.done);
    if (tbl_rsp.status != TBL_BAD_TABLE || tbl_rsp.index != 16'd7) fail("table command answer");

    case (SCENARIO)
      SCENARIO_RANDOM: begin
        check_first_reads();
        set_lane_maps();
        fork
          random_traffic(700, 1'b1);
          begin
            for (int f = 0; f < 60; f++) send_host_frame($urandom_range(1, 1518), 0);
            send_host_frame(30, 0);
            send_host_frame(47, 1);
            send_host_frame(300, 2);
            send_host_frame(2100, 0);
            send_host_frame(100, 3);
            send_host_frame(2000, 0);
            send_host_frame(64, 0);
          end
        join
        wait_drained(1_500_000);
      end

      SCENARIO_RESETS: begin
        set_lane_maps();
        discard_percent = 2;
        fork
          random_traffic(500, 1'b1);
          begin
            for (int r = 0; r < 8; r++) begin
              int unsigned port;
              repeat ($urandom_range(3000, 9000)) @(posedge clk);
              port = (r % 2 == 0) ? $urandom_range(8, 9) : $urandom_range(0, 7);
              reset_cycles = $urandom_range(20, 400);
              // Half the resets find records that the core has not taken.
              if (r % 2 == 1) begin
                record_hold <= 1'b1;
                repeat ($urandom_range(200, 1500)) @(posedge clk);
              end
              reset_request[port] <= 1'b1;
              @(posedge clk);
              reset_request <= '0;
              record_hold   <= 1'b0;
            end
          end
        join
        wait_drained(1_500_000);
        $display("%s: drops of aborted copies %0d, of flushed copies %0d", NAME, aborted_drops,
                 flushed_drops);
        $display("%s: copies whose records a flush took, sent %0d, not sent %0d", NAME, lost_sent,
                 lost_unsent);
        if (aborted_drops == 0 || flushed_drops == 0) fail("a drop path was not exercised");
        if (lost_sent + lost_unsent == 0) fail("no record was lost in a flush");
        for (int p = 0; p < NUM_LINE; p++) begin
          reg_read(12'h100 + 12'(4 * p), value, error);
          if (g_link_dropped(p) == 0 && value != 0) fail("drop counter without drops");
        end
      end

      SCENARIO_MULTI_RESET: begin
        set_lane_maps();
        discard_percent = 25;
        hold_events = 1'b1;
        fork
          random_traffic(600, 1'b1);
          begin
            for (int r = 0; r < 6; r++) begin
              logic [NUM_LINE-1:0] ports;
              repeat ($urandom_range(3000, 8000)) @(posedge clk);
              // every port on the last round, otherwise a random group
              ports = (r == 5) ? '1 : NUM_LINE'($urandom_range(1, (1 << NUM_LINE) - 1));
              reset_cycles = $urandom_range(20, 200);
              record_hold <= 1'b1;
              repeat ($urandom_range(200, 1500)) @(posedge clk);
              reset_request <= ports;
              @(posedge clk);
              reset_request <= '0;
              record_hold   <= 1'b0;
            end
          end
        join
        wait_drained(1_500_000);
        hold_events = 1'b0;
        $display("%s: drops of aborted copies %0d, of flushed copies %0d", NAME, aborted_drops,
                 flushed_drops);
        $display("%s: lost records sent %0d, not sent %0d", NAME, lost_sent, lost_unsent);
        $display("%s: statistics ready low %0d cycles, %0d events while low", NAME, held_cycles,
                 events_while_held);
        if (aborted_drops == 0 || flushed_drops == 0) fail("a drop path was not exercised");
        if (lost_sent == 0 || lost_unsent == 0) fail("a lost record outcome was not exercised");
        if (held_cycles == 0) fail("the statistics ready never fell");
      end

      SCENARIO_SHAPERS: begin
        longint unsigned from;
        longint unsigned to;
        strict_check = '0;
        // two shaped classes and best effort on both 10G ports
        shape(8, 6, 3000.0, 30000, 30000);
        shape(8, 5, 2000.0, 30000, 30000);
        shape(9, 7, 1500.0, 30000, 30000);
        reg_write(12'h040 + 12'(4 * 8), 32'h60);
        reg_write(12'h040 + 12'(4 * 9), 32'h80);
        // Every class keeps a backlog for the whole measurement.
        for (int k = 0; k < 5; k++) begin
          fork
            automatic int unsigned port = (k < 3) ? 8 : 9;
            automatic
            int unsigned
            tclass = (k == 0) ? 6 : ((k == 1) ? 5 : ((k == 2) ? 0 : ((k == 3) ? 7 : 1)));
            while (cycle < 150_000) begin
              if (model_queue[port*8+tclass].size() + queued_for(port, tclass) < 16) begin
                void'(offer($urandom_range(100, 400), 11'(1) << port, tclass));
              end
              @(posedge clk);
            end
          join_none
        end
        wait (cycle >= 8000);
        set_count_late(8, 1'b1);
        set_count_late(9, 1'b1);
        wait (cycle >= 148_000);
        set_count_late(8, 1'b0);
        set_count_late(9, 1'b0);
        wait (cycle >= 150_000);
        from = 8000;
        to   = cycle - 2000;
        check_rate(8, 6, 3000.0, from, to);
        check_rate(8, 5, 2000.0, from, to);
        check_rate(8, 0, 5000.0, from, to, 0.99);
        check_rate(9, 7, 1500.0, from, to);
        check_rate(9, 1, 8500.0, from, to, 0.99);
        check_back_to_back(8);
        check_back_to_back(9);
        reg_read(12'h40c + 12'(16 * (8 * 8 + 6)), value, error);
        $display("%s: credit of port 8 class 6 at the end of the load: %0d", NAME, $signed(value)
                 / 256);
        wait_drained(500_000);
      end

      SCENARIO_UNDERRUN: begin
        // 10G port 9 sends long preemptable frames; then express backlogs
        // arrive on the nine other ports while one of them is mid-frame.
        reg_write(12'h000 + 12'(4 * 9), 32'h0f);
        preempt_map[9] = 8'h0f;
        for (int f = 0; f < 24; f++) void'(offer(1518, 11'(1) << 9, 0));
        while (!(g_link[9].u_link.sending && g_link[9].u_link.lane == 1 &&
                 g_link[9].u_link.next_word > 40))
        @(posedge clk);
        for (int f = 0; f < 4; f++) begin
          for (int p = 0; p < 9; p++) void'(offer(1518, 11'(1) << p, 7));
        end
        wait_drained(1_500_000);
        $display(
            "%s: lowest tx FIFO level while a frame was on the wire: port 9 preemptable %0d, port 8 express %0d words",
            NAME, g_link[9].u_link.minimum_level[1], g_link[8].u_link.minimum_level[0]);
      end

      SCENARIO_PENDING: begin
        int unsigned full_cycles[2];
        // Records are held back while short copies keep coming to most line
        // ports, so that pending FIFOs fill. The copies come in sparse
        // bursts to empty queues, so they load at every phase of the read
        // slots, also while their lane's pending FIFO is full.
        full_cycles = '{0, 0};
        fork
          for (int f = 0; f < 90; f++) begin
            logic [NUM_PORTS-1:0] ports;
            ports = 11'b011_1111_1110 & 11'($urandom_range(1, 2047));
            ports[1] = 1'b1;
            ports[8] = 1'b1;
            while (offer($urandom_range(60, 100), ports, 0) == 0) @(posedge clk);
            repeat ($urandom_range(100, 400)) @(posedge clk);
          end
          begin
            for (int h = 0; h < 5; h++) begin
              int unsigned hold_cycles;
              hold_cycles = $urandom_range(3000, 6000);
              record_hold <= 1'b1;
              repeat (hold_cycles) begin
                @(posedge clk);
                if (dut.u_tx_tracker.pending_full_o[16]) full_cycles[0]++;
                if (dut.u_tx_tracker.pending_full_o[2]) full_cycles[1]++;
              end
              record_hold <= 1'b0;
              repeat ($urandom_range(20, 400)) @(posedge clk);
            end
          end
        join
        wait_drained(1_500_000);
        $display("%s: cycles with a full pending FIFO: port 8 %0d, port 1 %0d", NAME,
                 full_cycles[0], full_cycles[1]);
        if (full_cycles[0] == 0 || full_cycles[1] == 0) fail("a pending FIFO never filled");
      end

      SCENARIO_GATES: begin
        // Classes 2 to 7 run on gate lists, 0 and 1 stay open. Class 5 has
        // a short window that long copies cannot use, and queue 2:4 has a
        // maximum SDU. Odd ports run with preemption active.
        strict_check   = '0;
        real_egress_ts = 1'b1;
        // The run crosses a second boundary of master time.
        time_origin_ns = 999_700_000;
        set_lane_maps();
        preempt_on = 10'b10_1010_1010;
        for (int p = 0; p < NUM_LINE; p++) begin
          longint unsigned cycle_ns;
          cycle_ns = (p < NUM_GMII) ? 60_000 : 20_000;
          gate_cycle_ns[p] = cycle_ns;
          gate_from[p] = '{
              0,
              0,
              cycle_ns * 3 / 10,
              0,
              cycle_ns / 2,
              cycle_ns * 45 / 100,
              cycle_ns / 5,
              0
          };
          gate_to[p] = '{
              0,
              0,
              cycle_ns,
              cycle_ns * 6 / 10,
              cycle_ns * 8 / 10,
              cycle_ns / 2,
              cycle_ns * 45 / 100,
              cycle_ns / 5
          };
          reg_write(12'ha00 + 12'(4 * p), {16'(path_ns[1]), 16'(path_ns[0])});
        end
        max_sdu[2*8+4] = 500;
        reg_write(12'hc00 + 12'(4 * (2 * 8 + 4)), 32'd500);
        gate_always = '0;
        for (int p = 0; p < NUM_LINE; p++) gate_always[p][1:0] = 2'b11;
        fork
          random_traffic(600, 1'b0);
          pauses(150_000);
        join
        near_closes(250_000);
        express_behind_preemptable(1, 1);
        express_behind_preemptable(2, 0);
        wait_drained(1_500_000);
        $display(
            "%s: %0d admission checks, %0d gate checks, %0d late records, %0d returned copies taken, %0d too long",
            NAME, admission_checks, gate_checks_total(), late_records, returns_seen, too_long_seen);
        if (admission_checks == 0) fail("no admission was checked");
        if (late_records == 0) fail("no copy came back late");
        if (returns_seen != late_records) fail("returned copies not all taken again");
        if (too_long_seen == 0) fail("no copy was dropped as too long");
        for (int p = 0; p < NUM_LINE; p++) begin
          reg_read(12'ha80 + 12'(4 * p), value, error);
          if (error || value != g_link_late(p))
            fail($sformatf("LATE[%0d] %0d, expected %0d", p, value, g_link_late(p)));
          reg_read(12'hb00 + 12'(4 * p), value, error);
          if (p == 1 || p == 9)
            $display(
                "%s: port %0d TX_OVERRUN %0d, between %0d and %0d expected",
                NAME,
                p,
                value,
                link_overruns_min[p],
                link_overruns_max[p]
            );
          if (error || value < link_overruns_min[p] || value > link_overruns_max[p])
            fail($sformatf(
                 "TX_OVERRUN[%0d] %0d, expected %0d to %0d",
                 p,
                 value,
                 link_overruns_min[p],
                 link_overruns_max[p]
                 ));
        end
      end

      SCENARIO_LINERATE: begin
        // Every line port is oversubscribed on both lanes with short and
        // mixed frames. Each must send back to back at the minimum gap.
        strict_check = '0;
        set_lane_maps();
        for (int k = 0; k < 4 * NUM_LINE; k++) begin
          fork
            automatic int unsigned port = k % NUM_LINE;
            automatic int unsigned tclass = (k / NUM_LINE) * 2 + 1;
            while (cycle < 120_000) begin
              if (model_queue[port*8+tclass].size() + queued_for(port, tclass) < 6) begin
                void'(offer((k < 2 * NUM_LINE) ? 60 : $urandom_range(60, 300), 11'(1) << port,
                            tclass));
              end
              @(posedge clk);
            end
          join_none
        end
        wait (cycle >= 20_000);
        for (int p = 0; p < NUM_LINE; p++) set_count_late(p, 1'b1);
        wait (cycle >= 115_000);
        for (int p = 0; p < NUM_LINE; p++) set_count_late(p, 1'b0);
        for (int p = 0; p < NUM_LINE; p++) check_back_to_back(p);
        wait_drained(500_000);
      end

      SCENARIO_EXPRESS_START: begin
        // Ports 8 and 9 stay on the reset lane map, so their best-effort
        // copies of class 0 leave on the express lane, back to back at line
        // rate. The 1 Gb/s ports send long preemptable copies of class 1 and
        // a cyclic express copy of class 7 every 10 us. A 10 Gb/s express
        // lane with a copy pending must not start another ahead of a waiting
        // 1 Gb/s express start.
        strict_check = '0;
        for (int p = 0; p < NUM_GMII; p++) begin
          reg_write(12'h000 + 12'(4 * p), 32'h0f);
          preempt_map[p] = 8'h0f;
        end
        for (int k = 0; k < NUM_LINE; k++) begin
          fork
            automatic int unsigned port = k;
            automatic int unsigned tclass = (k < NUM_GMII) ? 1 : 0;
            while (cycle < 150_000) begin
              if (model_queue[port*8+tclass].size() + queued_for(port, tclass) < 6) begin
                void'(offer((port < NUM_GMII) ? $urandom_range(600, 1518) : 60, 11'(1) << port,
                            tclass));
              end
              @(posedge clk);
            end
          join_none
        end
        // Each express round also gives both 10 Gb/s ports a burst, so their
        // express lanes start copies while the 1 Gb/s express starts wait.
        fork
          while (cycle < 150_000) begin
            repeat ($urandom_range(3400, 3800)) @(posedge clk);
            for (int p = 0; p < NUM_GMII; p++) void'(offer(60, 11'(1) << p, 7));
            for (int f = 0; f < 6; f++) void'(offer(60, 11'b011_0000_0000, 0));
          end
        join_none
        wait (cycle >= 10_000);
        check_express_starts(150_000);
        wait_drained(500_000);
        scheduled_pair_starts();
      end

      default: fail("unknown scenario");
    endcase

    check_end();
    $display(
        "%s: %0d copies, %0d sent, %0d dropped, %0d host frames out, %0d host frames in, %0d cycles",
        NAME, copies.size(), copies_sent, copies_dropped, host_frames, host_in_frames, cycle);
    if (errors == 0) $display("PASS %s", NAME);
    else $error("%s: %0d errors", NAME, errors);
    $finish;
  end

  function automatic int unsigned g_link_dropped(int unsigned port);
    int unsigned count = 0;
    foreach (copies[id])
    if (copies[id].port == port && copies[id].done && !copies[id].sent) count++;
    return count;
  endfunction

endmodule
