// Bench for the store tests, with line and host lane drivers, forwarding and read-engine stand-ins and a reference model.

`timescale 1ns / 1ps

module store_bench
  import mtn_pkg::*;
#(
    parameter string NAME = "tb_store",
    parameter int SCENARIO = 0,
    parameter int N_LINE_PORTS = 10,
    parameter int N_GMII = 8,
    parameter int N_CELLS = 4096,
    parameter int N_QENTRIES = 4096
);

  // SCENARIOS
  localparam int TRAFFIC = 0;
  localparam int RATE_64 = 1;
  localparam int RATE_65 = 2;
  localparam int RATE_1518 = 3;
  localparam int CONGESTION = 4;
  localparam int ENTRIES = 5;
  localparam int CORE_RESET = 6;
  localparam int EXHAUST = 7;
  localparam int ARBITER = 8;
  localparam int POOL = 9;

  localparam int N_LANES = 2 * N_LINE_PORTS + 1;
  localparam int N_PORTS = N_LINE_PORTS + 1;
  localparam int HOST_LANE = 2 * N_LINE_PORTS;
  localparam int FWD_DELAY = 24;
  localparam int MAC_FIFO_WORDS = 16;
  localparam int READ_SLOTS = 8;
  localparam int POOL_CELLS = 8;
  localparam int TOKEN_BYTE = 4096;  // line-rate tokens per byte
  localparam int WIRE_OVERHEAD = 24;  // preamble, FCS and gap bytes per frame

  localparam int ADDR_STATUS = 'h000;
  localparam int ADDR_FREE = 'h004;
  localparam int ADDR_FREE_LOW = 'h008;
  localparam int ADDR_RECV = 'h00C;
  localparam int ADDR_HELD = 'h010;
  localparam int ADDR_CELL_POOL = 'h014;
  localparam int ADDR_CELL_POOL_USED = 'h018;
  localparam int ADDR_ENTRY_POOL = 'h01C;
  localparam int ADDR_ENTRY_POOL_USED = 'h020;
  localparam int ADDR_SCHED = 'h024;
  localparam int ADDR_TRUNCATIONS = 'h028;
  localparam int ADDR_CELL_RESERVE = 'h040;
  localparam int ADDR_ENTRY_RESERVE = 'h080;
  localparam int ADDR_DROPS = 'h100;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1.389 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  ptp_time_t now;
  logic [N_LANES-1:0] lane_valid;
  lane_word_t [N_LANES-1:0] lane_word;
  logic [N_LANES-1:0] lane_ready;
  logic [N_LINE_PORTS-1:0] rx_flush;
  logic hdr_valid;
  hdr_req_t hdr;
  logic dec_valid;
  decision_t dec;
  logic learn_valid;
  learn_req_t learn;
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
  logic sev_valid;
  stat_event_t sev;
  logic tsev_valid;
  ts_event_t tsev;
  logic [N_LINE_PORTS-1:0][CELL_W:0] port_use;
  tbl_req_t tbl_req;
  tbl_rsp_t tbl_rsp;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  logic init_done;

  mtn_store #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_GMII      (N_GMII),
      .N_LANES     (N_LANES),
      .N_CELLS     (N_CELLS),
      .N_QENTRIES  (N_QENTRIES)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .now_i          (now),
      .lane_valid_i   (lane_valid),
      .lane_word_i    (lane_word),
      .lane_ready_o   (lane_ready),
      .rx_flush_i     (rx_flush),
      .rx_lost_i      ('0),
      .hdr_valid_o    (hdr_valid),
      .hdr_o          (hdr),
      .dec_valid_i    (dec_valid),
      .dec_i          (dec),
      .learn_valid_o  (learn_valid),
      .learn_o        (learn),
      .enq_valid_o    (enq_valid),
      .enq_o          (enq),
      .rd_slot_o      (rd_slot),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_cell_i  (rd_req_cell),
      .rd_req_lane_i  (rd_req_lane),
      .rd_word_valid_o(rd_word_valid),
      .rd_word_o      (rd_word),
      .rd_word_lane_o (rd_word_lane),
      .rd_word_index_o(rd_word_index),
      .rd_next_o      (rd_next),
      .rel_valid_i    (rel_valid),
      .rel_i          (rel),
      .sev_valid_o    (sev_valid),
      .sev_o          (sev),
      .tsev_valid_o   (tsev_valid),
      .tsev_o         (tsev),
      .port_use_o     (port_use),
      .tbl_req_i      (tbl_req),
      .tbl_rsp_o      (tbl_rsp),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp),
      .init_done_o    (init_done)
  );

  // FRAMES
  typedef struct {
    int            id;
    int            lane;
    int            port;
    bit            preempt;
    int            length;
    byte unsigned  data[];
    bit            eop_error;
    ts_t           ts;
    host_tx_meta_t meta;
    port_mask_t    dest;
    class_t        tclass;
    drop_reason_e  drop;
    bit            vlan_tagged;
    bit            priority_tagged;
    port_mask_t    untag;
    vid_t          vid;
    bit            ptp;
    bit            learn;
    bit            stream_valid;
    stream_t       stream;
    host_reason_e  host_reason;
    // observed
    int            words_sent;
    bit            sof_accepted;
    longint        eof_cycle;
    bit            hdr_seen;
    longint        dec_cycle;
    cell_t         head;
    bit            sev_seen;
    drop_reason_e  reason;
    int            copies;
    port_mask_t    copies_seen;
    int            released;
    bit            flush_hit;
    bit            reset_lost;
  } frame_t;

  frame_t frames[int];
  int next_id = 1;
  int head_owner[int];  // head cell to frame id
  int by_stream[int][$];  // port and stream to frames with a header and no event
  int errors = 0;
  int unresolved = 0;  // frames sent with no outcome yet and not hit by a reset
  bit running = 1'b0;
  bit strict_rate = 1'b0;

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  // ADDRESSES AND PLANS
  function automatic mac_t port_mac(int port);
    return 48'h02_00_00_00_00_00 | 48'(port);
  endfunction

  function automatic int frame_length();
    int pick;
    case (SCENARIO)
      RATE_64:   return 60;
      RATE_65:   return 65;
      RATE_1518: return 1514;
      POOL:      return 1514;
      ARBITER:   return $urandom_range(49, 64);
      default: begin
        pick = $urandom_range(0, 99);
        if (pick < 35) return 60;
        if (pick < 50) return 65;
        if (pick < 80) return $urandom_range(61, 400);
        return $urandom_range(401, 1514);
      end
    endcase
  endfunction

  function automatic int make_frame(int lane);
    frame_t f;
    int     pick;
    int     extra;
    f.words_sent = 0;
    f.sof_accepted = 1'b0;
    f.eof_cycle = 0;
    f.hdr_seen = 1'b0;
    f.dec_cycle = 0;
    f.head = '0;
    f.sev_seen = 1'b0;
    f.reason = DROP_NONE;
    f.copies = 0;
    f.copies_seen = '0;
    f.released = 0;
    f.flush_hit = 1'b0;
    f.reset_lost = 1'b0;
    f.meta = '0;
    f.id = next_id++;
    f.lane = lane;
    f.port = (lane == HOST_LANE) ? N_LINE_PORTS : lane / 2;
    f.preempt = (lane != HOST_LANE) && lane[0];
    f.length = frame_length();
    f.data = new[f.length];
    foreach (f.data[i]) f.data[i] = 8'($urandom);
    for (int i = 0; i < 4; i++) f.data[6+i] = 8'(f.id >> (8 * i));
    f.data[10] = 8'(lane);
    f.data[11] = 8'h5A;
    f.ts = '{epoch: 16'(f.id), sec: 16'(f.id >> 16), ns: 30'($urandom)};
    f.tclass = class_t'($urandom_range(0, 7));
    f.vid = vid_t'($urandom_range(1, 4094));
    f.vlan_tagged = $urandom_range(0, 2) == 0;
    f.priority_tagged = !f.vlan_tagged && ($urandom_range(0, 4) == 0);
    f.untag = port_mask_t'($urandom);
    f.ptp = $urandom_range(0, 19) == 0;
    f.learn = $urandom_range(0, 1);
    // The stream handle names the frame in its ingress event.
    f.stream_valid = 1'b1;
    f.stream = stream_t'(f.id);
    f.host_reason = host_reason_e'($urandom_range(0, 4));
    f.drop = DROP_NONE;

    // destinations
    pick = $urandom_range(0, 99);
    if (SCENARIO inside {RATE_64, RATE_65, RATE_1518}) begin
      // a fixed permutation keeps every egress at the ingress rate
      f.dest = port_mask_t'(1) << ((f.port + 1) % N_LINE_PORTS);
      if (f.port >= N_GMII) f.dest = port_mask_t'(1) << (f.port == N_GMII ? N_GMII + 1 : N_GMII);
    end else if (SCENARIO == ENTRIES && f.port == N_GMII) begin
      f.dest = port_mask_t'((1 << N_PORTS) - 1) & ~(port_mask_t'(1) << f.port);
    end else if (pick < 60) begin
      extra = $urandom_range(0, N_PORTS - 1);
      if (extra == f.port) extra = (extra + 1) % N_PORTS;
      f.dest = port_mask_t'(1) << extra;
    end else if (pick < 80) begin
      f.dest = port_mask_t'($urandom) & port_mask_t'((1 << N_PORTS) - 1);
      f.dest[f.port] = 1'b0;
    end else if (pick < 85) begin
      f.dest = port_mask_t'((1 << N_PORTS) - 1) & ~(port_mask_t'(1) << f.port);
    end else if (pick < 91) begin
      f.dest = '0;
      f.drop = DROP_NO_DEST;
    end else if (pick < 95) begin
      // The filter reason wins over the decision's destinations.
      f.dest = '0;
      if ($urandom_range(0, 1) == 0) begin
        f.dest[(f.port+1)%N_PORTS] = 1'b1;
        f.dest[(f.port+2)%N_PORTS] = 1'b1;
      end
      f.drop = DROP_FILTER;
    end else begin
      f.dest = port_mask_t'(1) << ((f.port + 3) % N_PORTS);
    end
    if (f.dest == '0 && f.drop == DROP_NONE) f.drop = DROP_NO_DEST;

    if (SCENARIO inside {RATE_64, RATE_65, RATE_1518}) f.eop_error = 1'b0;
    else f.eop_error = $urandom_range(0, 39) == 0;

    // scheduled motion class in the congestion scenarios
    if (SCENARIO inside {CONGESTION, ENTRIES}) begin
      if (f.port == 0) begin
        // short motion frames, at most four cells each
        f.length = (f.length > 256) ? 60 + f.length % 196 : f.length;
        f.data = new[f.length] (f.data);
        f.tclass = 3'd7;
        f.dest = port_mask_t'(1) << 1;
        f.drop = DROP_NONE;
        f.eop_error = 1'b0;
      end else if (f.tclass == 3'd7) begin
        f.tclass = 3'd0;
      end
    end

    // one best-effort frame, longer than the pool, to one port
    if (SCENARIO == POOL) begin
      f.dest = port_mask_t'(1) << 1;
      f.drop = DROP_NONE;
      f.eop_error = 1'b0;
    end

    if (lane == HOST_LANE) begin
      f.meta = '{
          use_mask: 1'b1,
          mask: f.dest,
          class_valid: 1'b1,
          tclass: f.tclass,
          ts_req: 1'b1,
          ts_tag: 8'(f.id)
      };
    end
    frames[f.id] = f;
    unresolved++;
    return f.id;
  endfunction

  // LINE SIDE
  // Each port sends whole frames at its line rate into a MAC-side FIFO per
  // lane. A FIFO that would overflow is a loss.
  int mac_fifo[N_LANES][$];  // frame id per word
  int mac_word_index[N_LANES][$];
  int tokens[N_PORTS];
  int cur_frame[N_PORTS];
  int cur_word[N_PORTS];
  int port_rate[N_PORTS];
  int overflows = 0;
  int backpressure_cycles = 0;
  int frames_per_port[N_PORTS];
  int frames_limit = 0;
  int port_limit[N_PORTS];

  function automatic int words_of(int length);
    return (length + 15) / 16;
  endfunction

  function automatic lane_word_t word_of(int id, int index);
    lane_word_t w;
    frame_t     f;
    int         last;
    f = frames[id];
    last = words_of(f.length) - 1;
    w = '0;
    w.sof = (index == 0);
    w.eof = (index == last);
    for (int b = 0; b < 16; b++) begin
      if (16 * index + b < f.length) w.data[8*b+:8] = f.data[16*index+b];
    end
    if (w.eof) begin
      w.last_bytes = 4'(f.length - 16 * last - 1);
      w.side = 64'({f.eop_error, len_t'(f.length)});
    end
    if (w.sof) begin
      w.side = (f.lane == HOST_LANE) ? 64'(f.meta) : 64'(f.ts);
    end
    return w;
  endfunction

  // WRITE-SLOT ORDER
  // Each lane of a batch is loaded with the first three words of a one-cell
  // frame, and then every lane of the batch takes its last word in the same
  // cycle. The lanes then ask for write slots together, and the header order
  // must follow the arbiter's priority and round-robin rule.
  localparam int ARBITER_BATCHES = 300;
  localparam int BATCH_IDLE = 0;
  localparam int BATCH_LOADING = 1;
  localparam int BATCH_RELEASED = 2;
  localparam int BATCH_GRANTING = 3;
  int batch_state = BATCH_IDLE;
  int batch_lanes[$];
  int batch_frame[N_LANES];
  int batch_wait = 0;
  int batches_done = 0;
  bit waiting[N_LANES];  // lanes of the batch not yet granted
  int group_pointer[3] = '{-1, -1, -1};  // 10G express, 1G express, preemptable, -1 until a grant
  int grants_checked = 0;
  int grants_wrapped = 0;  // grants that a fixed order from port 0 would not give

  task automatic batch_step();
    bit loaded;
    int percent;
    if (!running) return;
    case (batch_state)
      BATCH_IDLE: begin
        if (unresolved != 0 || batches_done >= ARBITER_BATCHES) return;
        if (batch_wait > 0) begin
          batch_wait--;
          return;
        end
        percent = (batches_done % 3 == 0) ? 90 : (batches_done % 3 == 1) ? 50 : 25;
        while (batch_lanes.size() < 2) begin
          batch_lanes.delete();
          for (int l = 0; l < N_LANES; l++) begin
            if ($urandom_range(0, 99) < percent) batch_lanes.push_back(l);
          end
        end
        foreach (batch_lanes[i]) begin
          int l;
          l = batch_lanes[i];
          batch_frame[l] = make_frame(l);
          for (int w = 0; w < 3; w++) begin
            mac_fifo[l].push_back(batch_frame[l]);
            mac_word_index[l].push_back(w);
          end
          frames[batch_frame[l]].words_sent = 3;
        end
        batch_wait  = $urandom_range(1, 6);
        batch_state = BATCH_LOADING;
      end

      BATCH_LOADING: begin
        loaded = 1'b1;
        foreach (batch_lanes[i]) if (mac_fifo[batch_lanes[i]].size() != 0) loaded = 1'b0;
        if (!loaded) return;
        if (batch_wait > 0) begin
          batch_wait--;
          return;
        end
        foreach (batch_lanes[i]) begin
          int l;
          l = batch_lanes[i];
          mac_fifo[l].push_back(batch_frame[l]);
          mac_word_index[l].push_back(3);
          frames[batch_frame[l]].words_sent = 4;
          waiting[l] = 1'b1;
        end
        batch_state = BATCH_RELEASED;
      end

      BATCH_RELEASED: begin
        foreach (batch_lanes[i]) begin
          if (mac_fifo[batch_lanes[i]].size() != 0)
            fail($sformatf("lane %0d did not take its last word with the others", batch_lanes[i]));
        end
        batch_state = BATCH_GRANTING;
      end

      default: begin
        foreach (batch_lanes[i]) if (waiting[batch_lanes[i]]) return;
        batch_lanes.delete();
        batches_done++;
        batch_wait  = $urandom_range(0, 7);
        batch_state = BATCH_IDLE;
      end
    endcase
  endtask

  // Express lanes of 10G ports, then express lanes of 1G ports, then
  // preemptable lanes, then the host lane. Within a group, the first waiting
  // port from the pointer upward, and the pointer moves to the port after the
  // grant.
  function automatic int group_of(int lane);
    if (lane == HOST_LANE) return 3;
    if (lane % 2 == 1) return 2;
    return (lane / 2 >= N_GMII) ? 0 : 1;
  endfunction

  task automatic check_grant(int lane);
    int group;
    int want_group;
    int port;
    int want_port;
    int lowest;
    if (!waiting[lane]) begin
      fail($sformatf("lane %0d granted a write slot before its batch was released", lane));
      return;
    end
    group = group_of(lane);
    want_group = 3;
    for (int l = 0; l < HOST_LANE; l++) begin
      if (waiting[l] && group_of(l) < want_group) want_group = group_of(l);
    end
    waiting[lane] = 1'b0;
    if (group != want_group) begin
      fail($sformatf("lane %0d granted while a lane of a higher priority group waited", lane));
      return;
    end
    if (group == 3) return;

    port = lane / 2;
    if (group_pointer[group] >= 0) begin
      want_port = -1;
      lowest = -1;
      for (int i = 0; i < N_LINE_PORTS; i++) begin
        int p;
        p = (group_pointer[group] + i) % N_LINE_PORTS;
        if (((waiting[2*p+group/2] && group_of(2 * p + group / 2) == group) || p == port) &&
            want_port < 0)
          want_port = p;
        if (((waiting[2*i+group/2] && group_of(2 * i + group / 2) == group) || i == port) &&
            lowest < 0)
          lowest = i;
      end
      grants_checked++;
      if (want_port != lowest) grants_wrapped++;
      if (port != want_port)
        fail($sformatf(
             "%s lane of port %0d granted, the pointer at port %0d gives port %0d",
             group == 2 ? "preemptable" : "express",
             port,
             group_pointer[group],
             want_port
             ));
    end
    group_pointer[group] = (port + 1) % N_LINE_PORTS;
  endtask

  task automatic wire_step();
    if (SCENARIO == ARBITER) begin
      batch_step();
      return;
    end
    for (int p = 0; p < N_PORTS; p++) begin
      int lane;
      int cost;
      if (!running || port_rate[p] == 0) continue;
      if (frames_per_port[p] >= port_limit[p] && cur_frame[p] == 0) continue;
      tokens[p] = tokens[p] + port_rate[p];
      if (tokens[p] > 64 * TOKEN_BYTE) tokens[p] = 64 * TOKEN_BYTE;
      if (cur_frame[p] == 0) begin
        if (frames_per_port[p] >= port_limit[p]) continue;
        lane = (p == N_LINE_PORTS) ? HOST_LANE : 2 * p + int'($urandom_range(0, 1));
        cur_frame[p] = make_frame(lane);
        cur_word[p] = 0;
        frames_per_port[p]++;
        tokens[p] = tokens[p] - WIRE_OVERHEAD * TOKEN_BYTE;
      end
      lane = frames[cur_frame[p]].lane;
      cost = 16 * TOKEN_BYTE;
      if (tokens[p] >= cost) begin
        if (mac_fifo[lane].size() >= MAC_FIFO_WORDS) begin
          if (p == N_LINE_PORTS || !strict_rate) begin
            backpressure_cycles++;
            continue;
          end
          overflows++;
          fail($sformatf("lane %0d MAC FIFO overflow at cycle %0d", lane, cycle));
          continue;
        end
        tokens[p] = tokens[p] - cost;
        mac_fifo[lane].push_back(cur_frame[p]);
        mac_word_index[lane].push_back(cur_word[p]);
        frames[cur_frame[p]].words_sent++;
        cur_word[p]++;
        if (cur_word[p] == words_of(frames[cur_frame[p]].length)) cur_frame[p] = 0;
      end
    end
  endtask

  function automatic void mark_flushed(int id);
    if (!frames[id].flush_hit && !frames[id].sev_seen) unresolved--;
    frames[id].flush_hit = 1'b1;
  endfunction

  // Port reset: the frame on the wire is cut and both lane FIFOs are emptied.
  task automatic port_reset(int p);
    for (int l = 2 * p; l <= 2 * p + 1; l++) begin
      for (int i = 0; i < mac_fifo[l].size(); i++) begin
        mark_flushed(mac_fifo[l][i]);
      end
      mac_fifo[l].delete();
      mac_word_index[l].delete();
    end
    foreach (frames[id]) begin
      if (frames[id].port == p && frames[id].sof_accepted && !frames[id].sev_seen) mark_flushed(id);
    end
    if (cur_frame[p] != 0) begin
      mark_flushed(cur_frame[p]);
      cur_frame[p] = 0;
    end
  endtask

  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      lane_valid[l] = mac_fifo[l].size() != 0;
      lane_word[l]  = lane_valid[l] ? word_of(mac_fifo[l][0], mac_word_index[l][0]) : '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < N_LANES; l++) begin
        if (lane_valid[l] && lane_ready[l]) begin
          int id;
          id = mac_fifo[l].pop_front();
          void'(mac_word_index[l].pop_front());
          if (lane_word[l].sof) frames[id].sof_accepted = 1'b1;
          if (lane_word[l].eof) frames[id].eof_cycle = cycle;
        end
      end
      wire_step();
    end
  end

  // FORWARDING STAND-IN
  typedef struct {
    longint    due;
    decision_t dec;
  } pending_dec_t;
  pending_dec_t dec_queue[$];
  longint hold_until = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_queue.delete();
    end else if (hdr_valid) begin
      int        id;
      frame_t    f;
      decision_t d;
      id = int'(hdr.header[48+:32]);
      if (!frames.exists(id)) begin
        fail($sformatf("header of unknown frame %0d", id));
      end else begin
        f = frames[id];
        if (f.hdr_seen) fail($sformatf("second header for frame %0d", id));
        if (hdr.port != port_t'(f.port) || hdr.preempt != f.preempt)
          fail($sformatf("frame %0d header port %0d/%0d", id, hdr.port, hdr.preempt));
        if (int'(hdr.header_bytes) != ((f.length < 64) ? f.length : 64))
          fail($sformatf("frame %0d header bytes %0d", id, hdr.header_bytes));
        for (int b = 0; b < 64 && b < f.length; b++) begin
          if (hdr.header[8*b+:8] != f.data[b]) begin
            fail($sformatf("frame %0d header byte %0d", id, b));
            break;
          end
        end
        if (f.lane != HOST_LANE && hdr.ts != f.ts) fail($sformatf("frame %0d header ts", id));
        if (f.lane == HOST_LANE && hdr.host != f.meta) fail($sformatf("frame %0d host meta", id));
        frames[id].hdr_seen = 1'b1;
        if (SCENARIO == ARBITER) check_grant(f.lane);
        frames[id].head = hdr.head;
        if (f.lane == HOST_LANE) frames[id].ts = hdr.ts;
        head_owner[int'(hdr.head)] = id;
        by_stream[f.port*1024+int'(stream_t'(f.id))].push_back(id);
        d = '0;
        d.head = hdr.head;
        d.port = hdr.port;
        d.preempt = hdr.preempt;
        d.dest = f.dest;
        d.tclass = f.tclass;
        d.stream_valid = f.stream_valid;
        d.stream = f.stream;
        d.vid = f.vid;
        d.pcp = 3'(f.tclass);
        d.vlan_tagged = f.vlan_tagged;
        d.priority_tagged = f.priority_tagged;
        d.untag_mask = f.untag;
        d.drop = f.drop;
        d.host_reason = f.host_reason;
        d.learn = f.learn;
        d.src_mac = {f.data[11], f.data[10], f.data[9], f.data[8], f.data[7], f.data[6]};
        d.ptp_event = f.ptp;
        d.ptp_msg_type = 4'(f.id);
        d.ptp_seq_id = 16'(f.id);
        d.ts_req = (f.lane == HOST_LANE);
        d.ts_tag = 8'(f.id);
        dec_queue.push_back('{due: cycle + FWD_DELAY, dec: d});
      end
    end
  end

  always_comb begin
    dec_valid = rst_n && dec_queue.size() != 0 && dec_queue[0].due <= cycle && cycle >= hold_until;
    dec = dec_valid ? dec_queue[0].dec : '0;
  end

  always @(posedge clk) begin
    if (rst_n && dec_valid) begin
      int id;
      id = head_owner[int'(dec.head)];
      frames[id].dec_cycle = cycle;
      void'(dec_queue.pop_front());
    end
  end

  // READ ENGINE STAND-IN
  typedef struct {
    int     id;
    port_t  port;
    class_t tclass;
  } copy_ref_t;
  copy_ref_t copy_queue[$];
  bit slot_busy[READ_SLOTS];
  copy_ref_t slot_copy[READ_SLOTS];
  int slot_cell_index[READ_SLOTS];  // cells requested
  int slot_req_index[READ_SLOTS];  // cell of the latest request
  int slot_arrive_index[READ_SLOTS];  // cell whose words are arriving
  cell_t slot_next[READ_SLOTS];
  bit slot_next_known[READ_SLOTS];
  release_t rel_queue[$];
  bit read_enable = 1'b1;
  int read_rr = 0;
  int copies_read = 0;
  int back_to_back = 0;  // releases of one frame in consecutive cycles
  longint slot_seen_cycle = 0;

  // In the traffic test releases are held back and let go in bursts, so that
  // copies of one frame are released in consecutive cycles.
  bit rel_hold;
  assign rel_hold = (SCENARIO == TRAFFIC) && (rel_queue.size() < 12) && (cycle % 512 < 448);

  always_comb begin
    rel_valid = rst_n && rel_queue.size() != 0 && !rel_hold;
    rel = rel_valid ? rel_queue[0] : '0;
  end

  always @(posedge clk) begin
    rd_req_valid <= 1'b0;
    if (!rst_n) begin
      copy_queue.delete();
      rel_queue.delete();
      for (int s = 0; s < READ_SLOTS; s++) slot_busy[s] = 1'b0;
    end else begin
      if (rel_valid) begin
        if (rel_queue.size() > 1 && rel_queue[1].head == rel_queue[0].head) back_to_back++;
        void'(rel_queue.pop_front());
      end

      // new copies
      for (int s = 0; s < READ_SLOTS && copy_queue.size() != 0 && read_enable; s++) begin
        if (!slot_busy[s]) begin
          slot_busy[s] = 1'b1;
          slot_copy[s] = copy_queue.pop_front();
          slot_cell_index[s] = 0;
          slot_next[s] = frames[slot_copy[s].id].head;
          slot_next_known[s] = 1'b1;
        end
      end

      // read words
      if (rd_word_valid) begin
        int s;
        int id;
        int offset;
        s  = int'(rd_word_lane);
        id = slot_copy[s].id;
        if (rd_word_index == 2'd0) begin
          slot_next[s] = rd_next;
          slot_next_known[s] = 1'b1;
          slot_arrive_index[s] = slot_req_index[s];
        end
        offset = 64 * slot_arrive_index[s] + 16 * int'(rd_word_index);
        for (int b = 0; b < 16; b++) begin
          if (offset + b < frames[id].length && rd_word[8*b+:8] != frames[id].data[offset+b]) begin
            fail($sformatf(
                 "frame %0d copy to port %0d byte %0d read %02x, sent %02x",
                 id,
                 slot_copy[s].port,
                 offset + b,
                 rd_word[8*b+:8],
                 frames[id].data[offset+b]
                 ));
            break;
          end
        end
        if (rd_word_index == 2'd3 && 64 * (slot_arrive_index[s] + 1) >= frames[id].length) begin
          rel_queue.push_back('{head: frames[id].head, port: slot_copy[s].port,
                              tclass: slot_copy[s].tclass});
          frames[id].released++;
          copies_read++;
          slot_busy[s] = 1'b0;
        end
      end

      // one cell per read slot, presented in the cycle of rd_slot
      if (rd_slot) slot_seen_cycle = cycle;
      if (slot_seen_cycle != 0 && cycle == slot_seen_cycle + 3 && read_enable) begin
        for (int i = 0; i < READ_SLOTS; i++) begin
          int s;
          s = (read_rr + i) % READ_SLOTS;
          if (slot_busy[s] && slot_next_known[s] &&
              64 * slot_cell_index[s] < frames[slot_copy[s].id].length) begin
            rd_req_valid <= 1'b1;
            rd_req_cell  <= slot_next[s];
            rd_req_lane  <= lane_t'(s);
            slot_next_known[s] = 1'b0;
            slot_req_index[s]  = slot_cell_index[s];
            slot_cell_index[s]++;
            read_rr = s + 1;
            break;
          end
        end
      end
    end
  end

  // REFERENCE MODEL CHECKS
  int sev_count[N_PORTS][int];  // port, reason
  int good_frames = 0;
  int dropped_frames = 0;
  int refused_copies = 0;
  int learn_expected = 0;
  int learn_seen = 0;
  int tsev_expected = 0;
  int tsev_seen = 0;
  int last_commit[N_LANES];
  int express_overtaken_max = 0;
  int express_held = 0;  // express frames complete well before their decision
  int sched_refused = 0;
  int sched_dropped = 0;

  function automatic vlan_op_e expected_op(frame_t f, int port);
    if (port == N_LINE_PORTS) return VLAN_KEEP;
    if (f.untag[port] && (f.vlan_tagged || f.priority_tagged)) return VLAN_STRIP;
    if (!f.untag[port] && !f.vlan_tagged && !f.priority_tagged) return VLAN_INSERT;
    if (!f.untag[port] && f.priority_tagged) return VLAN_REWRITE;
    return VLAN_KEEP;
  endfunction

  function automatic int popcount(port_mask_t mask);
    int n = 0;
    for (int p = 0; p < N_PORTS; p++) n += mask[p];
    return n;
  endfunction

  // Copy count D of the statistics: one for a frame dropped before it has a
  // destination, else its destination ports. The store bench uses no
  // replication, so no split applies.
  function automatic int copy_count(frame_t f, drop_reason_e reason);
    if (reason inside {DROP_RX_ERROR, DROP_PORT_RESET, DROP_NO_DEST, DROP_FILTER}) return 1;
    if (popcount(f.dest) == 0) return 1;
    return popcount(f.dest);
  endfunction

  int whole_congestion = 0;  // truncated frames, every copy counted under the reason
  int refused_frames = 0;  // frames with every copy refused at admission
  int early_multi = 0;  // frames dropped before a destination with several ports decided

  bit congestion_allowed;
  assign congestion_allowed = SCENARIO inside {CONGESTION, ENTRIES, CORE_RESET, EXHAUST, POOL};

  always @(posedge clk) begin
    if (rst_n && sev_valid) begin
      int           id;
      frame_t       f;
      drop_reason_e want;
      if (!sev.stream_valid || by_stream[int'(sev.port)*1024+int'(sev.stream)].size() == 0) begin
        fail("ingress event of unknown frame");
      end else begin
        id = by_stream[int'(sev.port)*1024+int'(sev.stream)].pop_front();
        f  = frames[id];
        if (f.sev_seen) fail($sformatf("second ingress event for frame %0d", id));
        if (!f.flush_hit && !f.reset_lost) unresolved--;
        frames[id].sev_seen = 1'b1;
        if (SCENARIO == TRAFFIC) check_express_order(id);
        frames[id].reason = sev.reason;
        frames[id].copies = int'(sev.copies);
        if (sev.kind != STAT_INGRESS || sev.port != port_t'(f.port))
          fail($sformatf("frame %0d event kind or port", id));
        if (sev.stream_valid != f.stream_valid || (f.stream_valid && sev.stream != f.stream))
          fail($sformatf("frame %0d event stream", id));

        // order per lane
        if (id < last_commit[f.lane]) fail($sformatf("frame %0d committed out of lane order", id));
        last_commit[f.lane] = id;

        // reason
        want = f.eop_error ? DROP_RX_ERROR : f.drop;
        if (f.flush_hit) begin
          if (sev.reason != want && sev.reason != DROP_PORT_RESET)
            fail($sformatf("frame %0d flushed, reason %0d", id, sev.reason));
        end else if (sev.reason != want && !(congestion_allowed && sev.reason == DROP_CONGESTION &&
                                             want == DROP_NONE)) begin
          fail($sformatf("frame %0d reason %0d, expected %0d", id, sev.reason, want));
        end
        // copy counts
        begin
          int planned;
          int total;
          planned = copy_count(f, sev.reason);
          total = int'(sev.copies) + int'(sev.dropped) + int'(sev.refused) + int'(sev.removed);
          if (total != planned || sev.removed != 0)
            fail($sformatf("frame %0d reason %0d copy counts %0d+%0d+%0d+%0d, expected %0d in all",
                           id, sev.reason, sev.copies, sev.dropped, sev.refused, sev.removed,
                           planned));
          if (sev.reason == DROP_NONE && sev.dropped != 0)
            fail($sformatf("kept frame %0d counts %0d dropped copies", id, sev.dropped));
          if (sev.reason inside {DROP_RX_ERROR, DROP_PORT_RESET, DROP_NO_DEST, DROP_FILTER}) begin
            if (sev.dropped != 1) fail($sformatf("frame %0d dropped before a destination", id));
            if (popcount(f.dest) > 1) early_multi++;
          end
          if (sev.reason == DROP_CONGESTION) begin
            if (sev.dropped == 4'(planned) && sev.refused == 0) whole_congestion++;
            else if (sev.dropped == 0 && sev.refused == 4'(planned)) refused_frames++;
            else fail($sformatf("congestion frame %0d counts %0d whole and %0d refused", id,
                                sev.dropped, sev.refused));
          end
        end

        if (sev.reason == DROP_NONE) begin
          good_frames++;
          if (int'(sev.copies) + int'(sev.refused) != popcount(f.dest))
            fail($sformatf(
                 "frame %0d copies %0d refused %0d of %0d",
                 id,
                 sev.copies,
                 sev.refused,
                 popcount(
                     f.dest
                 )
                 ));
          if (!congestion_allowed && sev.refused != 0)
            fail($sformatf("frame %0d refused copies", id));
          if (f.learn) learn_expected++;
          if (f.ptp) tsev_expected++;
          refused_copies += int'(sev.refused);
        end else begin
          dropped_frames++;
          if (sev.copies != 0) fail($sformatf("dropped frame %0d has copies", id));
          if (sev.reason == DROP_CONGESTION) refused_copies += int'(sev.refused);
        end
        if (f.tclass == 3'd7 && f.port == 0 && SCENARIO inside {CONGESTION, ENTRIES}) begin
          sched_refused += int'(sev.refused);
          if (sev.reason == DROP_CONGESTION) sched_dropped++;
        end
        if (!sev_count[f.port].exists(int'(sev.reason))) sev_count[f.port][int'(sev.reason)] = 0;
        sev_count[f.port][int'(sev.reason)]++;
      end
    end
  end


  // copies
  always @(posedge clk) begin
    if (rst_n && enq_valid) begin
      int       id;
      frame_t   f;
      int       p;
      vlan_op_e op;
      if (!head_owner.exists(int'(enq.copy.head))) begin
        fail("copy of unknown frame");
      end else begin
        id = head_owner[int'(enq.copy.head)];
        f  = frames[id];
        p  = int'(enq.port);
        op = expected_op(f, p);
        if (!f.dest[p]) fail($sformatf("frame %0d copy to port %0d outside its mask", id, p));
        if (f.copies_seen[p]) fail($sformatf("frame %0d second copy to port %0d", id, p));
        frames[id].copies_seen[p] = 1'b1;
        if (enq.tclass != f.tclass) fail($sformatf("frame %0d copy class", id));
        if (enq.copy.edit.vlan_op != op)
          fail($sformatf(
               "frame %0d port %0d vlan op %0d, expected %0d", id, p, enq.copy.edit.vlan_op, op));
        if (int'(enq.copy.wire_length) != f.length + (op == VLAN_INSERT ? 4 : 0) -
            (op == VLAN_STRIP ? 4 : 0))
          fail($sformatf("frame %0d wire length %0d", id, enq.copy.wire_length));
        if (int'(enq.copy.edit.length) != f.length || enq.copy.edit.vid != f.vid ||
            enq.copy.edit.rtag_op != RTAG_KEEP)
          fail($sformatf("frame %0d edit fields", id));
        if (enq.copy.ingress_ts != f.ts || enq.copy.src_port != port_t'(f.port))
          fail($sformatf("frame %0d copy timestamp or source", id));
        if (enq.copy.host_reason != f.host_reason || enq.copy.stream_valid != f.stream_valid)
          fail($sformatf("frame %0d copy host reason or stream", id));
        if (enq.copy.ts_req != (f.lane == HOST_LANE)) fail($sformatf("frame %0d ts request", id));
        copy_queue.push_back('{id: id, port: enq.port, tclass: enq.tclass});
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && learn_valid) begin
      learn_seen++;
      if (learn.port >= port_t'(N_PORTS) || learn.mac[47:40] != 8'h5A)
        fail("learn request with a wrong source");
    end
    if (rst_n && tsev_valid) begin
      int id;
      tsev_seen++;
      id = int'(tsev.seq_id_or_tag);
      if (tsev.egress || tsev.host_tagged) fail("ts event kind");
      foreach (frames[i]) begin
        if (16'(i) == tsev.seq_id_or_tag && frames[i].sev_seen && frames[i].ptp) begin
          if (tsev.ts != frames[i].ts) fail($sformatf("frame %0d ts event time", i));
        end
      end
    end
  end

  // EXPRESS AHEAD OF PREEMPTABLE
  // While decisions are held, frames pile up in the lanes. When they are
  // let go, an express frame may wait only behind the frames already taken.
  int overtaken[int];

  task automatic check_express_order(int id);
    if (frames[id].lane != HOST_LANE && !frames[id].preempt) begin
      if (frames[id].eof_cycle != 0 && frames[id].eof_cycle + 60 < frames[id].dec_cycle &&
          frames[id].dec_cycle + 4 < cycle)
        express_held++;
      if (overtaken.exists(id) && overtaken[id] > express_overtaken_max)
        express_overtaken_max = overtaken[id];
      overtaken.delete(id);
    end else begin
      foreach (frames[e]) begin
        if (frames[e].lane != HOST_LANE && !frames[e].preempt && frames[e].hdr_seen &&
            !frames[e].sev_seen && frames[e].dec_cycle != 0 && frames[e].dec_cycle + 4 < cycle &&
            frames[e].eof_cycle != 0 && frames[e].eof_cycle + 60 < cycle) begin
          overtaken[e] = overtaken.exists(e) ? overtaken[e] + 1 : 1;
        end
      end
    end
  endtask

  // Reset the rx side of a port while a frame with its first cell written is
  // still arriving.
  task automatic cut_port(int p);
    int waited = 0;
    while (!(cur_frame[p] != 0 && frames[cur_frame[p]].hdr_seen &&
             frames[cur_frame[p]].words_sent > 8) && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    port_reset(p);
    rx_flush[p] <= 1'b1;
    @(posedge clk);
    rx_flush[p] <= 1'b0;
  endtask

  // REGISTER ACCESS
  task automatic reg_access(input bit write, input int addr, input int wdata,
                            output logic [31:0] rdata, output bit error);
    reg_req <= '{valid: 1'b1, write: write, addr: 16'(addr), wdata: wdata, wstrb: 4'hF};
    do @(posedge clk); while (!reg_rsp.ready);
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    reg_req <= '0;
    @(posedge clk);
  endtask

  task automatic reg_write(int addr, int wdata);
    logic [31:0] rdata;
    bit error;
    reg_access(1'b1, addr, wdata, rdata, error);
    if (error) fail($sformatf("register write 0x%03x refused", addr));
  endtask

  task automatic reg_read(int addr, output logic [31:0] rdata);
    bit error;
    reg_access(1'b0, addr, 0, rdata, error);
    if (error) fail($sformatf("register read 0x%03x refused", addr));
  endtask

  task automatic expect_reg(int addr, int value, string what);
    logic [31:0] rdata;
    reg_read(addr, rdata);
    if (rdata != 32'(value)) fail($sformatf("%s reads %0d, expected %0d", what, rdata, value));
  endtask

  // RESET VALUES AND THE SWEEP
  // During the sweep STATUS reads 0 and FREE_CELLS grows by one cell a cycle.
  task automatic check_sweep();
    logic [31:0] free, status;
    longint free_cycle, last_cycle;
    logic [31:0] last_free;
    bit error;
    int reads = 0;
    last_free = 0;
    last_cycle = -1;
    while (!init_done) begin
      reg_access(1'b0, ADDR_FREE, 0, free, error);
      free_cycle = cycle;
      reg_access(1'b0, ADDR_STATUS, 0, status, error);
      if (status[0]) break;
      reads++;
      if (status != 0) fail($sformatf("status 0x%0x during the sweep", status));
      if (free >= N_CELLS) fail($sformatf("free cells %0d before the free list is built", free));
      if (last_cycle >= 0 && longint'(free - last_free) != free_cycle - last_cycle)
        fail($sformatf("free cells rose by %0d in %0d cycles of the sweep", free - last_free,
                       free_cycle - last_cycle));
      last_free  = free;
      last_cycle = free_cycle;
    end
    if (reads < 2) fail("the sweep ended before its reads");
    wait (init_done);
    @(posedge clk);
    reg_access(1'b0, ADDR_STATUS, 0, status, error);
    if (status[2:0] != 3'b011) fail($sformatf("status 0x%0x after the sweep", status));
  endtask

  // Writes to read-only registers end with an error and change nothing
  task automatic check_read_only();
    int addresses[7] = '{ADDR_FREE, ADDR_RECV, ADDR_HELD, ADDR_CELL_POOL_USED, ADDR_ENTRY_POOL_USED,
                         'h400, 'h600 + 4 * (8 * N_LINE_PORTS + 7)};
    logic [31:0] old_value, value;
    bit error;
    foreach (addresses[i]) begin
      reg_read(addresses[i], old_value);
      reg_access(1'b1, addresses[i], 32'h0000_0155, value, error);
      if (!error) fail($sformatf("write to read-only register 0x%03x answered without error",
                                 addresses[i]));
      expect_reg(addresses[i], old_value, "read-only register after a refused write");
    end
    expect_reg(ADDR_FREE, N_CELLS, "free cells after refused writes");
  endtask

  // SETUP
  task automatic set_rates(int percent);
    for (int p = 0; p < N_PORTS; p++) begin
      longint rate;
      if (p < N_GMII) rate = 1;  // 1 Gb/s
      else if (p < N_LINE_PORTS) rate = 10;
      else rate = 5;
      // bytes per core cycle at 360 MHz: Gb/s / 8 / 0.36
      port_rate[p] = int'(rate * TOKEN_BYTE * 1000 * percent / (8 * 360 * 100));
    end
  endtask

  task automatic wait_drained(int limit);
    int waited = 0;
    while (waited < limit) begin
      bit busy;
      busy = 1'b0;
      for (int l = 0; l < N_LANES; l++) if (mac_fifo[l].size() != 0) busy = 1'b1;
      for (int p = 0; p < N_PORTS; p++) begin
        if (cur_frame[p] != 0 || (port_rate[p] != 0 && frames_per_port[p] < port_limit[p]))
          busy = 1'b1;
      end
      if (copy_queue.size() != 0 || rel_queue.size() != 0 || dec_queue.size() != 0) busy = 1'b1;
      if (unresolved != 0) busy = 1'b1;
      for (int s = 0; s < READ_SLOTS; s++) if (slot_busy[s]) busy = 1'b1;
      if (!busy && dut.u_buffer_mgr.recv_count_q == 0 && dut.u_buffer_mgr.held_count_q == 0) begin
        $display("%s: drained at cycle %0d", NAME, cycle);
        break;
      end
      @(posedge clk);
      waited++;
    end
    repeat (50) @(posedge clk);
    if (waited >= limit) fail("traffic did not drain");
  endtask

  task automatic final_checks();
    logic [31:0] value;
    int port_reset_expected[N_PORTS];
    expect_reg(ADDR_FREE, N_CELLS, "free cells");
    expect_reg(ADDR_RECV, 0, "cells in reception");
    expect_reg(ADDR_HELD, 0, "cells held");
    expect_reg(ADDR_CELL_POOL_USED, 0, "cell pool use");
    expect_reg(ADDR_ENTRY_POOL_USED, 0, "entry pool use");
    reg_read(ADDR_STATUS, value);
    if (value[2:0] != 3'b011) fail($sformatf("status 0x%0x", value));
    for (int p = 0; p < N_LINE_PORTS; p++) begin
      if (port_use[p] != 0) fail($sformatf("port %0d still uses %0d cells", p, port_use[p]));
    end
    for (int a = 'h400; a < 'h400 + 4 * N_PORTS * 8; a += 4) expect_reg(a, 0, "queue use");
    for (int a = 'h600; a < 'h600 + 4 * N_PORTS * 8; a += 4) expect_reg(a, 0, "reserve use");

    // every frame that was sent whole has an outcome, copies all read
    for (int p = 0; p < N_PORTS; p++) port_reset_expected[p] = 0;
    foreach (frames[id]) begin
      frame_t f;
      f = frames[id];
      if (f.reset_lost) continue;
      if (f.flush_hit && !f.sev_seen) begin
        if (f.sof_accepted) port_reset_expected[f.port]++;
        continue;
      end
      if (f.flush_hit && f.sev_seen && f.reason == DROP_PORT_RESET) begin
        port_reset_expected[f.port]++;
        continue;
      end
      if (f.words_sent == 0) continue;
      if (!f.sev_seen) begin
        fail($sformatf("frame %0d (lane %0d, %0d bytes) has no outcome", id, f.lane, f.length));
        continue;
      end
      if (f.reason == DROP_NONE && f.released != f.copies)
        fail($sformatf("frame %0d released %0d of %0d copies", id, f.released, f.copies));
    end

    // drop counters against the events
    for (int p = 0; p < N_PORTS; p++) begin
      int base;
      base = ADDR_DROPS + 'h20 * p;
      expect_reg(base + 0, sev_count[p].exists(DROP_RX_ERROR) ? sev_count[p][DROP_RX_ERROR] : 0,
                 $sformatf("port %0d receive errors", p));
      expect_reg(base + 4, port_reset_expected[p], $sformatf("port %0d port resets", p));
      expect_reg(base + 8, sev_count[p].exists(DROP_NO_DEST) ? sev_count[p][DROP_NO_DEST] : 0,
                 $sformatf("port %0d no destination", p));
      expect_reg(base + 12, sev_count[p].exists(DROP_FILTER) ? sev_count[p][DROP_FILTER] : 0,
                 $sformatf("port %0d filter", p));
      expect_reg(base + 16, sev_count[p].exists(DROP_CONGESTION
                 ) ? sev_count[p][DROP_CONGESTION] : 0, $sformatf("port %0d congestion", p));
    end
    if (learn_seen != learn_expected)
      fail($sformatf("learn requests %0d, expected %0d", learn_seen, learn_expected));
    if (tsev_seen != tsev_expected)
      fail($sformatf("ts events %0d, expected %0d", tsev_seen, tsev_expected));
  endtask

  // WATCHDOG
  initial begin
    #(2.778 * 2_000_000);
    $fatal(1, "%s: watchdog expired at cycle %0d", NAME, cycle);
  end

  // SEQUENCE
  initial begin
    logic [31:0] value;
    bit          error;
    now = '0;
    rx_flush = '0;
    tbl_req = '0;
    reg_req = '0;
    foreach (last_commit[l]) last_commit[l] = 0;
    foreach (cur_frame[p]) begin
      cur_frame[p] = 0;
      tokens[p] = 0;
      frames_per_port[p] = 0;
    end
    strict_rate = SCENARIO inside {RATE_64, RATE_65, RATE_1518};
    set_rates(SCENARIO inside {RATE_64, RATE_65, RATE_1518} ? 100 : SCENARIO == TRAFFIC ? 45 : 90);
    case (SCENARIO)
      RATE_64: frames_limit = 1600;
      RATE_65: frames_limit = 1600;
      RATE_1518: frames_limit = 160;
      CONGESTION: frames_limit = 600;
      EXHAUST: frames_limit = 1000;
      ENTRIES: frames_limit = 600;
      POOL: frames_limit = 10;
      default: frames_limit = 800;
    endcase
    if (SCENARIO inside {RATE_64, RATE_65, RATE_1518}) port_rate[N_LINE_PORTS] = 0;
    if (SCENARIO == ARBITER) foreach (port_rate[p]) port_rate[p] = 0;
    if (SCENARIO == POOL) foreach (port_rate[p]) if (p != 0) port_rate[p] = 0;
    // a 1 Gb/s port sends a tenth of the frames of a 10 Gb/s port in the same time
    for (int p = 0; p < N_PORTS; p++) begin
      port_limit[p] = (p < N_GMII) ? frames_limit / 10 : (p < N_LINE_PORTS) ? frames_limit :
          frames_limit / 2;
      if (SCENARIO inside {RATE_64, RATE_65, RATE_1518} && p < N_GMII)
        port_limit[p] = frames_limit / 8;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // an access in the first cycle after reset
    reg_access(1'b0, ADDR_FREE, 0, value, error);
    if (error) fail("first access after reset refused");
    if (value != 0) fail($sformatf("free cells read %0d in the first cycle after reset", value));
    check_sweep();
    @(posedge clk);
    expect_reg(ADDR_FREE, N_CELLS, "free cells after init");
    reg_access(1'b0, 'hFF0, 0, value, error);
    if (!error) fail("unmapped register answered without error");
    check_read_only();
    tbl_req <= '{
        valid: 1'b1,
        table_id: tbl_id_e'(8'h1f),
        op: TBL_OP_READ,
        index: 16'd3,
        data: '0
    };
    @(posedge clk);
    tbl_req <= '0;
    @(posedge clk);
    if (!tbl_rsp.done || tbl_rsp.status != TBL_BAD_TABLE) fail("table command not answered");

    if (SCENARIO == CONGESTION) begin
      // the pool takes what the lanes and the class 7 reserves leave
      reg_write(ADDR_CELL_POOL, N_CELLS - N_LANES - 4 - N_PORTS * 256);
      reg_write(ADDR_SCHED, 32'h80);
      reg_write(ADDR_CELL_RESERVE + 4 * 7, 256);
      reg_write(ADDR_ENTRY_RESERVE + 4 * 7, 64);
    end
    if (SCENARIO == POOL) reg_write(ADDR_CELL_POOL, POOL_CELLS);
    if (SCENARIO == ENTRIES) begin
      // the flood exhausts the entries long before the cells
      reg_write(ADDR_ENTRY_POOL, 150);
      reg_write(ADDR_SCHED, 32'h80);
      reg_write(ADDR_ENTRY_RESERVE + 4 * 7, 64);
      reg_write(ADDR_CELL_RESERVE + 4 * 7, 256);
    end
    running = 1'b1;

    case (SCENARIO)
      TRAFFIC: begin
        repeat (6000) @(posedge clk);
        // decisions held, then let go in a burst
        hold_until = cycle + 1500;
        repeat (3000) @(posedge clk);
        cut_port(N_LINE_PORTS > 3 ? 3 : 0);
        repeat (2000) @(posedge clk);
        cut_port(N_GMII < N_LINE_PORTS ? N_GMII : 1);
        wait_drained(400000);
        $display("%s: %0d frames dropped before a destination had several ports decided", NAME,
                 early_multi);
        if (early_multi == 0) fail("no filtered frame had several destinations");
      end
      EXHAUST: begin
        // default pool, no reserves: the whole buffer fills up
        read_enable = 1'b0;
        repeat (40000) @(posedge clk);
        reg_read(ADDR_FREE_LOW, value);
        $display("%s: lowest free count %0d", NAME, value);
        if (value > 64) fail("the buffer did not fill up");
        read_enable = 1'b1;
        wait_drained(600000);
        reg_read(ADDR_TRUNCATIONS, value);
        $display("%s: %0d truncations, %0d truncated frames dropped, %0d frames refused", NAME,
                 value, whole_congestion, refused_frames);
        if (value == 0) fail("no frame was truncated");
        if (whole_congestion == 0) fail("no truncated frame counted its copies");
        if (whole_congestion > int'(value)) fail("more truncated frames than truncations");
      end
      POOL: begin
        // A lone frame sees counts that are up to date, so it takes exactly
        // the pool and is truncated at the next cell.
        int peak = 0;
        longint end_cycle = cycle + 20000;
        while (cycle < end_cycle) begin
          reg_read(ADDR_CELL_POOL_USED, value);
          if (int'(value) > peak) peak = int'(value);
        end
        wait_drained(100000);
        $display("%s: the pool held %0d cells at most", NAME, peak);
        if (peak != POOL_CELLS)
          fail($sformatf("the pool held %0d cells at most, CELL_POOL is %0d", peak, POOL_CELLS));
        expect_reg(ADDR_TRUNCATIONS, 1, "truncations");
        if (whole_congestion != 1) fail("the frame was not dropped whole as congestion");
        expect_reg(ADDR_CELL_POOL_USED, 0, "cell pool use after the drop");
      end
      CONGESTION, ENTRIES: begin
        // the read engine stalls so that copies hold their cells
        read_enable = 1'b0;
        repeat (SCENARIO == CONGESTION ? 40000 : 6000) @(posedge clk);
        reg_read(ADDR_FREE_LOW, value);
        $display("%s: lowest free count %0d", NAME, value);
        read_enable = 1'b1;
        wait_drained(600000);
        reg_read(ADDR_TRUNCATIONS, value);
        $display("%s: %0d truncations, %0d refused copies, %0d frames refused, %0d truncated", NAME,
                 value, refused_copies, refused_frames, whole_congestion);
        if (SCENARIO == CONGESTION && value == 0) fail("no frame was truncated");
        if (SCENARIO == ENTRIES && refused_copies == 0) fail("no copy was refused");
        if (SCENARIO == ENTRIES && refused_frames == 0) fail("no frame had every copy refused");
        if (whole_congestion > int'(value)) fail("more truncated frames than truncations");
        if (sched_refused != 0 || sched_dropped != 0)
          fail($sformatf(
               "scheduled class lost %0d frames and %0d copies", sched_dropped, sched_refused));
      end
      CORE_RESET: begin
        repeat (5000) @(posedge clk);
        rst_n <= 1'b0;
        running = 1'b0;
        @(posedge clk);
        foreach (frames[id]) frames[id].reset_lost = 1'b1;
        unresolved = 0;
        for (int l = 0; l < N_LANES; l++) begin
          mac_fifo[l].delete();
          mac_word_index[l].delete();
        end
        foreach (cur_frame[p]) cur_frame[p] = 0;
        head_owner.delete();
        by_stream.delete();
        foreach (last_commit[l]) last_commit[l] = next_id;
        learn_expected = 0;
        learn_seen = 0;
        tsev_expected = 0;
        tsev_seen = 0;
        foreach (sev_count[p]) sev_count[p].delete();
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        reg_access(1'b0, ADDR_STATUS, 0, value, error);
        if (error || value != 0) fail($sformatf("status 0x%0x in the first cycle after core reset",
                                                value));
        check_sweep();
        foreach (frames_per_port[p]) frames_per_port[p] = 0;
        running = 1'b1;
        repeat (3000) @(posedge clk);
        wait_drained(400000);
      end
      ARBITER: begin
        wait (batches_done >= ARBITER_BATCHES);
        wait_drained(100000);
        $display("%s: %0d batches, %0d grants checked, %0d not to the lowest port", NAME,
                 batches_done, grants_checked, grants_wrapped);
        if (grants_checked < 4 * ARBITER_BATCHES)
          fail("too few grants were checked against a known pointer");
        if (grants_wrapped < ARBITER_BATCHES)
          fail("too few grants where round robin differs from a fixed order");
      end
      default: begin
        wait_drained(600000);
        $display("%s: %0d backpressure cycles on the host lane", NAME, backpressure_cycles);
      end
    endcase

    final_checks();
    $display("%s: %0d frames, %0d forwarded, %0d dropped, %0d copies read", NAME, next_id - 1,
             good_frames, dropped_frames, copies_read);
    begin
      int cut = 0;
      int reset_events = 0;
      foreach (frames[id]) begin
        if (frames[id].flush_hit) cut++;
        if (frames[id].sev_seen && frames[id].reason == DROP_PORT_RESET) reset_events++;
      end
      if (SCENARIO == TRAFFIC) begin
        $display("%s: %0d frames hit by port resets, %0d dropped as port reset", NAME, cut,
                 reset_events);
        if (reset_events == 0) fail("no frame with a header was cut by a port reset");
      end
    end
    if (SCENARIO == TRAFFIC) begin
      $display("%s: an express frame waited behind at most %0d other frames", NAME,
               express_overtaken_max);
      $display("%s: %0d express frames were complete when their decision came", NAME, express_held);
      if (express_held == 0 && N_GMII < N_LINE_PORTS)
        fail("the express ordering check saw no express frame");
      $display("%s: %0d releases of one frame in consecutive cycles", NAME, back_to_back);
      if (back_to_back == 0) fail("no back-to-back releases of one frame");
      if (express_overtaken_max > 7) fail("express frame overtaken by more than seven frames");
    end
    if (good_frames == 0 && SCENARIO != POOL) fail("no frame was forwarded");
    if (errors == 0) $display("PASS %s", NAME);
    else $error("%s: %0d errors", NAME, errors);
    $finish;
  end

endmodule
