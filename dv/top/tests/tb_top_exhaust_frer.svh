// Buffer exhaustion while replicated copies hold cells, with motion streams in class 7 reserves.

if (1) begin : tb_top_exhaust_frer
  localparam logic [19:0] FRER_BASE = 20'h0_8000;
  localparam int TABLE_FRER_STREAM = 'h10;
  localparam logic [11:0] REG_STORE_FREE_CELLS = 12'h004;
  localparam logic [11:0] REG_STORE_FREE_LOW = 12'h008;
  localparam logic [11:0] REG_STORE_RECV_CELLS = 12'h00C;
  localparam logic [11:0] REG_STORE_HELD_CELLS = 12'h010;
  localparam logic [11:0] REG_STORE_TRUNCATIONS = 12'h028;
  localparam logic [11:0] REG_STORE_CELL_LIMIT = 12'h060;  // per class
  localparam int CELL_POOL = 1000;
  localparam int CLASS0_CELL_LIMIT = 400;
  localparam int BULK_FROM[2] = '{6, 7};  // best effort into the second port of the first split

  // Each 10G talker floods full-size frames of its own replicated stream,
  // split onto two 1G ports with an R-tag
  localparam int N_REPLICATED = 2;
  localparam int REPLICATED_HANDLE[N_REPLICATED] = '{40, 41};
  localparam int REPLICATED_FROM[N_REPLICATED] = '{8, 9};
  localparam int SPLIT_FIRST[N_REPLICATED] = '{1, 3};  // split onto this port and the next
  localparam int REPLICATED_FRAMES = 150;
  localparam int MOTION_HANDLE[2] = '{50, 51};
  localparam int MOTION_FROM[2] = '{0, 5};
  localparam int MOTION_TO[2] = '{2, 3};
  localparam int MOTION_PERIOD_NS = 4000;
  localparam int MOTION_CYCLES = 80;

  int stream_of_id[int unsigned];
  int copies_seen[int unsigned];
  int sequence_of[int unsigned];
  int last_sequence[N_LINE];
  int seen_on_wire[int];
  int motion_ids[$];
  int rtag_errors;

  initial if (test_is("tb_top_exhaust_frer")) begin
    logic [31:0] free_before;
    u_h.open_captures("tb_top_exhaust_frer");
    u_h.watchdog_cycles = 8_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    u_h.reserve_class7(24, 32);
    u_h.reg_write(STORE_BASE + REG_STORE_CELL_POOL, 32'(CELL_POOL));
    u_h.reg_write(STORE_BASE + REG_STORE_CELL_LIMIT, 32'(CLASS0_CELL_LIMIT));
    configure();
    foreach (last_sequence[p]) last_sequence[p] = -1;
    u_h.reg_read(STORE_BASE + REG_STORE_FREE_CELLS, free_before);
    u_h.reg_write(STORE_BASE + REG_STORE_FREE_LOW, 32'd0);
    u_h.egress_tap = new();
    fork
      watch_egress();
    join_none

    fork
      flood(0);
      flood(1);
      bulk(0);
      bulk(1);
      motion(0);
      motion(1);
    join
    u_h.wait_drained(40_000);

    foreach (motion_ids[i])
    if (u_h.scoreboard.tolerant.exists(motion_ids[i]))
      u_h.fail($sformatf("motion frame %0d marked tolerant", motion_ids[i]));
    for (int m = 0; m < 2; m++)
      u_h.check_stream_invariant(MOTION_HANDLE[m], seen(MOTION_HANDLE[m]));
    for (int r = 0; r < N_REPLICATED; r++) check_replicated(REPLICATED_HANDLE[r]);
    check_buffer(free_before);
    if (rtag_errors != 0)
      u_h.fail($sformatf("%0d replicated copies with a wrong R-tag", rtag_errors));
    u_h.finish_test(2 * MOTION_CYCLES);
  end

  function automatic int seen(int handle);
    return seen_on_wire.exists(handle) ? seen_on_wire[handle] : 0;
  endfunction

  // Streams, forwarding and the replication entries
  task automatic configure();
    int status;
    for (int r = 0; r < N_REPLICATED; r++) begin
      logic [47:0] station = u_h.station(SPLIT_FIRST[r], 8'h50);
      entry_t data = '0;
      int index;
      mask_t split = (mask_t'(1) << SPLIT_FIRST[r]) | (mask_t'(1) << (SPLIT_FIRST[r] + 1));
      u_h.fdb_static(1, station, mask_t'(1) << SPLIT_FIRST[r]);
      u_h.stream_add(REPLICATED_HANDLE[r], station, 1, 1'b0, status);
      if (status != STATUS_OK) u_h.fail($sformatf("stream %0d refused", REPLICATED_HANDLE[r]));
      data[10:0] = mask_t'(1) << REPLICATED_FROM[r];
      data[16] = 1'b1;
      data[42:32] = split;
      data[74:64] = split;
      data[128] = 1'b1;
      u_h.table_expect_ok(TABLE_FRER_STREAM, OP_WRITE, REPLICATED_HANDLE[r], data, index);
      u_h.model.set_generation(REPLICATED_HANDLE[r], mask_t'(1) << REPLICATED_FROM[r], split);
    end
    u_h.fdb_static(1, u_h.station(SPLIT_FIRST[0] + 1), mask_t'(1) << (SPLIT_FIRST[0] + 1));
    for (int m = 0; m < 2; m++) begin
      logic [47:0] station = u_h.station(MOTION_TO[m], 7);
      u_h.fdb_static(1, station, mask_t'(1) << MOTION_TO[m]);
      u_h.stream_add(MOTION_HANDLE[m], station, 1, 1'b0, status);
    end
  endtask

  // Long frames back to back at 10G (1,500 bytes, so that the R-tag keeps
  // them within the largest untagged frame). Their copies leave at 1G, so the
  // shared pool runs out and later frames are truncated.
  task automatic flood(int r);
    repeat (REPLICATED_FRAMES) begin
      tb_frame frame = make_frame(u_h.station(SPLIT_FIRST[r], 8'h50),
                                  u_h.station(REPLICATED_FROM[r], 3), 1500, u_h.new_id());
      stream_of_id[frame.id] = REPLICATED_HANDLE[r];
      copies_seen[frame.id] = 0;
      u_h.scoreboard.tolerant[frame.id] = 1'b1;
      u_h.send(REPLICATED_FROM[r], frame);
      fork
        forget_copies(frame.id);
      join_none
    end
  endtask

  // The harness expects one untagged copy on the FDB port. The copies of a
  // replicated frame are checked here instead.
  task automatic forget_copies(int unsigned id);
    tb_decision decision;
    while (!u_h.scoreboard.decisions.exists(id)) u_h.wait_cycles(8);
    decision = u_h.scoreboard.decisions[id];
    foreach (decision.copies[p]) u_h.scoreboard.expected[p].delete(id);
  endtask

  // The first split's second port also gets best effort from two 1G ports,
  // so its queue reaches the class limit first and single copies are refused
  task automatic bulk(int b);
    repeat (60) begin
      tb_frame frame = make_frame(u_h.station(SPLIT_FIRST[0] + 1), u_h.station(BULK_FROM[b]),
                                  1500, u_h.new_id());
      u_h.scoreboard.tolerant[frame.id] = 1'b1;
      u_h.send(BULK_FROM[b], frame);
    end
  endtask

  // Cyclic PCP 7 frames into the ports that the replicated copies congest
  task automatic motion(int m);
    for (int cycle = 0; cycle < MOTION_CYCLES; cycle++) begin
      tb_frame frame = make_frame(u_h.station(MOTION_TO[m], 7), u_h.station(MOTION_FROM[m]), 128,
                                  u_h.new_id(), 1'b1, 1, 7);
      motion_ids.push_back(frame.id);
      stream_of_id[frame.id] = MOTION_HANDLE[m];
      u_h.send(MOTION_FROM[m], frame);
      #(MOTION_PERIOD_NS * 1ns);
    end
  endtask

  // Each replicated copy carries an R-tag after the addresses. Both copies
  // of a frame carry one number, and numbers rise on each port.
  task automatic watch_egress();
    tb_frame frame;
    forever begin
      longint id;
      int handle;
      u_h.egress_tap.get(frame);
      id = frame.trailer_id();
      if (id < 0 || !stream_of_id.exists(int'(id))) continue;
      handle = stream_of_id[int'(id)];
      seen_on_wire[handle] = seen(handle) + 1;
      if (!copies_seen.exists(int'(id))) continue;
      copies_seen[int'(id)]++;
      if (frame.field16(12) != 16'hF1C1) begin
        rtag_errors++;
        if (rtag_errors <= 5)
          $error("frame %0d on port %0d without an R-tag: %s", id, frame.port, frame.describe());
        continue;
      end
      begin
        int number = int'(frame.field16(16));
        if (sequence_of.exists(int'(id)) && sequence_of[int'(id)] != number) begin
          rtag_errors++;
          $error("frame %0d carries number %0d on port %0d and %0d on the other", id, number,
                 frame.port, sequence_of[int'(id)]);
        end
        sequence_of[int'(id)] = number;
        if (number <= last_sequence[frame.port]) begin
          rtag_errors++;
          $error("port %0d: number %0d after %0d", frame.port, number, last_sequence[frame.port]);
        end
        last_sequence[frame.port] = number;
      end
    end
  endtask

  // Every frame reached the core, and each has the model's copy count
  // (its FDB port and the split), whatever became of its copies
  task automatic check_replicated(int handle);
    stats_record_t record;
    longint planned = 0;
    longint drops = 0;
    int frames = 0;
    int whole = 0;
    int single = 0;
    foreach (copies_seen[id]) begin
      if (stream_of_id[id] != handle) continue;
      frames++;
      if (copies_seen[id] == 0) begin
        whole++;
        u_h.model.hit("exhaustion replicated frame lost whole");
      end
      if (copies_seen[id] == 1) begin
        single++;
        u_h.model.hit("exhaustion replicated copy refused");
      end
      if (copies_seen[id] > 2) u_h.fail($sformatf("frame %0d left %0d times", id, copies_seen[id]));
      if (!u_h.model.stream_frames[handle].exists(id))
        u_h.fail($sformatf("frame %0d of stream %0d never decided by the model", id, handle));
      else planned += u_h.model.stream_frames[handle][id];
    end
    u_h.read_record(handle, record);
    u_h.stream_checked[handle] = 1'b1;
    for (int r = 1; r < NUM_REASONS; r++) drops += record.dropped[r];
    if (record.received != frames)
      u_h.fail($sformatf("stream %0d: %0d received, %0d sent", handle, record.received, frames));
    if (record.transmitted != seen(handle))
      u_h.fail($sformatf("stream %0d: %0d counted as sent, %0d seen", handle, record.transmitted,
                         seen(handle)));
    if (drops != record.dropped[DROP_CONGESTION])
      u_h.fail($sformatf("stream %0d: drops other than congestion", handle));
    if (planned != record.transmitted + drops)
      u_h.fail($sformatf(
               "stream %0d: %0d copies in, %0d sent + %0d dropped (%0d more than planned)",
               handle, planned, record.transmitted, drops, record.transmitted + drops - planned));
    if (whole == 0)
      u_h.fail($sformatf("stream %0d: no frame lost, the buffer never ran out", handle));
    if (handle == REPLICATED_HANDLE[0] && single == 0)
      u_h.fail($sformatf("stream %0d: no single copy refused", handle));
    $display("stream %0d: %0d frames, %0d copies sent, %0d frames lost whole, %0d with one copy, %0d drops counted",
             handle, frames, record.transmitted, whole, single, drops);
  endtask

  // Every cell is back on the free list and the counts always added up
  task automatic check_buffer(logic [31:0] free_before);
    logic [31:0] value;
    u_h.reg_read(STORE_BASE + REG_STORE_FREE_CELLS, value);
    if (value != free_before)
      u_h.fail($sformatf("%0d free cells after the run, %0d before", value, free_before));
    u_h.reg_read(STORE_BASE + REG_STORE_RECV_CELLS, value);
    if (value != 0) u_h.fail($sformatf("%0d cells still in reception", value));
    u_h.reg_read(STORE_BASE + REG_STORE_HELD_CELLS, value);
    if (value != 0) u_h.fail($sformatf("%0d cells still held", value));
    u_h.reg_read(STORE_BASE + REG_STORE_STATUS, value);
    if (!value[1] || value[2])
      u_h.fail($sformatf("store status %08h: cell counts did not add up", value));
    u_h.reg_read(STORE_BASE + REG_STORE_FREE_LOW, value);
    $display("lowest free cells in the run: %0d", value);
    u_h.reg_read(STORE_BASE + REG_STORE_TRUNCATIONS, value);
    if (value == 0) u_h.fail("no frame was truncated");
    $display("frames truncated: %0d", value);
    u_h.reg_read(EGRESS_BASE + REG_EGR_FREE_ENTRIES, value);
    if (value != 4096) u_h.fail($sformatf("%0d free queue entries after the run", value));
  endtask
end
