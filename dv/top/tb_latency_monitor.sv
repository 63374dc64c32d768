// Passive monitor of the stages of every express frame, on with +latency_monitor.

`define LM_HARNESS tb_top.u_h
`define LM_CORE tb_top.u_h.g_switch.u_dut.u_core
`define LM_STORE `LM_CORE.u_store
`define LM_COMMIT `LM_CORE.u_store.u_commit
`define LM_READ `LM_CORE.u_egress.u_read_engine

module tb_latency_monitor
  import mtn_pkg::*;
  import tb_top_pkg::*;
#(
    parameter int SHOWN = 5  // worst frames printed per speed
) ();
  timeunit 1ns; timeprecision 1ps;

  localparam int N_STAGES = 15;
  localparam byte unsigned SFD = 8'hD5;

  // Times in ps of one express frame, -1 until seen
  typedef struct {
    longint rx_end;        // last byte on the ingress wire
    longint lane_in;       // last word out of the rx crossing
    longint written;       // last word written to the buffer
    longint decided;       // decision back from forwarding
    longint selected;      // taken by commit
    longint staged;        // out of the fixed-latency stages
    longint admitted;      // out of admission
    longint enqueued;      // copy enqueued
    longint dequeued;      // copy selected by the scheduler, loaded on its lane
    longint first_read;    // first cell requested
    longint pushed;        // first word in the tx FIFO
    longint mac_taken;     // first word out of the tx crossing
    longint framer_ready;  // first edited word offered to the framer
    longint wire_start;    // first preamble byte
    longint sfd;           // SFD on the egress wire
    int     in_port;
    int     out_port;
  } record_t;

  bit enabled;
  initial enabled = $test$plusargs("latency_monitor");

  function automatic longint now_ps();
    return longint'($realtime * 1000.0);
  endfunction

  function automatic record_t blank();
    record_t r;
    r.rx_end = -1;
    r.lane_in = -1;
    r.written = -1;
    r.decided = -1;
    r.selected = -1;
    r.staged = -1;
    r.admitted = -1;
    r.enqueued = -1;
    r.dequeued = -1;
    r.first_read = -1;
    r.pushed = -1;
    r.mac_taken = -1;
    r.framer_ready = -1;
    r.wire_start = -1;
    r.sfd = -1;
    r.in_port = -1;
    r.out_port = -1;
    return r;
  endfunction

  function automatic longint trailer_of(bytes_t bytes);
    tb_frame frame = new();
    frame.data = bytes;
    return frame.trailer_id();
  endfunction

  // FRAME STATE
  // Ingress frames are keyed by frame id; lane order (lane, n) links the
  // store's events to the id, head cells link commit and egress to it.
  longint rx_end_of[longint];  // by frame id
  record_t ingress[longint];  // by frame id, ingress part
  record_t egress[longint];  // by id * 16 + egress port
  longint id_of_slot[longint];  // by lane slot key
  longint written_of_slot[longint];
  longint decided_of_slot[longint];
  longint slot_of_head[int];
  longint id_of_head[int];
  longint lane_frames[N_LINE];
  longint lane_written[N_LINE];
  longint lane_headers[N_LINE];
  longint tx_cross[N_LINE][$];  // keys pushed, not yet out of the crossing
  longint tx_framer[N_LINE][$];  // keys out of the crossing, not yet offered
  longint tx_wire[N_LINE][$];  // keys offered, not yet on the wire
  record_t finished[$];  // frames whose SFD has left
  int order_errors;
  int lost_keys;

  function automatic longint slot_key(int port, longint n);
    return longint'(port) * 64'd1_000_000_000 + n;
  endfunction

  // RX WIRE
  // The end of a frame is the edge that samples its last byte on GMII, and
  // the edge that samples its terminate column on XGMII, as the partners
  // count it.
  for (genvar p = 0; p < N_GMII; p++) begin : g_gmii_rx
    bytes_t bytes;
    bit in_frame = 1'b0;
    bit express;
    bit delimited;
    longint last_ps;
    always @(posedge `LM_HARNESS.gmii_rx_clk[p]) begin
      if (enabled) begin
        if (`LM_HARNESS.gmii_rx_dv[p] === 1'b1) begin
          automatic byte unsigned data = `LM_HARNESS.gmii_rxd[p];
          if (!in_frame) begin
            in_frame = 1'b1;
            delimited = 1'b0;
            express = 1'b0;
            bytes.delete();
          end
          if (delimited) bytes.push_back(data);
          else if (data != 8'h55) begin
            delimited = 1'b1;
            express = (data == SFD);
          end
          last_ps = now_ps();
        end else if (in_frame) begin
          in_frame = 1'b0;
          if (express) begin
            automatic longint id = trailer_of(bytes);
            if (id >= 0) rx_end_of[id] = last_ps;
          end
        end
      end
    end
  end

  for (genvar x = 0; x < N_XGMII; x++) begin : g_xgmii_rx
    bytes_t bytes;
    bit in_frame = 1'b0;
    bit express;
    int preamble;
    always @(posedge `LM_HARNESS.xgmii_rx_clk[x]) begin
      if (enabled) begin
        for (int i = 0; i < 8; i++) begin
          automatic byte unsigned data = `LM_HARNESS.xgmii_rxd[x][8*i+:8];
          automatic logic control = `LM_HARNESS.xgmii_rxc[x][i];
          if (control && data == 8'hFB) begin
            in_frame = 1'b1;
            preamble = 0;
            express = 1'b0;
            bytes.delete();
          end else if (in_frame && control) begin
            in_frame = 1'b0;
            if (express) begin
              automatic longint id = trailer_of(bytes);
              if (id >= 0) rx_end_of[id] = now_ps();
            end
          end else if (in_frame) begin
            if (preamble < 6) preamble++;
            else if (preamble == 6) begin
              express = (data == SFD);
              preamble++;
            end else bytes.push_back(data);
          end
        end
      end
    end
  end

  // RX CROSSING AND WRITE SIDE
  // Only express lanes are followed. Every lane's header clears a stale
  // head, because heads are used again once a frame is freed.
  for (genvar p = 0; p < N_LINE; p++) begin : g_lane
    bytes_t bytes;
    bit in_frame = 1'b0;
    always @(posedge `LM_HARNESS.clk) begin
      if (enabled && `LM_HARNESS.rst_n === 1'b1) begin
        if (`LM_CORE.g_port[p].u_port.rx_valid_o[0] === 1'b1 &&
            `LM_CORE.g_port[p].u_port.rx_ready_i[0] === 1'b1) begin
          automatic lane_word_t word = `LM_CORE.g_port[p].u_port.rx_word_o[0];
          automatic int valid_bytes = word.eof ? int'(word.last_bytes) + 1 : WORD_BYTES;
          if (word.sof) begin
            bytes.delete();
            in_frame = 1'b1;
          end
          if (in_frame) for (int i = 0; i < valid_bytes; i++) bytes.push_back(word.data[8*i+:8]);
          if (word.eof && in_frame) begin
            automatic longint id = trailer_of(bytes);
            automatic record_t r = blank();
            r.lane_in = now_ps();
            r.in_port = p;
            if (id >= 0) ingress[id] = r;
            id_of_slot[slot_key(p, lane_frames[p])] = id;
            lane_frames[p]++;
            in_frame = 1'b0;
          end
        end
      end
    end
  end

  always @(posedge `LM_HARNESS.clk) begin
    if (enabled && `LM_HARNESS.rst_n === 1'b1) begin
      automatic int lane = int'(`LM_STORE.u_write_side.slot_index);
      automatic lane_word_t word = `LM_STORE.u_write_side.head_word[lane];
      if (`LM_STORE.u_write_side.slot_pop === 1'b1 && word.eof && lane % 2 == 0 &&
          lane < 2 * N_LINE) begin
        written_of_slot[slot_key(lane / 2, lane_written[lane/2])] = now_ps();
        lane_written[lane/2]++;
      end
      if (`LM_STORE.hdr_valid_o === 1'b1) begin
        automatic hdr_req_t hdr = `LM_STORE.hdr_o;
        automatic int head = int'(hdr.head);
        id_of_head.delete(head);
        slot_of_head.delete(head);
        if (int'(hdr.port) < N_LINE && !hdr.preempt) begin
          slot_of_head[head] = slot_key(int'(hdr.port), lane_headers[hdr.port]);
          lane_headers[hdr.port]++;
        end
      end
      if (`LM_STORE.dec_valid_i === 1'b1) begin
        automatic int head = int'(`LM_STORE.dec_i.head);
        if (slot_of_head.exists(head)) decided_of_slot[slot_of_head[head]] = now_ps();
      end
    end
  end

  // COMMIT
  always @(posedge `LM_HARNESS.clk) begin
    if (enabled && `LM_HARNESS.rst_n === 1'b1) begin
      if (`LM_COMMIT.select === 1'b1) begin
        automatic int lane = int'(`LM_COMMIT.select_lane);
        automatic int head = int'(`LM_COMMIT.rec_i[lane].head);
        if (slot_of_head.exists(head)) begin
          automatic longint key = slot_of_head[head];
          automatic longint id = id_of_slot.exists(key) ? id_of_slot[key] : -1;
          if (id >= 0 && ingress.exists(id)) begin
            id_of_head[head] = id;
            ingress[id].selected = now_ps();
            if (written_of_slot.exists(key)) ingress[id].written = written_of_slot[key];
            if (decided_of_slot.exists(key)) ingress[id].decided = decided_of_slot[key];
          end
          id_of_slot.delete(key);
          written_of_slot.delete(key);
          decided_of_slot.delete(key);
        end
      end
      if (`LM_COMMIT.done.valid === 1'b1) begin
        automatic int head = int'(`LM_COMMIT.done.rec.head);
        if (id_of_head.exists(head)) ingress[id_of_head[head]].staged = now_ps();
      end
      if (`LM_COMMIT.a_move === 1'b1) begin
        automatic int head = int'(`LM_COMMIT.a.rec.head);
        if (id_of_head.exists(head)) ingress[id_of_head[head]].admitted = now_ps();
      end
      if (`LM_STORE.enq_valid_o === 1'b1) begin
        automatic enqueue_t enq = `LM_STORE.enq_o;
        automatic int head = int'(enq.copy.head);
        if (id_of_head.exists(head) && int'(enq.port) < N_LINE) begin
          automatic longint id = id_of_head[head];
          automatic record_t r = ingress[id];
          r.enqueued = now_ps();
          r.out_port = int'(enq.port);
          egress[id * 16 + longint'(enq.port)] = r;
        end
      end
    end
  end

  // EGRESS
  always @(posedge `LM_HARNESS.clk) begin
    if (enabled && `LM_HARNESS.rst_n === 1'b1) begin
      if (`LM_READ.deq_copy_valid_i === 1'b1) begin
        automatic int lane = int'(`LM_READ.load_lane_q);
        automatic int head = int'(`LM_READ.deq_copy_i.head);
        if (lane % 2 == 0 && lane < 2 * N_LINE && id_of_head.exists(head)) begin
          automatic longint key = id_of_head[head] * 16 + longint'(lane / 2);
          if (egress.exists(key) && egress[key].dequeued < 0) egress[key].dequeued = now_ps();
        end
      end
      if (`LM_READ.rd_slot_i === 1'b1 && `LM_READ.rd_req_valid_o === 1'b1) begin
        automatic int lane = int'(`LM_READ.rd_req_lane_o);
        automatic int head = int'(`LM_READ.rd_req_cell_o);
        if (lane % 2 == 0 && lane < 2 * N_LINE && id_of_head.exists(head)) begin
          automatic longint key = id_of_head[head] * 16 + longint'(lane / 2);
          if (egress.exists(key) && egress[key].first_read < 0) egress[key].first_read = now_ps();
        end
      end
      if (`LM_READ.pend_valid_o === 1'b1) begin
        automatic int lane = int'(`LM_READ.pend_lane_o);
        automatic int head = int'(`LM_READ.pend_copy_o.head);
        if (lane % 2 == 0 && lane < 2 * N_LINE) begin
          automatic longint key = id_of_head.exists(head) ? id_of_head[head] * 16 +
              longint'(lane / 2) : -1;
          if (key >= 0 && egress.exists(key)) egress[key].pushed = now_ps();
          else key = -1;
          tx_cross[lane/2].push_back(key);
        end
      end
    end
  end

  // MAC TX
  // PAUSE frames share the express MAC, so they hold a place (key -2) in
  // the order from the crossing to the wire.
  for (genvar p = 0; p < N_LINE; p++) begin : g_mac
    bit offered_q = 1'b0;
    always @(posedge `LM_CORE.g_port[p].u_port.u_mac_tx.clk_i) begin
      if (enabled) begin
        if (`LM_CORE.g_port[p].u_port.u_mac_tx.lane_ready_o[0] === 1'b1 &&
            `LM_CORE.g_port[p].u_port.u_mac_tx.lane_word_i[0].sof === 1'b1) begin
          automatic longint key = tx_cross[p].size() > 0 ? tx_cross[p].pop_front() : -1;
          if (key >= 0 && egress.exists(key)) egress[key].mac_taken = now_ps();
          tx_framer[p].push_back(key);
        end
        if (`LM_CORE.g_port[p].u_port.u_mac_tx.pause_taken === 1'b1) tx_framer[p].push_back(-2);
        if (`LM_CORE.g_port[p].u_port.u_mac_tx.edited_valid[0] === 1'b1 &&
            `LM_CORE.g_port[p].u_port.u_mac_tx.edited_word[0].sof === 1'b1) begin
          if (!offered_q) begin
            automatic longint key = tx_framer[p].size() > 0 ? tx_framer[p].pop_front() : -1;
            if (key >= 0 && egress.exists(key)) egress[key].framer_ready = now_ps();
            tx_wire[p].push_back(key);
          end
          offered_q = `LM_CORE.g_port[p].u_port.u_mac_tx.edited_ready[0] !== 1'b1;
        end else offered_q = 1'b0;
      end
    end
  end

  // TX WIRE
  // Every express start (SFD) takes the next key, and the id in the
  // frame's trailer must be the one of that key.
  task automatic wire_express(int port, longint start_ps, longint sfd_ps, bytes_t bytes);
    longint id = trailer_of(bytes);
    longint key;
    if (id < 0) begin
      if (tx_wire[port].size() > 0 && tx_wire[port][0] == -2) void'(tx_wire[port].pop_front());
      return;
    end
    do key = tx_wire[port].size() > 0 ? tx_wire[port].pop_front() : -1; while (key == -2);
    if (key != id * 16 + port) begin
      order_errors++;
      key = id * 16 + port;
    end
    if (!egress.exists(key)) begin
      lost_keys++;
      return;
    end
    egress[key].wire_start = start_ps;
    egress[key].sfd = sfd_ps;
    if (rx_end_of.exists(id)) egress[key].rx_end = rx_end_of[id];
    finished.push_back(egress[key]);
    egress.delete(key);
    rx_end_of.delete(id);
    ingress.delete(id);
  endtask

  for (genvar p = 0; p < N_GMII; p++) begin : g_gmii_tx
    bytes_t bytes;
    bit in_frame = 1'b0;
    bit express;
    bit delimited;
    longint start_ps;
    longint sfd_ps;
    always @(posedge `LM_HARNESS.gmii_tx_clk) begin
      if (enabled) begin
        if (`LM_HARNESS.gmii_tx_en[p] === 1'b1) begin
          automatic byte unsigned data = `LM_HARNESS.gmii_txd[p];
          if (!in_frame) begin
            in_frame = 1'b1;
            delimited = 1'b0;
            express = 1'b0;
            start_ps = now_ps();
            bytes.delete();
          end
          if (delimited) bytes.push_back(data);
          else if (data != 8'h55) begin
            delimited = 1'b1;
            express = (data == SFD);
            sfd_ps = now_ps();
          end
        end else if (in_frame) begin
          in_frame = 1'b0;
          if (express) wire_express(p, start_ps, sfd_ps, bytes);
        end
      end
    end
  end

  for (genvar x = 0; x < N_XGMII; x++) begin : g_xgmii_tx
    bytes_t bytes;
    bit in_frame = 1'b0;
    bit express;
    int preamble;
    longint start_ps;
    longint sfd_ps;
    longint previous_ps;
    always @(posedge `LM_HARNESS.xgmii_tx_clk) begin
      if (enabled) begin
        for (int i = 0; i < 8; i++) begin
          automatic byte unsigned data = `LM_HARNESS.xgmii_txd[x][8*i+:8];
          automatic logic control = `LM_HARNESS.xgmii_txc[x][i];
          if (control && data == 8'hFB) begin
            in_frame = 1'b1;
            preamble = 0;
            express = 1'b0;
            start_ps = now_ps() + (i == 4 ? longint'(XGMII_PERIOD_PS / 2.0) : 0);
            bytes.delete();
          end else if (in_frame && control) begin
            in_frame = 1'b0;
            if (express) wire_express(N_GMII + x, start_ps, sfd_ps, bytes);
          end else if (in_frame) begin
            if (preamble < 6) preamble++;
            else if (preamble == 6) begin
              express = (data == SFD);
              sfd_ps = i == 3 ? previous_ps + longint'(XGMII_PERIOD_PS / 2.0) : now_ps();
              preamble++;
            end else bytes.push_back(data);
          end
        end
        previous_ps = now_ps();
      end
    end
  end

  // REPORT
  string stage_name[N_STAGES] = '{
      "MAC rx and rx crossing",
      "write slot and cell write",
      "forwarding after last write",
      "commit selection",
      "commit fixed stages",
      "admission wait",
      "admission to enqueue",
      "scheduler selection",
      "read slot wait",
      "read and FIFO write",
      "tx crossing",
      "tag editor",
      "framer wait (preemptable tail)",
      "preamble to SFD",
      "total"
  };

  function automatic void stages_of(record_t r, output real ns[N_STAGES]);
    longint ready = r.decided > r.written ? r.decided : r.written;
    ns[0]  = real'(r.lane_in - r.rx_end) / 1000.0;
    ns[1]  = real'(r.written - r.lane_in) / 1000.0;
    ns[2]  = real'(ready - r.written) / 1000.0;
    ns[3]  = real'(r.selected - ready) / 1000.0;
    ns[4]  = real'(r.staged - r.selected) / 1000.0;
    ns[5]  = real'(r.admitted - r.staged) / 1000.0;
    ns[6]  = real'(r.enqueued - r.admitted) / 1000.0;
    ns[7]  = real'(r.dequeued - r.enqueued) / 1000.0;
    ns[8]  = real'(r.first_read - r.dequeued) / 1000.0;
    ns[9]  = real'(r.pushed - r.first_read) / 1000.0;
    ns[10] = real'(r.mac_taken - r.pushed) / 1000.0;
    ns[11] = real'(r.framer_ready - r.mac_taken) / 1000.0;
    ns[12] = real'(r.wire_start - r.framer_ready) / 1000.0;
    ns[13] = real'(r.sfd - r.wire_start) / 1000.0;
    ns[14] = real'(r.sfd - r.rx_end) / 1000.0;
  endfunction

  function automatic bit complete(record_t r);
    return r.rx_end >= 0 && r.lane_in >= 0 && r.written >= 0 && r.decided >= 0 &&
        r.selected >= 0 && r.staged >= 0 && r.admitted >= 0 && r.enqueued >= 0 &&
        r.dequeued >= 0 && r.first_read >= 0 && r.pushed >= 0 && r.mac_taken >= 0 &&
        r.framer_ready >= 0 && r.wire_start >= 0 && r.sfd >= 0;
  endfunction

  final begin
    if (enabled) begin
      automatic string test = "tb_top";
      void'($value$plusargs("TEST=%s", test));
      for (int speed = 0; speed < 2; speed++) begin
        real max_ns[N_STAGES];
        real sum_ns[N_STAGES];
        automatic int count = 0;
        automatic int partial = 0;
        int shown[$];
        shown.delete();
        foreach (max_ns[s]) begin
          max_ns[s] = 0.0;
          sum_ns[s] = 0.0;
        end
        foreach (finished[i]) begin
          real ns[N_STAGES];
          if (is_xgmii(finished[i].out_port) != speed) continue;
          if (!complete(finished[i])) begin
            partial++;
            continue;
          end
          stages_of(finished[i], ns);
          count++;
          foreach (ns[s]) begin
            sum_ns[s] += ns[s];
            if (ns[s] > max_ns[s]) max_ns[s] = ns[s];
          end
        end

        // worst frames by total, SHOWN of them
        repeat (SHOWN) begin
          automatic int worst = -1;
          automatic real worst_ns = -1.0;
          foreach (finished[i]) begin
            real ns[N_STAGES];
            automatic bit taken = 1'b0;
            if (is_xgmii(finished[i].out_port) != speed || !complete(finished[i])) continue;
            foreach (shown[k]) if (shown[k] == i) taken = 1'b1;
            if (taken) continue;
            stages_of(finished[i], ns);
            if (ns[N_STAGES-1] > worst_ns) begin
              worst = i;
              worst_ns = ns[N_STAGES-1];
            end
          end
          if (worst >= 0) shown.push_back(worst);
        end

        $display("latency monitor %s %s: %0d express frames, %0d incomplete, %0d order errors, %0d unknown",
                 test, speed ? "10G" : "1G", count, partial, order_errors, lost_keys);
        for (int s = 0; s < N_STAGES; s++) begin
          automatic string name = stage_name[s];
          automatic string line;
          while (name.len() < 32) name = {name, " "};
          line = $sformatf("latency monitor %s %s: %s max %7.1f mean %7.1f |", test,
                           speed ? "10G" : "1G", name, max_ns[s], count > 0 ? sum_ns[s] / count : 0.0);
          foreach (shown[k]) begin
            real ns[N_STAGES];
            stages_of(finished[shown[k]], ns);
            line = {line, $sformatf(" %7.1f", ns[s])};
          end
          $display("%s", line);
        end
        foreach (shown[k])
          $display("latency monitor %s %s: worst %0d is port %0d to port %0d, SFD at %0.1f ns", test,
                   speed ? "10G" : "1G", k + 1, finished[shown[k]].in_port,
                   finished[shown[k]].out_port, real'(finished[shown[k]].sfd) / 1000.0);
      end
    end
  end

endmodule

`undef LM_HARNESS
`undef LM_CORE
`undef LM_STORE
`undef LM_COMMIT
`undef LM_READ
