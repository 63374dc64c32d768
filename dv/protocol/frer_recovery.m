-- FRER recovery read-modify-write pipeline against an atomic reference.

-- SIZES
-- One compound stream with two member streams (ports A and B). The sequence
-- record is shared by the members and the individual records are not, so
-- forwarding is seen both with and without an address match.
const
  SEQ_SPACE: 8;
  HISTORY: 4;          -- vector recovery history length
  VECTOR_LAG: 3;       -- copies a path may hold back, below the history
  MATCH_LAG: 1;        -- match recovery needs each frame done before the next
  COMMIT_GAP: 2;       -- cycles between commits
  MEMBER_EPOCH: 0;     -- member records never time out here

type
  seq_t: 0..SEQ_SPACE - 1;
  path_t: 0..1;
  lag_t: 0..VECTOR_LAG;
  age_t: 0..VECTOR_LAG - 1;    -- frame t-1-age, t being the talker's next frame
  bit_t: 0..HISTORY - 1;
  epoch_t: 0..1;
  algorithm_t: enum { VECTOR, MATCH };

  -- Fields stay undefined while take_any is set.
  record_t: record
    take_any: boolean;
    recov: seq_t;
    history: array [bit_t] of boolean;   -- vector only, bit 0 is recov itself
    epoch: epoch_t;                      -- time of the last accepted frame
  end;

  frame_t: record
    valid: boolean;
    path: path_t;
    seq: seq_t;
    age: age_t;
    ref_pass: boolean;
    seq_q: record_t;             -- read data of the sequence record
    ind_q: record_t;             -- read data of the member record
  end;

  result_t: record
    valid: boolean;
    path: path_t;
    age: age_t;
    ref_pass: boolean;
    pass: boolean;
    seq_d: record_t;
    ind_d: record_t;
  end;

var
  algorithm: algorithm_t;
  -- Time is kept as the epoch of the stream record's timeout. It moves on
  -- only while the record is fresh, so a stored epoch never aliases.
  seq_now: epoch_t;

  -- TALKER AND PATHS
  -- Every stored number is kept relative to the talker's next one, which is
  -- always 0. Sending rotates them all, so each wrap position is one state.
  lag: array [path_t] of lag_t;
  passed: array [age_t] of boolean;

  -- RAMS AND PIPELINE
  seq_ram: record_t;
  ind_ram: array [path_t] of record_t;
  since_commit: 0..COMMIT_GAP;
  read_stage: frame_t;
  write_stage: result_t;
  forward: result_t;           -- the write that landed last cycle

  -- REFERENCE
  seq_ref: record_t;
  ind_ref: array [path_t] of record_t;

-- RECORDS
procedure reset_record(var r: record_t);
begin
  r.take_any := true;
  undefine r.recov;
  undefine r.history;
  undefine r.epoch;
end;

function same_record(a: record_t; b: record_t; vector: boolean): boolean;
begin
  if a.take_any | b.take_any then
    return a.take_any = b.take_any;
  end;
  if a.recov != b.recov | a.epoch != b.epoch then
    return false;
  end;
  if vector then
    for i: bit_t do
      if a.history[i] != b.history[i] then
        return false;
      end;
    end;
  end;
  return true;
end;

function fresh_history(): array [bit_t] of boolean;
var h: array [bit_t] of boolean;
begin
  for i: bit_t do
    h[i] := (i = 0);
  end;
  return h;
end;

procedure clear_frame(var f: frame_t);
begin
  undefine f;
  f.valid := false;
end;

procedure clear_result(var r: result_t);
begin
  undefine r;
  r.valid := false;
end;

procedure rotate(var r: record_t);
begin
  if !r.take_any then
    r.recov := (r.recov + SEQ_SPACE - 1) % SEQ_SPACE;
  end;
end;

-- ALGORITHMS
-- A record whose last accepted frame is one epoch old has timed out and is
-- reset before the frame is applied, inside the same read-modify-write.
procedure expire(var r: record_t; now: epoch_t);
begin
  if !r.take_any & r.epoch != now then
    reset_record(r);
  end;
end;

procedure take(var r: record_t; s: seq_t; now: epoch_t; vector: boolean);
begin
  r.take_any := false;
  r.recov := s;
  r.epoch := now;
  if vector then
    r.history := fresh_history();
  else
    undefine r.history;
  end;
end;

function match_pass(var r: record_t; s: seq_t; now: epoch_t): boolean;
begin
  expire(r, now);
  if r.take_any | r.recov != s then
    take(r, s, now, false);
    return true;
  end;
  return false;
end;

function vector_pass(var r: record_t; s: seq_t; now: epoch_t): boolean;
var delta: -SEQ_SPACE..SEQ_SPACE;
var shifted: array [bit_t] of boolean;
begin
  expire(r, now);
  if r.take_any then
    take(r, s, now, true);
    return true;
  end;

  delta := (s - r.recov + SEQ_SPACE) % SEQ_SPACE;
  if delta >= SEQ_SPACE / 2 then
    delta := delta - SEQ_SPACE;
  end;

  -- Rogue frames change nothing.
  if delta >= HISTORY | delta <= -HISTORY then
    return false;
  end;

  if delta > 0 then
    for i: bit_t do
      if i >= delta then
        shifted[i] := r.history[i - delta];
      else
        shifted[i] := (i = 0);
      end;
    end;
    r.history := shifted;
    r.recov := s;
    r.epoch := now;
    return true;
  end;

  if r.history[-delta] then
    return false;
  end;
  r.history[-delta] := true;
  r.epoch := now;
  return true;
end;

-- Individual recovery runs match recovery per member. A frame it discards
-- never reaches the sequence record.
function recover(var ind: record_t; var sq: record_t; s: seq_t): boolean;
begin
  if !match_pass(ind, s, MEMBER_EPOCH) then
    return false;
  end;
  if algorithm = VECTOR then
    return vector_pass(sq, s, seq_now);
  end;
  return match_pass(sq, s, seq_now);
end;

function max_lag(): lag_t;
begin
  if algorithm = VECTOR then
    return VECTOR_LAG;
  end;
  return MATCH_LAG;
end;

function pipeline_empty(): boolean;
begin
  return !read_stage.valid & !write_stage.valid;
end;

-- START
ruleset a: algorithm_t do
  startstate "reset"
  begin
    algorithm := a;
    seq_now := 0;
    for p: path_t do
      lag[p] := 0;
      reset_record(ind_ram[p]);
      reset_record(ind_ref[p]);
    end;
    for i: age_t do
      passed[i] := false;
    end;
    reset_record(seq_ram);
    reset_record(seq_ref);
    since_commit := COMMIT_GAP;
    clear_frame(read_stage);
    clear_result(write_stage);
    clear_result(forward);
  end;
end;

-- TALKER
-- The oldest frame leaves the window once neither path holds a copy of it.
-- The talker waits for an empty pipeline so that ages stay put in flight.
-- A frame more than SEQ_SPACE - HISTORY ahead of the recovered number would
-- alias onto the history in so small a space, so a loss burst that long must
-- meet a reset first.
rule "talker sends"
  lag[0] < max_lag() & lag[1] < max_lag() & pipeline_empty()
  & (seq_ref.take_any | seq_ref.epoch != seq_now
     | (SEQ_SPACE - seq_ref.recov) % SEQ_SPACE <= SEQ_SPACE - HISTORY)
==>
begin
  rotate(seq_ram);
  rotate(seq_ref);
  for p: path_t do
    rotate(ind_ram[p]);
    rotate(ind_ref[p]);
  end;
  if forward.valid then
    rotate(forward.seq_d);
    rotate(forward.ind_d);
  end;
  for i := VECTOR_LAG - 1 to 1 by -1 do
    passed[i] := passed[i - 1];
  end;
  passed[0] := false;
  for p: path_t do
    lag[p] := lag[p] + 1;
  end;
end;

ruleset p: path_t do
  rule "path loses copy"
    lag[p] > 0
  ==>
  begin
    lag[p] := lag[p] - 1;
  end;
end;

-- The reset timeout is longer than the skew between the paths, so it can
-- only run out once no copy is left on either path.
rule "reset timeout elapses"
  lag[0] = 0 & lag[1] = 0 & pipeline_empty()
  & !seq_ref.take_any & seq_ref.epoch = seq_now
==>
begin
  seq_now := 1 - seq_now;
end;


-- CLOCK
-- Each firing is one core cycle. A path may commit its oldest copy, or
-- repeat it (a member stream that duplicates), or nothing commits.
ruleset choice: 0..4 do
  rule "cycle"
    choice = 0
    | (choice <= 2 & since_commit = COMMIT_GAP & lag[choice - 1] > 0)
    | (choice >= 3 & since_commit = COMMIT_GAP & lag[choice - 3] > 0)
  ==>
  var incoming: frame_t;
  var computed: result_t;
  var seq_fwd: record_t;
  var ind_fwd: record_t;
  begin
    -- WRITE STAGE
    if write_stage.valid then
      assert write_stage.pass = write_stage.ref_pass
        "pipelined decision differs from the reference";
      if write_stage.pass then
        assert !passed[write_stage.age] "sequence number passed twice";
        passed[write_stage.age] := true;
      end;
    end;

    -- READ STAGE
    -- Read data predates the write that landed last cycle, so the
    -- forwarding register supplies that record when the address matches.
    clear_result(computed);
    if read_stage.valid then
      seq_fwd := read_stage.seq_q;
      ind_fwd := read_stage.ind_q;
      if forward.valid then
        seq_fwd := forward.seq_d;
        if forward.path = read_stage.path then
          ind_fwd := forward.ind_d;
        end;
      end;
      computed.valid := true;
      computed.path := read_stage.path;
      computed.age := read_stage.age;
      computed.ref_pass := read_stage.ref_pass;
      computed.pass := recover(ind_fwd, seq_fwd, read_stage.seq);
      computed.seq_d := seq_fwd;
      computed.ind_d := ind_fwd;
    end;

    -- COMMIT
    clear_frame(incoming);
    if choice != 0 then
      incoming.valid := true;
      if choice <= 2 then
        incoming.path := choice - 1;
      else
        incoming.path := choice - 3;
      end;
      incoming.age := lag[incoming.path] - 1;
      incoming.seq := SEQ_SPACE - lag[incoming.path];
      incoming.seq_q := seq_ram;
      incoming.ind_q := ind_ram[incoming.path];
      incoming.ref_pass := recover(ind_ref[incoming.path], seq_ref, incoming.seq);
      if choice <= 2 then
        lag[incoming.path] := lag[incoming.path] - 1;
      end;
      since_commit := 1;
    elsif since_commit < COMMIT_GAP then
      since_commit := since_commit + 1;
    end;

    -- CLOCK EDGE
    if write_stage.valid then
      seq_ram := write_stage.seq_d;
      ind_ram[write_stage.path] := write_stage.ind_d;
    end;
    forward := write_stage;
    write_stage := computed;
    read_stage := incoming;
  end;
end;

-- CHECKS
invariant "drained RAM equals the reference"
  pipeline_empty() ->
    (same_record(seq_ram, seq_ref, algorithm = VECTOR)
     & same_record(ind_ram[0], ind_ref[0], false)
     & same_record(ind_ram[1], ind_ref[1], false));

liveness "pipeline drains with no copy in flight"
  pipeline_empty() & lag[0] = 0 & lag[1] = 0;
