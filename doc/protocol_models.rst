Protocol models
===============

The MAC merge sublayer and FRER sequence recovery carry ordering and replay
rules that are easy to get wrong in RTL, so we checked both with Murphi models
before their units were designed. The models are explicit-state and are
checked by Rumur. The first is a message model of one MAC merge link. The
second is a cycle-by-cycle model of the recovery read-modify-write pipeline at
commit, set against an atomic reference.

Both run with ``make model``, which needs the distribution package ``rumur``
and a C compiler and installs nothing. The generated verifiers are compiled
with ``-O2 -mcx16``, and everything they write goes to ``build/model/``. A
model fails the target if it reports an error or if it has not finished
after five minutes. The target is not part of CI.

Results
-------

Measured on an 8-core machine over several runs, without the compile step,
which adds a few seconds. State search uses every core, while the liveness
pass that follows it runs on one.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Wall time
     - Result
   * - ``mac_merge.m``
     - 2,013,768
     - 11,732,296
     - 33 to 43 s
     - no error
   * - ``frer_recovery.m``
     - 2,587,680
     - 9,830,846
     - 60 to 69 s
     - no error

MAC merge model
---------------

The model holds one transmitter, the link to the partner, the partner's
receiver, and a reverse link that carries only respond mPackets. It runs
forever, and every mPacket on the link is tagged with a ghost identity of its
frame and the range of units it carries. Those two stand in for the CRC: a
trailer matches the running CRC only if the receiver has assembled an unbroken
run of one frame's units and the mPacket arrived intact.

The transmitter sends:

- express frames at any time they are queued, at the next mPacket boundary
- preemptable frames of one to three units, one unit per step, so that an
  express frame or a hold can arrive between any two units
- verify mPackets while verification runs, with a retry after each timeout
  and failure after two retries
- respond mPackets whenever the partner has sent a verify

The link may drop the oldest mPacket or corrupt it, at any time and any number
of times, and the reverse link may drop a respond. The receiver applies the
reassembly rules below, and a packet kind that its state does not expect is
counted, never ignored silently.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Model
     - Design
   * - length unit
     - 64 bytes
     - byte
   * - fragment limit
     - 1 unit sent in the fragment, 1 unit left
     - 60 bytes sent, 64 bytes left
   * - frame length
     - 1 to 3 units
     - 64 to 1,522 bytes
   * - frame count and fragment count
     - modulo 4
     - modulo 4
   * - link depth
     - 2 mPackets
     - not applicable
   * - verify retries
     - 2
     - set by software

Checks
~~~~~~

- A preemptable frame is delivered only whole, only if none of its mPackets
  was lost or damaged, and at most once.
- A frame with no lost or damaged mPacket is delivered.
- A frame of which the receiver saw any part and did not deliver is counted
  by at least one error counter.
- A reassembly error (a start fragment cutting into a frame, a continuation
  without a start, a count mismatch) happens only where the link damaged a
  frame.
- While preemption is active, at most one unit of preemptable data (one
  fragment's minimum) goes out while an express frame waits.
- Fragmentation happens only while preemption is active.
- From every state the link can drain to one with no express frame waiting,
  no preemptable frame open and reassembly idle.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

- The fragment count does not wrap, because a three-unit frame has at most
  three fragments. Six units are needed to wrap it. Four units already took
  12 million states and three minutes, and six did not finish in five.
- The 60 and 64 byte thresholds collapse into one unit, so the model cannot
  show the non-fragmentable tail of up to 123 bytes. The scheduler carries
  that bound (147 byte times), and its testbench checks it.
- Verify and respond take no wire time, and the partner's verify process is
  not modelled, only its verify mPackets arriving.
- Software restart of verification, link down and MAC merge reset.
- The reassembly timeout does not exist in the design (see below).

FRER recovery model
-------------------

The model has one compound stream with two member streams, on ports A and B.
A talker numbers frames and sends a copy on each path. Each path delivers its
copies in order, may lose any of them, and may repeat its oldest one. Copies
reach commit in any interleaving of the two paths.

The pipeline is modelled cycle by cycle with its RAMs, which return the old
data when a read and a write meet on one address:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Action
   * - c
     - commit reads the stream record and the member record
   * - c+1
     - read data arrives, the forwarding register replaces a record whose
       address matches the last write, the update starts
   * - c+2
     - the update finishes and the records are written, the next commit may
       read
   * - c+3
     - the forwarding register holds the records written in c+2

A reference applies the same update atomically at commit, in commit order. The
stream record is shared by both members and the member records are not, so
forwarding is exercised both with and without an address match.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Model
     - Design
   * - sequence space
     - 8
     - 65,536
   * - vector history length
     - 4
     - up to 32
   * - copies a path may hold back
     - 3 for vector, 1 for match
     - set by the network
   * - cycles between commits
     - 2
     - 2
   * - streams
     - 1 compound stream, 2 members
     - 1,024

Every stored number is kept relative to the talker's next number, and sending
rotates them. This removes the rotation symmetry, so every position of the
wrap is covered by one state, including the wrap while one path loses every
copy.

Checks
~~~~~~

- The pipelined pass or discard decision of every frame equals the
  reference's.
- When the pipeline is empty, every RAM record equals the reference record.
- No frame passes twice.
- From every state the pipeline can drain with no copy left on either path.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

- Member records never time out. Their reset timeout uses the same mechanism
  as the stream record's, and including it took the model past five minutes.
- A sequence space of 16 ran past five minutes, in the liveness pass, even
  with two held-back copies. At 8, a loss burst on both paths of more than
  four frames aliases onto the history (see the second counterexample), so the
  talker is held back until a reset timeout once its next number is more than
  four ahead of the recovered one.
- Latent error detection, counters, sequence generation and R-tag handling.
- A second compound stream. The member records already cover the case where
  the forwarding address does not match.

Decisions
---------

These become rules of the unit specifications.

MAC merge:

- While preemption is not active, preemptable frames go whole with an express
  SFD and are never fragmented. Whether such a frame advances the frame count
  is free, because the count never appears on the wire for it.
- At an mPacket boundary the transmitter sends, in order: a waiting express
  frame, a respond, a verify, then preemptable data.
- A preemptable fragment is ended at the earliest point allowed by the
  fragment limits when an express frame waits or hold is asserted, and only
  while preemption is active. A pending respond does not end a fragment.
- A respond goes at the next mPacket boundary, also between fragments of a
  preempted frame. A hold can keep a preempted frame open for a whole gate
  window, and waiting for the frame to finish would delay the respond by that
  long. With resumption waiting behind a pending respond, as in the order
  above, a respond held to the end of the frame deadlocks the link (see the
  planted faults). Verify goes only when no preemptable frame is open.
- The receiver handles SMD-V and SMD-R outside reassembly. Neither ends or
  disturbs a frame being reassembled.
- An SMD-S while a frame is in reassembly discards that frame, counts one
  reassembly error, and starts the new frame.
- An SMD-C while no frame is in reassembly is discarded and counted as an SMD
  error, once per fragment.
- An SMD-C with a wrong frame count or fragment count discards the frame in
  reassembly and the fragment, counts one reassembly error, and returns to
  idle, so later fragments of that frame count as SMD errors.
- A fragment whose trailer matches neither the running CRC nor the mCRC
  discards the frame and counts it. An mCRC keeps reassembly open and a CRC
  ends the frame.
- Reassembly has no timeout. A frame whose tail was lost stays in reassembly
  until the next SMD-S or SMD-C, and is counted then. Its cells stay held in
  the preemptable lane until that point.
- A respond that arrives after verification has failed is ignored until
  software restarts verification.

FRER recovery:

- Commit takes at most one frame every two cycles. With one forwarding
  register, a commit in the next cycle reads a record whose update is still in
  flight (see the planted faults).
- The forwarding register holds the address and contents of the last write of
  each recovery RAM, including the time of the last accepted frame. The member
  record is forwarded only when handle and ingress port both match.
- Individual recovery keeps one record per member stream, indexed by stream
  handle and ingress port, and runs the match algorithm. Sequence recovery
  keeps one record per compound stream. A record shared by the members would
  discard the second path's copy in the individual stage, so per-member
  counts and latent error detection would see only one path. A frame that
  individual recovery discards leaves the stream record unchanged.
- The reset timeout is applied inside the same read-modify-write. The record
  keeps the time of its last accepted frame, and commit resets the record
  before the algorithm runs if the timeout has passed, counting the reset at
  that frame. Nothing else writes the recovery RAM, so no sweep can collide
  with an update in flight. The stored time must not wrap within the service
  life of a stream (PTP seconds and milliseconds are enough), because a
  wrapped time would make a stale record look fresh.
- Software must set the reset timeout above the largest skew between the
  paths of a stream. A copy that arrives after a reset is taken as new, so a
  shorter timeout lets a late copy pass twice.
- The match algorithm is only for streams whose copies of one frame all
  arrive before any copy of the next. The model holds the talker back to
  that, and with more skew match recovery passes late copies again.
- Rogue frames (distance of at least the history length either way) change
  nothing in the record, including the time of the last accepted frame.
- The history length must stay well below half the sequence space. With 8
  numbers and a history of 4, a new frame five ahead of the recovered number
  reads as an old one inside the history.

Counterexamples and directed tests
----------------------------------

Each counterexample the models produced while they were written is listed
with the directed test it becomes.

Stale frame in reassembly across a frame count wrap (MAC merge)
   The model's ghost identity ran out when the receiver still held the head
   of a frame whose tail was lost while four more frames were lost whole. The
   design must treat the fifth frame's continuation, which carries the same
   frame count, as a mismatch.

   Stimulus: with preemption active, send frame F0 (frame count 0) cut into a
   start fragment and one continuation. Drop the continuation on the link.
   Send F1, F2 and F3 and drop all their mPackets, then send F4 (frame count 0
   again) in two fragments and drop its start fragment.

   Expected: the continuation of F4 (frame count 0, fragment count 0) is
   discarded because its mCRC does not match the running CRC of F0's bytes.
   F0 and F4 are counted as errors, nothing is delivered, and the next frame
   is delivered normally.

Sequence number aliasing in a small space (FRER)
   With 8 numbers and a history of 4, the model first let one frame pass
   twice. Number 0 passed, frames 1 to 4 were lost on both paths, frame 5
   arrived on path A and read as three behind, so it passed without moving
   the recovered number. Frame 3, held back on path B, then moved the
   recovered number to 3 and shifted frame 5's history bit out, and frame 5
   from path B passed again. With 16-bit numbers this needs a history above
   of about 32,000 and cannot happen, but the unit can be tested for the rule.

   Stimulus: vector recovery with history 32. Pass number N on path A. Lose
   numbers N+1 to N+65,503 on both paths, then offer N+65,504 (32 behind
   after the wrap) on A and on B.

   Expected: the first copy is discarded as rogue and so is the second. The
   record is unchanged and nothing passes until a number within 31 ahead of N
   arrives or the reset timeout passes.

Timeout blocked by an expired record (FRER, model only)
   An early version advanced one time base for every record, and the model
   deadlocked once a member record had expired with no frame to reset it.
   The fix is in the model (time per record) and needs no test.

Planted faults
--------------

Each check was shown to fail on a fault planted in a copy of the model. These
are the directed tests for the unit testbenches.

.. list-table::
   :header-rows: 1

   * - Planted fault
     - Check that failed
     - Directed test and expected outcome
   * - no forwarding at the read stage
     - decision differs from the reference
     - both copies of one number commit two cycles apart, A then B. The copy
       from B is discarded and one frame passes.
   * - forwarding without the address compare
     - decision differs from the reference
     - path A passes number n, path B passes n+1, and two cycles later A
       repeats n. Individual recovery of A discards the repeat and counts it
       against A, and A's member record still holds n.
   * - commit every cycle with one forwarding register
     - decision differs from the reference
     - an assertion in the unit that two commits are never in adjacent
       cycles, plus back-to-back copies at the highest offered rate.
   * - reset timeout allowed while a copy is still on a path
     - frame passed twice
     - timeout set above the skew. A passes n, B's copy of n arrives before
       the timeout and is discarded. After a silence longer than the timeout,
       one reset is counted at the next frame and that frame passes.
   * - talker not held back after a long loss burst
     - frame passed twice
     - the aliasing test above.
   * - receiver without fragment count and CRC chain checks
     - damaged frame delivered
     - drop the middle fragment of a three-fragment frame. Nothing is
       delivered and one reassembly error is counted.
   * - SMD-S in reassembly that does not count the old frame
     - frame neither delivered nor counted
     - drop the last fragment of frame F, then send frame G. G is delivered
       and one reassembly error is counted for F.
   * - match recovery with two copies held back per path
     - frame passed twice
     - none, since the rule binds the network. The match algorithm is
       documented for streams without skew beyond one frame.
   * - respond sent only between frames
     - link cannot drain (liveness)
     - preempt a frame with an express frame, then deliver a verify from the
       partner while the frame is held. The respond goes before the rest of
       the frame, and the frame completes.
   * - transmitter that ends fragments for hold only
     - express frame waited past the tail
     - queue an express frame just after a long preemptable frame starts,
       with preemption active. The fragment ends at the first point where it
       holds 60 bytes and 64 bytes of the frame remain, and the express frame
       follows it.

With only one of the two receiver checks removed (fragment count, or the CRC
chain), the model still passed. At these sizes each one alone catches every
lost fragment, and the tests above exercise both. A single member record
shared by both paths also passed every check, so the case for per-member
records rests on counting and latent error detection, as stated above.
