// Sequence recovery across a sequence number wrap while one of two paths is down.

if (1) begin : tb_top_frer_wrap
  localparam logic [19:0] FRER_BASE = 20'h0_8000;
  localparam logic [11:0] REG_FRER_DISCARD_DROPS = 12'h180;
  localparam int TABLE_FRER_STREAM = 8'h10;
  localparam int TABLE_FRER_SEQ = 8'h11;
  localparam int COUNTER_VIEW = 16'h8000;
  localparam int DROP_FRER = 6;
  localparam logic [15:0] RTAG_TYPE = 16'hF1C1;

  // Recovery counters in the order of the counter view
  localparam int N_COUNTERS = 8;
  localparam int CNT_OUT_OF_ORDER = 0;
  localparam int CNT_ROGUE = 1;
  localparam int CNT_PASSED = 2;
  localparam int CNT_DISCARDED = 3;
  localparam int CNT_LOST = 4;
  localparam int CNT_TAGLESS = 5;

  // Stream 0 uses the vector algorithm with its second path cut across the
  // wrap, stream 1 the match algorithm with its first path cut
  localparam int N_STREAMS = 2;
  localparam int HANDLE[N_STREAMS] = '{60, 61};
  localparam int PATH[N_STREAMS][2] = '{'{0, 1}, '{8, 9}};
  localparam int LISTENER[N_STREAMS] = '{4, 5};
  localparam bit MATCH[N_STREAMS] = '{1'b0, 1'b1};
  localparam int CUT_PATH[N_STREAMS] = '{1, 0};
  localparam int CUT_BEFORE[N_STREAMS] = '{12, 6};  // numbers cut ahead of the wrap
  localparam int CUT_AFTER[N_STREAMS] = '{14, 20};  // and from number 0 on
  localparam int HISTORY = 16;

  localparam int NUMBERS = 64;
  localparam int FIRST_NUMBER = 65536 - NUMBERS / 2;
  localparam int PERIOD_NS = 4000;
  localparam int SKEW_NS = 1500;  // second copy behind the first, so both keep their order

  // RECOVERY MODEL
  // One recovery function of IEEE 802.1CB 7.4.3 as the specification
  // states it, with its counters
  class tb_recovery;
    bit match;
    bit take_any = 1'b1;
    int recov_seq;
    logic [31:0] history;
    longint count[N_COUNTERS];

    function new(bit match);
      this.match = match;
    endfunction

    function bit accept(int number);
      int delta;
      if (take_any) begin
        take_any  = 1'b0;
        recov_seq = number;
        history   = 32'd1;
        count[CNT_PASSED]++;
        return 1'b1;
      end
      if (match) begin
        delta = (number - recov_seq) & 16'hFFFF;
        if (delta == 0) begin
          count[CNT_DISCARDED]++;
          return 1'b0;
        end
        if (delta != 1) count[CNT_OUT_OF_ORDER]++;
        recov_seq = number;
        count[CNT_PASSED]++;
        return 1'b1;
      end
      delta = (number - recov_seq) & 16'hFFFF;
      if (delta >= 32768) delta -= 65536;
      if (delta >= HISTORY || delta <= -HISTORY) begin
        count[CNT_ROGUE]++;
        return 1'b0;
      end
      if (delta <= 0) begin
        if (history[-delta]) begin
          count[CNT_DISCARDED]++;
          return 1'b0;
        end
        history[-delta] = 1'b1;
        count[CNT_OUT_OF_ORDER]++;
        count[CNT_PASSED]++;
        return 1'b1;
      end
      if (delta != 1) count[CNT_OUT_OF_ORDER]++;
      for (int b = HISTORY - delta; b < HISTORY; b++) if (b >= 0 && !history[b]) count[CNT_LOST]++;
      history = history << delta;
      for (int b = HISTORY; b < 32; b++) history[b] = 1'b0;
      history[0] = 1'b1;
      recov_seq = number;
      count[CNT_PASSED]++;
      return 1'b1;
    endfunction
  endclass

  tb_recovery recovery[N_STREAMS];
  int unsigned order[N_STREAMS][$];  // frame ids in the order they reach the switch
  int number_of[int unsigned];
  int delivered[N_STREAMS][int];  // by number, as the model passes them
  int discards_from[N_LINE];
  bit cut_now[N_STREAMS];
  int wrap_while_cut[N_STREAMS];

  initial if (test_is("tb_top_frer_wrap")) begin
    u_h.open_captures("tb_top_frer_wrap");
    u_h.watchdog_cycles = 1_500_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    for (int k = 0; k < N_STREAMS; k++) begin
      recovery[k] = new(MATCH[k]);
      configure(k);
    end

    fork
      for (int k = 0; k < N_STREAMS; k++) begin
        automatic int s = k;
        fork
          follow(s);
        join_none
      end
    join_none
    fork
      talker(0);
      talker(1);
    join
    u_h.wait_drained();

    for (int k = 0; k < N_STREAMS; k++) check_stream(k);
    u_h.finish_test(2 * NUMBERS);
  end

  function automatic logic [47:0] listener_station(int k);
    return u_h.station(LISTENER[k], 8'h60 + k);
  endfunction

  // Stream entry with sequence recovery for the listener's port, which
  // also strips the R-tag, and its sequence record
  task automatic configure(int k);
    int status;
    int index;
    entry_t data = '0;
    u_h.fdb_static(1, listener_station(k), mask_t'(1) << LISTENER[k]);
    u_h.stream_add(HANDLE[k], listener_station(k), 1, 1'b0, status);
    if (status != STATUS_OK) u_h.fail($sformatf("stream %0d refused (%0d)", HANDLE[k], status));
    data[17] = 1'b1;
    data[48+:11] = 11'(1 << LISTENER[k]);
    data[80+:11] = 11'(1 << LISTENER[k]);
    data[96+:10] = 10'(HANDLE[k]);
    u_h.table_expect_ok(TABLE_FRER_STREAM, OP_WRITE, HANDLE[k], data, index);
    data = '0;
    data[0] = MATCH[k];
    data[13:8] = 6'(HISTORY);
    u_h.table_expect_ok(TABLE_FRER_SEQ, OP_WRITE, HANDLE[k], data, index);
    u_h.table_expect_ok(TABLE_FRER_SEQ, OP_WRITE, COUNTER_VIEW | HANDLE[k], '0, index);
  endtask

  // A remote talker numbers each frame and sends one copy on each path,
  // in a random order. The cut path sends nothing around the wrap.
  task automatic talker(int k);
    for (int i = 0; i < NUMBERS; i++) begin
      int number = (FIRST_NUMBER + i) % 65536;
      int first = $urandom_range(1);
      int length = int'($urandom_range(200, 72));
      tb_frame base = make_frame(listener_station(k), u_h.station(PATH[k][0], 8'h30 + k), length,
                                 0);
      cut_now[k] = i >= NUMBERS / 2 - CUT_BEFORE[k] && i < NUMBERS / 2 + CUT_AFTER[k];
      for (int c = 0; c < 2; c++) begin
        int path = c == 0 ? first : 1 - first;
        if (cut_now[k] && path == CUT_PATH[k]) continue;
        send_copy(k, path, base, number);
        #(SKEW_NS * 1ns);
      end
      #((PERIOD_NS - 2 * SKEW_NS) * 1ns);
    end
    cut_now[k] = 1'b0;
  endtask

  task automatic send_copy(int k, int path, tb_frame base, int number);
    tb_frame frame = base.clone();
    byte unsigned rtag[6] = '{RTAG_TYPE[15:8], RTAG_TYPE[7:0], 8'h00, 8'h00, 8'(number >> 8),
                              8'(number)};
    for (int i = 5; i >= 0; i--) frame.data.insert(12, rtag[i]);
    repeat (6) void'(frame.data.pop_back());
    frame.stamp_trailer(u_h.new_id());
    number_of[frame.id] = number;
    order[k].push_back(frame.id);
    u_h.send(PATH[k][path], frame);
  endtask

  // Each copy is recovered by the model in the order it reaches the
  // switch. A passed copy leaves the listener's port without its R-tag,
  // and a discarded one is a whole-frame drop.
  task automatic follow(int k);
    forever begin
      int unsigned id;
      tb_decision decision;
      tb_frame copy;
      int number;
      while (order[k].size() == 0) u_h.wait_cycles(4);
      id = order[k].pop_front();
      while (!u_h.scoreboard.decisions.exists(id)) u_h.wait_cycles(1);
      decision = u_h.scoreboard.decisions[id];
      number = number_of[id];
      if (decision.stream != HANDLE[k] || decision.drop != DROP_NONE ||
          decision.dest != mask_t'(1) << LISTENER[k]) begin
        u_h.fail($sformatf("frame %0d: model decision stream %0d drop %0d", id, decision.stream,
                           decision.drop));
        continue;
      end
      if (!recovery[k].accept(number)) begin
        discards_from[decision.in_port]++;
        u_h.model.hit("replication eliminated copy");
        u_h.model.drop_decided(decision, DROP_FRER);
        foreach (u_h.scoreboard.expected[p]) u_h.scoreboard.expected[p].delete(id);
        continue;
      end
      delivered[k][number] = delivered[k].exists(number) ? delivered[k][number] + 1 : 1;
      if (number == 0 && cut_now[k]) begin
        wrap_while_cut[k]++;
        u_h.model.hit("replication wrap with path down");
      end
      copy = u_h.scoreboard.expected[LISTENER[k]][id];
      repeat (6) copy.data.delete(12);
      copy.pad();
    end
  endtask

  task automatic check_stream(int k);
    int status;
    int index;
    entry_t result;
    logic [31:0] value;
    int c = HANDLE[k];
    string names[N_COUNTERS] = '{"OUT_OF_ORDER", "ROGUE", "PASSED", "DISCARDED", "LOST",
                                 "TAGLESS", "RESETS", "LATENT_RESETS"};

    // Every number passed exactly once
    for (int i = 0; i < NUMBERS; i++) begin
      int number = (FIRST_NUMBER + i) % 65536;
      if (!delivered[k].exists(number) || delivered[k][number] != 1)
        u_h.fail($sformatf("stream %0d: number %0d passed %0d times by the model", k, number,
                           delivered[k].exists(number) ? delivered[k][number] : 0));
    end
    if (wrap_while_cut[k] == 0) u_h.fail($sformatf("stream %0d: no wrap while a path was cut", k));

    // Counters and state of the sequence record
    u_h.table_command(TABLE_FRER_SEQ, OP_READ, COUNTER_VIEW | c, '0, status, index, result);
    if (status != STATUS_OK) u_h.fail($sformatf("record %0d counters: status %0d", c, status));
    for (int i = 0; i < N_COUNTERS; i++)
      if (longint'(result[32*i+:32]) != recovery[k].count[i])
        u_h.fail($sformatf("record %0d %s: %0d, model %0d", c, names[i], result[32*i+:32],
                           recovery[k].count[i]));
    u_h.table_command(TABLE_FRER_SEQ, OP_READ, c, '0, status, index, result);
    if (!result[64] || int'(result[80+:16]) != recovery[k].recov_seq)
      u_h.fail($sformatf("record %0d: TakeAny clear %0d, RecovSeqNum %0d, model %0d", c,
                         result[64], result[80+:16], recovery[k].recov_seq));
    if (!MATCH[k] && result[96+:HISTORY] != recovery[k].history[HISTORY-1:0])
      u_h.fail($sformatf("record %0d: history %08h, model %08h", c, result[96+:32],
                         recovery[k].history));

    // Frames whose only copy recovery removed, per ingress port
    for (int path = 0; path < 2; path++) begin
      int port = PATH[k][path];
      u_h.reg_read(FRER_BASE + REG_FRER_DISCARD_DROPS + 12'(4 * port), value);
      if (value != 32'(discards_from[port]))
        u_h.fail($sformatf("DISCARD_DROPS[%0d] %0d, model %0d", port, value, discards_from[port]));
    end

    // Statistics, the invariant and latency against the model
    u_h.check_stream(c);
    $display("stream %0d (%s): %0d numbers from %0d, PASSED %0d DISCARDED %0d LOST %0d, %0d wraps with a path cut",
             c, MATCH[k] ? "match" : "vector", NUMBERS, FIRST_NUMBER,
             recovery[k].count[CNT_PASSED], recovery[k].count[CNT_DISCARDED],
             recovery[k].count[CNT_LOST], wrap_while_cut[k]);
  endtask
end
