// Two of eight streams generated and split onto two paths, recovered by a listener model and by the switch.

if (1) begin : tb_top_frer
  localparam logic [19:0] FRER_BASE = 20'h0_8000;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] REG_FRER_TICK_CYCLES = 12'h004;
  localparam logic [11:0] REG_FRER_LATENT_PERIOD = 12'h008;
  localparam logic [11:0] REG_FRER_LATENT_RESET_PERIOD = 12'h00C;
  localparam logic [11:0] REG_FRER_LATENT_ERRORS = 12'h014;
  localparam logic [11:0] REG_FRER_LATENT_LAST = 12'h018;
  localparam logic [11:0] REG_FRER_DISCARD_DROPS = 12'h180;
  localparam int IRQ_FRER_LATENT_BIT = 11;
  localparam int TABLE_FRER_STREAM = 8'h10;
  localparam int TABLE_FRER_SEQ = 8'h11;
  localparam int TABLE_FRER_IND = 8'h12;
  localparam int COUNTER_VIEW = 16'h8000;
  localparam int DROP_FRER = 6;

  // Recovery counters in the order of the counter view
  localparam int CNT_ROGUE = 1;
  localparam int CNT_PASSED = 2;
  localparam int CNT_DISCARDED = 3;
  localparam int CNT_TAGLESS = 5;

  // Ports
  localparam int PATH_A = 0;
  localparam int PATH_B = 1;
  localparam int RETURN_A = 2;
  localparam int RETURN_B = 3;
  localparam int LISTENER = 5;
  localparam int N_REPLICATED = 2;
  localparam int N_STREAMS = 8;
  localparam int TALKER[N_REPLICATED] = '{4, 8};
  localparam int HISTORY = 16;
  localparam int LATENT_DIFFERENCE = 4;

  // Timing of the run after configuration, in ns
  localparam longint PERIOD_NS = 4000;
  localparam longint CUT_FROM_NS = 200_000;
  localparam longint CUT_TO_NS = 400_000;
  localparam longint RUN_NS = 700_000;
  localparam longint TICK_NS = 20_000;
  localparam int LATENT_PERIOD = 3;
  localparam int LATENT_RESET_PERIOD = 7;

  longint start_ns;

  function automatic longint now_ns();
    return longint'($realtime) - start_ns;
  endfunction

  function automatic logic [47:0] path_station(int k);
    return u_h.station(PATH_A, 16 + k);
  endfunction

  function automatic logic [47:0] listener_station(int k);
    return u_h.station(LISTENER, 16 + k);
  endfunction

  // TALKER SIDE
  tb_frame sent[int unsigned];  // every frame sent, by id
  int sent_stream[int unsigned];
  int sent_seq[int unsigned];  // generated sequence number of a replicated frame
  int sent_count[N_STREAMS];
  int plain_port[N_STREAMS];  // egress port of a stream that is not replicated

  task automatic replicated_talker(int k);
    int index = 0;
    while (now_ns() < RUN_NS) begin
      tb_frame frame = make_frame(path_station(k), u_h.station(TALKER[k], 1),
                                  int'($urandom_range(150, 64)), u_h.new_id());
      sent[frame.id] = frame;
      sent_stream[frame.id] = k;
      sent_seq[frame.id] = index % 65536;
      sent_count[k]++;
      index++;
      u_h.send(TALKER[k], frame);
      #((PERIOD_NS - 500 + $urandom_range(1000)) * 1ns);
    end
  endtask

  // Streams 2 to 7, from ports 6 to 9, are forwarded without replication
  task automatic plain_talker(int handle);
    int source = 6 + handle % 4;
    int target = 6 + (handle + 1) % 4;
    plain_port[handle] = target;
    while (now_ns() < RUN_NS) begin
      tb_frame frame = make_frame(u_h.station(target, 16 + handle), u_h.station(source, 1),
                                  int'($urandom_range(600, 60)), u_h.new_id());
      sent[frame.id] = frame;
      sent_stream[frame.id] = handle;
      sent_count[handle]++;
      u_h.send(source, frame);
      #((2 * PERIOD_NS + $urandom_range(2000)) * 1ns);
    end
  endtask

  // LISTENER MODEL
  // Vector recovery of IEEE 802.1CB 7.4.3.4 on the copies of both paths
  class vector_recovery;
    bit take_any = 1'b1;
    int recov_seq;
    bit history[HISTORY];
    int passed;
    int discarded;
    int rogue;

    function bit accept(int number);
      int delta;
      if (take_any) begin
        take_any = 1'b0;
        recov_seq = number;
        foreach (history[i]) history[i] = 1'b0;
        history[0] = 1'b1;
        passed++;
        return 1'b1;
      end
      delta = int'(16'(number - recov_seq));
      if (delta >= 32768) delta -= 65536;
      if (delta >= HISTORY || delta <= -HISTORY) begin
        rogue++;
        return 1'b0;
      end
      if (delta <= 0) begin
        if (history[-delta]) begin
          discarded++;
          return 1'b0;
        end
        history[-delta] = 1'b1;
        passed++;
        return 1'b1;
      end
      for (int i = HISTORY - 1; i >= 0; i--) history[i] = i >= delta ? history[i-delta] : 1'b0;
      history[0] = 1'b1;
      recov_seq = number;
      passed++;
      return 1'b1;
    endfunction
  endclass

  vector_recovery model_recovery[N_REPLICATED];
  int model_delivered[N_REPLICATED][int];  // per stream and sequence number
  int switch_delivered[int unsigned];  // by frame id, at the listener port
  int copies_returned[N_REPLICATED];  // copies sent back into the switch
  int copies_by_path[N_REPLICATED][2];
  int plain_delivered[int unsigned];
  bit cut;
  int cut_copies;

  function automatic void check(bit ok, string text);
    if (!ok) u_h.fail(text);
  endfunction

  // Copies from the two paths: checked, recovered by the model and sent
  // back into the switch unless the path is cut
  task automatic path_copy(tb_frame frame);
    longint id = frame.trailer_id();
    int k;
    int number;
    logic [47:0] station;
    tb_frame back;
    if (id < 0 || !sent_stream.exists(int'(id)) || sent_stream[int'(id)] >= N_REPLICATED) begin
      u_h.fail($sformatf("port %0d: unexpected frame %s", frame.port, frame.describe()));
      return;
    end
    k = sent_stream[int'(id)];
    if (frame.field16(12) != 16'hF1C1) begin
      u_h.fail($sformatf("port %0d: copy of frame %0d without an R-tag", frame.port, id));
      return;
    end
    number = int'(frame.field16(16));
    check(number == sent_seq[int'(id)], $sformatf(
          "port %0d: frame %0d carries sequence number %0d, expected %0d", frame.port, id, number,
          sent_seq[int'(id)]));
    check(frame.field16(14) == 16'h0000, $sformatf("port %0d: frame %0d R-tag reserved bits %04h",
                                                   frame.port, id, frame.field16(14)));
    check(frame.data.size() == sent[int'(id)].data.size() + 6 &&
              frame.field16(18) == sent[int'(id)].field16(12),
          $sformatf("port %0d: frame %0d R-tag edit wrong", frame.port, id));
    if (cut && k == 0 && frame.port == PATH_B) begin
      cut_copies++;
      return;
    end
    if (model_recovery[k].accept(number))
      model_delivered[k][number] = model_delivered[k].exists(number) ? model_delivered[k][number] + 1 : 1;
    back = new(int'(id));
    back.data = frame.data;
    station = listener_station(k);
    for (int i = 0; i < 6; i++) back.data[i] = station[47-8*i-:8];
    copies_returned[k]++;
    copies_by_path[k][frame.port == PATH_B]++;
    u_h.send(frame.port == PATH_A ? RETURN_A : RETURN_B, back);
  endtask

  // One copy of every frame reaches the listener, without its R-tag
  function automatic void listener_copy(tb_frame frame);
    longint id = frame.trailer_id();
    logic [47:0] station;
    tb_frame want;
    if (id < 0 || !sent_stream.exists(int'(id)) || sent_stream[int'(id)] >= N_REPLICATED) begin
      u_h.fail($sformatf("listener: unexpected frame %s", frame.describe()));
      return;
    end
    want = sent[int'(id)].clone();
    station = listener_station(sent_stream[int'(id)]);
    for (int i = 0; i < 6; i++) want.data[i] = station[47-8*i-:8];
    check(want.same_bytes(frame), $sformatf("listener: frame %0d differs (%s)", id, want.diff(frame)));
    switch_delivered[int'(id)] = switch_delivered.exists(int'(id)) ? switch_delivered[int'(id)] + 1 : 1;
    check(switch_delivered[int'(id)] == 1, $sformatf("listener: frame %0d delivered twice", id));
  endfunction

  function automatic void plain_copy(tb_frame frame);
    longint id = frame.trailer_id();
    if (id < 0 || !sent_stream.exists(int'(id)) || sent_stream[int'(id)] < N_REPLICATED ||
        plain_port[sent_stream[int'(id)]] != frame.port) begin
      u_h.fail($sformatf("port %0d: unexpected frame %s", frame.port, frame.describe()));
      return;
    end
    check(sent[int'(id)].same_bytes(frame), $sformatf("port %0d: frame %0d differs", frame.port, id));
    plain_delivered[int'(id)] = plain_delivered.exists(int'(id)) ? plain_delivered[int'(id)] + 1 : 1;
    check(plain_delivered[int'(id)] == 1, $sformatf("port %0d: frame %0d twice", frame.port, id));
  endfunction

  task automatic sort_egress();
    tb_frame frame;
    forever begin
      u_h.egress_tap.get(frame);
      if (frame.fcs_error || frame.framing_error) begin
        u_h.fail($sformatf("port %0d: bad frame %s", frame.port, frame.describe()));
        continue;
      end
      case (frame.port)
        PATH_A, PATH_B: path_copy(frame);
        LISTENER: listener_copy(frame);
        default: plain_copy(frame);
      endcase
    end
  endtask

  // LATENT ERRORS
  typedef struct {
    longint at_ns;
    logic [31:0] last;
    logic [31:0] count;
  } latent_t;
  latent_t latent_seen[$];

  task automatic watch_latent();
    forever begin
      latent_t seen;
      @(posedge u_h.irq);
      seen.at_ns = now_ns();
      u_h.reg_read(FRER_BASE + REG_FRER_LATENT_LAST, seen.last);
      u_h.reg_read(FRER_BASE + REG_FRER_LATENT_ERRORS, seen.count);
      u_h.reg_write(GLOBAL_BASE + REG_IRQ_STATUS, 32'(1 << IRQ_FRER_LATENT_BIT));
      latent_seen.push_back(seen);
      $display("latent error at %0d ns: LATENT_LAST %08h, LATENT_ERRORS %0d", seen.at_ns,
               seen.last, seen.count);
    end
  endtask

  // PROGRAMMING
  task automatic frer_stream(int handle, logic [10:0] talkers, bit generate_on, bit sequence_on,
                             logic [10:0] split, logic [10:0] recovery, logic [10:0] insert,
                             logic [10:0] strip, int compound, bit individual_on = 1'b0,
                             int individual_port = 0);
    entry_t data = '0;
    int index;
    data[10:0] = talkers;
    data[16] = generate_on;
    data[17] = sequence_on;
    data[18] = individual_on;
    data[32+:11] = split;
    data[48+:11] = recovery;
    data[64+:11] = insert;
    data[80+:11] = strip;
    data[96+:10] = 10'(compound);
    data[112+:4] = 4'(individual_port);
    data[128] = 1'b1;  // generation reset
    u_h.table_expect_ok(TABLE_FRER_STREAM, OP_WRITE, handle, data, index);
  endtask

  task automatic frer_recovery(int table_id, int record, bit latent, int timeout_ticks = 0);
    entry_t data = '0;
    int index;
    data[13:8] = 6'(HISTORY);
    data[43:32] = 12'(timeout_ticks);
    data[17] = latent;
    data[23:20] = 4'd2;
    data[63:48] = 16'(LATENT_DIFFERENCE);
    data[207:192] = 16'(LATENT_PERIOD);
    data[223:208] = 16'(LATENT_RESET_PERIOD);
    u_h.table_expect_ok(table_id, OP_WRITE, record, data, index);
    u_h.table_expect_ok(table_id, OP_WRITE, COUNTER_VIEW | record, '0, index);
  endtask

  task automatic read_counters(int compound, output logic [31:0] counters[8],
                               input int table_id = TABLE_FRER_SEQ);
    int status;
    int index;
    entry_t result;
    u_h.table_command(table_id, OP_READ, COUNTER_VIEW | compound, '0, status, index, result);
    check(status == STATUS_OK, $sformatf("counters of record %0d: status %0d", compound, status));
    for (int i = 0; i < 8; i++) counters[i] = result[32*i+:32];
  endtask

  task automatic check_record(int handle, longint received, longint sent_copies,
                             longint frer_drops);
    stats_record_t record;
    longint drops = 0;
    u_h.read_record(handle, record);
    for (int r = 1; r < NUM_REASONS; r++) drops += record.dropped[r];
    check(record.received == received && record.transmitted == sent_copies &&
              record.dropped[DROP_FRER] == frer_drops && drops == frer_drops,
          $sformatf("stream %0d statistics: %0d received, %0d sent, %0d FRER drops, %0d drops in all; expected %0d, %0d, %0d",
                    handle, record.received, record.transmitted, record.dropped[DROP_FRER], drops,
                    received, sent_copies, frer_drops));
  endtask

  // TEST
  initial if (test_is("tb_top_frer")) begin
    int status;
    u_h.open_captures("tb_top_frer");
    u_h.watchdog_cycles = 1_000_000;
    u_h.check_egress = 1'b0;
    u_h.check_sent = 1'b0;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    u_h.egress_tap = new();
    for (int k = 0; k < N_REPLICATED; k++) begin
      model_recovery[k] = new();
      u_h.fdb_static(1, path_station(k), mask_t'(1) << PATH_A);
      u_h.fdb_static(1, listener_station(k), mask_t'(1) << LISTENER);
      u_h.stream_add(k, path_station(k), 1, 1'b0, status);
      check(status == STATUS_OK, $sformatf("stream %0d not added", k));
      u_h.stream_add(8 + k, listener_station(k), 1, 1'b0, status);
      check(status == STATUS_OK, $sformatf("stream %0d not added", 8 + k));
      frer_stream(k, 11'(1 << TALKER[k]), 1'b1, 1'b0, 11'b11 << PATH_A, '0, 11'b11 << PATH_A, '0, 0);
      u_h.model.set_generation(k, mask_t'(1) << TALKER[k], mask_t'(2'b11) << PATH_A);
      frer_stream(8 + k, '0, 1'b0, 1'b1, '0, 11'(1 << LISTENER), '0, 11'(1 << LISTENER), k, 1'b1,
                  RETURN_B);
      frer_recovery(TABLE_FRER_SEQ, k, 1'b1);
      // The reset timeout lets the record of a cut path take the numbers
      // again after the restore, which are beyond its history by then
      frer_recovery(TABLE_FRER_IND, 2 * (8 + k), 1'b0, 2);
      frer_recovery(TABLE_FRER_IND, 2 * (8 + k) + 1, 1'b0, 2);
    end
    for (int handle = N_REPLICATED; handle < N_STREAMS; handle++) begin
      u_h.fdb_static(1, u_h.station(6 + (handle + 1) % 4, 16 + handle),
                     mask_t'(1) << (6 + (handle + 1) % 4));
      u_h.stream_add(handle, u_h.station(6 + (handle + 1) % 4, 16 + handle), 1, 1'b0, status);
    end
    u_h.reg_write(FRER_BASE + REG_FRER_TICK_CYCLES, 32'(TICK_NS * 360 / 1000));
    u_h.reg_write(GLOBAL_BASE + REG_IRQ_STATUS, 32'(1 << IRQ_FRER_LATENT_BIT));
    u_h.reg_write(GLOBAL_BASE + REG_IRQ_ENABLE, 32'(1 << IRQ_FRER_LATENT_BIT));
    start_ns = longint'($realtime);

    fork
      sort_egress();
      watch_latent();
    join_none
    fork
      replicated_talker(0);
      replicated_talker(1);
      for (int handle = N_REPLICATED; handle < N_STREAMS; handle++) begin
        automatic int h = handle;
        fork
          plain_talker(h);
        join_none
      end
      begin
        #(CUT_FROM_NS * 1ns);
        cut = 1'b1;
        $display("path B of stream 0 cut at %0d ns", now_ns());
        #((CUT_TO_NS - CUT_FROM_NS) * 1ns);
        cut = 1'b0;
        $display("path B of stream 0 restored at %0d ns", now_ns());
      end
    join
    #10us;
    u_h.wait_drained();
    check_end();
  end

  task automatic check_end();
    logic [31:0] counters[8];
    logic [31:0] value;
    longint discards = 0;
    longint clean_after_ns = CUT_TO_NS + LATENT_PERIOD * TICK_NS * (LATENT_RESET_PERIOD / LATENT_PERIOD + 2);
    int during_cut = 0;

    // Every sequence number delivered once, by the model and by the switch
    for (int k = 0; k < N_REPLICATED; k++) begin
      int delivered = 0;
      for (int n = 0; n < sent_count[k]; n++) begin
        if (!model_delivered[k].exists(n)) u_h.fail($sformatf("model listener: stream %0d number %0d never delivered", k, n));
        else if (model_delivered[k][n] != 1) u_h.fail($sformatf("model listener: stream %0d number %0d delivered %0d times", k, n, model_delivered[k][n]));
      end
      foreach (sent_stream[id]) if (sent_stream[id] == k) begin
        if (!switch_delivered.exists(id)) u_h.fail($sformatf("listener: stream %0d frame %0d (number %0d) never delivered", k, id, sent_seq[id]));
        else delivered++;
      end
      read_counters(k, counters);
      $display("stream %0d: %0d sent, %0d copies returned, %0d delivered; PASSED %0d DISCARDED %0d ROGUE %0d TAGLESS %0d",
               k, sent_count[k], copies_returned[k], delivered, counters[CNT_PASSED],
               counters[CNT_DISCARDED], counters[CNT_ROGUE], counters[CNT_TAGLESS]);
      check(counters[CNT_PASSED] == 32'(delivered), $sformatf("record %0d: PASSED %0d, %0d delivered", k, counters[CNT_PASSED], delivered));
      check(counters[CNT_DISCARDED] == 32'(copies_returned[k] - delivered), $sformatf(
            "record %0d: DISCARDED %0d, expected %0d", k, counters[CNT_DISCARDED], copies_returned[k] - delivered));
      check(counters[CNT_ROGUE] == 0 && counters[CNT_TAGLESS] == 0, $sformatf("record %0d: rogue or tagless frames", k));
      discards += copies_returned[k] - delivered;
      u_h.model.hit_count("replication eliminated copy", copies_returned[k] - delivered);

      // Individual recovery per ingress port sees each number once per path
      for (int path = 0; path < 2; path++) begin
        read_counters(2 * (8 + k) + path, counters, TABLE_FRER_IND);
        check(counters[CNT_PASSED] == 32'(copies_by_path[k][path]) && counters[CNT_DISCARDED] == 0 &&
                  counters[CNT_ROGUE] == 0,
              $sformatf("individual record %0d: PASSED %0d DISCARDED %0d ROGUE %0d, expected %0d passed",
                        2 * (8 + k) + path, counters[CNT_PASSED], counters[CNT_DISCARDED],
                        counters[CNT_ROGUE], copies_by_path[k][path]));
      end
    end
    for (int handle = N_REPLICATED; handle < N_STREAMS; handle++)
      foreach (sent_stream[id])
        if (sent_stream[id] == handle && !plain_delivered.exists(id))
          u_h.fail($sformatf("stream %0d frame %0d never delivered", handle, id));

    // Statistics: frames in times copies equal frames out plus counted drops
    for (int k = 0; k < N_REPLICATED; k++) begin
      int delivered = 0;
      foreach (sent_stream[id]) if (sent_stream[id] == k && switch_delivered.exists(id)) delivered++;
      check_record(k, sent_count[k], 2 * sent_count[k], 0);
      check_record(8 + k, copies_returned[k], delivered, copies_returned[k] - delivered);
    end
    for (int handle = N_REPLICATED; handle < N_STREAMS; handle++)
      check_record(handle, sent_count[handle], sent_count[handle], 0);

    // Generation counted every frame of its talker
    for (int k = 0; k < N_REPLICATED; k++) begin
      int status;
      int index;
      entry_t result;
      u_h.table_command(TABLE_FRER_STREAM, OP_READ, k, '0, status, index, result);
      check(result[128+:16] == 16'(sent_count[k]), $sformatf("stream %0d: GenSeqNum %0d after %0d frames", k, result[128+:16], sent_count[k]));
    end

    // Duplicates removed at the listener port drop the whole frame
    u_h.reg_read(FRER_BASE + REG_FRER_DISCARD_DROPS + 12'(4 * RETURN_A), value);
    discards -= value;
    u_h.reg_read(FRER_BASE + REG_FRER_DISCARD_DROPS + 12'(4 * RETURN_B), value);
    discards -= value;
    check(discards == 0, $sformatf("DISCARD_DROPS of the return ports miss %0d frames", discards));

    // Latent errors only for the cut stream, and only from its cut on
    foreach (latent_seen[i]) begin
      latent_t seen = latent_seen[i];
      if (seen.last[31] != 1'b1 || seen.last[16] != 1'b0 || seen.last[15:0] != 16'd0)
        u_h.fail($sformatf("latent error at %0d ns names %08h, expected sequence record 0", seen.at_ns, seen.last));
      if (seen.at_ns < CUT_FROM_NS)
        u_h.fail($sformatf("latent error at %0d ns, before the cut", seen.at_ns));
      if (seen.at_ns > clean_after_ns)
        u_h.fail($sformatf("latent error at %0d ns, after the restored path has been through a latent reset", seen.at_ns));
      if (seen.at_ns >= CUT_FROM_NS && seen.at_ns <= CUT_TO_NS) during_cut++;
    end
    if (during_cut == 0) u_h.fail("no latent error while a path was cut");
    $display("%0d copies lost on the cut path, %0d latent errors while it was cut", cut_copies, during_cut);

    if (u_h.scoreboard.errors != 0) u_h.fail($sformatf("%0d timestamp errors", u_h.scoreboard.errors));
    if (u_h.u_axil.errors != 0) u_h.fail($sformatf("%0d register access errors", u_h.u_axil.errors));
    u_h.check_captures();
    foreach (u_h.model.covered[name]) $display("cover %s: %0d", name, u_h.model.covered[name]);
    if (u_h.check_errors == 0) $display("PASS tb_top_frer");
    else $display("FAIL tb_top_frer: %0d check errors", u_h.check_errors);
    $finish;
  endtask
end
