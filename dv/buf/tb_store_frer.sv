// Directed replication and elimination checks on the store at the drive bridge's sizes.

`timescale 1ns / 1ps

module tb_store_frer
  import mtn_pkg::*;
;

  localparam int N_LINE_PORTS = 2;
  localparam int N_PORTS = N_LINE_PORTS + 1;
  localparam int N_LANES = 2 * N_LINE_PORTS + 1;
  localparam int HOST = N_LINE_PORTS;
  localparam int HOST_LANE = 2 * N_LINE_PORTS;
  localparam int N_CELLS = 512;
  localparam int N_QENTRIES = 512;
  localparam int N_STREAMS = 128;
  localparam int FWD_DELAY = 12;

  localparam int ADDR_TICK_CYCLES = 'h004;
  localparam int ADDR_LATENT_ERRORS = 'h014;
  localparam int ADDR_LATENT_LAST = 'h018;
  localparam int ADDR_LOOP_DROPS = 'h100;
  localparam int ADDR_DISCARD_DROPS = 'h180;

  // recovery counters in table word order
  localparam int OUT_OF_ORDER = 0;
  localparam int ROGUE = 1;
  localparam int PASSED = 2;
  localparam int DISCARDED = 3;
  localparam int LOST = 4;
  localparam int TAGLESS = 5;
  localparam int RESETS = 6;
  localparam int LATENT_RESETS = 7;

  // streams and ports of the node
  localparam port_mask_t RING = 3'b011;
  localparam port_mask_t TO_HOST = 3'b100;
  localparam int TALKED = 5;  // generated here, from the host
  localparam int HEARD = 9;  // recovered here, for the host
  localparam int RELAYED = 17;  // other nodes' stream, relayed only
  localparam int ONLY_HOST = 12;  // recovered, host is the only destination
  localparam int SHARED = 40;  // compound stream of HEARD

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1.389 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  ptp_time_t now;
  time_bcast_t time_bcast;
  logic [N_LANES-1:0] lane_valid;
  lane_word_t [N_LANES-1:0] lane_word;
  logic [N_LANES-1:0] lane_ready;
  logic hdr_valid;
  hdr_req_t hdr;
  logic dec_valid;
  decision_t dec;
  logic learn_valid;
  learn_req_t learn;
  logic enq_valid;
  enqueue_t enq;
  logic rd_slot;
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
  reg_req_t frer_req;
  reg_rsp_t frer_rsp;
  reg_req_t psfp_req;
  reg_rsp_t psfp_rsp;
  logic init_done;
  logic irq_latent;
  logic irq_psfp;

  mtn_store #(
      .N_LINE_PORTS  (N_LINE_PORTS),
      .N_LANES       (N_LANES),
      .N_CELLS       (N_CELLS),
      .N_QENTRIES    (N_QENTRIES),
      .N_STREAMS     (N_STREAMS),
      .N_STREAM_GATES(8),
      .N_METERS      (32)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .now_i            (now),
      .time_bcast_i     (time_bcast),
      .lane_valid_i     (lane_valid),
      .lane_word_i      (lane_word),
      .lane_ready_o     (lane_ready),
      .rx_flush_i       ('0),
      .rx_lost_i        ('0),
      .hdr_valid_o      (hdr_valid),
      .hdr_o            (hdr),
      .dec_valid_i      (dec_valid),
      .dec_i            (dec),
      .learn_valid_o    (learn_valid),
      .learn_o          (learn),
      .enq_valid_o      (enq_valid),
      .enq_o            (enq),
      .rd_slot_o        (rd_slot),
      .rd_req_valid_i   (1'b0),
      .rd_req_cell_i    ('0),
      .rd_req_lane_i    ('0),
      .rd_word_valid_o  (rd_word_valid),
      .rd_word_o        (rd_word),
      .rd_word_lane_o   (rd_word_lane),
      .rd_word_index_o  (rd_word_index),
      .rd_next_o        (rd_next),
      .rel_valid_i      (rel_valid),
      .rel_i            (rel),
      .sev_valid_o      (sev_valid),
      .sev_o            (sev),
      .tsev_valid_o     (tsev_valid),
      .tsev_o           (tsev),
      .port_use_o       (port_use),
      .tbl_req_i        (tbl_req),
      .tbl_rsp_o        (tbl_rsp),
      .reg_req_i        (reg_req),
      .reg_rsp_o        (reg_rsp),
      .frer_reg_req_i   (frer_req),
      .frer_reg_rsp_o   (frer_rsp),
      .psfp_reg_req_i   (psfp_req),
      .psfp_reg_rsp_o   (psfp_rsp),
      .init_done_o      (init_done),
      .irq_frer_latent_o(irq_latent),
      .irq_psfp_o       (irq_psfp)
  );

  int errors = 0;

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // FRAMES
  typedef struct {
    int         id;
    int         port;
    int         lane;
    port_mask_t dest;
    stream_t    stream;
    bit         rtag_valid;
    int         seq;
    bit         learn;
    int         length;
    bit         yellow;       // policing answer forced for this frame
    class_t     want_class;
    string      ind_model;    // recovery models, applied in commit order
    string      seq_model;
    // expected
    drop_reason_e want_reason;
    port_mask_t   want_planned;  // destinations before recovery and admission
    bit           want_refused;  // every copy left by recovery refused at admission
    port_mask_t   want_copies;
    port_mask_t   want_insert;
    port_mask_t   want_strip;
    int           want_seq;
    // seen
    bit           sev_seen;
    longint       sev_cycle;
    drop_reason_e reason;
    port_mask_t   copies;
    bit           learned;
    int           event_copies;
    int           event_dropped;
    int           event_refused;
    int           event_removed;
    bit           counted;
  } frame_t;

  frame_t frames[int];
  int next_id = 1;
  int head_owner[int];
  int lane_words[N_LANES][$];  // frame id per word
  int lane_index[N_LANES][$];
  int sev_queue[int][$];  // port and stream to frame ids in commit order

  function automatic int words_of(int length);
    return (length + 15) / 16;
  endfunction

  function automatic lane_word_t word_of(int id, int index);
    lane_word_t w;
    int last;
    last = words_of(frames[id].length) - 1;
    w = '0;
    w.sof = (index == 0);
    w.eof = (index == last);
    for (int b = 0; b < 16; b++) w.data[8*b+:8] = 8'(b + 16 * index);
    if (index == 0) begin
      for (int i = 0; i < 4; i++) w.data[8*(6+i)+:8] = 8'(id >> (8 * i));
      w.side = 64'(id);
    end
    if (w.eof) begin
      w.last_bytes = 4'(frames[id].length - 16 * last - 1);
      w.side = 64'({1'b0, len_t'(frames[id].length)});
    end
    return w;
  endfunction

  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      lane_valid[l] = lane_words[l].size() != 0;
      lane_word[l]  = lane_valid[l] ? word_of(lane_words[l][0], lane_index[l][0]) : '0;
    end
  end

  int new_words[N_LANES][$];  // words of frames sent, moved to the lanes at the next falling edge
  int new_index[N_LANES][$];
  int next_length = 60;  // length of the frames sent next

  // Frames of one call reach the lanes in the same cycle.
  function automatic int send(int port, stream_t stream, port_mask_t dest, bit rtag_valid, int seq);
    frame_t f;
    f.want_insert = '0;
    f.want_strip = '0;
    f.sev_seen = 1'b0;
    f.sev_cycle = 0;
    f.reason = DROP_NONE;
    f.copies = '0;
    f.learned = 1'b0;
    f.id = next_id++;
    f.port = port;
    f.lane = (port == HOST) ? HOST_LANE : 2 * port;
    f.dest = dest;
    f.stream = stream;
    f.rtag_valid = rtag_valid;
    f.seq = seq;
    f.learn = 1'b1;
    f.length = next_length;
    f.yellow = 1'b0;
    f.want_class = 3'd6;
    f.want_reason = DROP_NONE;
    f.want_planned = dest;
    f.want_refused = 1'b0;
    f.counted = 1'b0;
    f.want_copies = dest;
    f.want_seq = seq;
    f.ind_model = "";
    f.seq_model = "";
    for (int w = 0; w < words_of(f.length); w++) begin
      new_words[f.lane].push_back(f.id);
      new_index[f.lane].push_back(w);
    end
    frames[f.id] = f;
    return f.id;
  endfunction

  // FORWARDING STAND-IN
  typedef struct {
    longint    due;
    decision_t dec;
  } pending_dec_t;
  pending_dec_t dec_queue[$];
  longint hold_until = 0;

  always @(posedge clk) begin
    if (rst_n && hdr_valid) begin
      int id;
      decision_t d;
      id = int'(hdr.header[48+:32]);
      if (!frames.exists(id)) begin
        fail($sformatf("header of unknown frame %0d", id));
      end else begin
        head_owner[int'(hdr.head)] = id;
        d = '0;
        d.head = hdr.head;
        d.port = hdr.port;
        d.preempt = hdr.preempt;
        d.dest = frames[id].dest;
        d.tclass = 3'd6;
        d.stream_valid = 1'b1;
        d.stream = frames[id].stream;
        d.vid = 12'd100;
        d.pcp = 3'd6;
        d.vlan_tagged = 1'b1;
        d.untag_mask = '0;
        d.rtag_valid = frames[id].rtag_valid;
        d.rtag_seq = 16'(frames[id].seq);
        d.learn = frames[id].learn;
        d.src_mac = 48'(id);
        sev_queue[frames[id].port*1024+int'(frames[id].stream)].push_back(id);
        dec_queue.push_back('{due: cycle + FWD_DELAY, dec: d});
      end
    end
  end

  always_comb begin
    dec_valid = rst_n && dec_queue.size() != 0 && dec_queue[0].due <= cycle && cycle >= hold_until;
    dec = dec_valid ? dec_queue[0].dec : '0;
  end


  // COPIES, RELEASED AT ONCE
  release_t rel_queue[$];
  release_t rel_new[$];

  always_comb begin
    rel_valid = rst_n && rel_queue.size() != 0;
    rel = rel_valid ? rel_queue[0] : '0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (enq_valid) begin
        int id;
        int p;
        rtag_op_e want_op;
        int want_length;
        id = head_owner[int'(enq.copy.head)];
        p  = int'(enq.port);
        frames[id].copies[p] = 1'b1;
        want_op = frames[id].want_insert[p] ? RTAG_INSERT :
            (frames[id].want_strip[p] && frames[id].rtag_valid) ? RTAG_STRIP : RTAG_KEEP;
        want_length = frames[id].length + ((want_op == RTAG_INSERT && !frames[id].rtag_valid) ? 6 : 0) -
            ((want_op == RTAG_STRIP) ? 6 : 0);
        if (enq.copy.edit.rtag_op != want_op)
          fail($sformatf("frame %0d port %0d R-tag op %0d, expected %0d", id, p,
                         enq.copy.edit.rtag_op, want_op));
        if (want_op != RTAG_KEEP && int'(enq.copy.edit.rtag_seq) != frames[id].want_seq)
          fail($sformatf("frame %0d port %0d sequence %0d, expected %0d", id, p,
                         enq.copy.edit.rtag_seq, frames[id].want_seq));
        if (enq.tclass != frames[id].want_class)
          fail($sformatf("frame %0d port %0d class %0d, expected %0d", id, p, enq.tclass,
                         frames[id].want_class));
        if (frames[id].yellow && (enq.copy.edit.vlan_op != VLAN_REWRITE || !enq.copy.edit.dei))
          fail($sformatf("yellow frame %0d port %0d without DEI in a rewritten tag", id, p));
        if (!frames[id].yellow && (enq.copy.edit.vlan_op != VLAN_KEEP || enq.copy.edit.dei))
          fail($sformatf("frame %0d port %0d tag edit %0d, DEI %0d", id, p,
                         enq.copy.edit.vlan_op, enq.copy.edit.dei));
        if (int'(enq.copy.wire_length) != want_length)
          fail($sformatf("frame %0d port %0d wire length %0d, expected %0d", id, p,
                         enq.copy.wire_length, want_length));
        rel_new.push_back('{head: enq.copy.head, port: enq.port, tclass: enq.tclass});
      end
    end
  end

  // Queues driving the inputs change only at the falling edge, so that the
  // store samples stable values at the rising edge.
  bit took_word[N_LANES];
  bit took_dec;
  bit took_rel;

  always @(posedge clk) begin
    for (int l = 0; l < N_LANES; l++) took_word[l] = rst_n && lane_valid[l] && lane_ready[l];
    took_dec = dec_valid;
    took_rel = rel_valid;
  end

  always @(negedge clk) begin
    for (int l = 0; l < N_LANES; l++) begin
      if (took_word[l]) begin
        void'(lane_words[l].pop_front());
        void'(lane_index[l].pop_front());
        took_word[l] = 1'b0;
      end
      while (new_words[l].size() != 0) begin
        lane_words[l].push_back(new_words[l].pop_front());
        lane_index[l].push_back(new_index[l].pop_front());
      end
    end
    if (took_dec) void'(dec_queue.pop_front());
    if (took_rel) void'(rel_queue.pop_front());
    while (rel_new.size() != 0) rel_queue.push_back(rel_new.pop_front());
    took_dec = 1'b0;
    took_rel = 1'b0;
  end

  // Frames of both ring ports commit in an order that the lanes' arbitration
  // chooses, so the models see them in commit order. A discarded frame loses
  // its copy to the host, and is dropped when that was its only copy.
  function automatic void recover(int id);
    bit pass;
    if (frames[id].seq_model == "") return;
    pass = 1;
    if (frames[id].ind_model != "") begin
      pass = model_frame(frames[id].ind_model, frames[id].rtag_valid, frames[id].seq);
    end
    if (pass) pass = model_frame(frames[id].seq_model, frames[id].rtag_valid, frames[id].seq);
    if (!pass) begin
      frames[id].want_copies = frames[id].dest & ~TO_HOST;
      if (frames[id].want_copies == '0) frames[id].want_reason = DROP_FRER;
    end
  endfunction

  // INGRESS EVENTS AND LEARNING
  always @(posedge clk) begin
    if (rst_n && sev_valid) begin
      int key;
      int id;
      key = int'(sev.port) * 1024 + int'(sev.stream);
      if (sev_queue[key].size() == 0) begin
        fail("ingress event of unknown frame");
      end else begin
        id = sev_queue[key].pop_front();
        recover(id);
        frames[id].sev_seen = 1'b1;
        frames[id].sev_cycle = cycle;
        frames[id].reason = sev.reason;
        frames[id].event_copies = int'(sev.copies);
        frames[id].event_dropped = int'(sev.dropped);
        frames[id].event_refused = int'(sev.refused);
        frames[id].event_removed = int'(sev.removed);
      end
    end
    if (rst_n && learn_valid) begin
      int id;
      id = int'(learn.mac);
      if (frames.exists(id)) frames[id].learned = 1'b1;
    end
  end

  function automatic int popcount(port_mask_t mask);
    int n = 0;
    for (int p = 0; p < N_PORTS; p++) n += mask[p];
    return n;
  endfunction

  // Copy counts of the statistics. A frame dropped before it has a
  // destination has one copy, any other the ports of its destinations with
  // the split. A whole-frame drop counts them all under its reason, and a
  // kept frame counts the copies that recovery removed and those refused.
  int removed_and_enqueued = 0;
  int removed_and_refused = 0;
  int whole_split_drops = 0;

  function automatic void check_counts(int id);
    frame_t f;
    int planned;
    int want_copies;
    int want_dropped;
    int want_refused;
    int want_removed;
    f = frames[id];
    if (f.counted) return;
    frames[id].counted = 1'b1;
    if (f.want_reason inside {DROP_RX_ERROR, DROP_PORT_RESET, DROP_NO_DEST, DROP_FILTER} ||
        popcount(f.dest) == 0)
      planned = 1;
    else planned = popcount(f.want_planned);
    want_copies  = 0;
    want_dropped = 0;
    want_refused = 0;
    want_removed = 0;
    if (f.want_reason != DROP_NONE) begin
      want_dropped = planned;
    end else begin
      want_removed = popcount(f.want_planned & ~f.want_copies);
      if (f.want_refused) want_refused = popcount(f.want_copies);
      else want_copies = popcount(f.want_copies);
    end
    if (f.event_copies != want_copies || f.event_dropped != want_dropped ||
        f.event_refused != want_refused || f.event_removed != want_removed)
      fail($sformatf(
           "frame %0d copy counts %0d enqueued, %0d dropped, %0d refused, %0d removed, expected %0d, %0d, %0d, %0d",
           id, f.event_copies, f.event_dropped, f.event_refused, f.event_removed, want_copies,
           want_dropped, want_refused, want_removed));
    if (want_removed != 0 && want_copies != 0) removed_and_enqueued++;
    if (want_removed != 0 && want_refused != 0) removed_and_refused++;
    if (want_dropped > 1 && f.want_planned != f.dest) whole_split_drops++;
  endfunction

  // Every frame sent so far has its event, and its copies and event match.
  task automatic settle_and_check();
    int waited = 0;
    bit busy;
    do begin
      @(posedge clk);
      waited++;
      busy = 1'b0;
      for (int l = 0; l < N_LANES; l++) begin
        if (lane_words[l].size() != 0 || new_words[l].size() != 0) busy = 1'b1;
      end
      foreach (frames[id]) if (!frames[id].sev_seen) busy = 1'b1;
    end while (busy && waited < 20000);
    repeat (20) @(posedge clk);
    foreach (frames[id]) begin
      frame_t f;
      f = frames[id];
      if (!f.sev_seen) begin
        fail($sformatf("frame %0d has no ingress event", id));
        continue;
      end
      if (f.want_refused && f.want_reason == DROP_NONE) begin
        if (f.reason != DROP_CONGESTION)
          fail($sformatf("frame %0d reason %0d, expected congestion", id, f.reason));
      end else if (f.reason != f.want_reason) begin
        fail($sformatf("frame %0d reason %0d, expected %0d", id, f.reason, f.want_reason));
      end
      check_counts(id);
      if (f.reason == DROP_NONE && f.copies != f.want_copies)
        fail($sformatf("frame %0d copies %b, expected %b", id, f.copies, f.want_copies));
      if (f.reason != DROP_NONE && f.copies != '0)
        fail($sformatf("dropped frame %0d has copies", id));
      if (f.learned != (f.reason == DROP_NONE))
        fail($sformatf("frame %0d learned %0d with reason %0d", id, f.learned, f.reason));
    end
  endtask

  // REGISTERS AND TABLES
  task automatic frer_access(input bit write, input int addr, input int wdata,
                             output logic [31:0] rdata);
    frer_req <= '{valid: 1'b1, write: write, addr: 16'(addr), wdata: wdata, wstrb: 4'hF};
    do @(posedge clk); while (!frer_rsp.ready);
    rdata = frer_rsp.rdata;
    if (frer_rsp.error) fail($sformatf("replication register 0x%03x refused", addr));
    frer_req <= '0;
    @(posedge clk);
  endtask

  task automatic frer_write(int addr, int wdata);
    logic [31:0] unused;
    frer_access(1'b1, addr, wdata, unused);
  endtask

  task automatic frer_expect(int addr, int value, string what);
    logic [31:0] rdata;
    frer_access(1'b0, addr, 0, rdata);
    if (rdata != 32'(value)) fail($sformatf("%s reads %0d, expected %0d", what, rdata, value));
  endtask

  task automatic store_access(input bit write, input int addr, input int wdata,
                              output logic [31:0] rdata);
    reg_req <= '{valid: 1'b1, write: write, addr: 16'(addr), wdata: wdata, wstrb: 4'hF};
    do @(posedge clk); while (!reg_rsp.ready);
    rdata = reg_rsp.rdata;
    if (reg_rsp.error) fail($sformatf("store register 0x%03x refused", addr));
    reg_req <= '0;
    @(posedge clk);
  endtask

  task automatic store_expect(int addr, int value, string what);
    logic [31:0] rdata;
    store_access(1'b0, addr, 0, rdata);
    if (rdata != 32'(value)) fail($sformatf("%s reads %0d, expected %0d", what, rdata, value));
  endtask

  // The policing answer of the frames sent while it is forced
  task automatic force_answer(bit yellow, bit ipv_valid, class_t ipv);
    force dut.u_commit.psfp_res = '{
        drop: DROP_NONE,
        ipv_valid: ipv_valid,
        ipv: ipv,
        drop_eligible: yellow
    };
  endtask

  task automatic table_command(tbl_id_e id, tbl_op_e op, int index,
                               logic [TBL_DATA_W-1:0] data, output logic [TBL_DATA_W-1:0] result,
                               output tbl_status_e status);
    int waited = 0;
    tbl_req <= '{valid: 1'b1, table_id: id, op: op, index: 16'(index), data: data};
    @(posedge clk);
    tbl_req <= '0;
    while (!tbl_rsp.done && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    if (!tbl_rsp.done) fail("table command not answered");
    result = tbl_rsp.data;
    status = tbl_rsp.status;
    @(posedge clk);
  endtask

  task automatic table_write(tbl_id_e id, int index, logic [TBL_DATA_W-1:0] data);
    logic [TBL_DATA_W-1:0] result;
    tbl_status_e status;
    table_command(id, TBL_OP_WRITE, index, data, result, status);
    if (status != TBL_OK) fail($sformatf("table 0x%0x write %0d status %0d", id, index, status));
  endtask

  typedef logic [7:0][31:0] words_t;

  task automatic table_read(tbl_id_e id, int index, output words_t words);
    logic [TBL_DATA_W-1:0] result;
    tbl_status_e status;
    table_command(id, TBL_OP_READ, index, '0, result, status);
    if (status != TBL_OK) fail($sformatf("table 0x%0x read %0d status %0d", id, index, status));
    words = result;
  endtask

  function automatic words_t stream_cfg(bit gen, bit seq, bit ind, port_mask_t talker,
                                        port_mask_t split, port_mask_t recovery,
                                        port_mask_t insert, port_mask_t strip, int compound,
                                        int ind_port);
    words_t w;
    w = '0;
    w[0] = {13'd0, ind, seq, gen, 5'd0, 11'(talker)};
    w[1] = {5'd0, 11'(recovery), 5'd0, 11'(split)};
    w[2] = {5'd0, 11'(strip), 5'd0, 11'(insert)};
    w[3] = {12'd0, 4'(ind_port), 6'd0, 10'(compound)};
    return w;
  endfunction

  function automatic words_t recovery_cfg(bit match, int history, int reset_ticks,
                                          bit take_no_seq, bit latent, int paths, int difference,
                                          int test_period = 0, int reset_period = 0);
    words_t w;
    w = '0;
    w[0] = {8'd0, 4'(paths), 2'd0, latent, take_no_seq, 2'd0, 6'(history), 7'd0, match};
    w[1] = {16'(difference), 4'd0, 12'(reset_ticks)};
    w[6] = {16'(reset_period), 16'(test_period)};
    return w;
  endfunction

  // RECOVERY MODEL
  // An independent rendering of the vector and match algorithms with their
  // counters.
  typedef struct {
    bit          match;
    bit          synced;
    int          recov;
    bit          history[32];
    int          len;
    longint      counters[8];
  } model_t;

  model_t models[string];

  function automatic void model_reset(string name, int len, bit match = 0);
    model_t m;
    m.match = match;
    m.synced = 0;
    m.recov = 0;
    m.len = len;
    foreach (m.history[i]) m.history[i] = 0;
    foreach (m.counters[i]) m.counters[i] = 0;
    models[name] = m;
  endfunction

  function automatic bit model_frame(string name, bit has_tag, int seq);
    model_t m;
    int delta;
    bit pass;
    m = models[name];
    pass = 0;
    if (!has_tag) begin
      m.counters[TAGLESS]++;
    end else if (!m.synced) begin
      m.synced = 1;
      m.recov = seq;
      foreach (m.history[i]) m.history[i] = (i == 0);
      pass = 1;
    end else if (m.match) begin
      if (seq == m.recov) begin
        m.counters[DISCARDED]++;
      end else begin
        if (((seq - m.recov) & 16'hFFFF) != 1) m.counters[OUT_OF_ORDER]++;
        m.recov = seq;
        pass = 1;
      end
    end else begin
      delta = (seq - m.recov) & 16'hFFFF;
      if (delta >= 32768) delta -= 65536;
      if (delta >= m.len || delta <= -m.len) begin
        m.counters[ROGUE]++;
      end else if (delta <= 0) begin
        if (m.history[-delta]) begin
          m.counters[DISCARDED]++;
        end else begin
          m.history[-delta] = 1;
          m.counters[OUT_OF_ORDER]++;
          pass = 1;
        end
      end else begin
        if (delta != 1) m.counters[OUT_OF_ORDER]++;
        repeat (delta) begin
          if (!m.history[m.len-1]) m.counters[LOST]++;
          for (int i = m.len - 1; i > 0; i--) m.history[i] = m.history[i-1];
          m.history[0] = 0;
        end
        m.history[0] = 1;
        m.recov = seq;
        pass = 1;
      end
    end
    if (pass) m.counters[PASSED]++;
    models[name] = m;
    return pass;
  endfunction

  task automatic check_counters(tbl_id_e id, int index, string name);
    words_t w;
    table_read(id, index | 16'h8000, w);
    for (int c = 0; c < 8; c++) begin
      if (longint'(w[c]) != models[name].counters[c])
        fail($sformatf("%s counter %0d reads %0d, model %0d", name, c, w[c],
                       models[name].counters[c]));
    end
  endtask

  // WATCHDOG
  initial begin
    #(2.778 * 400_000);
    $fatal(1, "tb_store_frer: watchdog expired at cycle %0d", cycle);
  end

  // SEQUENCE

  initial begin
    logic [31:0] value;
    words_t w;
    int id;
    int ids[$];
    int seq;
    int latent_before;
    now = '0;
    time_bcast = '0;
    tbl_req = '0;
    reg_req = '0;
    frer_req = '0;
    psfp_req = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    repeat (5) @(posedge clk);

    // unknown store table, record out of range
    begin
      logic [TBL_DATA_W-1:0] result;
      tbl_status_e status;
      table_command(tbl_id_e'(8'h1f), TBL_OP_READ, 0, '0, result, status);
      if (status != TBL_BAD_TABLE) fail("unknown store table accepted");
      table_command(TBL_FRER_SEQ, TBL_OP_READ, N_STREAMS, '0, result, status);
      if (status != TBL_BAD_INDEX) fail("compound stream past the table accepted");
      table_command(TBL_FRER_IND, TBL_OP_READ, 2 * N_STREAMS - 1, '0, result, status);
      if (status != TBL_OK) fail("last individual record refused");
    end

    // CONFIGURATION
    // talker: generated from the host, split onto both ring ports with an R-tag
    table_write(TBL_FRER_STREAM, TALKED, stream_cfg(1, 0, 0, TO_HOST, RING, '0, RING, '0, 0, 0));
    // listener: both ring directions recovered into one copy for the host
    table_write(TBL_FRER_STREAM, HEARD, stream_cfg(0, 1, 1, '0, '0, TO_HOST, '0, TO_HOST, SHARED,
                                                   1));
    table_write(TBL_FRER_STREAM, ONLY_HOST, stream_cfg(0, 1, 0, '0, '0, TO_HOST, '0, '0, 41, 0));
    table_write(TBL_FRER_SEQ, SHARED, recovery_cfg(0, 8, 0, 0, 0, 0, 0));
    table_write(TBL_FRER_SEQ, 41, recovery_cfg(0, 4, 0, 0, 0, 0, 0));
    table_write(TBL_FRER_IND, 2 * HEARD, recovery_cfg(0, 8, 0, 0, 0, 0, 0));
    table_write(TBL_FRER_IND, 2 * HEARD + 1, recovery_cfg(0, 8, 0, 0, 0, 0, 0));
    model_reset("seq", 8);
    model_reset("ind0", 8);
    model_reset("ind1", 8);
    model_reset("only", 4);

    table_read(TBL_FRER_STREAM, HEARD, w);
    if (w[1][26:16] != 11'(TO_HOST) || w[3][9:0] != 10'(SHARED) || w[0][17:16] != 2'b10)
      fail("stream configuration read back differs");

    // GENERATION AND SPLIT
    for (int n = 0; n < 6; n++) begin
      id = send(HOST, TALKED, 3'b001, 0, 0);
      frames[id].want_copies = RING;
      frames[id].want_insert = RING;
      frames[id].want_planned |= RING;
      frames[id].want_seq = n;
      repeat ($urandom_range(2, 30)) @(posedge clk);
    end
    settle_and_check();

    // DR-1: the talker's own copy returns around the ring
    id = send(0, TALKED, TO_HOST | 3'b010, 1, 2);
    frames[id].want_reason = DROP_FRER;
    id = send(1, TALKED, TO_HOST | 3'b001, 1, 3);
    frames[id].want_reason = DROP_FRER;
    settle_and_check();
    frer_expect(ADDR_LOOP_DROPS + 0, 1, "returning copies on port 0");
    frer_expect(ADDR_LOOP_DROPS + 4, 1, "returning copies on port 1");

    // generation reset by table command
    w = '0;
    w[4] = 32'd1;
    begin
      words_t cfg;
      cfg = stream_cfg(1, 0, 0, TO_HOST, RING, '0, RING, '0, 0, 0);
      cfg[4] = 32'd1;
      table_write(TBL_FRER_STREAM, TALKED, cfg);
    end
    table_read(TBL_FRER_STREAM, TALKED, w);
    if (w[4][15:0] != 0 || w[5] != 1)
      fail($sformatf("after a generation reset: number %0d, resets %0d", w[4][15:0], w[5]));
    id = send(HOST, TALKED, 3'b010, 0, 0);
    frames[id].want_copies = RING;
    frames[id].want_insert = RING;
    frames[id].want_planned |= RING;
    frames[id].want_seq = 0;
    settle_and_check();

    // RECOVERY OF BOTH RING DIRECTIONS
    // Each number arrives from both ring ports. Copies to the host are
    // recovered; the relay to the other ring port is never touched.
    seq = 100;
    for (int n = 0; n < 12; n++) begin
      int first;
      int order[2];
      first = $urandom_range(0, 1);
      order = '{first, 1 - first};
      foreach (order[k]) begin
        int p;
        p = order[k];
        id = send(p, HEARD, TO_HOST | (3'b001 << (1 - p)), 1, seq);
        frames[id].ind_model = (p == 1) ? "ind1" : "ind0";
        frames[id].seq_model = "seq";
        frames[id].want_strip = TO_HOST;
      end
      // a lost number on one path and a gap on both
      seq += (n == 5) ? 3 : 1;
      repeat ($urandom_range(8, 40)) @(posedge clk);
    end
    settle_and_check();

    // BOTH COPIES OF ONE NUMBER BACK TO BACK
    // Decisions are held so that the two copies wait complete in their lanes
    // and commit two cycles apart.
    hold_until = cycle + 400;
    ids.delete();
    for (int n = 0; n < 4; n++) begin
      for (int p = 0; p < 2; p++) begin
        id = send(p, HEARD, TO_HOST | (3'b001 << (1 - p)), 1, seq);
        frames[id].ind_model = (p == 1) ? "ind1" : "ind0";
        frames[id].seq_model = "seq";
        frames[id].want_strip = TO_HOST;
        ids.push_back(id);
      end
      seq++;
    end
    settle_and_check();
    begin
      int close_pairs = 0;
      for (int i = 0; i + 1 < ids.size(); i += 2) begin
        longint gap;
        gap = frames[ids[i+1]].sev_cycle - frames[ids[i]].sev_cycle;
        if (gap == 2 || gap == -2) close_pairs++;
      end
      $display("tb_store_frer: %0d of %0d same-number pairs committed two cycles apart",
               close_pairs, ids.size() / 2);
      if (close_pairs == 0) fail("no pair of copies committed back to back");
    end

    // duplicates, old numbers, a rogue number and a tagless frame on one path
    begin
      int numbers[7] = '{seq, seq, seq - 2, seq + 40, seq + 1, seq - 9, seq + 2};
      bit tags[7] = '{1, 1, 1, 1, 1, 1, 0};
      foreach (numbers[i]) begin
        id = send(0, HEARD, TO_HOST, tags[i], numbers[i]);
        frames[id].ind_model = "ind0";
        frames[id].seq_model = "seq";
        frames[id].want_strip = TO_HOST;
        repeat (20) @(posedge clk);
      end
      seq += 3;
    end
    settle_and_check();

    // host as the only destination: a discard drops the frame
    for (int n = 0; n < 6; n++) begin
      int number;
      number = (n == 3) ? 1 : n / 2;
      id = send(n % 2, ONLY_HOST, TO_HOST, 1, number);
      frames[id].seq_model = "only";
      repeat (20) @(posedge clk);
    end
    // relayed stream of another node: no recovery at all
    id = send(0, RELAYED, 3'b010, 1, 7);
    id = send(1, RELAYED, 3'b001, 1, 7);
    settle_and_check();

    check_counters(TBL_FRER_SEQ, SHARED, "seq");
    check_counters(TBL_FRER_IND, 2 * HEARD, "ind0");
    check_counters(TBL_FRER_IND, 2 * HEARD + 1, "ind1");
    check_counters(TBL_FRER_SEQ, 41, "only");

    // counters cleared by a write of the counter view
    table_write(TBL_FRER_SEQ, 41 | 16'h8000, '0);
    model_reset("only", 4);
    check_counters(TBL_FRER_SEQ, 41, "only");

    // RESET TIMEOUT
    // Ticks every 200 cycles, a timeout of 3 ticks. After a long pause the
    // next number, however far, is taken as the new start.
    frer_write(ADDR_TICK_CYCLES, 200);
    table_write(TBL_FRER_SEQ, 41, recovery_cfg(0, 4, 3, 0, 0, 0, 0));
    model_reset("only", 4);
    id = send(0, ONLY_HOST, TO_HOST, 1, 500);
    frames[id].seq_model = "only";
    settle_and_check();
    repeat (1200) @(posedge clk);
    models["only"].synced = 0;
    models["only"].counters[RESETS]++;
    foreach (models["only"].history[i]) models["only"].history[i] = 0;
    id = send(0, ONLY_HOST, TO_HOST, 1, 9000);
    frames[id].seq_model = "only";
    settle_and_check();
    check_counters(TBL_FRER_SEQ, 41, "only");

    // MATCH ALGORITHM, AND A WRAP WITH ONE PATH DOWN
    // Stream 13 uses compound stream 42 with the match algorithm, stream 14
    // compound stream 43 with a history of 32. Stream 14 loses its second
    // path while its numbers wrap from 65,535 to 0, and gets the path back
    // after the wrap.
    table_write(TBL_FRER_STREAM, 13, stream_cfg(0, 1, 0, '0, '0, TO_HOST, '0, '0, 42, 0));
    table_write(TBL_FRER_STREAM, 14, stream_cfg(0, 1, 0, '0, '0, TO_HOST, '0, '0, 43, 0));
    table_write(TBL_FRER_SEQ, 42, recovery_cfg(1, 2, 0, 0, 0, 0, 0));
    table_write(TBL_FRER_SEQ, 43, recovery_cfg(0, 32, 0, 0, 0, 0, 0));
    model_reset("match", 2, 1);
    model_reset("wrap", 32);
    begin
      int numbers[10] = '{7, 7, 8, 10, 10, 9, 9, 65535, 0, 0};
      foreach (numbers[i]) begin
        id = send(i % 2, 13, TO_HOST, 1, numbers[i]);
        frames[id].seq_model = "match";
        repeat (20) @(posedge clk);
      end
    end
    for (int n = 0; n < 40; n++) begin
      int number;
      number = (65520 + n) % 65536;
      id = send(0, 14, TO_HOST, 1, number);
      frames[id].seq_model = "wrap";
      if (n < 6 || n > 30) begin
        id = send(1, 14, TO_HOST, 1, (n % 7 == 3) ? (number + 65535) % 65536 : number);
        frames[id].seq_model = "wrap";
      end
      repeat (24) @(posedge clk);
    end
    settle_and_check();
    check_counters(TBL_FRER_SEQ, 42, "match");
    check_counters(TBL_FRER_SEQ, 43, "wrap");
    $display("tb_store_frer: wrap record passed %0d, discarded %0d, lost %0d",
             models["wrap"].counters[PASSED], models["wrap"].counters[DISCARDED],
             models["wrap"].counters[LOST]);

    // LATENT ERROR DETECTION
    // Two paths. While both deliver, every passed number has one discarded
    // twin and no error is raised. With one path down the difference grows.
    table_write(TBL_FRER_SEQ, 41, recovery_cfg(0, 8, 0, 0, 1, 2, 2, 3, 1000));
    model_reset("only", 8);
    frer_access(1'b0, ADDR_LATENT_ERRORS, 0, value);
    latent_before = int'(value);
    for (int n = 0; n < 10; n++) begin
      id = send(0, ONLY_HOST, TO_HOST, 1, 1000 + n);
      frames[id].seq_model = "only";
      id = send(1, ONLY_HOST, TO_HOST, 1, 1000 + n);
      frames[id].seq_model = "only";
      repeat (150) @(posedge clk);
    end
    settle_and_check();
    frer_expect(ADDR_LATENT_ERRORS, latent_before, "latent errors with both paths up");
    fork
      begin
        for (int n = 10; n < 20; n++) begin
          id = send(0, ONLY_HOST, TO_HOST, 1, 1000 + n);
          frames[id].seq_model = "only";
          repeat (150) @(posedge clk);
        end
      end
      begin
        int pulses = 0;
        repeat (3000) begin
          @(posedge clk);
          if (irq_latent) pulses++;
        end
        if (pulses == 0) fail("no latent error interrupt with one path down");
      end
    join
    settle_and_check();
    frer_access(1'b0, ADDR_LATENT_ERRORS, 0, value);
    if (int'(value) <= latent_before) fail("latent errors not counted with one path down");
    frer_expect(ADDR_LATENT_LAST, 32'h8000_0000 | 41, "last latent error");
    begin
      int discards[2] = '{0, 0};
      foreach (frames[i]) begin
        if (frames[i].want_reason == DROP_FRER && frames[i].stream != TALKED)
          discards[frames[i].port]++;
      end
      frer_expect(ADDR_DISCARD_DROPS + 0, discards[0], "discard drops on port 0");
      frer_expect(ADDR_DISCARD_DROPS + 4, discards[1], "discard drops on port 1");
    end

    // COPY COUNTS OF DROPPED FRAMES
    // A generated frame dropped by policing or truncated counts its copies
    // with the split. With neither cell pool nor reserves, a one-cell frame
    // finds no cell for its standing reserve at commit, so every copy that
    // recovery left is refused.
    begin
      logic [31:0] unused;
      store_access(1'b1, 'h024, 0, unused);
      force dut.u_commit.psfp_res = '{
          drop: DROP_METER,
          ipv_valid: 1'b0,
          ipv: '0,
          drop_eligible: 1'b0
      };
      next_length = 60;
      id = send(HOST, TALKED, 3'b001, 0, 0);
      frames[id].want_planned |= RING;
      frames[id].want_reason = DROP_METER;
      repeat (30) @(posedge clk);
      id = send(0, 30, TO_HOST | 3'b010, 0, 0);
      frames[id].want_reason = DROP_METER;
      settle_and_check();
      release dut.u_commit.psfp_res;

      // no destination: one copy, although the split has two
      id = send(HOST, TALKED, '0, 0, 0);
      frames[id].want_reason = DROP_NO_DEST;
      settle_and_check();

      store_access(1'b1, 'h014, 0, unused);
      next_length = 300;
      id = send(HOST, TALKED, 3'b001, 0, 0);
      frames[id].want_planned |= RING;
      frames[id].want_reason = DROP_CONGESTION;
      settle_and_check();
      store_expect('h028, 1, "truncations");
      next_length = 60;
      id = send(HOST, TALKED, 3'b001, 0, 0);
      frames[id].want_planned |= RING;
      frames[id].want_copies = RING;
      frames[id].want_refused = 1'b1;
      settle_and_check();
      seq += 10;
      for (int p = 0; p < 2; p++) begin
        id = send(p, HEARD, TO_HOST | (3'b001 << (1 - p)), 1, seq);
        frames[id].ind_model = (p == 1) ? "ind1" : "ind0";
        frames[id].seq_model = "seq";
        frames[id].want_strip = TO_HOST;
        frames[id].want_refused = 1'b1;
        repeat (30) @(posedge clk);
      end
      settle_and_check();
      store_access(1'b1, 'h014, N_CELLS - N_LANES - 4, unused);
      $display("tb_store_frer: %0d frames with copies removed and enqueued, %0d removed and refused, %0d dropped whole after the split",
               removed_and_enqueued, removed_and_refused, whole_split_drops);
      if (removed_and_enqueued == 0) fail("no frame had copies removed and enqueued");
      if (removed_and_refused == 0) fail("no frame had copies removed and refused");
      if (whole_split_drops < 2) fail("too few frames dropped whole after the split");
    end

    // YELLOW FRAMES, CLASS OVERRIDE AND MOVED RESERVES
    // Class 6 is scheduled with reserves, and five-cell frames take reserve
    // cells during reception. A yellow frame, a frame whose class policing
    // changes, and a generated frame split onto a port that was not charged
    // all move those cells to the pool. Every count must come back to zero.
    begin
      logic [31:0] unused;
      store_access(1'b1, 'h024, 32'h40, unused);
      store_access(1'b1, 'h040 + 4 * 6, 64, unused);
      store_access(1'b1, 'h080 + 4 * 6, 8, unused);
    end
    next_length = 300;
    for (int n = 0; n < 3; n++) begin
      id = send(0, 30, 3'b010, 0, 0);
      repeat (200) @(posedge clk);
    end
    settle_and_check();
    force_answer(1'b1, 1'b0, 3'd0);
    for (int n = 0; n < 3; n++) begin
      id = send(0, 30, 3'b010, 0, 0);
      frames[id].yellow = 1'b1;
      repeat (200) @(posedge clk);
    end
    settle_and_check();
    force_answer(1'b0, 1'b1, 3'd7);
    for (int n = 0; n < 3; n++) begin
      id = send(1, 31, 3'b001, 0, 0);
      frames[id].want_class = 3'd7;
      repeat (200) @(posedge clk);
    end
    settle_and_check();
    release dut.u_commit.psfp_res;
    begin
      words_t gen;
      table_read(TBL_FRER_STREAM, TALKED, gen);
      for (int n = 0; n < 3; n++) begin
        id = send(HOST, TALKED, 3'b001, 0, 0);
        frames[id].want_copies = RING;
        frames[id].want_insert = RING;
        frames[id].want_planned |= RING;
        frames[id].want_seq = int'(gen[4][15:0]) + n;
        repeat (200) @(posedge clk);
      end
    end
    settle_and_check();
    repeat (100) @(posedge clk);
    store_expect('h010, 0, "cells held");
    store_expect('h018, 0, "cell pool use");
    store_expect('h020, 0, "entry pool use");
    for (int a = 'h600; a < 'h600 + 4 * N_PORTS * 8; a += 4) store_expect(a, 0, "reserve use");
    for (int a = 'h400; a < 'h400 + 4 * N_PORTS * 8; a += 4) store_expect(a, 0, "queue use");
    store_expect('h004, N_CELLS, "free cells");

    if (errors == 0) $display("PASS tb_store_frer");
    else $error("tb_store_frer: %0d errors", errors);
    $finish;
  end

endmodule
