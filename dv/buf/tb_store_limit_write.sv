// Store test of limit, reserve and SCHED writes that meet a frame's admission.

`timescale 1ns / 1ps

module tb_store_limit_write;
  import mtn_pkg::*;

  localparam string NAME = "tb_store_limit_write";
  localparam int N_LINE_PORTS = 10;
  localparam int N_GMII = 8;
  localparam int N_LANES = 2 * N_LINE_PORTS + 1;
  localparam int N_CELLS = 4096;
  localparam int N_QENTRIES = 4096;

  // TRAFFIC PLAN
  // Frames of one cell arrive on the express lanes of both 10 Gb/s ports. A
  // test-class frame goes to KEEP_PORT, whose copies are released at once, and
  // to HOLD_PORT, whose copies are held so that its queue stays between
  // HOLD_LOW and HOLD_HIGH. A closed value sits between the two queues, so a
  // write decides the HOLD_PORT copy alone and the KEEP_PORT copy shows the
  // admission cycle. Marker frames of another class show it while SCHED drops
  // test frames whole.
  localparam int TEST_CLASS = 5;
  localparam int MARK_CLASS = 6;
  localparam int KEEP_PORT = 0;
  localparam int HOLD_PORT = 1;
  localparam int MARK_PORT = 2;
  localparam int LANES[2] = '{2 * N_GMII, 2 * N_GMII + 2};
  localparam int FRAME_BYTES = 60;
  localparam int FRAME_GAP = 24;  // cycles between frames of a lane, 10 Gb/s line rate
  localparam int FWD_DELAY = 24;
  localparam int HOLD_LOW = 80;
  localparam int HOLD_HIGH = 180;
  localparam int CLOSED = 40;
  localparam int OPEN_LIMIT = 4096;
  localparam int OPEN_RESERVE = 300;
  localparam int MARK_RESERVE = 60;  // keeps 11 x (300 + 60) within the entries
  localparam int WRITES_PER_REGISTER = 400;
  localparam int MIN_ALIGNED = 40;  // discriminating checks per alignment
  localparam int MIN_ALIGNED_REGISTER = 3;  // the same for each register

  localparam int ADDR_STATUS = 'h000;
  localparam int ADDR_FREE = 'h004;
  localparam int ADDR_RECV = 'h00C;
  localparam int ADDR_HELD = 'h010;
  localparam int ADDR_ENTRY_POOL = 'h01C;
  localparam int ADDR_ENTRY_POOL_USED = 'h020;
  localparam int ADDR_CELL_POOL_USED = 'h018;
  localparam int ADDR_SCHED = 'h024;
  localparam int ADDR_TRUNCATIONS = 'h028;
  localparam int ADDR_CELL_RESERVE = 'h040;
  localparam int ADDR_CELL_LIMIT = 'h060;
  localparam int ADDR_ENTRY_RESERVE = 'h080;
  localparam int ADDR_ENTRY_LIMIT = 'h0A0;
  localparam int ADDR_DROPS = 'h100;
  localparam int ADDR_QUEUE_USE = 'h400;
  localparam int ADDR_RESERVE_USE = 'h600;

  // registers under test
  localparam int R_ENTRY_LIMIT = 0;
  localparam int R_CELL_LIMIT = 1;
  localparam int R_ENTRY_RESERVE = 2;
  localparam int R_SCHED = 3;
  localparam int N_REGS = 4;
  localparam string REG_NAME[N_REGS] = '{"ENTRY_LIMIT", "CELL_LIMIT", "ENTRY_RESERVE", "SCHED"};

  // alignments of the answer R against the admission A
  localparam int ANSWER_BEFORE = 0;  // R = A - 1
  localparam int ANSWER_SAME = 1;  // R = A
  localparam int ANSWER_AFTER = 2;  // R = A + 1
  localparam string ALIGN_NAME[3] = '{"before", "in the cycle of", "after"};

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1.389 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic [N_LANES-1:0] lane_valid;
  lane_word_t [N_LANES-1:0] lane_word;
  logic [N_LANES-1:0] lane_ready;
  logic hdr_valid;
  hdr_req_t hdr;
  logic dec_valid;
  decision_t dec;
  logic enq_valid;
  enqueue_t enq;
  logic rel_valid;
  release_t rel;
  logic sev_valid;
  stat_event_t sev;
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
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .now_i            ('0),
      .time_bcast_i     ('0),
      .lane_valid_i     (lane_valid),
      .lane_word_i      (lane_word),
      .lane_ready_o     (lane_ready),
      .rx_flush_i       ('0),
      .rx_lost_i        ('0),
      .hdr_valid_o      (hdr_valid),
      .hdr_o            (hdr),
      .dec_valid_i      (dec_valid),
      .dec_i            (dec),
      .learn_valid_o    (),
      .learn_o          (),
      .enq_valid_o      (enq_valid),
      .enq_o            (enq),
      .rd_slot_o        (),
      .rd_req_valid_i   (1'b0),
      .rd_req_cell_i    ('0),
      .rd_req_lane_i    ('0),
      .rd_word_valid_o  (),
      .rd_word_o        (),
      .rd_word_lane_o   (),
      .rd_word_index_o  (),
      .rd_next_o        (),
      .rel_valid_i      (rel_valid),
      .rel_i            (rel),
      .sev_valid_o      (sev_valid),
      .sev_o            (sev),
      .tsev_valid_o     (),
      .tsev_o           (),
      .port_use_o       (),
      .tbl_req_i        ('0),
      .tbl_rsp_o        (),
      .reg_req_i        (reg_req),
      .reg_rsp_o        (reg_rsp),
      .frer_reg_req_i   ('0),
      .frer_reg_rsp_o   (),
      .psfp_reg_req_i   ('0),
      .psfp_reg_rsp_o   (),
      .sched_o          (),
      .init_done_o      (init_done),
      .irq_frer_latent_o(),
      .irq_psfp_o       ()
  );

  // FRAMES
  typedef struct {
    int           lane;
    int           port;
    int           order;        // position in its lane
    class_t       tclass;
    port_mask_t   dest;
    cell_t        head;
    bit           hdr_seen;
    longint       first_copy;   // cycle of the first enqueued copy, 0 if none
    port_mask_t   copies_seen;
    bit           sev_seen;
    drop_reason_e reason;
    int           copies;
    int           refused;
    int           dropped;
  } frame_t;

  frame_t frames[int];
  int lane_frames[N_LANES][$];  // frame ids in lane order
  int next_id = 1;
  int head_owner[int];
  int by_stream[int][$];
  int errors = 0;
  bit traffic_on = 1'b0;

  task automatic fail(string text);
    errors++;
    $error("%s: %s", NAME, text);
  endtask

  // LANE DRIVERS
  int lane_id[N_LANES][$];
  int lane_index[N_LANES][$];
  longint lane_next[N_LANES];

  function automatic lane_word_t word_of(int id, int index);
    lane_word_t w;
    w = '0;
    w.sof = index == 0;
    w.eof = index == 3;
    for (int b = 0; b < 16; b++) w.data[8*b+:8] = 8'(id * 7 + 16 * index + b);
    if (index == 0) begin
      w.data[48+:32] = 32'(id);
      w.side = 64'(id);
    end
    if (w.eof) begin
      w.last_bytes = 4'(FRAME_BYTES - 48 - 1);
      w.side = 64'({1'b0, len_t'(FRAME_BYTES)});
    end
    return w;
  endfunction

  task automatic new_frame(int lane);
    frame_t f;
    f.head = '0;
    f.hdr_seen = 1'b0;
    f.first_copy = 0;
    f.copies_seen = '0;
    f.sev_seen = 1'b0;
    f.copies = 0;
    f.refused = 0;
    f.dropped = 0;
    f.lane = lane;
    f.port = lane / 2;
    f.order = lane_frames[lane].size();
    f.tclass = ($urandom_range(0, 99) < 75) ? class_t'(TEST_CLASS) : class_t'(MARK_CLASS);
    f.dest = (f.tclass == class_t'(TEST_CLASS)) ?
        (port_mask_t'(1) << KEEP_PORT) | (port_mask_t'(1) << HOLD_PORT) :
        (port_mask_t'(1) << KEEP_PORT) | (port_mask_t'(1) << MARK_PORT);
    f.reason = DROP_NONE;
    frames[next_id] = f;
    lane_frames[lane].push_back(next_id);
    for (int w = 0; w < 4; w++) begin
      lane_id[lane].push_back(next_id);
      lane_index[lane].push_back(w);
    end
    next_id++;
  endtask

  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      lane_valid[l] = lane_id[l].size() != 0;
      lane_word[l]  = lane_valid[l] ? word_of(lane_id[l][0], lane_index[l][0]) : '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < N_LANES; l++) begin
        if (lane_valid[l] && lane_ready[l]) begin
          void'(lane_id[l].pop_front());
          void'(lane_index[l].pop_front());
        end
      end
      foreach (LANES[i]) begin
        if (traffic_on && lane_id[LANES[i]].size() == 0 && cycle >= lane_next[LANES[i]]) begin
          new_frame(LANES[i]);
          lane_next[LANES[i]] = cycle + FRAME_GAP + $urandom_range(0, 8);
        end
      end
    end
  end

  // FORWARDING STAND-IN
  // Decisions are held for a while and then let go, so that frames wait
  // complete in their lanes and commit in bursts.
  typedef struct {
    longint    due;
    decision_t dec;
  } pending_dec_t;
  pending_dec_t dec_queue[$];
  longint hold_end = 0;
  longint hold_start = 0;

  always @(posedge clk) begin
    if (rst_n && hdr_valid) begin
      int id;
      decision_t d;
      id = int'(hdr.header[48+:32]);
      if (!frames.exists(id) || frames[id].hdr_seen) begin
        fail($sformatf("unexpected header for frame %0d", id));
      end else begin
        frames[id].hdr_seen = 1'b1;
        frames[id].head = hdr.head;
        head_owner[int'(hdr.head)] = id;
        by_stream[frames[id].port*1024+int'(stream_t'(id))].push_back(id);
        d = '0;
        d.head = hdr.head;
        d.port = hdr.port;
        d.preempt = hdr.preempt;
        d.dest = frames[id].dest;
        d.tclass = frames[id].tclass;
        d.pcp = 3'(frames[id].tclass);
        d.stream_valid = 1'b1;
        d.stream = stream_t'(id);
        d.vid = vid_t'(1);
        d.drop = DROP_NONE;
        dec_queue.push_back('{due: cycle + FWD_DELAY, dec: d});
      end
    end
    if (rst_n && cycle >= hold_end) begin
      hold_start = cycle + $urandom_range(10, 80);
      hold_end   = hold_start + $urandom_range(20, 160);
    end
  end

  always_comb begin
    dec_valid = rst_n && dec_queue.size() != 0 && dec_queue[0].due <= cycle &&
        !(cycle >= hold_start && cycle < hold_end);
    dec = dec_valid ? dec_queue[0].dec : '0;
  end

  always @(posedge clk) if (rst_n && dec_valid) void'(dec_queue.pop_front());

  // COPIES AND RELEASES
  // Releases go at most one every four cycles, the rate of the read slots.
  release_t rel_queue[$];
  release_t held[$];  // copies at HOLD_PORT
  bit release_all = 1'b0;
  longint last_first_copy = -2;

  always_comb begin
    rel_valid = rst_n && rel_queue.size() != 0 && cycle % 4 == 0;
    rel = rel_valid ? rel_queue[0] : '0;
  end

  always @(posedge clk) begin
    if (rst_n && rel_valid) void'(rel_queue.pop_front());
    if (rst_n && enq_valid) begin
      int id;
      int p;
      p = int'(enq.port);
      if (!head_owner.exists(int'(enq.copy.head))) begin
        fail("copy of an unknown frame");
      end else begin
        id = head_owner[int'(enq.copy.head)];
        if (!frames[id].dest[p] || frames[id].copies_seen[p])
          fail($sformatf("frame %0d copy to port %0d", id, p));
        if (enq.tclass != frames[id].tclass) fail($sformatf("frame %0d copy class", id));
        if (frames[id].copies_seen == '0) begin
          if (cycle < last_first_copy + 2)
            fail($sformatf(
                 "frame %0d copied %0d cycles after the frame before", id, cycle - last_first_copy
                 ));
          frames[id].first_copy = cycle;
          last_first_copy = cycle;
        end
        frames[id].copies_seen[p] = 1'b1;
        if (p == HOLD_PORT)
          held.push_back('{head: enq.copy.head, port: enq.port, tclass: enq.tclass});
        else rel_queue.push_back('{head: enq.copy.head, port: enq.port, tclass: enq.tclass});
      end
    end
    if (rst_n && (held.size() > HOLD_HIGH || (release_all && held.size() != 0))) begin
      while (held.size() > (release_all ? 0 : HOLD_LOW)) rel_queue.push_back(held.pop_front());
    end
  end

  // INGRESS EVENTS
  int congestion_frames[N_LINE_PORTS+1];
  int refused_copies[N_LINE_PORTS+1];

  always @(posedge clk) begin
    if (rst_n && sev_valid) begin
      int key;
      int id;
      key = int'(sev.port) * 1024 + int'(sev.stream);
      if (!sev.stream_valid || !by_stream.exists(key) || by_stream[key].size() == 0) begin
        fail("ingress event of an unknown frame");
      end else begin
        id = by_stream[key].pop_front();
        frames[id].sev_seen = 1'b1;
        frames[id].reason = sev.reason;
        frames[id].copies = int'(sev.copies);
        frames[id].refused = int'(sev.refused);
        frames[id].dropped = int'(sev.dropped);
        if (sev.reason == DROP_CONGESTION) congestion_frames[sev.port]++;
        refused_copies[sev.port] += int'(sev.refused);
      end
    end
  end

  // REGISTER WRITES
  // Each write is logged with the cycle of its answer, the cycle in which
  // ready is seen.
  typedef struct {
    longint answer;
    int     reg_index;
    bit     open;
  } write_t;
  write_t writes[$];
  bit initial_open[N_REGS];

  task automatic reg_access(input bit write, input int addr, input int wdata,
                            output logic [31:0] rdata, output bit error, output longint answer);
    reg_req <= '{valid: 1'b1, write: write, addr: 16'(addr), wdata: wdata, wstrb: 4'hF};
    do @(posedge clk); while (!reg_rsp.ready);
    answer = cycle;
    rdata  = reg_rsp.rdata;
    error  = reg_rsp.error;
    reg_req <= '0;
  endtask

  task automatic reg_write(int addr, int wdata, output longint answer);
    logic [31:0] rdata;
    bit error;
    reg_access(1'b1, addr, wdata, rdata, error, answer);
    @(posedge clk);
    if (error) fail($sformatf("register write 0x%03x refused", addr));
  endtask

  task automatic reg_read(int addr, output logic [31:0] rdata);
    bit error;
    longint answer;
    reg_access(1'b0, addr, 0, rdata, error, answer);
    @(posedge clk);
    if (error) fail($sformatf("register read 0x%03x refused", addr));
  endtask

  task automatic expect_reg(int addr, int value, string what);
    logic [31:0] rdata;
    reg_read(addr, rdata);
    if (rdata != 32'(value)) fail($sformatf("%s reads %0d, expected %0d", what, rdata, value));
  endtask

  function automatic int value_of(int reg_index, bit open);
    case (reg_index)
      R_ENTRY_LIMIT, R_CELL_LIMIT: return open ? OPEN_LIMIT : CLOSED;
      R_ENTRY_RESERVE: return open ? OPEN_RESERVE : CLOSED;
      default: return open ? (1 << TEST_CLASS) | (1 << MARK_CLASS) : (1 << MARK_CLASS);
    endcase
  endfunction

  function automatic int address_of(int reg_index);
    case (reg_index)
      R_ENTRY_LIMIT: return ADDR_ENTRY_LIMIT + 4 * TEST_CLASS;
      R_CELL_LIMIT: return ADDR_CELL_LIMIT + 4 * TEST_CLASS;
      R_ENTRY_RESERVE: return ADDR_ENTRY_RESERVE + 4 * TEST_CLASS;
      default: return ADDR_SCHED;
    endcase
  endfunction

  task automatic write_register(int reg_index, bit open);
    longint answer;
    reg_write(address_of(reg_index), value_of(reg_index, open), answer);
    writes.push_back('{answer: answer, reg_index: reg_index, open: open});
  endtask

  // PREDICTION
  // A write applies to frames admitted after the cycle of its answer.
  function automatic bit open_at(int reg_index, longint admission);
    bit open;
    open = initial_open[reg_index];
    foreach (writes[i]) begin
      if (writes[i].answer >= admission) break;
      if (writes[i].reg_index == reg_index) open = writes[i].open;
    end
    return open;
  endfunction

  // verdict: 0 both copies admitted, 1 HOLD_PORT copy refused, 2 dropped whole
  function automatic int verdict_of(bit open[N_REGS]);
    if (!open[R_SCHED]) return 2;
    if (!open[R_ENTRY_LIMIT] || !open[R_CELL_LIMIT] || !open[R_ENTRY_RESERVE]) return 1;
    return 0;
  endfunction

  function automatic int verdict_at(longint admission);
    bit open[N_REGS];
    for (int r = 0; r < N_REGS; r++) open[r] = open_at(r, admission);
    return verdict_of(open);
  endfunction

  function automatic int verdict_seen(int id);
    frame_t f;
    f = frames[id];
    if (f.reason == DROP_CONGESTION && f.copies == 0) return 2;
    if (f.copies_seen == f.dest) return 0;
    return 1;
  endfunction

  // The admission cycle is the cycle before the first copy. A frame dropped
  // whole shows no copy, so its admission lies between those of its lane
  // neighbours, two cycles or more from each.
  function automatic void admission_bounds(int id, output longint low, output longint high);
    int lane;
    int order;
    lane  = frames[id].lane;
    order = frames[id].order;
    low   = -1;
    high  = -1;
    for (int i = order - 1; i >= 0; i--) begin
      int other;
      other = lane_frames[lane][i];
      if (frames[other].first_copy != 0) begin
        low = frames[other].first_copy - 1 + 2 * (order - i);
        break;
      end
    end
    for (int i = order + 1; i < lane_frames[lane].size(); i++) begin
      int other;
      other = lane_frames[lane][i];
      if (frames[other].first_copy != 0) begin
        high = frames[other].first_copy - 1 - 2 * (i - order);
        break;
      end
    end
  endfunction

  int aligned[N_REGS][3];
  int exact_checks = 0;
  int bounded_checks = 0;
  int unbounded = 0;

  task automatic check_frames();
    foreach (frames[id]) begin
      frame_t f;
      int     seen;
      int     want;
      f = frames[id];
      if (!f.sev_seen) begin
        fail($sformatf("frame %0d has no ingress event", id));
        continue;
      end
      seen = verdict_seen(id);

      // event fields against the copies seen
      if (seen == 2 && (f.refused != 2 || f.dropped != 0))
        fail($sformatf(
             "frame %0d dropped with %0d refused and %0d dropped copies", id, f.refused, f.dropped
             ));
      if (seen != 2 && (f.reason != DROP_NONE || f.copies != 2 - seen || f.refused != seen))
        fail($sformatf(
             "frame %0d reason %0d, %0d copies, %0d refused, %0d copies seen",
             id,
             f.reason,
             f.copies,
             f.refused,
             $countones(
                 f.copies_seen
             )
             ));
      if (seen != 2 && !f.copies_seen[f.tclass==class_t'(TEST_CLASS)?KEEP_PORT : MARK_PORT])
        fail($sformatf("frame %0d lost a copy that no limit refuses", id));
      if (f.tclass == class_t'(MARK_CLASS)) begin
        if (seen != 0) fail($sformatf("marker frame %0d refused", id));
        continue;
      end

      if (f.first_copy != 0) begin
        longint admission;
        admission = f.first_copy - 1;
        want = verdict_at(admission);
        exact_checks++;
        if (seen != want)
          fail($sformatf(
               "frame %0d admitted in cycle %0d: verdict %0d, expected %0d (%s)",
               id,
               admission,
               seen,
               want,
               describe_writes(
                   admission
               )
               ));

        // writes answered next to this admission and deciding it
        foreach (writes[i]) begin
          longint offset;
          bit open[N_REGS];
          int with_old;
          int with_new;
          offset = admission - writes[i].answer;
          if (offset < -1 || offset > 1) continue;
          for (int r = 0; r < N_REGS; r++) open[r] = open_at(r, admission);
          open[writes[i].reg_index] = !writes[i].open;
          with_old = verdict_of(open);
          open[writes[i].reg_index] = writes[i].open;
          with_new = verdict_of(open);
          if (with_old == with_new) continue;
          aligned[writes[i].reg_index][offset == 1 ? ANSWER_BEFORE :
                                       offset == 0 ? ANSWER_SAME : ANSWER_AFTER]++;
        end
      end else begin
        longint low, high;
        admission_bounds(id, low, high);
        if (low < 0 || high < 0 || high < low) begin
          unbounded++;
          continue;
        end
        want = verdict_at(low);
        if (verdict_at(high) != want) continue;
        for (longint a = low; a <= high; a++) if (verdict_at(a) != want) want = -1;
        if (want < 0) continue;
        bounded_checks++;
        if (seen != want)
          fail($sformatf(
               "frame %0d admitted in cycles %0d to %0d: verdict %0d, expected %0d (%s)",
               id,
               low,
               high,
               seen,
               want,
               describe_writes(
                   low
               )
               ));
      end
    end
  endtask

  function automatic string describe_writes(longint admission);
    string text = "";
    foreach (writes[i]) begin
      if (writes[i].answer >= admission - 6 && writes[i].answer <= admission + 6)
        text = {
          text,
          $sformatf(
              "%s %s answered in cycle %0d ",
              REG_NAME[writes[i].reg_index],
              writes[i].open ? "open" : "closed",
              writes[i].answer
          )
        };
    end
    return text;
  endfunction

  // WATCHDOG
  initial begin
    #(2.778 * 400_000);
    $fatal(1, "%s: watchdog expired at cycle %0d", NAME, cycle);
  end

  // SEQUENCE
  initial begin
    logic [31:0] value, free, recv, held_cells;
    longint answer;
    int held_frames;
    reg_req = '0;
    foreach (lane_next[l]) lane_next[l] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    repeat (4) @(posedge clk);

    // ENTRIES FROM RESERVES ONLY
    reg_write(ADDR_ENTRY_POOL, 0, answer);
    reg_write(ADDR_CELL_RESERVE + 4 * TEST_CLASS, 0, answer);
    reg_write(ADDR_CELL_RESERVE + 4 * MARK_CLASS, 0, answer);
    reg_write(ADDR_ENTRY_RESERVE + 4 * MARK_CLASS, MARK_RESERVE, answer);
    reg_write(ADDR_ENTRY_LIMIT + 4 * MARK_CLASS, OPEN_LIMIT, answer);
    reg_write(ADDR_CELL_LIMIT + 4 * MARK_CLASS, OPEN_LIMIT, answer);
    for (int r = 0; r < N_REGS; r++) begin
      reg_write(address_of(r), value_of(r, 1'b1), answer);
      initial_open[r] = 1'b1;
    end
    traffic_on = 1'b1;
    wait (held.size() >= HOLD_LOW);
    repeat (200) @(posedge clk);

    // WRITES AGAINST THE TRAFFIC
    for (int r = 0; r < N_REGS; r++) begin
      automatic bit open = 1'b1;
      for (int w = 0; w < WRITES_PER_REGISTER; w++) begin
        repeat ($urandom_range(0, 40)) @(posedge clk);
        open = !open;
        write_register(r, open);
      end
      if (!open) write_register(r, 1'b1);
      repeat (100) @(posedge clk);
    end

    // DRAIN
    traffic_on = 1'b0;
    wait (lane_id[LANES[0]].size() == 0 && lane_id[LANES[1]].size() == 0);
    repeat (2000) @(posedge clk);
    wait (rel_queue.size() == 0);
    repeat (200) @(posedge clk);
    held_frames = held.size();
    reg_read(ADDR_FREE, free);
    reg_read(ADDR_RECV, recv);
    reg_read(ADDR_HELD, held_cells);
    $display("%s: %0d free, %0d in reception, %0d held with %0d copies at port %0d", NAME, free,
             recv, held_cells, held_frames, HOLD_PORT);
    if (free + recv + held_cells != N_CELLS)
      fail($sformatf("free, reception and held cells add up to %0d", free + recv + held_cells));
    if (int'(held_cells) != held_frames || recv != 0)
      fail($sformatf("%0d cells held for %0d frames with a held copy", held_cells, held_frames));
    expect_reg(ADDR_QUEUE_USE + 4 * (8 * HOLD_PORT + TEST_CLASS), (held_frames << 16) | held_frames,
               "queue use at the held port");
    release_all = 1'b1;
    @(posedge clk);
    wait (rel_queue.size() == 0 && held.size() == 0);
    repeat (200) @(posedge clk);

    // COUNTS
    expect_reg(ADDR_FREE, N_CELLS, "free cells");
    expect_reg(ADDR_RECV, 0, "cells in reception");
    expect_reg(ADDR_HELD, 0, "cells held");
    expect_reg(ADDR_CELL_POOL_USED, 0, "cell pool use");
    expect_reg(ADDR_ENTRY_POOL_USED, 0, "entry pool use");
    expect_reg(ADDR_TRUNCATIONS, 0, "truncations");
    reg_read(ADDR_STATUS, value);
    if (value[2:0] != 3'b011) fail($sformatf("status 0x%0x", value));
    for (int p = 0; p <= N_LINE_PORTS; p++) begin
      for (int c = 0; c < 8; c++) begin
        expect_reg(ADDR_QUEUE_USE + 4 * (8 * p + c), 0, $sformatf("queue use %0d/%0d", p, c));
        expect_reg(ADDR_RESERVE_USE + 4 * (8 * p + c), 0, $sformatf("reserve use %0d/%0d", p, c));
      end
      expect_reg(ADDR_DROPS + 'h20 * p + 16, congestion_frames[p], $sformatf(
                 "port %0d congestion drops", p));
      expect_reg(ADDR_DROPS + 'h20 * p + 20, refused_copies[p], $sformatf(
                 "port %0d refused copies", p));
    end

    // VERDICTS
    check_frames();
    $display("%s: %0d frames, %0d writes, %0d exact and %0d bounded verdict checks, %0d unbounded",
             NAME, next_id - 1, writes.size(), exact_checks, bounded_checks, unbounded);
    for (int a = 0; a < 3; a++) begin
      automatic int total = 0;
      for (int r = 0; r < N_REGS; r++) total += aligned[r][a];
      $display("%s: answer %s the admission: %0d %s %0d %s %0d %s %0d %s", NAME, ALIGN_NAME[a],
               aligned[0][a], REG_NAME[0], aligned[1][a], REG_NAME[1], aligned[2][a], REG_NAME[2],
               aligned[3][a], REG_NAME[3]);
      if (total < MIN_ALIGNED)
        fail($sformatf("%0d checks with the answer %s the admission", total, ALIGN_NAME[a]));
      for (int r = 0; r < N_REGS; r++) begin
        if (aligned[r][a] < MIN_ALIGNED_REGISTER)
          fail($sformatf(
               "%0d checks of %s with the answer %s the admission",
               aligned[r][a],
               REG_NAME[r],
               ALIGN_NAME[a]
               ));
      end
    end
    for (int p = 0; p <= N_LINE_PORTS; p++) begin
      if (congestion_frames[p] != 0 || refused_copies[p] != 0)
        $display(
            "%s: port %0d: %0d frames dropped, %0d copies refused",
            NAME,
            p,
            congestion_frames[p],
            refused_copies[p]
        );
    end
    if (errors == 0) $display("PASS %s", NAME);
    else $error("%s: %0d errors", NAME, errors);
    $finish;
  end

endmodule
