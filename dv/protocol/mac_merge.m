-- MAC merge framing, verify handshake and reassembly over a lossy link.

-- SIZES
-- Lengths are in 64-byte units. A fragment may end once it holds one unit
-- and at least one unit of the frame remains.
const
  MAX_LEN: 3;          -- up to three fragments
  MIN_FRAG: 1;
  MIN_REST: 1;
  TAIL_UNITS: 1;       -- preemptable units allowed ahead of a waiting express frame
  CHAN_DEPTH: 2;
  GHOST_IDS: 4;        -- the frame count doubles as the ghost identity
  STALE: GHOST_IDS;    -- reassembly holds the head of a frame whose tail was lost
  VERIFY_TRIES: 2;

type
  ghost_t: 0..GHOST_IDS - 1;
  len_t: 0..MAX_LEN;
  mod4_t: 0..3;
  depth_t: 0..CHAN_DEPTH;
  slot_t: 0..CHAN_DEPTH - 1;

  kind_t: enum { PK_EXPRESS, PK_WHOLE, PK_START, PK_CONT, PK_VERIFY, PK_RESPOND };
  ending_t: enum { END_CRC, END_MCRC };
  verify_t: enum { VS_VERIFYING, VS_SUCCEEDED, VS_FAILED };
  rx_state_t: enum { RX_IDLE, RX_ASSEMBLING };

  -- Fields a kind does not use stay undefined. The ghost identity and unit
  -- range stand in for the CRC, which covers every byte of the frame so far.
  -- Whole frames also take a frame count, which never shows on the wire.
  packet_t: record
    kind: kind_t;
    frame_count: mod4_t;    -- start, continuation
    frag_count: mod4_t;     -- continuation
    ending: ending_t;       -- start, continuation
    ghost: ghost_t;         -- whole, start, continuation
    first: len_t;           -- start, continuation
    last: len_t;            -- start, continuation
    bad: boolean;           -- corrupted on the link
  end;

  -- Fate of one preemptable frame, kept while any of it is in flight.
  fate_t: record
    live: boolean;
    damaged: boolean;
    seen: boolean;
    delivered: boolean;
    counted: boolean;
  end;

var
  -- TRANSMITTER
  verify_state: verify_t;
  verify_tries: 0..VERIFY_TRIES;
  verify_due: boolean;
  respond_due: boolean;
  hold: boolean;

  open: boolean;             -- a preemptable frame is started and not finished
  whole: boolean;            -- the open frame goes unfragmented with an express SFD
  in_fragment: boolean;      -- a fragment of the open frame is on the wire
  tx_len: len_t;
  sent: len_t;
  frag_sent: len_t;
  frag_first: len_t;
  tx_frame_count: mod4_t;    -- also the ghost of the open frame, or of the next one
  tx_frag_count: mod4_t;
  express_waiting: boolean;
  waited_units: len_t;

  -- LINKS
  chan: array [slot_t] of packet_t;
  chan_used: depth_t;
  reverse_respond: boolean;  -- respond from the partner in flight

  -- RECEIVER
  rx_state: rx_state_t;
  rx_frame_count: mod4_t;
  rx_frag_count: mod4_t;
  rx_ghost: 0..GHOST_IDS;    -- frame whose bytes the running CRC covers
  rx_units: len_t;

  fate: array [ghost_t] of fate_t;

-- HELPERS
function active(): boolean;
begin
  return verify_state = VS_SUCCEEDED;
end;

function must_cut(): boolean;
begin
  return in_fragment & active() & !whole & (express_waiting | hold)
         & frag_sent >= MIN_FRAG & tx_len - sent >= MIN_REST;
end;

function in_chan(g: ghost_t): boolean;
begin
  for i: slot_t do
    if i < chan_used then
      if (chan[i].kind = PK_WHOLE | chan[i].kind = PK_START
          | chan[i].kind = PK_CONT) & chan[i].ghost = g then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure push(p: packet_t);
begin
  assert chan_used < CHAN_DEPTH "push into a full link";
  chan[chan_used] := p;
  chan_used := chan_used + 1;
end;

procedure pop();
begin
  for i: slot_t do
    if i + 1 < chan_used then
      chan[i] := chan[i + 1];
    end;
  end;
  chan_used := chan_used - 1;
  undefine chan[chan_used];
end;

procedure damage_head();
begin
  if chan[0].kind = PK_WHOLE | chan[0].kind = PK_START
     | chan[0].kind = PK_CONT then
    fate[chan[0].ghost].damaged := true;
  end;
end;

procedure clear_rx();
begin
  rx_state := RX_IDLE;
  undefine rx_frame_count;
  undefine rx_frag_count;
  undefine rx_ghost;
  undefine rx_units;
end;

procedure abandon(g: ghost_t);
begin
  fate[g].counted := true;
  if rx_state = RX_ASSEMBLING & rx_ghost != STALE then
    fate[rx_ghost].counted := true;
  end;
  clear_rx();
end;

procedure deliver(g: ghost_t);
begin
  assert !fate[g].damaged "damaged preemptable frame delivered";
  assert !fate[g].delivered "preemptable frame delivered twice";
  fate[g].delivered := true;
end;

-- Close the books on every frame of which nothing is left in flight.
procedure settle();
begin
  for g: ghost_t do
    if fate[g].live & !(open & tx_frame_count = g) & !in_chan(g)
       & !(rx_state = RX_ASSEMBLING & rx_ghost = g) then
      if !fate[g].damaged then
        assert fate[g].delivered "clean preemptable frame not delivered";
      end;
      if fate[g].seen & !fate[g].delivered then
        assert fate[g].counted "preemptable frame neither delivered nor counted";
      end;
      fate[g].live := false;
      fate[g].damaged := false;
      fate[g].seen := false;
      fate[g].delivered := false;
      fate[g].counted := false;
    end;
  end;
end;

procedure fragment_out(final: boolean);
var p: packet_t;
begin
  undefine p;
  if frag_first = 0 then
    p.kind := PK_START;
  else
    p.kind := PK_CONT;
    p.frag_count := tx_frag_count;
    tx_frag_count := (tx_frag_count + 1) % 4;
  end;
  p.frame_count := tx_frame_count;
  p.ghost := tx_frame_count;
  p.first := frag_first;
  p.last := sent;
  p.bad := false;
  if final then
    p.ending := END_CRC;
  else
    p.ending := END_MCRC;
  end;
  push(p);
  in_fragment := false;
  frag_sent := 0;
  undefine frag_first;
end;

startstate "reset"
begin
  verify_state := VS_VERIFYING;
  verify_tries := 0;
  verify_due := true;
  respond_due := false;
  hold := false;

  open := false;
  whole := false;
  in_fragment := false;
  undefine tx_len;
  sent := 0;
  frag_sent := 0;
  undefine frag_first;
  tx_frame_count := 0;
  undefine tx_frag_count;
  express_waiting := false;
  waited_units := 0;

  for i: slot_t do
    undefine chan[i];
  end;
  chan_used := 0;
  reverse_respond := false;

  clear_rx();
  for g: ghost_t do
    fate[g].live := false;
    fate[g].damaged := false;
    fate[g].seen := false;
    fate[g].delivered := false;
    fate[g].counted := false;
  end;
end;

-- ENVIRONMENT
rule "express frame queued"
  !express_waiting
==>
begin
  express_waiting := true;
  waited_units := 0;
end;

rule "hold toggles"
  true
==>
begin
  hold := !hold;
end;

rule "partner sends verify"
  !respond_due
==>
begin
  respond_due := true;
end;

-- VERIFY
rule "verify timer expires"
  verify_state = VS_VERIFYING & !verify_due
==>
begin
  if verify_tries < VERIFY_TRIES then
    verify_tries := verify_tries + 1;
    verify_due := true;
  else
    verify_state := VS_FAILED;
    verify_due := false;
    verify_tries := 0;
  end;
end;

rule "respond reaches transmitter"
  reverse_respond
==>
begin
  reverse_respond := false;
  if verify_state = VS_VERIFYING then
    verify_state := VS_SUCCEEDED;
    verify_due := false;
    verify_tries := 0;
  end;
end;

rule "respond lost"
  reverse_respond
==>
begin
  reverse_respond := false;
end;

-- TRANSMIT ARBITRATION
-- Order at a packet boundary: express, respond, verify, preemptable data.
rule "send express"
  express_waiting & !in_fragment & chan_used < CHAN_DEPTH
==>
var p: packet_t;
begin
  undefine p;
  p.kind := PK_EXPRESS;
  p.bad := false;
  push(p);
  express_waiting := false;
  waited_units := 0;
end;

rule "send respond"
  respond_due & !express_waiting & !in_fragment & chan_used < CHAN_DEPTH
==>
var p: packet_t;
begin
  undefine p;
  p.kind := PK_RESPOND;
  p.bad := false;
  push(p);
  respond_due := false;
end;

-- Verify goes only between frames, since no fragment is open before it succeeds.
rule "send verify"
  verify_state = VS_VERIFYING & verify_due & !express_waiting & !respond_due
  & !open & chan_used < CHAN_DEPTH
==>
var p: packet_t;
begin
  undefine p;
  p.kind := PK_VERIFY;
  p.bad := false;
  push(p);
  verify_due := false;
end;

ruleset len: 1..MAX_LEN do
  rule "start preemptable frame"
    !open & !express_waiting & !respond_due
    & !(verify_state = VS_VERIFYING & verify_due)
    & !(active() & hold)
  ==>
  begin
    -- A frame held only by reassembly has lost its tail, so its identity
    -- can be given up before it is counted.
    alias old: fate[tx_frame_count] do
      if old.live then
        assert !in_chan(tx_frame_count) & rx_state = RX_ASSEMBLING
               & rx_ghost = tx_frame_count "ghost identity reused while in flight";
        assert old.seen & old.damaged & !old.delivered
               "stale frame in reassembly has an unexpected fate";
        rx_ghost := STALE;
        old.damaged := false;
        old.seen := false;
        old.counted := false;
      end;
    end;
    fate[tx_frame_count].live := true;
    open := true;
    whole := !active();
    in_fragment := true;
    tx_len := len;
    sent := 0;
    frag_sent := 0;
    frag_first := 0;
    tx_frag_count := 0;
  end;
end;

rule "resume preemptable frame"
  open & !in_fragment & !express_waiting & !respond_due & !hold
==>
begin
  in_fragment := true;
  frag_sent := 0;
  frag_first := sent;
end;

-- Data goes one unit per step so that an express frame can arrive between units.
rule "send preemptable unit"
  in_fragment & !must_cut() & !(sent + 1 = tx_len & chan_used = CHAN_DEPTH)
==>
var p: packet_t;
begin
  sent := sent + 1;
  frag_sent := frag_sent + 1;
  if express_waiting & active() & !whole then
    waited_units := waited_units + 1;
    assert waited_units <= TAIL_UNITS "express frame waited past the tail";
  end;

  if sent = tx_len then
    if whole then
      undefine p;
      p.kind := PK_WHOLE;
      p.ghost := tx_frame_count;
      p.bad := false;
      push(p);
      in_fragment := false;
      frag_sent := 0;
      undefine frag_first;
    else
      fragment_out(true);
    end;
    open := false;
    whole := false;
    undefine tx_len;
    sent := 0;
    undefine tx_frag_count;
    tx_frame_count := (tx_frame_count + 1) % 4;
  end;
end;

rule "preempt fragment"
  must_cut() & chan_used < CHAN_DEPTH
==>
begin
  fragment_out(false);
end;

-- LINK FAULTS
rule "link drops packet"
  chan_used > 0
==>
begin
  damage_head();
  pop();
  settle();
end;

rule "link corrupts packet"
  chan_used > 0 & !chan[0].bad
==>
begin
  damage_head();
  chan[0].bad := true;
end;

-- RECEIVER
rule "receive packet"
  chan_used > 0
==>
var p: packet_t;
begin
  p := chan[0];
  pop();

  switch p.kind
  case PK_EXPRESS:

  -- Verify and respond never touch reassembly.
  case PK_VERIFY:
    if !p.bad then
      reverse_respond := true;
    end;

  case PK_RESPOND:

  case PK_WHOLE:
    fate[p.ghost].seen := true;
    if p.bad then
      fate[p.ghost].counted := true;
    else
      deliver(p.ghost);
    end;

  -- Reassembly errors are allowed only where the link damaged a frame.
  case PK_START:
    fate[p.ghost].seen := true;
    if rx_state = RX_ASSEMBLING then
      assert rx_ghost = STALE | fate[rx_ghost].damaged
        "start fragment cut into a frame on an intact link";
      if rx_ghost != STALE then
        fate[rx_ghost].counted := true;
      end;
      clear_rx();
    end;
    if p.bad then
      fate[p.ghost].counted := true;
    elsif p.ending = END_CRC then
      deliver(p.ghost);
    else
      rx_state := RX_ASSEMBLING;
      rx_frame_count := p.frame_count;
      rx_frag_count := 0;
      rx_ghost := p.ghost;
      rx_units := p.last;
    end;

  case PK_CONT:
    fate[p.ghost].seen := true;
    if rx_state = RX_IDLE then
      assert fate[p.ghost].damaged "continuation without a start on an intact link";
      fate[p.ghost].counted := true;
    elsif p.frame_count != rx_frame_count | p.frag_count != rx_frag_count then
      assert fate[p.ghost].damaged | rx_ghost = STALE | fate[rx_ghost].damaged
        "count mismatch on an intact link";
      abandon(p.ghost);

    -- The trailer matches the running CRC only if these bytes continue the
    -- same frame and arrived intact.
    elsif p.bad | p.ghost != rx_ghost | p.first != rx_units then
      abandon(p.ghost);
    elsif p.ending = END_MCRC then
      rx_frag_count := (rx_frag_count + 1) % 4;
      rx_units := p.last;
    else
      deliver(rx_ghost);
      clear_rx();
    end;
  end;

  settle();
end;

invariant "preemptable frames only fragment while active"
  open -> (whole | active());

-- PROGRESS
liveness "link drains with nothing waiting"
  !express_waiting & !open & rx_state = RX_IDLE & chan_used = 0;
