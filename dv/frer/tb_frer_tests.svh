// DIRECTED AND RANDOM CASES

// Line ports of the cell switch folded onto the ports the variant has
function automatic int unsigned line(int unsigned port);
  return port % N_LINE_PORTS;
endfunction

function automatic port_mask_t bit_of(int unsigned port);
  return port_mask_t'(1) << port;
endfunction

function automatic port_mask_t random_mask();
  return port_mask_t'($urandom) & port_mask_t'((1 << N_PORTS) - 1);
endfunction

int unsigned command_points[4];

task automatic expect_table_status(input logic [7:0] table_id, input tbl_op_e op,
                                   input int unsigned index, input tbl_status_e status);
  tbl_rsp_t rsp;
  table_cmd(table_id, op, index, '0, rsp);
  if (rsp.status != status) begin
    $error("table 0x%0h op %0d index 0x%0h: status %0d, expected %0d", table_id, op, index,
           rsp.status, status);
    errors++;
  end
endtask

task automatic expect_refused(input bit write, input logic [15:0] addr);
  logic [31:0] rdata;
  bit error;
  reg_access(write, addr, 32'hFFFF_FFFF, rdata, error);
  if (!error) begin
    $error("%s of register 0x%0h accepted", write ? "write" : "read", addr);
    errors++;
  end
endtask

// Learn the tick schedule from two changes of TICK.
task automatic sync_ticks();
  logic [31:0] value;
  logic [31:0] first;
  longint unsigned issued;
  longint unsigned start;
  longint unsigned change[2];
  logic [31:0] count[2];
  reg_read(TICK, first);
  start = cycle;
  for (int k = 0; k < 2; k++) begin
    do begin
      issued = cycle;
      reg_read(TICK, value);
      if (cycle > start + 1_000_000) begin
        $fatal(1, "TICK does not advance");
      end
    end while (value == first);
    change[k] = issued;
    count[k] = value;
    first = value;
  end
  if (change[1] - change[0] > TICK_CYCLES + 8 || change[1] - change[0] + 8 < TICK_CYCLES ||
      count[1] != count[0] + 1) begin
    $error("ticks %0d and %0d came %0d cycles apart, expected %0d", count[0], count[1],
           change[1] - change[0], TICK_CYCLES);
    errors++;
  end
  tick_origin = change[1];
  tick_origin_count = count[1];
  next_tick_cycle = change[1] + TICK_CYCLES;
  model_tick = count[1];
  tick_synced = 1'b1;
  $display("ticks every %0d cycles, tick %0d at cycle %0d", TICK_CYCLES, count[1], change[1]);
endtask

task automatic test_reset_state(input logic [7:0] early_table, input int unsigned early_index);
  logic [31:0] value;
  tbl_rsp_t rsp;
  bit early_done;
  longint unsigned answered;
  int waited;
  // access in the first cycle after reset, from the edge that ended it
  reg_req = '{valid: 1'b1, write: 1'b0, addr: TICK_CYCLES_REG, wdata: '0, wstrb: '0};
  waited  = 0;
  do @(negedge clk); while (!reg_rsp.ready && ++waited < 1000);
  value   = reg_rsp.rdata;
  reg_req = '0;
  if (value !== 32'd360_000) begin
    $error("TICK_CYCLES reads %0d after reset", value);
    errors++;
  end
  reg_read(STATUS, value);
  if (value[0] !== 1'b0 && !init_done) begin
    $error("STATUS shows the sweep over before init_done");
    errors++;
  end

  // a command before the sweep is over waits for it
  early_done = init_done;
  table_cmd(early_table, TBL_OP_READ, early_index, '0, rsp);
  answered = cycle;
  while (!init_done) @(negedge clk);
  if (!early_done && answered < cycle) begin
    $error("table command answered at cycle %0d, before init_done at cycle %0d", answered, cycle);
    errors++;
  end
  compare_rsp(rsp, '0, {256{1'b1}}, "record read during the sweep after reset");

  reg_expect(STATUS, 32'd1, "STATUS");
  reg_expect(LATENT_ERRORS, 32'd0, "LATENT_ERRORS reset");
  reg_expect(LATENT_LAST, 32'd0, "LATENT_LAST reset");
  reg_expect(LOOP_DROPS + 16'(4 * HOST), 32'd0, "LOOP_DROPS reset");
  expect_refused(1'b0, 16'h01C);
  expect_refused(1'b0, LOOP_DROPS + 16'(4 * N_PORTS));
  expect_refused(1'b0, DISCARD_DROPS + 16'(4 * N_PORTS));
  expect_refused(1'b1, STATUS);
  expect_refused(1'b1, TICK);
  expect_refused(1'b1, LATENT_LAST);
  expect_refused(1'b0, OLD_LATENT_PERIOD);
  expect_refused(1'b1, OLD_LATENT_PERIOD);
  expect_refused(1'b0, OLD_LATENT_RESET_PERIOD);
  expect_refused(1'b1, OLD_LATENT_RESET_PERIOD);

  // unaligned and out-of-page offsets of listed registers
  expect_refused(1'b0, TICK_CYCLES_REG + 16'h002);
  expect_refused(1'b1, TICK_CYCLES_REG + 16'h001);
  expect_refused(1'b0, 16'h1000 | TICK_CYCLES_REG);
  expect_refused(1'b1, 16'h1000 | TICK_CYCLES_REG);
  reg_expect(TICK_CYCLES_REG, 32'd360000, "TICK_CYCLES after refused writes");

  expect_table_status(TABLE_STREAM, TBL_OP_INSERT, 0, TBL_BAD_TABLE);
  expect_table_status(TABLE_SEQ, TBL_OP_LOOKUP, 0, TBL_BAD_TABLE);
  expect_table_status(TABLE_STREAM, TBL_OP_READ, N_STREAMS, TBL_BAD_INDEX);
  expect_table_status(TABLE_SEQ, TBL_OP_READ, N_SEQ, TBL_BAD_INDEX);
  expect_table_status(TABLE_IND, TBL_OP_READ, N_IND, TBL_BAD_INDEX);
  expect_table_status(TABLE_IND, TBL_OP_WRITE, N_IND | COUNTER_VIEW, TBL_BAD_INDEX);
  check_stream(0);
  check_record(TABLE_SEQ, 0);
  check_record(TABLE_SEQ, N_SEQ - 1);
  check_record(TABLE_IND, 0);
  check_record(TABLE_IND, N_IND - 1);

  // the short tick
  reg_write(TICK_CYCLES_REG, TICK_CYCLES);
  reg_expect(TICK_CYCLES_REG, TICK_CYCLES, "TICK_CYCLES");
  sync_ticks();
endtask

// GENERATION AND SPLITTING
task automatic test_generation();
  int unsigned a = 3;
  int unsigned b = 4;
  clear_stream(streams[a]);
  streams[a].gen_enable = 1'b1;
  streams[a].talker = bit_of(line(1)) | bit_of(line(4));
  streams[a].split = bit_of(line(2)) | bit_of(line(5)) | bit_of(HOST);
  streams[a].insert = bit_of(line(2)) | bit_of(line(5));
  streams[a].strip = bit_of(line(7));
  write_stream(a);
  clear_stream(streams[b]);
  streams[b].gen_enable = 1'b1;
  streams[b].talker = bit_of(line(0));
  streams[b].split = bit_of(line(1));
  streams[b].insert = bit_of(line(1)) | bit_of(HOST);
  write_stream(b);

  // both streams back to back, with or without an R-tag on arrival
  for (int i = 0; i < 40; i++) begin
    if ($urandom_range(2) != 0)
      send(a, $urandom_range(1) ? line(1) : line(4), 1'($urandom), 16'($urandom), random_mask());
    else send(b, line(0), 1'($urandom), 16'($urandom), random_mask());
  end
  drain();
  check_stream(a);
  check_stream(b);

  reset_generation(a, 1'b0);
  for (int i = 0; i < 5; i++) send(a, line(1), 1'b0, '0, bit_of(line(3)));
  reset_generation(a, 1'b0);
  send(a, line(4), 1'b1, 16'd999, '0);
  reset_generation(a, 1'b1);
  send(a, line(4), 1'b1, 16'd999, '0);
  drain();
  check_stream(a);
  check_stream(b);

  // a write that changes only the masks keeps the generation record
  streams[a].split = bit_of(line(6));
  write_stream(a);
  send(a, line(1), 1'b0, '0, bit_of(line(9)));
  drain();
  check_stream(a);
endtask

// A generated stream arriving off its talker ports is its own copy back
// from the ring.
task automatic test_loop_back();
  int unsigned s = 6;
  clear_stream(streams[s]);
  streams[s].gen_enable = 1'b1;
  streams[s].talker = bit_of(HOST);
  streams[s].split = bit_of(line(0)) | bit_of(line(1));
  streams[s].insert = bit_of(line(0)) | bit_of(line(1));
  write_stream(s);
  for (int i = 0; i < 30; i++) begin
    case ($urandom_range(
        2
    ))
      0: send(s, HOST, 1'b0, '0, '0);
      1: send(s, line(0), 1'b1, 16'($urandom), bit_of(line(1)) | bit_of(HOST));
      default: send(s, line(1), 1'b1, 16'($urandom), bit_of(line(0)) | bit_of(HOST));
    endcase
  end
  drain();
  check_stream(s);
  check_registers();

  // counters clear on any write
  reg_write(LOOP_DROPS, 32'h1234_5678);
  loop_drops[0] = '0;
  reg_expect(LOOP_DROPS, 32'd0, "LOOP_DROPS[0] after a write");
  reg_expect(LOOP_DROPS + 4, loop_drops[1], "LOOP_DROPS[1] after a write to port 0");
endtask

// Frames that policing dropped leave every record as it was.
task automatic test_not_alive();
  int unsigned g = 3;
  int unsigned s = 10;
  int unsigned c = 10;
  setup_listener(s, c, bit_of(HOST), line(1), 1'b1, 1'b1);
  setup_record(TABLE_IND, 2 * s, 1'b0, 8, 0, 1'b0, 0, 0);
  setup_record(TABLE_IND, 2 * s + 1, 1'b0, 8, 0, 1'b0, 0, 0);
  setup_record(TABLE_SEQ, c, 1'b0, 8, 0, 1'b0, 0, 0);
  for (int i = 0; i < 40; i++) begin
    if ($urandom_range(1)) send(g, line(1), 1'b0, '0, '0, 1'($urandom));
    else
      send(s, $urandom_range(1), 1'b1, 16'(100 + $urandom_range(12)), bit_of(HOST), 1'($urandom));
  end
  drain();
  check_stream(g);
  retire_listener(s);
endtask

// Recovery acts on the recovery ports only.
task automatic test_masks();
  int unsigned s = 11;
  int unsigned c = 11;
  setup_listener(s, c, bit_of(HOST) | bit_of(line(3)), line(0), 1'b0, 1'b1);
  streams[s].insert = bit_of(line(8));
  write_stream(s);
  setup_record(TABLE_SEQ, c, 1'b0, 16, 0, 1'b0, 0, 0);
  send(s, line(0), 1'b1, 16'd500, bit_of(HOST) | bit_of(line(5)));
  send(s, line(1), 1'b1, 16'd500, bit_of(HOST) | bit_of(line(5)));  // copy to 5 stays
  send(s, line(1), 1'b1, 16'd500, bit_of(line(5)));  // no recovery port, untouched
  send(s, line(1), 1'b1, 16'd500, bit_of(HOST) | bit_of(line(3)));  // dropped
  send(s, line(2), 1'b1, 16'd501, bit_of(line(3)));
  send(s, line(2), 1'b1, 16'd501, bit_of(line(3)));
  send(s, line(2), 1'b1, 16'd502, bit_of(line(5)));
  send(s, line(2), 1'b1, 16'd502, bit_of(line(3)));
  drain();
  check_registers();
  reg_write(DISCARD_DROPS + 4, '0);
  discard_drops[1] = '0;
  reg_expect(DISCARD_DROPS + 4, '0, "DISCARD_DROPS[1] after a write");

  // recovery disabled in both, so every frame is kept
  setup_listener(s, c, bit_of(HOST), line(0), 1'b0, 1'b0);
  for (int i = 0; i < 6; i++) send(s, line(1), 1'b1, 16'd501, bit_of(HOST));
  drain();
  check_record(TABLE_SEQ, c);
  setup_listener(s, c, bit_of(HOST) | bit_of(line(3)), line(0), 1'b0, 1'b1);
  retire_listener(s);
endtask

// Both copies of a number two cycles apart, and a repeat on one path
// after the other path moved on.
task automatic test_forwarding();
  int unsigned s = 12;
  int unsigned t = 13;
  int unsigned c = 20;
  // one handle arriving on two ports
  setup_listener(s, c, bit_of(HOST), line(1), 1'b1, 1'b1);
  setup_record(TABLE_IND, 2 * s, 1'b1, 2, 0, 1'b0, 0, 0);
  setup_record(TABLE_IND, 2 * s + 1, 1'b1, 2, 0, 1'b0, 0, 0);
  setup_record(TABLE_SEQ, c, 1'b0, 8, 0, 1'b0, 0, 0);
  for (int n = 40; n < 60; n++) begin
    send(s, line(0), 1'b1, 16'(n), bit_of(HOST) | bit_of(line(1)));
    send(s, line(1), 1'b1, 16'(n), bit_of(HOST) | bit_of(line(0)));
  end
  send(s, line(0), 1'b1, 16'd60, bit_of(HOST));
  send(s, line(1), 1'b1, 16'd61, bit_of(HOST));
  send(s, line(0), 1'b1, 16'd60, bit_of(HOST));
  send(s, line(1), 1'b1, 16'd61, bit_of(HOST));
  drain();
  check_record(TABLE_IND, 2 * s);
  check_record(TABLE_IND, 2 * s + 1);
  check_record(TABLE_SEQ, c);

  // two handles sharing the compound stream
  setup_listener(t, c, bit_of(HOST), line(0), 1'b1, 1'b1);
  setup_record(TABLE_IND, 2 * t, 1'b0, 4, 0, 1'b0, 0, 0);
  setup_record(TABLE_IND, 2 * t + 1, 1'b0, 4, 0, 1'b0, 0, 0);
  for (int n = 70; n < 90; n++) begin
    if (n % 2 == 0) begin
      send(s, line(0), 1'b1, 16'(n), bit_of(HOST));
      send(t, line(1), 1'b1, 16'(n), bit_of(HOST));
    end else begin
      send(t, line(1), 1'b1, 16'(n), bit_of(HOST));
      send(s, line(0), 1'b1, 16'(n), bit_of(HOST));
    end
  end
  send(s, line(0), 1'b1, 16'd90, bit_of(HOST));
  send(t, line(1), 1'b1, 16'd91, bit_of(HOST));
  send(s, line(0), 1'b1, 16'd90, bit_of(HOST));
  drain();
  retire_listener(t);
  retire_listener(s);
endtask

// Numbers 32 behind after a long loss burst are rogue on both paths.
task automatic test_aliasing();
  int unsigned s = 14;
  int unsigned c = 21;
  logic [15:0] n;
  n = 16'($urandom);
  setup_listener(s, c, bit_of(HOST), line(1), 1'b1, 1'b1);
  setup_record(TABLE_IND, 2 * s, 1'b0, 32, 0, 1'b0, 0, 0);
  setup_record(TABLE_IND, 2 * s + 1, 1'b0, 32, 0, 1'b0, 0, 0);
  setup_record(TABLE_SEQ, c, 1'b0, 32, 0, 1'b0, 0, 0);
  send(s, line(0), 1'b1, n, bit_of(HOST));
  send(s, line(0), 1'b1, n + 16'd65504, bit_of(HOST));
  send(s, line(1), 1'b1, n + 16'd65504, bit_of(HOST));
  send(s, line(1), 1'b1, n + 16'd65505, bit_of(HOST));
  send(s, line(0), 1'b1, n + 16'd31, bit_of(HOST));
  send(s, line(1), 1'b1, n + 16'd31, bit_of(HOST));
  send(s, line(1), 1'b1, n + 16'd32767, bit_of(HOST));
  send(s, line(1), 1'b1, n + 16'd32768, bit_of(HOST));
  drain();
  retire_listener(s);
endtask

// Jumps ahead, late numbers inside and beyond the history.
task automatic test_rogue_and_lost();
  int unsigned s = 15;
  int unsigned c = 22;
  int unsigned numbers[$] = '{100, 101, 105, 103, 104, 103, 112, 104, 110, 96, 113, 121, 120, 113};
  setup_listener(s, c, bit_of(HOST), line(0), 1'b0, 1'b1);
  setup_record(TABLE_SEQ, c, 1'b0, 8, 0, 1'b0, 0, 0);
  foreach (numbers[i])
    send(s, line(2), 1'b1, 16'(numbers[i]), bit_of(HOST), 1'b1, 2 + $urandom_range(3));
  drain();
  check_record(TABLE_SEQ, c);
  setup_record(TABLE_SEQ, c, 1'b1, 8, 0, 1'b0, 0, 0);
  foreach (numbers[i]) send(s, line(2), 1'b1, 16'(numbers[i]), bit_of(HOST));
  drain();
  retire_listener(s);
endtask

task automatic test_tagless();
  int unsigned s = 16;
  int unsigned c = 23;
  setup_listener(s, c, bit_of(HOST), line(1), 1'b1, 1'b1);
  setup_record(TABLE_IND, 2 * s, 1'b0, 8, 0, 1'b0, 0, 0, 1'b1);
  setup_record(TABLE_IND, 2 * s + 1, 1'b0, 8, 0, 1'b0, 0, 0, 1'b0);
  setup_record(TABLE_SEQ, c, 1'b0, 8, 0, 1'b0, 0, 0, 1'b1);
  for (int i = 0; i < 24; i++) begin
    send(s, $urandom_range(1), $urandom_range(2) == 0, 16'(300 + i / 2), bit_of(HOST) | bit_of(
         line(4)));
  end
  drain();
  setup_record(TABLE_SEQ, c, 1'b1, 8, 0, 1'b0, 0, 0, 1'b0);
  for (int i = 0; i < 24; i++) begin
    send(s, $urandom_range(1), $urandom_range(2) == 0, 16'(300 + i / 2), bit_of(HOST));
  end
  drain();
  retire_listener(s);
endtask

// A copy inside the timeout is discarded; after a longer silence the
// sweep resets the function and the next frame passes whatever its number.
task automatic test_timeout();
  int unsigned s = 17;
  int unsigned c = 24;
  setup_listener(s, c, bit_of(HOST), line(1), 1'b1, 1'b1);
  setup_record(TABLE_IND, 2 * s, 1'b0, 16, 3, 1'b0, 0, 0);
  setup_record(TABLE_IND, 2 * s + 1, 1'b1, 16, 2, 1'b0, 0, 0);
  setup_record(TABLE_SEQ, c, 1'b0, 16, 3, 1'b0, 0, 0);
  for (int n = 0; n < 10; n++) begin
    send(s, line(0), 1'b1, 16'(n), bit_of(HOST));
    if (n % 3 != 0) idle_ticks(1);
    send(s, line(1), 1'b1, 16'(n), bit_of(HOST));
  end
  idle_ticks(2);
  check_record(TABLE_IND, 2 * s + 1);
  check_record(TABLE_SEQ, c);
  idle_ticks(2);
  check_record(TABLE_SEQ, c);
  send(s, line(1), 1'b1, 16'd3, bit_of(HOST));
  send(s, line(0), 1'b1, 16'd3, bit_of(HOST));
  send(s, line(0), 1'b0, 16'd0, bit_of(HOST));
  idle_ticks(4);
  check_record(TABLE_SEQ, c);
  check_record(TABLE_IND, 2 * s);
  // a timeout of 0 never resets
  setup_record(TABLE_SEQ, c, 1'b0, 16, 0, 1'b0, 0, 0);
  send(s, line(0), 1'b1, 16'd1000, bit_of(HOST));
  idle_ticks(6);
  send(s, line(1), 1'b1, 16'd1000, bit_of(HOST));
  drain();
  retire_listener(s);
endtask

// TWO PATHS
typedef struct {
  int unsigned stream;
  int unsigned port;
  bit          has_tag;
  logic [15:0] number;
  bit          alive;
  int unsigned key;
} arrival_t;

typedef struct {
  int unsigned stream;
  int unsigned port;
  int unsigned loss;       // percent
  int unsigned duplicate;  // percent
  int unsigned window;     // reorder, numbers
  bit          down;
} path_t;

function automatic void insert_sorted(inout arrival_t list[$], input arrival_t item);
  int position;
  position = list.size();
  while (position > 0 && list[position-1].key > item.key) position--;
  list.insert(position, item);
endfunction

// Copies of count numbers from first on one path, in path order.
function automatic void path_copies(
    inout arrival_t list[$], input path_t path, input logic [15:0] first, input int unsigned count,
    input int unsigned rogue, input int unsigned tagless, input int unsigned dead);
  arrival_t item;
  for (int unsigned k = 0; k < count; k++) begin
    if (path.down || $urandom_range(99) < path.loss) continue;
    item.stream = path.stream;
    item.port = path.port;
    item.has_tag = $urandom_range(99) >= tagless;
    item.number = first + 16'(k);
    item.alive = $urandom_range(99) >= dead;
    item.key = 4 * (k + $urandom_range(path.window));
    insert_sorted(list, item);
    if ($urandom_range(99) < path.duplicate) begin
      item.key = 4 * (k + $urandom_range(path.window)) + 1;
      insert_sorted(list, item);
    end
    if ($urandom_range(99) < rogue) begin
      item.number = first + 16'(k) + 16'($urandom_range(65535));
      item.key = 4 * k + 2;
      insert_sorted(list, item);
    end
  end
endfunction

function automatic port_mask_t relay_of(int unsigned port);
  int unsigned other;
  other = (port + 1 + $urandom_range(N_LINE_PORTS - 2)) % N_LINE_PORTS;
  return $urandom_range(1) ? bit_of(other) : '0;
endfunction

// Both paths merged and sent, mostly back to back. The merge is a random
// interleaving, whose skew between the paths is a random walk, or, with skew
// set, keeps the paths within about skew numbers of each other.
task automatic run_paths(
    input path_t a, input path_t b, input logic [15:0] first, input int unsigned count,
    input int unsigned rogue, input int unsigned tagless, input int unsigned dead,
    input int unsigned silence, input port_mask_t listener, input int unsigned skew = 0);
  arrival_t list_a[$];
  arrival_t list_b[$];
  arrival_t item;
  bit take_a;
  path_copies(list_a, a, first, count, rogue, tagless, dead);
  path_copies(list_b, b, first, count, rogue, tagless, dead);
  while (list_a.size() != 0 || list_b.size() != 0) begin
    if (list_a.size() == 0 || list_b.size() == 0) take_a = list_a.size() != 0;
    else if (skew == 0) take_a = $urandom_range(1);
    else
      take_a = list_a[0].key + $urandom_range(4 * skew) < list_b[0].key + $urandom_range(4 * skew);
    if (take_a) item = list_a.pop_front();
    else item = list_b.pop_front();
    send(item.stream, item.port, item.has_tag, item.number, listener | relay_of(item.port),
         item.alive, ($urandom_range(3) == 0) ? 2 + $urandom_range(6) : 2);
    if (silence != 0 && $urandom_range(99) == 0) idle_ticks($urandom_range(silence));
  end
endtask

// Path B down across a wrap of the numbers, then back.
task automatic test_wrap_path_down();
  int unsigned s = 18;
  int unsigned t = 19;
  int unsigned c = 25;
  int unsigned events;
  path_t a;
  path_t b;
  setup_listener(s, c, bit_of(HOST), line(0), 1'b1, 1'b1);
  setup_listener(t, c, bit_of(HOST), line(0), 1'b1, 1'b1);
  setup_record(TABLE_IND, 2 * s, 1'b0, 16, 0, 1'b0, 0, 0);
  setup_record(TABLE_IND, 2 * t, 1'b0, 16, 0, 1'b0, 0, 0);
  setup_record(TABLE_SEQ, c, 1'b0, 16, 0, 1'b1, 2, 20);
  a = '{stream: s, port: line(0), loss: 0, duplicate: 0, window: 3, down: 1'b0};
  b = '{stream: t, port: line(1), loss: 0, duplicate: 0, window: 3, down: 1'b0};
  run_paths(a, b, 16'd65480, 40, 0, 0, 0, 0, bit_of(HOST), 2);
  idle_ticks(LATENT_TEST + 1);
  check_registers();
  events = model_latent_events;
  b.down = 1'b1;
  run_paths(a, b, 16'd65520, 80, 0, 0, 0, 0, bit_of(HOST));
  idle_ticks(LATENT_TEST + 1);
  check_registers();
  if (LATENT_TEST != 0 && LATENT_RESET == 0 && model_latent_events == events) begin
    $error("scenario: the model finds no latent error with a path down across the wrap");
    errors++;
  end
  b.down = 1'b0;
  run_paths(a, b, 16'd64, 30, 0, 0, 0, 0, bit_of(HOST));
  drain();
  check_record(TABLE_IND, 2 * t);
  retire_listener(t);
  retire_listener(s);
  check_registers();
endtask

// No latent error on two healthy paths, and one on a lost path.
task automatic test_latent();
  int unsigned s = 20;
  int unsigned t = 21;
  int unsigned c = 30;
  int unsigned events;
  path_t a;
  path_t b;
  setup_listener(s, c, bit_of(HOST), line(1), 1'b1, 1'b1);
  setup_listener(t, c, bit_of(HOST), line(1), 1'b1, 1'b1);
  setup_record(TABLE_IND, 2 * s, 1'b0, 16, 0, 1'b1, 1, 0);
  setup_record(TABLE_IND, 2 * t + 1, 1'b0, 16, 0, 1'b1, 1, 0);
  setup_record(TABLE_SEQ, c, 1'b0, 16, 0, 1'b1, 2, 8);
  a = '{stream: s, port: line(0), loss: 0, duplicate: 0, window: 4, down: 1'b0};
  b = '{stream: t, port: line(1), loss: 0, duplicate: 0, window: 4, down: 1'b0};
  events = model_latent_events;
  for (int round = 0; round < 3; round++) begin
    run_paths(a, b, 16'(1000 + 200 * round), 200, 0, 0, 0, 0, bit_of(HOST), 3);
    idle_ticks(LATENT_TEST);
    check_registers();
  end
  if (model_latent_events != events) begin
    $error("scenario: the model finds a latent error on two healthy paths");
    errors++;
  end
  b.down = 1'b1;
  run_paths(a, b, 16'd1600, 60, 0, 0, 0, 0, bit_of(HOST));
  idle_ticks(LATENT_TEST + 1);
  check_registers();
  if (LATENT_TEST != 0 && LATENT_RESET == 0 && model_latent_events == events) begin
    $error("scenario: the model finds no latent error with a path down");
    errors++;
  end
  check_record(TABLE_SEQ, c);
  retire_listener(t);
  retire_listener(s);
  check_registers();
endtask

// An individual record with two paths configured sees only its own path.
task automatic test_latent_individual();
  int unsigned s = 22;
  int unsigned c = 31;
  setup_listener(s, c, bit_of(HOST), line(1), 1'b1, 1'b0);
  setup_record(TABLE_IND, 2 * s + 1, 1'b0, 8, 0, 1'b1, 2, 3);
  setup_record(TABLE_IND, 2 * s, 1'b0, 8, 0, 1'b1, 3, 100);
  for (int n = 0; n < 12; n++) send(s, line(1), 1'b1, 16'(n), bit_of(HOST));
  for (int n = 0; n < 12; n++) send(s, line(0), 1'b1, 16'(n), bit_of(HOST));
  idle_ticks(LATENT_TEST + 1);
  check_registers();
  retire_listener(s);
  check_registers();
endtask

// Two sequence functions with periods of their own, each with one path
// down: one tested every two ticks and never reset, the other tested every
// five ticks and reset every three. The model says when each is tested.
task automatic test_latent_periods();
  int unsigned s = 50;
  int unsigned t = 51;
  int unsigned c = 50;
  int unsigned d = 51;
  int unsigned events;
  setup_listener(s, c, bit_of(HOST), line(1), 1'b0, 1'b1);
  setup_listener(t, d, bit_of(HOST), line(1), 1'b0, 1'b1);
  setup_record(TABLE_SEQ, c, 1'b0, 16, 0, 1'b1, 2, 2, 1'b0, 2, 0);
  setup_record(TABLE_SEQ, d, 1'b0, 16, 0, 1'b1, 2, 2, 1'b0, 5, 3);
  events = model_latent_events;
  for (int round = 0; round < 4; round++) begin
    for (int n = 0; n < 6; n++) begin
      send(s, line(0), 1'b1, 16'(10 * round + n), bit_of(HOST));
      send(t, line(0), 1'b1, 16'(10 * round + n), bit_of(HOST));
    end
    idle_ticks(1 + round);
    check_registers();
    check_record(TABLE_SEQ, c);
    check_record(TABLE_SEQ, d);
  end
  idle_ticks(6);
  check_registers();
  check_record(TABLE_SEQ, c);
  check_record(TABLE_SEQ, d);
  if (model_latent_events == events) begin
    $error("scenario: no latent error with a path down and per-function periods");
    errors++;
  end
  retire_listener(t);
  retire_listener(s);
  check_registers();
endtask

// Three handles on three ports share one compound stream.
task automatic test_compound_shared();
  int unsigned handles[3] = '{23, 24, 25};
  int unsigned c = 32;
  foreach (handles[h]) begin
    setup_listener(handles[h], c, bit_of(HOST) | bit_of(line(9)), 2, 1'b1, 1'b1);
    setup_record(TABLE_IND, 2 * handles[h], 1'b0, 12, 0, 1'b0, 0, 0);
    setup_record(TABLE_IND, 2 * handles[h] + 1, 1'b1, 12, 0, 1'b0, 0, 0);
  end
  setup_record(TABLE_SEQ, c, 1'b0, 12, 0, 1'b0, 3, 0);
  for (int n = 0; n < 60; n++) begin
    int unsigned order[$] = '{0, 1, 2};
    order.shuffle();
    foreach (order[k]) begin
      if ($urandom_range(5) != 0)
        send(handles[order[k]], line(order[k] + 2 * (n % 2)), 1'b1, 16'(7000 + n), bit_of(HOST));
    end
  end
  drain();
  foreach (handles[h]) retire_listener(handles[h]);
endtask

// Counter view writes set all eight counters.
task automatic test_counter_write();
  int unsigned s = 26;
  int unsigned c = 33;
  setup_listener(s, c, bit_of(HOST), line(0), 1'b1, 1'b1);
  setup_record(TABLE_IND, 2 * s + 1, 1'b0, 8, 0, 1'b0, 0, 0);
  setup_record(TABLE_SEQ, c, 1'b0, 8, 0, 1'b0, 0, 0);
  write_counters(TABLE_SEQ, c, 32'hFFFF_FFFE);
  write_counters(TABLE_IND, 2 * s + 1, 32'h0000_0100);
  for (int n = 0; n < 10; n++) begin
    send(s, line(3), 1'b1, 16'(n * 3 / 2), bit_of(HOST));
    send(s, line(3), 1'b1, 16'(n * 3 / 2), bit_of(HOST));
  end
  drain();
  check_record(TABLE_SEQ, c);
  write_counters(TABLE_SEQ, c, '0);
  send(s, line(3), 1'b1, 16'd100, bit_of(HOST));
  // a command right behind a frame sees it
  write_counters(TABLE_IND, 2 * s + 1, '0);
  retire_listener(s);
endtask

// One random run on two paths for a record setting.
task automatic random_run(input int unsigned length, input bit match);
  int unsigned s;
  int unsigned t;
  int unsigned c;
  bit shared;
  bit ind_enable;
  int unsigned timeout;
  int unsigned window;
  path_t a;
  path_t b;
  port_mask_t listener;
  s = 32 + $urandom_range(N_STREAMS / 2 - 2);
  t = s + 1;
  c = $urandom_range(N_SEQ - 1);
  shared = $urandom_range(1);
  ind_enable = $urandom_range(3) != 0;
  timeout = $urandom_range(1) ? 0 : 2 + $urandom_range(3);
  window = match ? $urandom_range(1) : $urandom_range(2 * length);
  listener = $urandom_range(3) == 0 ? bit_of(HOST) | bit_of(line(7)) : bit_of(HOST);
  a.stream = s;
  a.port = line(0);
  b.stream = shared ? t : s;
  b.port = line(1);
  setup_listener(s, c, listener, line(1), ind_enable, 1'b1);
  if (shared) setup_listener(t, c, listener, line(1), ind_enable, 1'b1);
  if (ind_enable) begin
    setup_record(TABLE_IND, 2 * s, $urandom_range(1), length, timeout, 1'b0, 0, 0);
    setup_record(TABLE_IND, 2 * s + 1, match, length, timeout, 1'b0, 0, 0);
    if (shared) setup_record(TABLE_IND, 2 * t + 1, match, length, timeout, 1'b0, 0, 0);
  end
  setup_record(TABLE_SEQ, c, match, length, timeout, 1'b1, 2, 40, $urandom_range(1));
  for (int burst = 0; burst < 3; burst++) begin
    a.loss = $urandom_range(30);
    b.loss = $urandom_range(30);
    a.duplicate = $urandom_range(10);
    b.duplicate = $urandom_range(10);
    a.window = window;
    b.window = $urandom_range(window);
    a.down = 1'b0;
    b.down = $urandom_range(4) == 0;
    run_paths(a, b, 16'($urandom), 40, 3, 2, 3, timeout + 2, listener);
  end
  drain();
  if (shared) retire_listener(t);
  retire_listener(s);
endtask

task automatic test_all_lengths();
  for (int unsigned length = 2; length <= 32; length++) begin
    random_run(length, 1'b0);
    random_run(length, 1'b1);
  end
  check_registers();
endtask

// History lengths above 32 act as 32.
task automatic test_long_history();
  random_run(33, 1'b0);
  random_run(48, 1'b0);
  random_run(63, 1'b0);
  check_registers();
endtask

// Latent resets clear both latent counts of enabled records only.
task automatic test_latent_reset();
  int unsigned s = 27;
  int unsigned c = 34;
  int unsigned origin;
  setup_listener(s, c, bit_of(HOST), line(0), 1'b1, 1'b1);
  setup_record(TABLE_IND, 2 * s, 1'b0, 8, 0, 1'b0, 2, 0);
  setup_record(TABLE_IND, 2 * s + 1, 1'b0, 8, 0, 1'b1, 2, 0);
  setup_record(TABLE_SEQ, c, 1'b0, 8, 0, 1'b1, 2, 0);
  origin = seq_records[c].test_tick;
  for (int n = 0; n < 8; n++) begin
    send(s, line(0), 1'b1, 16'(n), bit_of(HOST));
    send(s, line(1), 1'b1, 16'(n), bit_of(HOST));
  end
  drain();
  check_record(TABLE_SEQ, c);
  idle_ticks(LATENT_RESET + 1);
  check_record(TABLE_SEQ, c);
  check_record(TABLE_IND, 2 * s);
  check_record(TABLE_IND, 2 * s + 1);
  for (int n = 8; n < 12; n++) send(s, line(1), 1'b1, 16'(n), bit_of(HOST));
  drain();

  // One path only, just after the last test ahead of a tick with both a test
  // and a reset. The test is taken first. The record's periods count from
  // its configuration, so both fall on the same tick every both ticks.
  if (LATENT_TEST != 0) begin
    int unsigned both;
    both = LATENT_TEST * LATENT_RESET;
    while ((model_tick - origin) % both != both - LATENT_TEST + 1) @(negedge clk);
    for (int n = 12; n < 40; n++) send(s, line(1), 1'b1, 16'(n), bit_of(HOST));
    drain();
    idle_ticks(LATENT_TEST);
    check_registers();
    check_record(TABLE_SEQ, c);
  end
  retire_listener(s);
endtask

// Frames go on while the sweep runs. Records that time out without frames
// are reset by the sweep once the traffic leaves it room, and records with
// frames see the same outcome whoever applies the timeout first.
task automatic test_sweep_race();
  int unsigned s = 28;
  int unsigned t = 29;
  int unsigned idle_stream = 30;
  int unsigned c = 35;
  path_t a;
  path_t b;
  setup_listener(idle_stream, 36, bit_of(HOST), line(1), 1'b1, 1'b1);
  setup_record(TABLE_IND, 2 * idle_stream, 1'b0, 8, 1, 1'b0, 0, 0);
  setup_record(TABLE_SEQ, 36, 1'b1, 8, 2, 1'b0, 0, 0);
  send(idle_stream, line(0), 1'b1, 16'd5, bit_of(HOST));
  setup_listener(s, c, bit_of(HOST), line(1), 1'b1, 1'b1);
  setup_listener(t, c, bit_of(HOST), line(1), 1'b1, 1'b1);
  setup_record(TABLE_IND, 2 * s, 1'b0, 16, 1, 1'b0, 0, 0);
  setup_record(TABLE_IND, 2 * t + 1, 1'b1, 16, 2, 1'b0, 0, 0);
  setup_record(TABLE_SEQ, c, 1'b0, 16, 1, 1'b0, 0, 0);
  race = 1'b1;
  a = '{stream: s, port: line(0), loss: 10, duplicate: 5, window: 6, down: 1'b0};
  b = '{stream: t, port: line(1), loss: 10, duplicate: 5, window: 6, down: 1'b0};
  for (int round = 0; round < 8; round++) begin
    run_paths(a, b, 16'(3000 + 400 * round), 400, 2, 1, 2, 0, bit_of(HOST));
    if (round % 3 == 2) repeat ($urandom_range(2 * TICK_CYCLES)) @(negedge clk);
  end
  drain();
  race = 1'b0;
  check_registers();
  retire_listener(idle_stream);
  retire_listener(t);
  retire_listener(s);
endtask

// GenSeqNum wraps from 65,535 to 0.
task automatic test_generation_wrap();
  int unsigned s = 31;
  clear_stream(streams[s]);
  streams[s].gen_enable = 1'b1;
  streams[s].talker = bit_of(HOST);
  streams[s].split = bit_of(line(0)) | bit_of(line(1));
  streams[s].insert = bit_of(line(0)) | bit_of(line(1));
  write_stream(s);
  race = 1'b1;
  for (int unsigned n = 0; n < 65536 + 8; n++) begin
    send(s, HOST, 1'b0, '0, '0, n % 97 != 5);
  end
  drain();
  race = 1'b0;
  check_stream(s);
  reset_generation(s, 1'b0);
  check_stream(s);
endtask

// Core reset with frames in flight. No outcome leaves after it, and the
// unit comes back as after the first reset.
task automatic test_reset_in_traffic();
  int unsigned s = 40;
  setup_listener(s, 41, bit_of(HOST), line(1), 1'b1, 1'b1);
  setup_record(TABLE_SEQ, 41, 1'b0, 8, 0, 1'b0, 0, 0);
  for (int n = 0; n < 6; n++) send(s, line(n), 1'b1, 16'(n / 2), bit_of(HOST));
  repeat ($urandom_range(LATENCY - 1)) @(negedge clk);
  rst_n = 1'b0;
  model_reset();
  repeat (3) @(negedge clk);
  rst_n = 1'b1;
  test_reset_state(TABLE_IND, N_IND - 1);
  check_stream(s);
  check_record(TABLE_SEQ, 41);
endtask

// A counter or state command on a record while frames of its stream keep
// coming. The command may enter between any two frames from its issue to
// its answer, and must see exactly the frames ahead of that point.
task automatic command_in_traffic(input logic [7:0] table_id, input int unsigned index,
                                  input bit write);
  tbl_rsp_t rsp;
  logic [255:0] data;
  longint unsigned issued;
  int found;
  bit counters;
  record_model_t now;
  counters = write || $urandom_range(1);
  data = '0;
  if (write)
    for (int i = 0; i < 8; i++) data[32*i+:32] = 32'($urandom_range(3) == 0 ? $urandom : 0);
  watch_table = table_id;
  watch_index = index;
  snapshots.delete();
  watch_record();
  watch_on = 1'b1;
  repeat ($urandom_range(2, 40)) @(negedge clk);
  issued = cycle;
  table_cmd(table_id, write ? TBL_OP_WRITE : TBL_OP_READ, index | (counters ? COUNTER_VIEW : 0),
            data, rsp);
  watch_on = 1'b0;
  found = -1;
  for (int k = snapshots.size() - 1; k >= 0; k--) begin
    bit match;
    if (counters) match = rsp.data === 256'(snapshots[k].record.counters);
    else
      match = (rsp.data & state_mask(
          snapshots[k].record
      )) === (state_data(
          snapshots[k].record
      ) & state_mask(
          snapshots[k].record
      ));
    if (match && found < 0) found = k;
    if (snapshots[k].cycle + 2 < issued) break;
  end
  if (rsp.status != TBL_OK || found < 0) begin
    $error("%s %0d %s %s during traffic at cycle %0d matches no point between issue and answer",
           table_name(table_id), index, counters ? "counter" : "state", write ? "write" : "read",
           issued);
    errors++;
  end else if (write) begin
    now = (table_id == TABLE_SEQ) ? seq_records[index] : ind_records[index];
    for (int i = 0; i < 8; i++) begin
      now.counters[i] = data[32*i+:32] + now.counters[i] - snapshots[found].record.counters[i];
    end
    if (table_id == TABLE_SEQ) seq_records[index].counters = now.counters;
    else ind_records[index].counters = now.counters;
  end
  command_points[(snapshots.size()-1-found)>3?3 : snapshots.size()-1-found]++;
endtask

task automatic test_command_in_traffic();
  int unsigned s = 42;
  int unsigned t = 43;
  int unsigned c = 44;
  path_t a;
  path_t b;
  setup_listener(s, c, bit_of(HOST), line(1), 1'b1, 1'b1);
  setup_listener(t, c, bit_of(HOST), line(1), 1'b1, 1'b1);
  setup_record(TABLE_IND, 2 * s, 1'b0, 16, 0, 1'b0, 0, 0);
  setup_record(TABLE_IND, 2 * t + 1, 1'b1, 16, 0, 1'b0, 0, 0);
  setup_record(TABLE_SEQ, c, 1'b0, 16, 0, 1'b0, 0, 0);
  a = '{stream: s, port: line(0), loss: 10, duplicate: 5, window: 6, down: 1'b0};
  b = '{stream: t, port: line(1), loss: 10, duplicate: 5, window: 6, down: 1'b0};
  race = 1'b1;
  for (int trial = 0; trial < 40; trial++) begin
    fork
      run_paths(a, b, 16'(9000 + 64 * trial), 40, 2, 2, 0, 0, bit_of(HOST));
      case ($urandom_range(
          2
      ))
        0: command_in_traffic(TABLE_SEQ, c, $urandom_range(2) == 0);
        1: command_in_traffic(TABLE_IND, 2 * s, $urandom_range(2) == 0);
        default: command_in_traffic(TABLE_IND, 2 * t + 1, $urandom_range(2) == 0);
      endcase
    join
  end
  drain();
  race = 1'b0;
  $display("commands in traffic answered at 0, 1, 2 and more frames after issue: %0d %0d %0d %0d",
           command_points[0], command_points[1], command_points[2], command_points[3]);
  retire_listener(t);
  retire_listener(s);
endtask

// New split and insert masks written while the talker keeps sending.
task automatic test_entry_write_in_traffic();
  int unsigned s = 45;
  clear_stream(streams[s]);
  streams[s].gen_enable = 1'b1;
  streams[s].talker = bit_of(HOST);
  streams[s].split = bit_of(line(0));
  streams[s].insert = bit_of(line(0));
  write_stream(s);
  race = 1'b1;
  for (int trial = 0; trial < 20; trial++) begin
    entry_race_new = streams[s];
    entry_race_new.split = (trial % 2 == 0) ? bit_of(line(1)) : bit_of(line(0));
    entry_race_new.insert = entry_race_new.split | ((trial % 4 == 1) ? bit_of(HOST) : '0);
    entry_race_new.strip = random_mask();
    entry_race_stream = s;
    entry_switched = 1'b0;
    entry_race = 1'b1;
    fork
      for (int n = 0; n < 30; n++)
      send(s, HOST, 1'b0, '0, '0, 1'b1, ($urandom_range(3) == 0) ? 3 : 2);
      begin
        tbl_rsp_t rsp;
        logic [255:0] data;
        logic [255:0] words;
        repeat ($urandom_range(2, 30)) @(negedge clk);
        data = stream_data(entry_race_new);
        data[128+:64] = '0;
        table_cmd(TABLE_STREAM, TBL_OP_WRITE, s, data, rsp);
        words = {128'd0, {128{1'b1}}};
        compare_rsp(rsp, data, STREAM_MASK & words, "stream entry written in traffic");
        entry_race_new.gen_seq = streams[s].gen_seq;
        entry_race_new.gen_resets = streams[s].gen_resets;
        streams[s] = entry_race_new;
        entry_race = 1'b0;
      end
    join
    drain();
    entry_race = 1'b0;
  end
  race = 1'b0;
  $display("frames on the old and the new entry while it was written: %0d %0d",
           entry_switch_frames[0], entry_switch_frames[1]);
  check_stream(s);
endtask

// Four listeners at once, their frames interleaved back to back, so that
// records of different streams and compound streams follow each other in
// the loops.
task automatic test_mixed_streams();
  arrival_t lists[4][$];
  int unsigned left;
  for (int i = 0; i < 4; i++) begin
    path_t a;
    path_t b;
    int unsigned s;
    int unsigned c;
    int unsigned length;
    bit match;
    logic [15:0] first;
    s = 46 + 2 * i;
    c = 50 + i;
    length = 2 + $urandom_range(30);
    match = $urandom_range(3) == 0;
    setup_listener(s, c, bit_of(HOST), line(1), 1'b1, 1'b1);
    setup_listener(s + 1, c, bit_of(HOST), line(1), 1'b1, 1'b1);
    setup_record(TABLE_IND, 2 * s, $urandom_range(1), length, 0, 1'b0, 0, 0);
    setup_record(TABLE_IND, 2 * (s + 1) + 1, $urandom_range(1), length, 0, 1'b0, 0, 0);
    setup_record(TABLE_SEQ, c, match, length, 0, 1'b0, 0, 0);
    a = '{
        stream: s,
        port: line(0),
        loss: 10,
        duplicate: 5,
        window: match ? 0 : length / 2,
        down: 1'b0
    };
    b = '{
        stream: s + 1,
        port: line(1),
        loss: 10,
        duplicate: 5,
        window: match ? 0 : length / 2,
        down: 1'b0
    };
    first = 16'($urandom);
    path_copies(lists[i], a, first, 150, 2, 1, 2);
    path_copies(lists[i], b, first, 150, 2, 1, 2);
  end
  left = 0;
  foreach (lists[i]) left += lists[i].size();
  while (left != 0) begin
    int unsigned i;
    arrival_t item;
    i = $urandom_range(3);
    if (lists[i].size() == 0) continue;
    item = lists[i].pop_front();
    left--;
    send(item.stream, item.port, item.has_tag, item.number, bit_of(HOST), item.alive);
  end
  drain();
  for (int i = 0; i < 4; i++) begin
    retire_listener(47 + 2 * i);
    retire_listener(46 + 2 * i);
  end
endtask
