// Replication and elimination against a model of the 802.1CB generation and recovery functions.

`timescale 1ns / 1ps

module tb_frer #(
    parameter string       NAME          = "tb_frer",
    parameter int unsigned N_LINE_PORTS  = 10,
    parameter int unsigned N_STREAMS     = 64,
    parameter int unsigned LATENT_TEST   = 4,          // default ticks between latent tests
    parameter int unsigned LATENT_RESET  = 0,          // default ticks between latent resets
    parameter int unsigned RANDOM_ROUNDS = 1
);
  import mtn_pkg::*;

  localparam realtime PERIOD = 2.7778ns;
  localparam int unsigned N_PORTS = N_LINE_PORTS + 1;
  localparam int unsigned HOST = N_LINE_PORTS;
  localparam int unsigned N_IND = 2 * N_STREAMS;
  localparam int unsigned N_SEQ = N_STREAMS;
  localparam int unsigned LATENCY = 8;
  localparam int unsigned ALIVE_DELAY = 4;

  // Ticks are kept short, and every tick is followed by a quiet window that
  // covers the record sweep, so frames and commands never meet a sweep.
  localparam int unsigned SWEEP_GUARD = 12 * N_STREAMS + 64;
  localparam int unsigned TICK_GUARD = 24;
  localparam int unsigned TICK_CYCLES = SWEEP_GUARD + 1500;
  localparam int unsigned COMMAND_CYCLES = 80;

  // Tables and registers, as specified
  localparam logic [7:0] TABLE_STREAM = 8'h10;
  localparam logic [7:0] TABLE_SEQ = 8'h11;
  localparam logic [7:0] TABLE_IND = 8'h12;
  localparam int unsigned COUNTER_VIEW = 16'h8000;
  localparam logic [15:0] STATUS = 16'h000;
  localparam logic [15:0] TICK_CYCLES_REG = 16'h004;
  localparam logic [15:0] OLD_LATENT_PERIOD = 16'h008;  // unlisted, periods are per record
  localparam logic [15:0] OLD_LATENT_RESET_PERIOD = 16'h00C;
  localparam logic [15:0] TICK = 16'h010;
  localparam logic [15:0] LATENT_ERRORS = 16'h014;
  localparam logic [15:0] LATENT_LAST = 16'h018;
  localparam logic [15:0] LOOP_DROPS = 16'h100;
  localparam logic [15:0] DISCARD_DROPS = 16'h180;

  // recovery counters in table word order
  localparam int OUT_OF_ORDER = 0;
  localparam int ROGUE = 1;
  localparam int PASSED = 2;
  localparam int DISCARDED = 3;
  localparam int LOST = 4;
  localparam int TAGLESS = 5;
  localparam int RESETS = 6;
  localparam int LATENT_RESETS = 7;

  logic clk;
  logic rst_n;
  logic frame_valid;
  stream_t frame_stream;
  port_t frame_port;
  logic frame_rtag_valid;
  logic [15:0] frame_rtag_seq;
  port_mask_t frame_dest;
  logic frame_alive;
  logic out_valid;
  logic out_drop;
  logic out_loop;
  port_mask_t out_dest;
  port_mask_t out_insert;
  port_mask_t out_strip;
  logic [15:0] out_seq;
  tbl_req_t tbl_req;
  tbl_rsp_t tbl_rsp;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  logic init_done;
  logic irq;

  int unsigned errors;
  int unsigned checked;
  int unsigned irq_pulses;
  longint unsigned cycle;

  mtn_frer #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_STREAMS   (N_STREAMS)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .frame_valid_i     (frame_valid),
      .frame_stream_i    (frame_stream),
      .frame_port_i      (frame_port),
      .frame_rtag_valid_i(frame_rtag_valid),
      .frame_rtag_seq_i  (frame_rtag_seq),
      .frame_dest_i      (frame_dest),
      .frame_alive_i     (frame_alive),
      .out_valid_o       (out_valid),
      .out_drop_o        (out_drop),
      .out_loop_o        (out_loop),
      .out_dest_o        (out_dest),
      .out_insert_o      (out_insert),
      .out_strip_o       (out_strip),
      .out_seq_o         (out_seq),
      .tbl_req_i         (tbl_req),
      .tbl_rsp_o         (tbl_rsp),
      .reg_req_i         (reg_req),
      .reg_rsp_o         (reg_rsp),
      .init_done_o       (init_done),
      .irq_latent_o      (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = !clk;
  end

  initial begin
    #200ms;
    $fatal(1, "watchdog: test did not finish");
  end

  always @(posedge clk) cycle <= cycle + 1;

  // MODEL RECORDS
  typedef struct {
    logic [N_PORTS-1:0] talker;
    bit                 gen_enable;
    bit                 seq_enable;
    bit                 ind_enable;
    logic [N_PORTS-1:0] split;
    logic [N_PORTS-1:0] recovery;
    logic [N_PORTS-1:0] insert;
    logic [N_PORTS-1:0] strip;
    int unsigned        compound;
    int unsigned        ind_port;
    logic [15:0]        gen_seq;
    logic [31:0]        gen_resets;
  } stream_model_t;

  typedef struct {
    bit               match;
    int unsigned      history_length;    // as written, 6 bits
    bit               take_no_sequence;
    bit               latent_enable;
    int unsigned      paths;
    int unsigned      timeout;
    int unsigned      difference;
    bit               take_any;
    logic [15:0]      recov_seq;
    logic [31:0]      history;
    logic [15:0]      pass_tick;
    int unsigned      latent_passes;
    int unsigned      latent_discards;
    int unsigned      test_period;
    int unsigned      reset_period;
    logic [15:0]      test_tick;
    logic [15:0]      reset_tick;
    logic [7:0][31:0] counters;
    int unsigned      epoch;             // restarts and resets, for the at-most-once check
  } record_model_t;

  stream_model_t streams[N_STREAMS];
  record_model_t ind_records[N_IND];
  record_model_t seq_records[N_SEQ];
  logic [31:0] loop_drops[N_PORTS];
  logic [31:0] discard_drops[N_PORTS];
  logic [31:0] latent_errors;
  logic [31:0] latent_last;
  int unsigned model_latent_events;
  int unsigned model_tick;  // ticks since reset

  // Numbers passed per sequence record, with the record's epoch, for the
  // at-most-once check that runs beside the model. For the match algorithm
  // only the last number passed counts as history.
  int unsigned delivered[N_SEQ][int unsigned];
  logic [15:0] delivered_top[N_SEQ];
  bit delivered_any[N_SEQ];

  function automatic int unsigned effective_length(record_model_t r);
    return (r.history_length > 32) ? 32 : r.history_length;
  endfunction

  function automatic void restart(inout record_model_t r);
    r.epoch++;
    r.take_any = 1'b1;
    r.recov_seq = '0;
    r.history = '0;
    r.pass_tick = '0;
    r.latent_passes = 0;
    r.latent_discards = 0;
    r.test_tick = 16'(model_tick);
    r.reset_tick = 16'(model_tick);
  endfunction

  function automatic void clear_record(inout record_model_t r);
    r.match = 1'b0;
    r.history_length = 0;
    r.take_no_sequence = 1'b0;
    r.latent_enable = 1'b0;
    r.paths = 0;
    r.timeout = 0;
    r.difference = 0;
    r.test_period = 0;
    r.reset_period = 0;
    r.counters = '0;
    r.epoch = 0;
    restart(r);
  endfunction

  function automatic void clear_stream(inout stream_model_t s);
    s.talker = '0;
    s.gen_enable = 1'b0;
    s.seq_enable = 1'b0;
    s.ind_enable = 1'b0;
    s.split = '0;
    s.recovery = '0;
    s.insert = '0;
    s.strip = '0;
    s.compound = 0;
    s.ind_port = 0;
    s.gen_seq = '0;
    s.gen_resets = '0;
  endfunction

  function automatic int unsigned saturate(int unsigned count);
    return (count >= 65535) ? 65535 : count + 1;
  endfunction

  function automatic void timeout_check(inout record_model_t r, input int unsigned tick);
    logic [15:0] since;
    since = 16'(tick) - r.pass_tick;
    if (!r.take_any && r.timeout != 0 && int'(since) >= r.timeout) begin
      r.take_any = 1'b1;
      r.history  = '0;
      r.counters[RESETS]++;
      r.epoch++;
    end
  endfunction

  // One frame through one recovery function at the given tick; 1 passes it.
  function automatic bit recover(inout record_model_t r, input bit has_tag,
                                 input logic [15:0] number, input int unsigned tick);
    int unsigned length;
    int delta;
    bit pass;
    timeout_check(r, tick);
    length = effective_length(r);
    pass   = 1'b0;
    if (!has_tag) begin
      r.counters[TAGLESS]++;
      if (r.take_no_sequence) begin
        r.counters[PASSED]++;
        r.latent_passes = saturate(r.latent_passes);
      end
      return r.take_no_sequence;
    end
    if (r.take_any) begin
      r.take_any = 1'b0;
      r.recov_seq = number;
      r.history = 32'd1;
      pass = 1'b1;
    end else if (r.match) begin
      if (number == r.recov_seq) begin
        r.counters[DISCARDED]++;
        r.latent_discards = saturate(r.latent_discards);
      end else begin
        if (16'(number - r.recov_seq) != 16'd1) r.counters[OUT_OF_ORDER]++;
        r.recov_seq = number;
        pass = 1'b1;
      end
    end else begin
      delta = int'($signed(16'(number - r.recov_seq)));
      if (delta >= int'(length) || delta <= -int'(length)) begin
        r.counters[ROGUE]++;
        return 1'b0;
      end else if (delta <= 0) begin
        if (r.history[-delta]) begin
          r.counters[DISCARDED]++;
          r.latent_discards = saturate(r.latent_discards);
        end else begin
          r.history[-delta] = 1'b1;
          r.counters[OUT_OF_ORDER]++;
          pass = 1'b1;
        end
      end else begin
        if (delta != 1) r.counters[OUT_OF_ORDER]++;
        for (int d = int'(length) - delta; d < int'(length); d++) begin
          if (!r.history[d]) r.counters[LOST]++;
        end
        r.history = r.history << delta;
        for (int d = int'(length); d < 32; d++) r.history[d] = 1'b0;
        r.history[0] = 1'b1;
        r.recov_seq = number;
        pass = 1'b1;
      end
    end
    if (pass) begin
      r.counters[PASSED]++;
      r.latent_passes = saturate(r.latent_passes);
      r.pass_tick = 16'(tick);
    end
    return pass;
  endfunction

  function automatic bit latent_error(record_model_t r);
    longint multiplier;
    multiplier = (r.paths < 2) ? 0 : longint'(r.paths) - 1;
    return r.latent_enable && (multiplier * longint'(r.latent_passes) -
                               longint'(r.latent_discards) > longint'(r.difference));
  endfunction

  // Latent test and reset of one record at tick k, each due once its own
  // period has passed since the last one. The test sees the counts before
  // the reset.
  function automatic void latent_step(inout record_model_t r, input int unsigned k,
                                      output bit error);
    bit test;
    bit reset;
    error = 1'b0;
    if (!r.latent_enable) return;
    test  = (r.test_period != 0) && (int'(16'(k) - r.test_tick) >= r.test_period);
    reset = (r.reset_period != 0) && (int'(16'(k) - r.reset_tick) >= r.reset_period);
    if (test) begin
      error = latent_error(r);
      r.test_tick = 16'(k);
    end
    if (reset) begin
      r.latent_passes   = 0;
      r.latent_discards = 0;
      r.reset_tick      = 16'(k);
      r.counters[LATENT_RESETS]++;
    end
  endfunction

  // The sweep after tick k. Both tables are taken in index order side by
  // side, so the last record in error is the one with the highest index, the
  // sequence record on a tie.
  function automatic void model_sweep(int unsigned k);
    bit error;
    int best;
    best  = -1;
    for (int unsigned i = 0; i < N_IND; i++) begin
      timeout_check(ind_records[i], k);
      latent_step(ind_records[i], k, error);
      if (error) begin
        latent_errors++;
        model_latent_events++;
        if (int'(i) > best) begin
          best = int'(i);
          latent_last = 32'h8001_0000 | i;
        end
      end
    end
    for (int unsigned j = 0; j < N_SEQ; j++) begin
      timeout_check(seq_records[j], k);
      latent_step(seq_records[j], k, error);
      if (error) begin
        latent_errors++;
        model_latent_events++;
        if (int'(j) >= best) begin
          best = int'(j);
          latent_last = 32'h8000_0000 | j;
        end
      end
    end
  endfunction

  // TICK TRACKING
  // Tick k comes at tick_origin + (k - tick_origin_count) x TICK_CYCLES,
  // learned once from the TICK register and checked again with the unit
  // registers.
  bit tick_synced;
  longint unsigned tick_origin;
  int unsigned tick_origin_count;
  longint unsigned next_tick_cycle;

  // In a race run frames go on while the sweep runs, and only the cycles
  // where the tick of a frame is in doubt are kept clear.
  bit race;

  function automatic bit in_guard(longint unsigned c);
    longint unsigned phase;
    if (!tick_synced) return 1'b0;
    phase = (c + TICK_CYCLES - (tick_origin % TICK_CYCLES)) % TICK_CYCLES;
    return (phase < (race ? TICK_GUARD : SWEEP_GUARD)) || (phase >= TICK_CYCLES - TICK_GUARD);
  endfunction

  function automatic int unsigned tick_at(longint unsigned c);
    return tick_origin_count + int'((c - tick_origin) / TICK_CYCLES);
  endfunction

  always @(posedge clk) begin
    if (tick_synced && cycle == next_tick_cycle) begin
      model_tick++;
      model_sweep(model_tick);
      next_tick_cycle <= next_tick_cycle + TICK_CYCLES;
    end
  end

  // Wait at a falling edge until the next n cycles are clear of every tick.
  task automatic wait_clear(input int unsigned n);
    bit clear;
    do begin
      @(negedge clk);
      clear = 1'b1;
      for (longint unsigned c = cycle; c <= cycle + n; c += 4) begin
        if (in_guard(c)) clear = 1'b0;
      end
      if (in_guard(cycle + n)) clear = 1'b0;
    end while (!clear);
  endtask

  // FRAME DRIVER
  typedef struct {
    longint unsigned due;
    int unsigned     stream;
    bit              alive;
    bit              drop;
    bit              loop;
    port_mask_t      dest;
    port_mask_t      insert;
    port_mask_t      strip;
    logic [15:0]     seq;
    bit              check_seq;
    bit              either;      // old or new stream entry, see below
    port_mask_t      new_dest;
    port_mask_t      new_insert;
    port_mask_t      new_strip;
  } expect_t;

  typedef struct {
    longint unsigned due;
    bit              alive;
  } alive_t;

  expect_t expected[$];
  alive_t alive_queue[$];
  longint unsigned last_entry;
  int unsigned outcomes[4];  // passed on, generated, recovery removed copies, dropped

  // Expected outcome of one frame; the model is updated in entry order.
  function automatic expect_t model_frame(int unsigned s, int unsigned port, bit has_tag,
                                          logic [15:0] number, port_mask_t dest, bit alive,
                                          int unsigned tick);
    expect_t e;
    stream_model_t entry;
    bit discard;
    entry = streams[s];
    e.stream = s;
    e.alive = alive;
    e.drop = 1'b0;
    e.loop = 1'b0;
    e.dest = dest;
    e.insert = port_mask_t'(entry.insert);
    e.strip = port_mask_t'(entry.strip);
    e.seq = number;
    e.check_seq = has_tag;
    if (!alive) return e;
    if (entry.gen_enable && entry.talker[port]) begin
      e.seq = entry.gen_seq;
      e.check_seq = 1'b1;
      e.dest = dest | port_mask_t'(entry.split);
      streams[s].gen_seq = entry.gen_seq + 1'b1;
      outcomes[1]++;
    end else if (entry.gen_enable) begin
      e.drop = 1'b1;
      e.loop = 1'b1;
      loop_drops[port]++;
      outcomes[3]++;
    end else if ((dest & port_mask_t'(entry.recovery)) != '0 &&
                 (entry.ind_enable || entry.seq_enable)) begin
      discard = 1'b0;
      if (entry.ind_enable) begin
        int unsigned index;
        index   = 2 * s + ((port == entry.ind_port) ? 1 : 0);
        discard = !recover(ind_records[index], has_tag, number, tick);
      end
      if (!discard && entry.seq_enable) begin
        discard = !recover(seq_records[entry.compound], has_tag, number, tick);
        if (!discard && has_tag) note_delivery(entry.compound, number);
      end
      if (discard) begin
        e.dest = dest & ~port_mask_t'(entry.recovery);
        e.drop = e.dest == '0;
        if (e.drop) discard_drops[port]++;
        outcomes[e.drop?3 : 2]++;
      end else begin
        outcomes[0]++;
      end
    end else begin
      outcomes[0]++;
    end
    return e;
  endfunction

  // At-most-once check. A number passed by a sequence record must not pass
  // again while it is within the history behind the highest number passed.
  function automatic void note_delivery(int unsigned c, logic [15:0] number);
    int unsigned length;
    int behind;
    int unsigned epoch;
    epoch  = seq_records[c].epoch;
    length = seq_records[c].match ? 1 : effective_length(seq_records[c]);
    if (delivered_any[c] && delivered[c].exists(number) && delivered[c][number] == epoch) begin
      behind = int'($signed(16'(delivered_top[c] - number)));
      if (behind >= 0 && behind < int'(length)) begin
        $error("compound %0d: number %0d passed twice within the history", c, number);
        errors++;
      end
    end
    delivered[c][number] = epoch;
    if (seq_records[c].match || !delivered_any[c] || $signed(16'(number - delivered_top[c])) > 0)
      delivered_top[c] = number;
    delivered_any[c] = 1'b1;
  endfunction

  function automatic void forget_deliveries(int unsigned c);
    delivered[c].delete();
    delivered_any[c] = 1'b0;
  endfunction

  // A record watched while a command races the frames, as the model has it
  // after every frame, with the frame's entry cycle.
  typedef struct {
    longint unsigned cycle;
    record_model_t   record;
  } snapshot_t;

  bit watch_on;
  logic [7:0] watch_table;
  int unsigned watch_index;
  snapshot_t snapshots[$];

  function automatic void watch_record();
    snapshots.push_back(
        '{cycle: cycle,
        record: (watch_table == TABLE_SEQ) ? seq_records[watch_index] : ind_records[watch_index]});
  endfunction

  // A generating stream entry written while its frames come. Each frame
  // uses the old entry or the new one, and none the old after the new.
  bit entry_race;
  int unsigned entry_race_stream;
  stream_model_t entry_race_new;
  bit entry_switched;
  int unsigned entry_switch_frames[2];

  // One frame, at least gap cycles after the previous one.
  task automatic send(input int unsigned s, input int unsigned port, input bit has_tag,
                      input logic [15:0] number, input port_mask_t dest, input bit alive = 1'b1,
                      input int unsigned gap = 2);
    expect_t e;
    do wait_clear(LATENCY + 2); while (cycle < last_entry + gap);
    frame_valid = 1'b1;
    frame_stream = stream_t'(s);
    frame_port = port_t'(port);
    frame_rtag_valid = has_tag;
    frame_rtag_seq = has_tag ? number : 16'($urandom);
    frame_dest = dest;
    e = model_frame(s, port, has_tag, number, dest, alive, tick_at(cycle));
    e.either = 1'b0;
    if (entry_race && s == entry_race_stream) begin
      stream_model_t old_entry;
      expect_t with_new;
      old_entry = streams[s];
      streams[s] = entry_race_new;
      streams[s].gen_seq = old_entry.gen_seq - 1'b1;
      with_new = model_frame(s, port, has_tag, number, dest, alive, tick_at(cycle));
      streams[s] = old_entry;
      e.either = 1'b1;
      e.new_dest = with_new.dest;
      e.new_insert = with_new.insert;
      e.new_strip = with_new.strip;
    end
    e.due = cycle + LATENCY;
    expected.push_back(e);
    if (watch_on) watch_record();
    alive_queue.push_back('{due: cycle + ALIVE_DELAY, alive: alive});
    last_entry = cycle;
    @(negedge clk);
    frame_valid = 1'b0;
    frame_stream = stream_t'($urandom);
    frame_port = port_t'($urandom);
    frame_rtag_valid = 1'($urandom);
    frame_rtag_seq = 16'($urandom);
    frame_dest = port_mask_t'($urandom);
  endtask

  // Back to the state after reset, in the model as in the unit.
  task automatic model_reset();
    expected.delete();
    alive_queue.delete();
    tick_synced = 1'b0;
    race = 1'b0;
    watch_on = 1'b0;
    entry_race = 1'b0;
    model_tick = 0;
    last_entry = 0;
    latent_errors = '0;
    latent_last = '0;
    model_latent_events = 0;
    irq_pulses = 0;
    for (int unsigned s = 0; s < N_STREAMS; s++) clear_stream(streams[s]);
    for (int unsigned i = 0; i < N_IND; i++) clear_record(ind_records[i]);
    for (int unsigned j = 0; j < N_SEQ; j++) begin
      clear_record(seq_records[j]);
      forget_deliveries(j);
    end
    for (int unsigned p = 0; p < N_PORTS; p++) begin
      loop_drops[p] = '0;
      discard_drops[p] = '0;
    end
  endtask

  always @(negedge clk) begin
    frame_alive <= 1'b0;
    if (alive_queue.size() != 0 && alive_queue[0].due == cycle) begin
      frame_alive <= alive_queue[0].alive;
      void'(alive_queue.pop_front());
    end
  end

  task automatic drain();
    while (expected.size() != 0) @(negedge clk);
    repeat (2) @(negedge clk);
  endtask

  // OUTCOME CHECK
  always @(posedge clk) begin
    if (rst_n) begin
      if (expected.size() != 0 && expected[0].due == cycle) begin
        expect_t e;
        e = expected.pop_front();
        checked++;
        if (out_valid !== 1'b1) begin
          $error("stream %0d: no outcome at cycle %0d", e.stream, cycle);
          errors++;
        end else if (e.alive) begin
          if (out_drop !== e.drop || out_loop !== e.loop) begin
            $error("stream %0d: drop %b loop %b, expected drop %b loop %b", e.stream, out_drop,
                   out_loop, e.drop, e.loop);
            errors++;
          end else if (!e.drop && e.either) begin
            if (out_dest === e.new_dest && out_insert === e.new_insert &&
                out_strip === e.new_strip) begin
              if (e.new_dest != e.dest || e.new_insert != e.insert) entry_switched = 1'b1;
              entry_switch_frames[1]++;
            end else if (out_dest === e.dest && out_insert === e.insert && out_strip === e.strip &&
                         !entry_switched) begin
              entry_switch_frames[0]++;
            end else begin
              $error("stream %0d: destinations %b insert %b strip %b, from no entry in order",
                     e.stream, out_dest, out_insert, out_strip);
              errors++;
            end
            if (out_seq !== e.seq) begin
              $error("stream %0d: sequence number %0d, expected %0d", e.stream, out_seq, e.seq);
              errors++;
            end
          end else if (!e.drop) begin
            if (out_dest !== e.dest) begin
              $error("stream %0d: destinations %b, expected %b", e.stream, out_dest, e.dest);
              errors++;
            end
            if (out_insert !== e.insert || out_strip !== e.strip) begin
              $error("stream %0d: insert %b strip %b, expected insert %b strip %b", e.stream,
                     out_insert, out_strip, e.insert, e.strip);
              errors++;
            end
            if (e.check_seq && out_seq !== e.seq) begin
              $error("stream %0d: sequence number %0d, expected %0d", e.stream, out_seq, e.seq);
              errors++;
            end
          end
        end
      end else if (out_valid !== 1'b0) begin
        $error("outcome valid %b without a frame at cycle %0d", out_valid, cycle);
        errors++;
      end
      if ($isunknown({irq, init_done, tbl_rsp.done, reg_rsp.ready})) begin
        $error("unknown handshake or interrupt at cycle %0d", cycle);
        errors++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && irq === 1'b1) irq_pulses++;
  end

  // Register writes use random byte strobes, which the unit ignores
  localparam longint unsigned REG_ANSWER_LIMIT = 1000;
  localparam longint unsigned TABLE_ANSWER_LIMIT = 5000;

  function automatic logic [3:0] access_strobe();
    return 4'($urandom);
  endfunction

  task automatic table_slot();
    wait_clear(COMMAND_CYCLES);
  endtask

  task automatic end_table_request();
    tbl_req = '0;
    tbl_req.data = {8{$urandom}};
  endtask

`include "reg_table_access.svh"

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] value, input string what);
    logic [31:0] rdata;
    reg_read(addr, rdata);
    if (rdata !== value) begin
      $error("%s: register 0x%0h reads 0x%0h, expected 0x%0h", what, addr, rdata, value);
      errors++;
    end
  endtask

  // A record is taken from the model only once its command is sure to
  // finish before the next tick, which may change it.
  task automatic command_slot();
    wait_clear(COMMAND_CYCLES + 8);
  endtask

  function automatic logic [255:0] stream_data(stream_model_t s);
    logic [255:0] data;
    data = '0;
    data[10:0] = 11'(s.talker);
    data[16] = s.gen_enable;
    data[17] = s.seq_enable;
    data[18] = s.ind_enable;
    data[32+:11] = 11'(s.split);
    data[48+:11] = 11'(s.recovery);
    data[64+:11] = 11'(s.insert);
    data[80+:11] = 11'(s.strip);
    data[96+:10] = 10'(s.compound);
    data[112+:4] = 4'(s.ind_port);
    data[128+:16] = s.gen_seq;
    data[160+:32] = s.gen_resets;
    return data;
  endfunction

  function automatic logic [255:0] state_data(record_model_t r);
    logic [255:0] data;
    data = '0;
    data[0] = r.match;
    data[13:8] = 6'(r.history_length);
    data[16] = r.take_no_sequence;
    data[17] = r.latent_enable;
    data[23:20] = 4'(r.paths);
    data[32+:12] = 12'(r.timeout);
    data[48+:16] = 16'(r.difference);
    data[64] = !r.take_any;
    data[80+:16] = r.recov_seq;
    data[96+:32] = r.history;
    data[128+:16] = r.pass_tick;
    data[160+:16] = 16'(r.latent_passes);
    data[176+:16] = 16'(r.latent_discards);
    data[192+:16] = 16'(r.test_period);
    data[208+:16] = 16'(r.reset_period);
    data[224+:16] = r.test_tick;
    data[240+:16] = r.reset_tick;
    return data;
  endfunction

  // Read data compared on the specified fields; the history of a match
  // record is not specified and is left out.
  function automatic logic [255:0] state_mask(record_model_t r);
    logic [255:0] mask;
    mask = state_data(
        '{
            match: 1'b1,
            history_length: 63,
            take_no_sequence: 1'b1,
            latent_enable: 1'b1,
            paths: 15,
            timeout: 4095,
            difference: 65535,
            take_any: 1'b0,
            recov_seq: '1,
            history: r.match ? '0 : '1,
            pass_tick: '1,
            latent_passes: 65535,
            latent_discards: 65535,
            test_period: 65535,
            reset_period: 65535,
            test_tick: '1,
            reset_tick: '1,
            counters: '0,
            epoch: 0
        }
    );
    return mask;
  endfunction

  // Port masks are compared on the ports the variant has.
  localparam logic [31:0] PORTS = 32'((1 << N_PORTS) - 1);
  localparam logic [31:0] COMPOUNDS = 32'(N_SEQ - 1);
  localparam logic [255:0] STREAM_MASK = {
    64'd0,
    32'hFFFF_FFFF,
    32'h0000_FFFF,
    32'h000F_0000 | COMPOUNDS,
    PORTS << 16 | PORTS,
    PORTS << 16 | PORTS,
    32'h0007_0000 | PORTS
  };

  function automatic string table_name(logic [7:0] table_id);
    return (table_id == TABLE_SEQ) ? "sequence record" : "individual record";
  endfunction

  task automatic compare_rsp(input tbl_rsp_t rsp, input logic [255:0] want,
                             input logic [255:0] mask, input string what);
    if (rsp.status != TBL_OK) begin
      $error("%s: status %0d", what, rsp.status);
      errors++;
    end else if ((rsp.data & mask) !== (want & mask)) begin
      $error("%s: read\n  %h\nexpected\n  %h", what, rsp.data & mask, want & mask);
      errors++;
    end
  endtask

  // Word 4 of a write holds the generation commands, here none, and word 5
  // is read only.
  task automatic write_stream(input int unsigned s);
    tbl_rsp_t rsp;
    logic [255:0] data;
    data = stream_data(streams[s]);
    data[128+:32] = {30'($urandom), 2'b00};
    data[160+:32] = 32'($urandom);
    table_cmd(TABLE_STREAM, TBL_OP_WRITE, s, data, rsp);
    compare_rsp(rsp, stream_data(streams[s]), STREAM_MASK, $sformatf("stream %0d write", s));
  endtask

  // Generation reset through word 4; clear first empties the reset count.
  task automatic reset_generation(input int unsigned s, input bit clear);
    tbl_rsp_t rsp;
    logic [255:0] data;
    data = stream_data(streams[s]);
    data[128+:32] = {30'd0, clear, 1'b1};
    data[160+:32] = 32'($urandom);
    if (clear) streams[s].gen_resets = '0;
    streams[s].gen_resets++;
    streams[s].gen_seq = '0;
    table_cmd(TABLE_STREAM, TBL_OP_WRITE, s, data, rsp);
    compare_rsp(rsp, stream_data(streams[s]), STREAM_MASK, $sformatf(
                "stream %0d generation reset", s));
  endtask

  task automatic check_stream(input int unsigned s);
    tbl_rsp_t rsp;
    table_cmd(TABLE_STREAM, TBL_OP_READ, s, {8{$urandom}}, rsp);
    compare_rsp(rsp, stream_data(streams[s]), STREAM_MASK, $sformatf("stream %0d", s));
  endtask

  // Configuration written from the model record; the function restarts.
  task automatic write_record(input logic [7:0] table_id, input int unsigned index,
                              input record_model_t previous);
    tbl_rsp_t rsp;
    logic [255:0] data;
    data = state_data((table_id == TABLE_SEQ) ? seq_records[index] : ind_records[index]);
    data[64+:128] = {4{$urandom}};
    data[224+:32] = $urandom;
    table_cmd(table_id, TBL_OP_WRITE, index, data, rsp);
    compare_rsp(rsp, state_data(previous), state_mask(previous), $sformatf(
                "%s %0d write", table_name(table_id), index));
    if (table_id == TABLE_SEQ) begin
      restart(seq_records[index]);
      forget_deliveries(index);
    end else begin
      restart(ind_records[index]);
    end
  endtask

  task automatic write_counters(input logic [7:0] table_id, input int unsigned index,
                                input logic [31:0] value);
    tbl_rsp_t rsp;
    record_model_t previous;
    logic [255:0] data;
    command_slot();
    previous = (table_id == TABLE_SEQ) ? seq_records[index] : ind_records[index];
    data = '0;
    for (int i = 0; i < 8; i++) data[32*i+:32] = value;
    table_cmd(table_id, TBL_OP_WRITE, index | COUNTER_VIEW, data, rsp);
    compare_rsp(rsp, 256'(previous.counters), {256{1'b1}}, $sformatf(
                "%s %0d counter write", table_name(table_id), index));
    for (int i = 0; i < 8; i++) begin
      if (table_id == TABLE_SEQ) seq_records[index].counters[i] = value;
      else ind_records[index].counters[i] = value;
    end
  endtask

  task automatic check_record(input logic [7:0] table_id, input int unsigned index);
    tbl_rsp_t rsp;
    record_model_t r;
    command_slot();
    r = (table_id == TABLE_SEQ) ? seq_records[index] : ind_records[index];
    table_cmd(table_id, TBL_OP_READ, index, {8{$urandom}}, rsp);
    compare_rsp(rsp, state_data(r), state_mask(r), $sformatf(
                "%s %0d state", table_name(table_id), index));
    command_slot();
    r = (table_id == TABLE_SEQ) ? seq_records[index] : ind_records[index];
    table_cmd(table_id, TBL_OP_READ, index | COUNTER_VIEW, {8{$urandom}}, rsp);
    if (rsp.status != TBL_OK || rsp.data !== 256'(r.counters)) begin
      $error("%s %0d counters", table_name(table_id), index);
      for (int i = 0; i < 8; i++) begin
        if (rsp.data[32*i+:32] !== r.counters[i])
          $display("  counter %0d reads %0d, expected %0d", i, rsp.data[32*i+:32], r.counters[i]);
      end
      errors++;
    end
  endtask

  // Unit registers, and the tick count against the tick schedule.
  task automatic check_registers();
    logic [31:0] value;
    drain();
    wait_clear(COMMAND_CYCLES * 2);
    reg_read(TICK, value);
    if (value[15:0] !== 16'(model_tick)) begin
      $error("TICK reads %0d, expected %0d", value, model_tick);
      errors++;
    end
    reg_expect(LATENT_ERRORS, latent_errors, "LATENT_ERRORS");
    reg_expect(LATENT_LAST, latent_last, "LATENT_LAST");
    for (int unsigned p = 0; p < N_PORTS; p++) begin
      reg_expect(LOOP_DROPS + 16'(4 * p), loop_drops[p], $sformatf("LOOP_DROPS[%0d]", p));
      reg_expect(DISCARD_DROPS + 16'(4 * p), discard_drops[p], $sformatf("DISCARD_DROPS[%0d]", p));
    end
    if (irq_pulses != model_latent_events) begin
      $error("%0d latent interrupt pulses, expected %0d", irq_pulses, model_latent_events);
      errors++;
    end
  endtask

  task automatic idle_ticks(input int unsigned ticks);
    drain();
    repeat (ticks * TICK_CYCLES) @(negedge clk);
  endtask

  // SETUP
  // A listener stream, recovered toward the listener ports
  task automatic setup_listener(input int unsigned s, input int unsigned compound,
                                input port_mask_t recovery, input int unsigned ind_port,
                                input bit ind_enable, input bit seq_enable);
    clear_stream(streams[s]);
    streams[s].seq_enable = seq_enable;
    streams[s].ind_enable = ind_enable;
    streams[s].recovery = recovery;
    streams[s].strip = recovery;
    streams[s].compound = compound;
    streams[s].ind_port = ind_port;
    write_stream(s);
  endtask

  task automatic setup_record(input logic [7:0] table_id, input int unsigned index, input bit match,
                              input int unsigned length, input int unsigned timeout,
                              input bit latent, input int unsigned paths,
                              input int unsigned difference, input bit take_no_sequence = 1'b0,
                              input int unsigned test_period = LATENT_TEST,
                              input int unsigned reset_period = LATENT_RESET);
    record_model_t r;
    record_model_t previous;
    command_slot();
    r = (table_id == TABLE_SEQ) ? seq_records[index] : ind_records[index];
    previous = r;
    r.match = match;
    r.history_length = length;
    r.timeout = timeout;
    r.latent_enable = latent;
    r.paths = paths;
    r.difference = difference;
    r.take_no_sequence = take_no_sequence;
    r.test_period = test_period;
    r.reset_period = reset_period;
    if (table_id == TABLE_SEQ) seq_records[index] = r;
    else ind_records[index] = r;
    write_record(table_id, index, previous);
  endtask

  // Back to an idle record, checked first.
  task automatic retire_record(input logic [7:0] table_id, input int unsigned index);
    check_record(table_id, index);
    setup_record(table_id, index, 1'b0, 32, 0, 1'b0, 0, 0);
  endtask

  task automatic retire_listener(input int unsigned s);
    int unsigned c;
    c = streams[s].compound;
    if (streams[s].ind_enable) begin
      retire_record(TABLE_IND, 2 * s);
      retire_record(TABLE_IND, 2 * s + 1);
    end
    if (streams[s].seq_enable) retire_record(TABLE_SEQ, c);
    clear_stream(streams[s]);
    write_stream(s);
  endtask

  `include "tb_frer_tests.svh"

  // MAIN
  initial begin
    rst_n = 1'b0;
    cycle = 0;
    frame_valid = 1'b0;
    frame_stream = '0;
    frame_port = '0;
    frame_rtag_valid = 1'b0;
    frame_rtag_seq = '0;
    frame_dest = '0;
    frame_alive = 1'b0;
    tbl_req = '0;
    reg_req = '0;
    errors = 0;
    checked = 0;
    outcomes = '{0, 0, 0, 0};
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_reset_state(TABLE_STREAM, N_STREAMS - 1);
    test_generation();
    test_loop_back();
    test_not_alive();
    test_masks();
    test_forwarding();
    test_aliasing();
    test_rogue_and_lost();
    test_tagless();
    test_timeout();
    test_wrap_path_down();
    test_latent();
    test_latent_individual();
    test_latent_periods();
    test_compound_shared();
    test_mixed_streams();
    test_counter_write();
    for (int unsigned round = 0; round < RANDOM_ROUNDS; round++) test_all_lengths();
    test_long_history();
    if (LATENT_RESET != 0) test_latent_reset();
    test_sweep_race();
    test_command_in_traffic();
    test_entry_write_in_traffic();
    test_generation_wrap();
    check_registers();
    test_reset_in_traffic();
    check_registers();

    $display("%0d outcomes checked: %0d kept, %0d generated, %0d with copies removed, %0d dropped",
             checked, outcomes[0], outcomes[1], outcomes[2], outcomes[3]);
    if (errors == 0 && checked > 0) $display("PASS %s", NAME);
    else $fatal(1, "FAIL %s: %0d errors", NAME, errors);
    $finish;
  end

endmodule
