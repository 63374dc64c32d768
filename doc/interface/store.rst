Store
=====

The store (``mtn_store``) takes the frames of every ingress lane into the
shared cell buffer, sends the first cell of each frame to the forwarding
pipeline, and commits each frame once its last word is in the buffer and its
decision has arrived. Commit drops the frame or enqueues one copy per
destination port. The read engine of the egress side reads the cells of each
copy through the store's read slots and releases the copy when it is done.
The last release of a frame returns its cell chain to the free list.

The buffer holds N_CELLS cells of 64 bytes (4,096 in the cell switch, 512 in
the drive bridge) in four banks of single-port RAM. Bank k holds word k
(bytes 16k to 16k+15) of every cell, at the cell's index. A rotor gives bank
(t mod 4) to the write side and bank ((t+2) mod 4) to the read side in cycle
t, counted from reset. A cell write starts in phase 0 and a cell read in
phase 2, and each takes a slot of four cycles even when the cell is partial.
One cell write and one cell read complete every slot.

Ports
-----

.. list-table:: ``mtn_store`` (core domain)
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - core clock and its synchronized reset
   * - ``now_i``
     - in
     - master time, stamped on host frames
   * - ``time_bcast_i``
     - in
     - master time and pending step, for the stream gates of policing
   * - ``lane_valid_i``, ``lane_word_i``, ``lane_ready_o``
     - in, in, out
     - one ``lane_word_t`` stream per ingress lane (lane 2p express and
       2p+1 preemptable of line port p, lane 2*N_LINE_PORTS the host)
   * - ``rx_flush_i``
     - in
     - one pulse per line port: the rx side of the port was reset
   * - ``rx_lost_i``
     - in
     - per line port, frames that the reset lost in the port's rx lanes,
       valid in the ``rx_flush_i`` pulse and zero otherwise
   * - ``hdr_valid_o``, ``hdr_o``
     - out
     - first cell of a frame to the forwarding pipeline (``hdr_req_t``)
   * - ``dec_valid_i``, ``dec_i``
     - in
     - decisions (``decision_t``), in header order
   * - ``learn_valid_o``, ``learn_o``
     - out
     - learn request of a good frame
   * - ``enq_valid_o``, ``enq_o``
     - out
     - one copy per cycle at most (``enqueue_t``), never refused
   * - ``rd_slot_o``
     - out
     - high in the cycle before each read slot
   * - ``rd_req_valid_i``, ``rd_req_cell_i``, ``rd_req_lane_i``
     - in
     - cell read, presented while ``rd_slot_o`` is high
   * - ``rd_word_valid_o``, ``rd_word_o``, ``rd_word_lane_o``,
       ``rd_word_index_o``
     - out
     - the four words of each read cell
   * - ``rd_next_o``
     - out
     - link of the read cell, valid with ``rd_word_index_o`` = 0
   * - ``rel_valid_i``, ``rel_i``
     - in
     - release of one copy (``release_t``), at most one per cycle
   * - ``sev_valid_o``, ``sev_o``
     - out
     - one ingress event per frame that had a decision
   * - ``tsev_valid_o``, ``tsev_o``
     - out
     - gPTP event received, for each good frame with ``ptp_event``
   * - ``port_use_o``
     - out
     - cells held per ingress line port, for pause
   * - ``tbl_req_i``, ``tbl_rsp_o``
     - in, out
     - table commands 0x10 to 0x1f: ``TBL_FRER_STREAM``, ``TBL_FRER_SEQ`` and
       ``TBL_FRER_IND`` go to replication, ``TBL_PSFP_FILTER``,
       ``TBL_PSFP_METER`` and ``TBL_PSFP_GATE`` to policing, any other is
       answered ``TBL_BAD_TABLE``
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - registers of region ``REGION_BUF`` (0x04000)
   * - ``frer_reg_req_i``, ``frer_reg_rsp_o``
     - in, out
     - registers of region ``REGION_FRER`` (0x08000)
   * - ``psfp_reg_req_i``, ``psfp_reg_rsp_o``
     - in, out
     - registers of region ``REGION_PSFP`` (0x09000), served by ``mtn_psfp``
   * - ``init_done_o``
     - out
     - high once the free list has been built and the policing and
       replication RAMs have been swept after reset
   * - ``irq_frer_latent_o``
     - out
     - one-cycle pulse per latent error found (``IRQ_FRER_LATENT``)
   * - ``irq_psfp_o``
     - out
     - interrupt pulse of policing (``IRQ_PSFP``)

Write side
----------

Every lane has a staging FIFO of 8 words in the core domain. A lane asks for
a write slot when it holds a whole cell (four words) or the end of a frame,
and only if the cell is admitted (see Admission). The arbiter decides in
phase 3 for the slot that starts in the next cycle. It serves four groups in
this order:

1. the express lanes of 10 Gb/s ports (ports ``N_GMII`` and above),
2. the express lanes of 1 Gb/s ports,
3. the preemptable lanes,
4. the host lane.

Each of the first three groups has a round-robin pointer, which holds a port
number and is reset to port 0. Within its group the arbiter grants the
first asking lane at or above the pointer's port, wrapping from port
N_LINE_PORTS - 1 to port 0, and then moves the group's pointer to the port
after the granted one. A grant to another group leaves the pointer where it
is. The lane that holds the slot in progress does not ask for the next one,
so one lane gets at most every other slot, which is still twice the rate of
a 10 Gb/s lane.

A slot writes the lane's words in phases 0 to 3 into the cell taken from the
free list, and stops after the frame's last word. The first slot of a frame
also captures the header. ``hdr_o`` is sent in the cycle after the slot with
the head cell, the lane's port and lane, up to 64 header bytes, the ingress
timestamp and, for the host lane, the host metadata of the first word's
side field. Line lanes carry their timestamp in the first word's side field.
The host lane is stamped with ``now_i`` when its first word is accepted.

The chain link of every further cell is written in phase 0 of its slot, so
a frame's cells are chained in the link RAM as they are written. A lane
keeps the frame in reception and up to three complete frames waiting for
commit (4 frames in all). A fifth frame does not start until commit takes
the oldest one.

``lane_ready_o`` is low while the lane's staging is full, until the free list
is built, and while a port reset of the lane is pending.

A frame from a line lane never takes more than 32 cells, because the MAC
cuts every frame at its ``MAX_LENGTH``, which cannot exceed 2,048 bytes, and
writes at most 128 words of it. A good frame is then at most 2,044 stored
bytes (``MAX_STORED_BYTES``). A host frame is closed after 2,008 bytes (see
Host port). A frame over 32 cells is asserted against, not handled.

Sizing
^^^^^^

At full line rate on every port the write slots are busy 46% of the time
with 64-byte frames, 88% with frames of 65 stored bytes (two cells each) and
61% with 1,518-byte frames. With 64-byte frames a 10 Gb/s lane and its port
hold at least 37 words between them (8 staged, 21 in the core-side RAM of
the receive crossing and 8 in its crossing FIFOs), which is 169 cycles (42
slots) of the lane. A 1 Gb/s lane holds 33 words (4 in the crossing FIFOs),
which last about ten times longer. A preemptable lane is served, round
robin, in the slots that the express lanes leave.

The wait of an express lane counts from the cycle in which it asks to the
end of the slot that writes its cell. An express lane of a 10 Gb/s port
waits at most 3 slots (33.3 ns): the rest of the slot in progress, one slot
of the other 10 Gb/s express lane, and its own slot. An express lane of a 1
Gb/s port waits behind the 10 Gb/s express lanes and each other 1 Gb/s
express lane once. A 10 Gb/s express lane is served within 2 slots of
asking and gets a cell at most every 4.6 slots from its MAC, so it never
holds more than one cell waiting, and the two take at most 2 slots plus 43%
of the slots that follow. With the slot in progress, the 7 other 1 Gb/s
express lanes and its own slot, a 1 Gb/s express lane waits at most 20
slots (222 ns).

A frame of two cells (65 to 128 stored bytes) completes both cells within a
few ns, and its last cell asks again only after the slot of its first. When
the other express lanes of its speed end two-cell frames at the same time,
the last cell waits for the second cell of each of them as well. Counted
from the frame's last byte, a 10 Gb/s express lane then waits at most 5
slots (55.6 ns), and a 1 Gb/s express lane 34 slots (378 ns): the slot in
progress, two cells of each of the 7 other 1 Gb/s express lanes, its own two
and 2 slots of the 10 Gb/s express lanes, 19 slots on the 56.5% of the slots
that the 10 Gb/s express lanes leave. The tests below show no loss at full
line rate on every port with 64-byte, 65-byte and 1,518-byte frames, with
each frame on a randomly chosen lane of its port.

Decisions
---------

Decisions are matched to frames by order. The forwarding pipeline returns
one decision per header, in header order, so the decisions of one lane come
in that lane's frame order. The store keeps each decision at the lane's next
frame slot and asserts that its head cell is the frame's head cell. The
latency of the forwarding pipeline does not matter. Once a decision has
arrived for the frame still in reception, its destinations, class and drop
reason steer the admission of the frame's further cells.

Admission
---------

Cells and queue entries are charged against per-port reserves of the
scheduled classes and against shared pools. Registers give the set of
scheduled classes, the reserve and the limit per port for each class, and
the two pool sizes. Reserves and limits apply to every port (the host port
included) with the same values.

Commit reads ``SCHED``, ``CELL_LIMIT``, ``ENTRY_LIMIT`` and ``ENTRY_RESERVE``
one cycle ahead of admission. A write of one of them applies to every frame
admitted from the cycle after the store answers the write, and a frame
admitted in the cycle of the answer is judged by the old value. The switch
gives the write response after that cycle.

Cells
^^^^^

Each cell is charged once, when its write slot is granted:

* Before the frame's decision has arrived, the cell goes to the cell pool
  if the pool has room. Otherwise the first cell of a frame goes to the
  lane's standing reserve of one cell, if that cell is not in use, and any
  other cell waits for the decision.
* Once the decision has arrived, a frame of a scheduled class takes the cell
  from the class's reserve when every destination port has room in its
  reserve for that class. The cell is then charged at every destination
  port. Otherwise the cell goes to the pool if the pool has room.
* A frame that finds neither is truncated. Its further words are discarded
  as they arrive, and commit drops it as congestion.
* A frame whose decision drops it (no destination, filter) is also
  discarded from that point, and dropped with the decision's reason.
* The lane's standing reserve is freed when commit takes the frame. Commit
  then charges that cell as above (reserve, else pool), or drops the frame
  as congestion if neither has room.

Policing and replication can change a frame after its cells were charged.
When a frame holds reserve cells and, at commit, it is yellow, its class was
changed by policing, or replication added destination ports that were not
charged during reception, its reserve cells are moved to the pool: they are
returned at every port of the decision's destination mask, in the
decision's class, and added to the pool count, which may then exceed
``CELL_POOL``. The frame then holds only pool cells. Such a frame, and
every yellow frame (``drop_eligible`` from policing), takes the lane's
standing cell from the pool only. A yellow frame never takes a reserve
queue entry (see below).

Room is judged from counts that are up to three cycles old. When two lanes
compete for the last pool cell, the lane that wins the write slot takes it,
and the other is truncated when it next asks, unless a release has made
room. A write slot and two commits fall within those three cycles at most,
so a pool or a reserve can exceed its size by up to three cells. Physical
cells never run out when the registers keep this budget (the free list
always keeps one cell):

  N_LANES + 1 + (CELL_POOL + 3) + (N_LINE_PORTS + 1) x (sum over the
  scheduled classes of CELL_RESERVE + 3) <= N_CELLS

The default pool, N_CELLS - N_LANES - 4 with no reserves, keeps it.

Queue entries
^^^^^^^^^^^^^

Commit decides every copy of a frame at once, in one cycle:

1. The copy to port p in class c is refused if the queue already holds
   ENTRY_LIMIT[c] copies, or if its cells plus the queue's cells would pass
   CELL_LIMIT[c]. The queue's cells count every queued copy in full.
2. A copy of a scheduled class takes an entry from the port's reserve if
   the port holds fewer than ENTRY_RESERVE[c] reserved entries of class c
   and the frame is not yellow.
3. The remaining copies take entries from the entry pool, in port order,
   while the pool has room. The others are refused.

A refused copy is removed from the copy mask at no cycle cost and counted in
the frame's ingress event and in the refused counter of its ingress port.
Its reserve cells at port p are returned. A frame whose copies are all
refused is dropped as congestion. The entries committed never exceed
ENTRY_POOL plus the reserves, so the egress side never runs out of entries
when ENTRY_POOL + (N_LINE_PORTS + 1) x (sum of ENTRY_RESERVE over the
scheduled classes) <= N_QENTRIES. The default pool is N_QENTRIES with no
reserves.

Every charge of a copy (its entry, its reserve cells at its port and its
cells in the queue count) is returned by its release. The pool cells of a
frame are returned when its last copy is released or when it is dropped.

Commit
------

Commit takes a frame when the frame's last word is in the buffer and its
decision has arrived. It takes one frame every two cycles at most. The
express lanes of 10 Gb/s ports are served first, then the express lanes of
1 Gb/s ports, each group round robin. The preemptable lanes and the host
lane share a third round robin. Within a lane frames commit in arrival
order.

A frame goes through fixed-latency stages, then waits in one of three
staging FIFOs (express lanes of 10 Gb/s ports, express lanes of 1 Gb/s
ports, and the others) for the admission register, which takes them in
that order. Frames are selected only while fewer than three 10 Gb/s express
frames, eight 1 Gb/s express frames or seven other frames, by the frame's
own kind, are between selection and admission, so a frame never waits for
a place held by a frame of another kind. The fixed-latency stages hold
frames of every lane in their order of selection, and a frame ahead of an
express frame there costs it nothing beyond the stages' own latency.

A kept frame leaves admission for one of three enqueue registers, one per
kind. The enqueue stage sends one copy per cycle, from the 10 Gb/s express
register whenever it holds a frame, from the 1 Gb/s express register in the
cycles that it leaves, and from the other register in the cycles that both
leave. A register takes the next frame in the cycle in which its last copy
leaves. A frame of a 1 Gb/s express lane, or of a preemptable or host lane,
is taken into the admission register only when its register is empty or
sends its last copy in that cycle. While the frame leaving admission in that
cycle goes to the same register, it is taken only if that frame has at most
two copies left by recovery and no register ahead of its own holds a frame.
It therefore moves on at the next admission and never holds a frame of a
higher kind back.

A 10 Gb/s express frame waits at most for the frame in the admission
register (2 cycles) and for the copies of the other 10 Gb/s express frame
being enqueued, never for the copies of a 1 Gb/s express frame or of a
frame of another lane. With up to 10 copies ahead and two of its own, its
last copy leaves within 14 cycles of its entry into the staging FIFO.

A 1 Gb/s express frame waits for the frames of the other 1 Gb/s express
lanes ahead of it, and the 10 Gb/s register takes every cycle that it needs
while the frame waits. The 10 Gb/s term is therefore bounded by rate. Each
10 Gb/s express lane delivers at most one frame every 24.2 cycles (64 bytes
at line rate), so with 10 copies per frame the two lanes take up to 20
copies in 24.2 cycles and leave 17.4% of the cycles. The 7 other 1 Gb/s
frames with 10 copies each and the frame's own two copies then leave within
415 cycles, plus the 2 cycles of the admission register, 417 cycles in all.
The 10 Gb/s lanes deliver about 17 frames each in that time. Copies of frames of lower kinds may be
enqueued before and after those of a frame, which keeps the order per queue
within each lane.

Last cells are written at most one per write slot, and commit selects a
frame every two cycles, so an express frame that is ready is selected within
4 cycles. Counted from its selection in cycle t:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - t
     - lane selected, decision read
   * - t + 1
     - receive errors, port reset, the decision's drop, truncation, empty
       destination mask
   * - t + 2
     - policing request and entry into replication
   * - t + 6
     - policing answer (``PSFP_LATENCY`` = 4 cycles after the request)
   * - t + 10
     - replication outcome, frame written to the staging FIFO
   * - t + 12 or later
     - admission, one frame every two cycles, express frames first
   * - admission + 1 and later
     - one copy per cycle, express copies first

A frame is dropped with the first reason that applies:

.. list-table::
   :header-rows: 1

   * - Order
     - Reason
     - Condition
   * - 1
     - ``DROP_PORT_RESET``
     - the frame was in reception when its port was reset
   * - 2
     - ``DROP_RX_ERROR``
     - ``eop_error`` set in the status of its last word
   * - 3
     - the decision's reason
     - ``DROP_NO_DEST`` or ``DROP_FILTER`` in the decision
   * - 4
     - ``DROP_CONGESTION``
     - truncated
   * - 5
     - ``DROP_NO_DEST``
     - empty destination mask in a decision without a reason
   * - 6
     - policing's reason
     - ``DROP_SDU``, ``DROP_STREAM_GATE`` or ``DROP_METER`` in the answer
   * - 7
     - ``DROP_FRER``
     - a returning copy of a generated stream, or every copy removed by
       recovery (see Replication and elimination)
   * - 8
     - ``DROP_CONGESTION``
     - no cell for the standing reserve cell, or every copy refused

A dropped frame's chain goes back to the free list. A kept frame is written
to the frame table (tail, cell count, references = copies, its reserve and
pool cells, the ports whose entry came from a reserve, the ingress port) and
its copies are enqueued one per cycle in port order, the copies of a 10
Gb/s express frame ahead of those of a 1 Gb/s express frame, and both ahead
of the copies still waiting from other lanes.

Policing
^^^^^^^^

Per-stream filtering and policing (``mtn_psfp``) is placed inside commit. It
gets one request (``psfp_req_t``: stream, ingress port, stored length,
decision class, decision DEI, ingress timestamp) for every frame that has a
stream and passed steps 1 to 5, two cycles after the frame's selection, so
requests come at most one every two cycles. Its answer comes exactly four
cycles later, in request order. A frame without a stream or already dropped
gets no request and keeps its decision unchanged. The answer acts as
follows:

* ``drop`` other than ``DROP_NONE`` drops the frame with that reason, and
  replication leaves its state untouched.
* ``ipv_valid`` replaces the decision's class by ``ipv``. The new class is
  the class of admission, of the queue counts and of every copy.
* ``drop_eligible`` marks the frame yellow: admission gives it no reserve
  cell and no reserve entry (see Admission), and every copy sets DEI in its
  outer tag.

Tag edits
^^^^^^^^^

Each copy carries the head cell, the class, the stream, the ingress
timestamp, the ingress port, the host reason and the host timestamp request.
The VLAN edit for port p follows the decision:

.. list-table::
   :header-rows: 1

   * - p in ``untag_mask``
     - Frame arrived
     - ``vlan_op``
     - ``wire_length``
   * - yes
     - VLAN tagged or priority tagged
     - ``VLAN_STRIP``
     - stored length - 4
   * - no
     - untagged
     - ``VLAN_INSERT``
     - stored length + 4
   * - no
     - priority tagged
     - ``VLAN_REWRITE`` (VID 0 becomes the classified VID)
     - stored length
   * - no
     - VLAN tagged, and the frame is yellow
     - ``VLAN_REWRITE`` (classified VID and PCP, DEI set)
     - stored length
   * - any other case
     -
     - ``VLAN_KEEP``
     - stored length

Host copies (port N_LINE_PORTS) are always ``VLAN_KEEP``. The edit carries the
classified VID and PCP, the decision's DEI or-ed with the yellow mark, and
the stored length. The R-tag edit for port p comes from the stream's
replication entry, and is ``RTAG_KEEP`` for frames that did not go through
replication:

.. list-table::
   :header-rows: 1

   * - Condition
     - ``rtag_op``
     - ``wire_length`` change
   * - p in the insert mask
     - ``RTAG_INSERT``
     - + 6, or 0 when the frame arrived with an R-tag, which is replaced
   * - p in the strip mask, frame arrived with an R-tag
     - ``RTAG_STRIP``
     - - 6
   * - any other case
     - ``RTAG_KEEP``
     - 0

``rtag_seq`` is the number given by sequence generation for a generated
frame, and the decision's R-tag sequence number for any other. The R-tag
masks apply to host copies as well, and the host port applies the edit
itself (see Host port).

Events
^^^^^^

For every frame that had a decision, commit sends one ingress event
(``STAT_INGRESS``) with the frame's reason, ingress port and stream, and
four copy counts that add up to the frame's copy count D (see Copy count in
the statistics unit):

.. list-table::
   :header-rows: 1

   * - Field
     - Frame dropped at steps 1 to 7
     - Any other frame
   * - ``reason``
     - the reason of the step
     - ``DROP_CONGESTION`` when no copy was enqueued, else ``DROP_NONE``
   * - ``copies``
     - 0
     - copies enqueued
   * - ``dropped``
     - D
     - 0
   * - ``refused``
     - 0
     - copies not removed by recovery and not enqueued
   * - ``removed``
     - 0
     - copies removed by recovery

A frame that passes steps 1 to 7 and finds no cell for its standing reserve
thus has every copy that recovery left counted as refused. For a frame with
a stream, D needs the split mask of its replication entry, so a truncated
frame with a stream and a non-empty destination mask also enters
replication, which reads its entry and changes nothing (see Replication and
elimination). A frame has at most N_LINE_PORTS + 1 copies, so each count
fits its 4 bits.

A good frame sends a learn request (source MAC, classified VID, ingress
port) when its decision has ``learn`` set, and a gPTP event (ingress, port,
message type, sequence id, ingress timestamp) when it has ``ptp_event``
set. A dropped frame sends neither.

The per-port ``DROPS`` counters count frames and refused copies, not copy
counts. They count the reasons of steps 1 to 5 and 8, one per frame, and
the copies refused by queue limits (``DROPS[p][5]``). A frame that finds no
cell for its standing reserve counts one in ``DROPS[p][4]`` and none in
``DROPS[p][5]``. Drops by policing are counted by policing and drops by
replication in the ``REGION_FRER`` counters.

Replication and elimination
---------------------------

Replication (``mtn_frer``) sits in commit between policing and admission. It
keeps a table of stream entries, a generation record per stream, individual
recovery records per stream and ingress port, and sequence recovery records
per compound stream. A frame enters replication when it has a stream and
passed steps 1 to 5 of commit (the frames that get a policing request), and
replication acts on it only when policing passed it. A truncated frame with
a stream and a non-empty destination mask also enters, only to have its
destination mask with the split of rule 1 for its copy count. It gets no
policing request and changes no state of replication.

.. list-table:: Sizes
   :header-rows: 1

   * - Table
     - Records
     - Cell switch
     - Drive bridge
   * - stream entries and generation (``TBL_FRER_STREAM``)
     - N_STREAMS
     - 1,024
     - 128
   * - individual recovery (``TBL_FRER_IND``)
     - 2 x N_STREAMS
     - 2,048
     - 256
   * - sequence recovery (``TBL_FRER_SEQ``)
     - N_STREAMS
     - 1,024
     - 128

Frame rules
^^^^^^^^^^^

For a frame of stream s that arrived on port p with destination mask D, the
entry of s decides:

1. Generation enabled and p in the talker mask: the frame is generated. Its
   sequence number is the stream's GenSeqNum, which then advances by one
   modulo 65,536, and its destinations become D or the split mask.
2. Generation enabled and p not in the talker mask: the frame is the
   stream's own copy returning around the ring. It is dropped as
   ``DROP_FRER``, not learned, and counted in ``LOOP_DROPS[p]``.
3. Generation disabled, D meets the recovery mask, and individual or
   sequence recovery is enabled: the frame is recovered. Individual
   recovery (when enabled) uses record 2s + 1 when p equals the entry's
   individual port and record 2s otherwise. A frame that individual recovery
   passes, or every frame when it is disabled, then goes to sequence
   recovery (when enabled) at the entry's compound stream record. When
   either discards the frame, the copies to the recovery ports are removed
   from D. When no copy remains the frame is dropped as ``DROP_FRER`` and
   counted in ``DISCARD_DROPS[p]``.
4. In any other case D is kept.

A generated frame is never recovered in the same node. Recovery takes the
frame's sequence number from the decision's R-tag. A frame without an R-tag
is tagless. Several streams may name one compound stream, so that the copies
of one stream arriving under different handles meet in one history.

Recovery function
^^^^^^^^^^^^^^^^^

Each recovery record holds one function of IEEE 802.1CB-2017, clause 7.4.3,
with its configuration (algorithm, history length L from 2 to 32, where
larger values act as 32, reset timeout in ticks, TakeNoSequence, and the
latent error settings) and its state (TakeAny, RecovSeqNum, a 32-bit history
in which bit d stands for RecovSeqNum - d, the tick of the last pass, and
two latent error counts). A frame at tick T is handled in this order:

1. Timeout: when TakeAny is clear, the reset timeout is not zero and
   (T - pass tick) modulo 65,536 is at least the timeout, the function is
   reset first: TakeAny set, history cleared, ``RESETS`` + 1.
2. Tagless frame: ``TAGLESS`` + 1, and the frame passes only when
   TakeNoSequence is set. The pass tick is not changed.
3. TakeAny set: TakeAny cleared, RecovSeqNum = number, history = 1, pass.
4. Match algorithm, with delta = (number - RecovSeqNum) modulo 65,536:
   delta = 0 discards the frame (``DISCARDED`` + 1). Any other delta passes
   it, counts ``OUT_OF_ORDER`` + 1 when delta is not 1, and sets
   RecovSeqNum = number.
5. Vector algorithm, with delta taken as a signed 16-bit difference:

   * delta >= L or delta <= -L: rogue (``ROGUE`` + 1), discarded, no state
     change.
   * delta <= 0: if history bit -delta is set the frame is a duplicate
     (``DISCARDED`` + 1) and discarded. Otherwise the bit is set,
     ``OUT_OF_ORDER`` + 1 and the frame passes.
   * delta > 0: ``OUT_OF_ORDER`` + 1 when delta is not 1. ``LOST`` grows by
     the number of zero bits among history bits L - delta to L - 1, which
     are shifted out. The history is shifted up by delta, bits at L and
     above cleared and bit 0 set, RecovSeqNum = number, and the frame passes.

6. A frame that passes counts ``PASSED`` + 1 and one latent pass, and a
   frame with an R-tag sets the pass tick to T. A duplicate counts one latent
   discard. Rogue and tagless discards count neither. The latent counts
   saturate at 65,535.

As in the standard, the zeros that a shift moves out count as lost even when
they stand for numbers never sent, for example right after TakeAny.

Ticks, timeouts and latent errors
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Replication has its own tick: once the sweep after reset is over, a tick
comes every ``TICK_CYCLES`` core cycles (360,000 by default, 1 ms at
360 MHz), and ``TICK`` counts them modulo 65,536. The tick is free running on
the core clock, so it follows neither the PTP time nor its steps.

Each recovery record has its own latent test period and latent reset
period in ticks (frerSeqRcvyLatentErrorPeriod and
frerSeqRcvyLatentResetPeriod of the standard, up to 65,535 ticks), and the
tick of its last latent test and of its last latent reset. A period of 0
disables that step. A state-view write sets both ticks to the current
``TICK``. Only sweep visits run latent tests and resets, never frames.

After every tick a sweep visits every record of both recovery tables once,
in index order, in cycles that frames and table commands leave (see
Pipelines). Ticks that
come while a sweep runs are merged into the next sweep, their test and reset
marks included. A visit applies the timeout of step 1 above, so a function
times out within one sweep of its tick even when no frame comes. Since every
frame applies step 1 itself, the outcome of a frame never depends on when
the sweep passes, and only the time at which ``RESETS`` advances does.

A sweep visit at tick T to a record with latent detection enabled runs,
after the timeout of step 1:

1. A latent test, when the test period P_test is not zero and (T - test
   tick) modulo 65,536 is at least P_test. The test tick becomes T. The
   record is in error when (P - 1) x latent passes - latent discards is
   greater than the difference M, with P the record's paths (P below 2
   counts as 1). An error pulses ``irq_frer_latent_o`` and advances
   ``LATENT_ERRORS``, and ``LATENT_LAST`` names the record (the sequence
   record when an individual and a sequence record are found in error in
   the same cycle).
2. A latent reset, when the reset period is not zero and (T - reset tick)
   modulo 65,536 is at least that period. The reset tick becomes T, both
   latent counts are cleared and ``LATENT_RESETS`` + 1. A test due at the
   same visit uses the counts before the reset.

Because every tick starts a sweep, a step with period N comes at the sweep
of the N-th tick after the previous one. When ticks are merged into one
sweep, the step comes at that sweep and the next one is counted from its
tick. A record with latent detection disabled runs neither step and keeps
its ticks.

Counters
^^^^^^^^

Every recovery record has eight 32-bit counters that wrap: ``OUT_OF_ORDER``,
``ROGUE``, ``PASSED``, ``DISCARDED``, ``LOST``, ``TAGLESS``, ``RESETS`` and
``LATENT_RESETS``, for frerCpsSeqRcvyOutOfOrderPackets, RoguePackets,
PassedPackets, DiscardedPackets, LostPackets, TaglessPackets, Resets and
LatentErrorResets. Individual records count per stream and ingress port,
sequence records per compound stream. Every generation record counts its
resets (frerCpsSeqGenResets).

Pipelines
^^^^^^^^^

The generation table and each recovery table are read-modify-write loops.
Generation reads a record in the cycle its operation enters, updates it in
the next cycle and writes it in the one after. A recovery table reads a
record, registers the read data in the next cycle, updates the record in
the third and writes it in the fourth. Updates not yet written are
forwarded to a later read of the same record, so every operation sees all
operations before it, and both copies of one sequence number can commit
back to back, two cycles apart. The counters of a recovery record are a
second loop of the same kind, three cycles behind its state. Counted from
the frame's policing request in cycle r, generation and individual recovery
read their records in cycle r + 4, sequence recovery in r + 5, and the
outcome reaches commit in r + 8. No RAM is searched.

Operations enter a recovery loop at least two cycles apart. Frames come
that way. A table command or a sweep visit enters only in a cycle with no
operation in the cycle before and no frame possible in the cycle after,
commands before sweep visits. A command is answered once its update has
passed. Frames entering after a command see its effect, frames before it do
not. A stream entry is written in a cycle without a frame, and frames whose
policing request comes after that cycle use the new entry.

Drive bridge roles
^^^^^^^^^^^^^^^^^^

The drive bridge uses replication with its sizes. Ports 0 and 1 are the
ring, port 2 the local end station. These entries give its roles:

.. list-table::
   :header-rows: 1

   * - Role
     - Stream entry
     - Recovery records
   * - talker (motion stream from the end station)
     - generation on, talker mask {2}, split mask {0, 1}, insert mask {0, 1}
     - none
   * - listener (stream for the end station)
     - individual and sequence recovery on, recovery mask {2}, strip mask
       {2}, individual port 1, compound stream c
     - individual 2s and 2s + 1, sequence c, vector, latent detection with
       2 paths
   * - relay (any other stream)
     - no entry needed (all zero)
     - none

The forwarding tables send a listener stream to the end station and on to
the other ring port, and a relayed stream from each ring port to the other.
Recovery then removes only the end station's copy of a duplicate, and the
relay goes on in both directions. A talker's copies that come back around
the ring are dropped by rule 2 and never learned, so the talker's FDB entry
stays on the host port.

Tables
^^^^^^

Replication answers ``TBL_OP_READ`` and ``TBL_OP_WRITE`` on its three
tables, and ``TBL_BAD_TABLE`` to any other operation. An index beyond the
table gives ``TBL_BAD_INDEX``. Data word i is data bits 32i + 31 to 32i.
Commands wait until the sweep after reset is over.

.. list-table:: ``TBL_FRER_STREAM`` (0x10), index = stream (bit 15 clear)
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 10:0, 16, 17, 18
     - talker mask, generation enable, sequence recovery enable, individual
       recovery enable
   * - 1
     - 10:0, 26:16
     - split mask, recovery mask
   * - 2
     - 10:0, 26:16
     - R-tag insert mask, R-tag strip mask
   * - 3
     - 9:0, 19:16
     - compound stream, individual port
   * - 4
     - write: 0, 1. read: 15:0
     - write: bit 0 resets generation (GenSeqNum = 0, generation resets
       + 1), bit 1 clears the generation resets first. read: GenSeqNum, the
       next number to give
   * - 5
     - 31:0, read
     - generation resets

A write sets the entry and answers with the new entry and the generation
record after its command. A read answers with both as they are.

.. list-table:: ``TBL_FRER_SEQ`` (0x11), index = compound stream; ``TBL_FRER_IND`` (0x12), index = 2 x stream + k. Index bit 15 set selects the counter view.
   :header-rows: 1

   * - Word
     - Bits
     - Field (state view)
   * - 0
     - 0, 13:8, 16, 17, 23:20
     - match algorithm (0 vector), history length, TakeNoSequence, latent
       detection enable, latent paths
   * - 1
     - 11:0, 31:16
     - reset timeout in ticks (0 none), latent difference
   * - 2
     - 0, 31:16
     - read only: TakeAny clear, RecovSeqNum
   * - 3
     - 31:0
     - read only: history
   * - 4
     - 15:0
     - read only: tick of the last pass
   * - 5
     - 15:0, 31:16
     - read only: latent passes, latent discards
   * - 6
     - 15:0, 31:16
     - latent test period, latent reset period, in ticks (0 disables)
   * - 7
     - 15:0, 31:16
     - read only: tick of the last latent test, tick of the last latent
       reset

A write of the state view sets the configuration and restarts the function
in TakeAny with a clear history, RecovSeqNum 0, pass tick 0, no latent
counts, and both latent ticks at the current ``TICK``. It does not count as a reset and leaves the counters as they are.
In the counter view, word i is counter i in the order of Counters above, and
a write sets all eight counters to the data (a write of zeros clears them).
Both views answer with the record as it was before the command.

Registers of REGION_FRER
^^^^^^^^^^^^^^^^^^^^^^^^

Registers are 32 bits at byte offsets of region 0x08000. Byte strobes are
ignored. An access to an offset not listed, and a write to a register whose
access is RO, return an error and change nothing. Counters wrap, and a write
of any value clears a counter.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``STATUS``
     - RO
     - 0
     - bit 0: the tables have been swept after reset
   * - 0x004
     - ``TICK_CYCLES``
     - RW
     - 360,000
     - core cycles per tick, bits 19:0
   * - 0x010
     - ``TICK``
     - RO
     - 0
     - ticks since reset, bits 15:0
   * - 0x014
     - ``LATENT_ERRORS``
     - counter
     - 0
     - latent errors found
   * - 0x018
     - ``LATENT_LAST``
     - RO
     - 0
     - last record in latent error: bits 15:0 index, bit 16 set for an
       individual record, bit 31 valid
   * - 0x100 + 4p
     - ``LOOP_DROPS[p]``
     - counter
     - 0
     - returning copies dropped on port p (0 to N_LINE_PORTS)
   * - 0x180 + 4p
     - ``DISCARD_DROPS[p]``
     - counter
     - 0
     - frames from port p dropped because recovery removed every copy


Read slots
----------

``rd_slot_o`` is high in phase 1, one cycle before each read slot. A request
presented in that cycle reads words 0 to 3 of the cell in phases 2, 3, 0 and
1. Word k leaves on ``rd_word_*`` 3 + k cycles after the request cycle
(``RD_LATENCY`` = 2 cycles after the bank read). ``rd_next_o`` is valid with
word 0. Every request reads all four words. The link RAM's read port serves
the read engine in phase 2 and the free list in the other cycles.

Releases
--------

A release returns one copy's charges and one reference of its frame. The
frame table is read, its reference count decremented and written back, and
a release of the same frame in the next cycle takes the written value by
forwarding. Releases wait in a FIFO of 16 and are taken in every cycle whose
write-back does not meet a commit write of the frame table, which is at
least every other cycle. Releases average at most one per read slot, so the
FIFO absorbs bursts of up to 32 releases in consecutive cycles (copies
aborted by a tx reset). It asserts that it never overflows. At zero
references the chain goes back to the free list in one splice of its head
and tail.

Frees are spliced one per cycle, except in phase 0 when the write side
writes a chain link. The free list always keeps one cell, so a splice
always appends to a valid tail.

Accounting
----------

Every cell is free, in reception (taken for a frame not yet committed), or
held (in a committed frame, or in a dropped frame waiting for its splice).
The store asserts in every cycle that the three counts add up to N_CELLS
and shows the result in ``STATUS``. It also asserts that a free cell is
never linked into a chain and that every spliced chain ends at its tail.
``port_use_o[p]`` counts the cells taken for frames received on port p
until they return to the free list.

Reset
-----

A core reset clears every count and state. After reset the link RAM is
swept to build the free list, one cell a cycle for N_CELLS cycles, and
``init_done_o`` rises. ``FREE_CELLS`` follows the sweep, so a read presented
in the first cycle after reset returns 0 and the count reaches N_CELLS when
``STATUS`` bit 0 rises. ``STATUS`` bit 1 is low during the sweep, and the
sticky bit 2 is only set after it.
Until then no lane is ready and no read slot is offered. Register accesses
are served from the first cycle after reset. Replication sweeps its tables
in the same time (2 x N_STREAMS cycles at most), and commit takes no frame
until policing and replication have finished their sweeps.

An rx reset of port p (``rx_flush_i[p]``) acts on both lanes of the port at
the end of any write slot of the lane:

* The frame in reception is closed and dropped at commit as port reset,
  with its decision's stream in the ingress event.
* Every frame in the staging FIFO is discarded. Those whose first cell had
  not been written have no decision, so they are counted only in the port's
  port-reset counter.
* Complete frames waiting for commit are committed as usual.
* The frames given in ``rx_lost_i[p]`` never reached the store. They are
  added to the port's port-reset counter in the pulse cycle.

Registers
---------

Registers are 32 bits at byte offsets of region 0x04000. Byte strobes are
ignored. An access to an offset not listed, and a write to a register whose
access is RO, return an error and change nothing. Counters wrap, and a write
of any value clears a counter.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``STATUS``
     - RO, bit 2 W1C
     - 0
     - bit 0 free list built, bit 1 cell counts add up (after the sweep),
       bit 2 they once did not (sticky)
   * - 0x004
     - ``FREE_CELLS``
     - RO
     - 0
     - cells on the free list
   * - 0x008
     - ``FREE_LOW``
     - RO, write restarts
     - N_CELLS
     - lowest ``FREE_CELLS`` since reset or the last write
   * - 0x00C
     - ``RECV_CELLS``
     - RO
     - 0
     - cells of frames in reception
   * - 0x010
     - ``HELD_CELLS``
     - RO
     - 0
     - cells of committed frames and of dropped frames not yet freed
   * - 0x014
     - ``CELL_POOL``
     - RW
     - N_CELLS - N_LANES - 4
     - size of the shared cell pool
   * - 0x018
     - ``CELL_POOL_USED``
     - RO
     - 0
     - cells charged to the pool
   * - 0x01C
     - ``ENTRY_POOL``
     - RW
     - N_QENTRIES
     - size of the shared entry pool
   * - 0x020
     - ``ENTRY_POOL_USED``
     - RO
     - 0
     - entries charged to the pool
   * - 0x024
     - ``SCHED``
     - RW
     - 0
     - bit c set: class c is scheduled and may use its reserves
   * - 0x028
     - ``TRUNCATIONS``
     - counter
     - 0
     - frames truncated for want of cells
   * - 0x040 + 4c
     - ``CELL_RESERVE[c]``
     - RW
     - 0
     - reserve cells per port for class c
   * - 0x060 + 4c
     - ``CELL_LIMIT[c]``
     - RW
     - N_CELLS
     - queued cells per port for class c
   * - 0x080 + 4c
     - ``ENTRY_RESERVE[c]``
     - RW
     - 0
     - reserve entries per port for class c
   * - 0x0A0 + 4c
     - ``ENTRY_LIMIT[c]``
     - RW
     - N_QENTRIES
     - queued copies per port for class c
   * - 0x100 + 0x20p + 4r
     - ``DROPS[p][r]``
     - counter
     - 0
     - per port p (0 to N_LINE_PORTS, the host last): r = 0 receive error,
       1 port reset, 2 no destination, 3 filter, 4 congestion (frames),
       5 refused copies, counted at the frame's ingress port. Policing and
       replication drops are not counted here
   * - 0x400 + 4(8p+c)
     - ``QUEUE_USE[p][c]``
     - RO
     - 0
     - bits 12:0 queued cells, bits 28:16 queued copies of port p, class c
   * - 0x600 + 4(8p+c)
     - ``RESERVE_USE[p][c]``
     - RO
     - 0
     - bits 12:0 reserve cells, bits 28:16 reserve entries of port p,
       class c

The counts are 13 bits wide, and writes keep the low 13 bits.

Verification
------------

The store's testbench (``dv/buf``) drives every lane from line-rate models
of the ports with a 16-word MAC FIFO per lane, answers headers from a
forwarding stand-in after a fixed delay, and reads and releases every copy
from a read-engine stand-in that checks each byte. A reference model built
from this specification predicts every frame's outcome, copies and edits,
and the register counts. Every test ends by checking that every cell is free
and every count is zero, and starts the store from a random register state.
Every test also reads ``FREE_CELLS`` and ``STATUS`` in the first cycle after
reset and through the sweep, where ``FREE_CELLS`` must rise by one a cycle,
and checks that writes to the RO registers end with an error and change
nothing.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``tb_store_traffic``
     - mixed lengths on every lane at 45% of line rate, unicast, multicast
       and broadcast, every drop reason, gPTP and learn, host frames,
       decisions held for 1,500 cycles and let go (express order), releases
       in bursts (copies of one frame released in consecutive cycles), two
       rx resets in mid-frame, and filtered frames with several destinations
       counting one copy
   * - ``tb_store_bridge``
     - the traffic test at the drive bridge's sizes (two 1 Gb/s ports, 512
       cells, 512 entries)
   * - ``tb_store_rate64``, ``tb_store_rate65``, ``tb_store_rate1518``
     - full line rate on all ten ports, no loss
   * - ``tb_store_congestion``
     - reads stopped for 40,000 cycles so that copies hold their cells,
       pool exhausted, best-effort frames truncated, class 7 kept in its
       reserve with no loss
   * - ``tb_store_exhaust``
     - default pool and no reserves, reads stopped until the buffer is full
       (13 cells free at the lowest), frames truncated, every cell back at
       the end
   * - ``tb_store_entries``
     - a 10 Gb/s broadcast flood that runs the entry pool out, copies
       refused, class 7 still admitted from its entry reserve
   * - ``tb_store_core_reset``
     - core reset in mid-traffic, an access in the first cycle after it,
       traffic after the free list is rebuilt
   * - ``tb_store_frer``
     - replication at the drive bridge's sizes with a model of the vector
       and match algorithms: generation and split from the host port with R-tag
       insertion, returning copies dropped and not learned, a generation
       reset, both ring directions recovered into one host copy with the
       relay kept, both copies of one number committed two cycles apart,
       duplicates, old, rogue and tagless numbers, a frame whose only copy is
       removed, a relayed stream untouched, the match algorithm, a history
       of 32 with a sequence number wrap while one path is down, every
       counter of the records used, the reset timeout, latent errors absent
       with two paths and raised with one, and forced policing answers:
       yellow copies with DEI in a rewritten tag, a class override, and
       reserve cells moved to the pool for yellow, reclassified and split
       frames with every count back at zero, and the copy counts of every
       frame's ingress event, including policing and truncation drops of a
       generated frame, an empty-mask frame, and frames refused at commit
       with copies removed by recovery
   * - ``tb_store_arbiter``
     - write-slot order over 300 batches of lanes released in the same
       cycle: express before preemptable before host, and round robin within
       each group from the pointer tracked across batches
   * - ``tb_store_limit_write``
     - 1,600 writes of ``ENTRY_LIMIT``, ``CELL_LIMIT``, ``ENTRY_RESERVE`` and
       ``SCHED`` against one-cell frames of one class from both 10 Gb/s
       express lanes, with every entry taken from the reserves. Each frame's
       verdict is predicted from the value in force at its admission, and
       the checks that a write decides are counted with the answer one cycle
       before, in the cycle of and one cycle after the admission
