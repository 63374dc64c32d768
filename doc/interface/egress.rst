Egress queues, scheduler and read engine
========================================

Commit hands every copy of a frame to the egress side as one enqueue. The
copy waits in a class queue of its egress port until the scheduler selects
it for one of the port's two transmit lanes, which it does only while the
class's gate is open and the copy can end on the wire before the gate
closes. The read engine then reads its cells from the buffer into the
lane's transmit FIFO, keeps it until the MAC returns its tx record, and
reports it to the statistics unit as sent or dropped. A copy that the MAC
finds late goes back ahead of its queue for a later window. Copies for the
host port go the same way into an internal FIFO and leave on the host
AXI4-Stream output. The gate engines (``mtn_gates``, see the section on
scheduled gates) sit inside the egress unit.

Ports
-----

Beyond the queue, read, lane, record, host and register ports described in
the sections below, the egress unit has these ports for the gates.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``time_bcast_i``
     - in
     - master time and pending step, for the gate engines
   * - ``preempt_active_i[p]``
     - in
     - level from port p, preemption is active (synchronized to the core)
   * - ``mm_hold_o[p]``
     - out
     - MAC hold request of port p, the ``hold`` of its gate status
   * - ``gate_reg_req_i``, ``gate_reg_rsp_o``
     - in, out
     - register bus of region ``REGION_GATE``
   * - ``irq_gate_change_o``
     - out
     - one-cycle pulse when a gate configuration change took effect
   * - ``gate_generation_o[p]``
     - out
     - change generation of port p's gate engine (``GATE_GEN_W`` bits, see
       latest start), for MAC tx. Zero with ``EXTERNAL_GATES``
   * - ``sched_classes_i``
     - in
     - the store's ``SCHED`` register, bit c set when class c is scheduled
       (read priority)
   * - ``gate_status_i[p]``
     - in
     - used only when the parameter ``EXTERNAL_GATES`` is set, in which
       case it replaces the gate engines (a testbench drives it). The
       switch ties it to zero. With ``EXTERNAL_GATES`` the run figures
       are measured from ``gate_status_i`` instead: no hold limit, and per
       class the longer of its last two whole windows, or the one still
       open when that is longer, each from its first to its last open cycle
       on the master time (the time must advance less than 16 ns a cycle).
       Windows that a step crosses (a step epoch change in any open cycle of
       the window, the first and the last included) are not counted, and a
       class with fewer than two whole windows seen drops no copy for its
       window. Every line port then counts as a port whose gates are
       enabled for the latest start

Queues
------

Each of the 11 ports (10 line ports and the host) has eight class queues,
one per class. A queue is a linked list of copies. The copy at its head is
kept in flops, together with the queue's length, the entry behind the head
and the tail entry, and the copies behind the head are entries of the
queue-entry RAM. A queue that is not empty ends in an empty entry, so an
enqueue is one RAM write: the copy goes into the tail entry, which is linked
to a new empty entry taken from the free list. A copy for an empty queue
goes to the head flops instead and takes a new empty entry as the tail.

A selected copy leaves from the head flops. In the cycle after the selection
the entry behind it is read, and it returns to the free list. Its copy, if
the queue has one left, becomes the head.

* The egress side accepts one enqueue per cycle and never refuses one.
  Commit admits at most N_QENTRIES copies (4,096 in the cell switch). A
  queue of n copies holds n entries (n - 1 copies and the empty tail), so
  the RAM holds N_QENTRIES entries.
* The queues hold one entry per queued copy, and a selection gives one back
  in the next cycle. The store keeps the copy's charges until the release,
  so the egress side never holds more entries than commit has admitted. It
  asserts that the free list never runs empty.
* Copies of one queue are selected in enqueue order, except that copies
  returned late go first (see late copies).
* The length of the copy at the head of each queue is known in flops.
  After a dequeue in cycle d the new head's length is known from cycle d+3,
  and a copy enqueued in cycle e to an empty queue has its length known from
  e+1.

Lanes and selection
-------------------

Every line port has an express lane and a preemptable lane, and the
``LANE_MAP`` register of the port says which classes use the preemptable
lane. After reset every class is express. The host port has one lane.

Each lane holds at most one active copy, the one being read. When a lane
has none, the scheduler selects the highest class of the lane that is
eligible:

* it has a head copy, which is the first returned copy of the class if the
  lane holds one, else the first copy of its queue,
* the head copy has been the head long enough for its admission flag
  (from cycle e+5 for a copy enqueued to an empty queue in cycle e, from
  cycle d+7 when the copy ahead of it was dequeued in cycle d),
* its gate is open and the head copy passes length-aware admission (line
  ports only),
* its shaper is disabled or its credit is zero or more,
* its queue has no copy in flight whose latest start has passed or will
  pass within 16 ns, or whose generation is not that of its port (see
  latest start),
* its port is in service, which means that the port's tx side is active
  and no tx reset of the port is still being cleaned up,
* no copy was selected on the port in the five cycles before, so that the
  projection and the admission flags include that copy,
* for a copy from a line queue, the lane's pending and returned copies
  together are fewer than 8, a returned copy on its way again counting
  once (see tx records).

One copy is selected per cycle. Lanes are served in four groups, round
robin within each: the express lanes of 10 Gb/s ports, the express lanes of
1 Gb/s ports, the preemptable lanes, and the host lane last. The copy is active
on its lane in the cycle after the selection. A head copy that is too long
for its gate is dropped in a cycle in which no lane selects (see copies too
long for their window).

A class should be moved to the other lane only while its port is idle. A
copy already active on the old lane is still sent there, so the next copy of
the class can leave first on the new lane.

Gates and length-aware admission
--------------------------------

Each line port has a gate engine whose status (``gate_status_t``) gives,
per class, whether the gate is open and ``remain``, the time in ns until it
closes or may close, with all ones when no close is within the engine's
horizon. Its run figures (``gate_runs_t``) add ``hold_remain``, the time
until the MAC hold may next rise, and the window figures that the too-long
rule uses. Both come from the run tables of the gate engine, so they are
exact for any list (see the section on scheduled gates for the few cycles
in which they are below the truth). A class is eligible only while its gate
is open and its head copy fits, which means it can end on the wire before
``remain`` runs out when it starts after every byte already selected on the
port and after the worst path from selection to the wire. The host port has
no gates.

The figures below are in bytes on the wire and ns. k is the port's
addFragSize from ``ADMIT`` (3 after reset, the worst case, since the MAC's
setting is not known here).

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - wire bytes of a copy, W
     - max(wire_length, 60) + 24 (preamble and SFD, FCS, minimum IFG)
   * - bytes a copy needs, N
     - 64(1 + k) + 20 for a copy on a preemptable lane of a port with
       ``preempt_active_i`` set whose wire_length is at least 64(1 + k) +
       60 (its first fragment, preamble and IFG), else W
   * - time of b bytes, t(b)
     - 8b at 1 Gb/s, ceil(205b / 256) at 10 Gb/s (0.1% long)
   * - projected bytes of a lane, P_e and P_p
     - W of every copy selected on the lane and not yet accounted (see the
       projection)
   * - preemptable hold, H
     - 64(1 + k) + 83, which is 147 at k = 0 and 339 at k = 3
   * - bytes ahead of an express copy, B_e
     - P_e + min(P_p, H) with preemption active, P_e + P_p without
   * - bytes ahead of a preemptable copy, B_p
     - P_e + P_p
   * - path bound, D_e and D_p
     - the express and preemptable fields of ``PATH`` (see the path bound)

A head copy of a class on lane x fits when ``remain`` is all ones, or when

  t(B_x) + D_x + 8 + t(N) <= remain

A copy on the preemptable lane of a port with ``preempt_active_i`` set must
also pass the same sum against ``hold_remain`` when ``hold_limited`` is
set, so its first fragment (N) ends before the hold rises, whose time
already has ``HOLD_ADVANCE`` taken off.

The 8 ns cover the age of the inputs. The scheduler registers t(B_x) + D_x
+ 8 per port and t(N) per queue, and compares their sum with ``remain`` in
the cycle before the selection, so ``remain`` is one cycle old (2.8 ns) and
the projection and the head copy are up to four cycles old. The five-cycle
pause of a port after a selection and the head's settling time above make
sure that both already include every selection and head change.

The flag uses the gate status as the gate engine reports it. A pending
configuration change or time step shows in ``remain`` as a close, and the
admission treats it like any other close. A class that the new list keeps
open at Tc is bounded by its close in the new list, so a copy selected
before the change fits, and takes the latest start of, the list in force
when it is projected to start.

MAC tx starts no preemptable frame while a hold is in effect. A class on the
preemptable lane of a port with ``preempt_active_i`` set is therefore not
eligible in a cycle in which the ``hold`` of the port's gate status is high,
even with its gate open.

Latest start
------------

Every copy selected for a line lane carries the latest time at which it
may start on the wire, in the side field of its second word
(``latest_start_t``, zero-extended). MAC tx drops a copy whose start is
later and returns it late. The value holds for the first byte of the
preamble (of the first fragment of a preemptable copy), so it also holds
where MAC tx makes its check a few byte times later, at the SFD or SMD-S.

With now the master time and ``remain`` the gate status of the cycle after
the selection, the latest start is now + max(0, remain + S - t(N) - 8) ns,
with S = 96 at 1 Gb/s and 9 at 10 Gb/s (the IFG part of N, rounded down).
The nanoseconds carry into the seconds at 10^9, the seconds field keeps
their two low bits and the epoch is that of now.

``valid`` is set for every copy selected on a port whose gates are enabled
(``GATE_CONTROL.ENABLE``), and clear on a port whose gates are disabled.
When ``remain`` is all ones, no close is due within 2^24 - 1 ns, and the
copy takes the saturated bound, the sum above with ``remain`` counted as
2^24 - 1. So a copy of a class open in every entry, of a class whose close
lies further away, or of a port whose gates follow ``ADMIN_GATE_STATES``
is bounded too, and comes back late if it waits past the bound. The value
is taken at the selection.

The latest start also carries ``gen``, the change generation of the port
(``gate_generation_o[p]``, see configuration change in the section on
scheduled gates) in the same cycle as ``remain``. MAC tx holds the
generation of its port too and finds late every copy whose ``gen`` is
behind it, whatever ``valid`` says. The generation advances for an admin
close of ``ADMIN_GATE_STATES`` or ``ENABLE``, 1,000 ns before the class
closes, so a copy selected while the class was open comes back instead of
starting after the close. It also advances when the gate
engine accepts a change, 300 cycles after the request, so every copy
selected before the acceptance that MAC tx has not started when the new
generation reaches it comes back late, as at a step below, and is admitted
again against the gate status as it then is. This covers the copies that
need it, those whose ``remain`` was read before the change showed in it,
whose latest start was taken from the old list alone and may lie past Tc, for
example a copy of a class open in every entry of the old list that the new
list closes at Tc. Copies selected during the 300 cycles of the preparation
come back as well, although their latest start already counts the earliest
change time. A copy selected after the acceptance carries the new
generation and a latest start bounded by Tc or by the close in the new list,
and is not affected, also when it reaches MAC tx before the new generation
does, because MAC tx finds late only a copy whose generation is behind its
own.

The new generation reaches MAC tx at most 200 ns after the acceptance
(a bundled-data crossing), so a copy of the old generation that MAC tx
still starts does so before t0 + 1,200 ns, more than 2,800 ns before Tc,
while the old list is in force and its latest start holds. Such a frame can
still be on the wire at Tc, like a frame that started before the request,
and ``TX_OVERRUN`` counts it if its bytes pass its close. A change refused
at its acceptance, or cancelled by a step or the enable before it, does not
advance the generation, because the old list stays in force and the latest
starts taken from it still hold (with the gates disabled every class is
open). A change dropped with the enable after its acceptance has advanced
it, and its copies come back needlessly but safely. A step while a change
is pending makes every copy in flight late by its epoch anyway.

The generation wraps at 2^15, and comes back to a value no sooner than
27 ms after it left it, which is longer than any latest start lies ahead of
its selection (2^24 ns). A copy with ``valid`` set is therefore found late
either by its generation or by its latest start. A copy selected while its
port's gates were disabled has no latest start, and is found by its
generation only within 32,767 accepted changes after its selection.

A step of the time changes the epoch of the master time and of the MAC's
replica at the step edge, and MAC tx finds a copy of another epoch late.
So every copy that a step finds in flight, and that MAC tx has not started
yet, is late at its check after the step and comes back, whether the step
goes forward or back and whatever its latest start:

* At a step forward, a close that lay far ahead at the selection may now be
  near or past. The copy returns instead of starting with its class closed.
* At a step back, the latest start of the old time would lie later at the
  new time than the close it was taken from. The copy returns instead of
  starting on that stale bound.

A returned copy is admitted again against the gate status at the new time,
and takes a latest start of the new epoch when it is selected. A copy that
MAC tx has started before the step (the first fragment of a preemptable
copy) is not affected. During the step lead ``remain`` already counts the
step as a close (see the section on scheduled gates), so a copy selected
then is admitted only if it can start before the step, and one that does
not is returned as above.

When an earlier copy of the same queue is still in flight (selected, with no
tx record or drop yet), the copy takes the earlier copy's ``gen``, and its
latest start instead of its own if that is earlier, or if its own is not
valid or has another epoch. "Earlier" is decided as MAC tx decides "after",
with the seconds compared modulo 4. So if a copy is late, every later copy
of its queue already on its way is late too, and no copy of a queue passes
another.

A copy never takes a latest start that has already passed. The scheduler
keeps the latest start of the last copy selected from each queue, and while
a copy of the queue is in flight and that value has another ``gen`` than
the port's generation now, or is valid and of another epoch than now, or
less than 16 ns after now, the class is not eligible.
It becomes eligible again with the outcome of its copies in flight, so the
next copy is selected with a latest start of its own. The queue stays
flagged until none of its copies is in flight, whatever the time does
meanwhile.

MAC tx compares the seconds of a latest start modulo 4, so a copy held more
than 2 s past its latest start (by PAUSE refreshes, for example) would look
early again. A copy in flight is stale when its queue is flagged for a passed
latest start and its ``gen`` is still the port's generation. When the seconds
of the master time change while a port has a stale copy, the scheduler asks
the port's gate engine for a generation advance, which the engine takes as
it takes an admin close (see the section on scheduled gates). MAC tx then
finds every copy of the port in flight late by its generation, at any age.
Copies of the port whose latest start still holds come back as well, which
is needless but safe. The advance comes less than 1 s plus 700 cycles after
the latest start passed, unless ``CONFIG_CHANGE`` requests keep coming less
than 300 cycles apart.

The value is in the read engine four cycles after the selection, before
the second word can be read.

Late copies
-----------

A tx record with sent=0 and late=1 moves its copy from the lane's pending
FIFO to the lane's returned copies. The copy keeps its cells and is neither
released nor reported to statistics. Its wire bytes leave the projection,
its shaper gets back the 8W bits it was charged, and ``LATE`` of the port
counts it.

Each line lane keeps its returned copies in one store of 16 entries, as one
list per class. A class's list holds its copies in the order in which their
records were taken, and it goes ahead of the class's queue. The classes of
a lane do not wait for each other:

* the copy at the front of a class's list is the head of its class, and is
  eligible only when no other copy of its queue is in flight,
* a selected front copy stays at the front of its list until its outcome,
  so that it keeps its place if it comes back late again, and no other
  returned copy of its class is selected meanwhile,
* the front copies of the other classes stay eligible meanwhile, and so
  does every other class while a front copy waits for a later window. A
  late copy of one class thus never holds back the returned copies of
  another class of its lane, and several returned copies of a lane, at most
  one per class, can be on their way again at once,
* a class's queue is served again only when the lane holds no returned
  copy of the class.

Since a lane selects no copy from a queue while its pending and returned
copies together reach 8, a lane never holds more than 9 returned copies,
and a lane that is full of returned copies can always take them again.
Returned copies stay through a tx reset of their port, like queued copies.
A class should not move to the other lane while it has returned copies.

Copies too long for their window
--------------------------------

A copy that can never fit its gate would block its class, so it is dropped
at the head of its queue as soon as its admission flag is current. With
``windows_known`` set in the run figures of its port, the head copy of a
class of a line port on lane x is dropped when

  t(N) + D_x + 12 > V

with N and D_x as for admission, and V the class's ``free_window`` for a
class on the preemptable lane of a port with ``preempt_active_i`` set, or
its ``window`` otherwise. The 12 ns are the 8 ns of admission and 4 ns for
the first cycle of a window and the rounding of ``remain``. The figures are
the longest usable windows of the class in the running list and in a
pending list whose run table is valid, so a copy that fits a window of
either list waits for it, and a copy that fits none goes at once. A copy of
a preemptable class that is open only while the hold is set has a
``free_window`` of 0 and is dropped.

With ``windows_known`` clear (no list runs with a valid run table, the
table of a pending list is being built, or the gates are disabled) no copy
is dropped for its window. Software sets no window count. A copy that fits
a window of the new list only therefore waits while the new table is
built, and is then judged against both lists. A copy that fits neither
list is dropped once the table is valid.

A head copy whose wire length is above the ``MAX_SDU`` of its queue (when
not zero) is dropped the same way.

The rule applies to the head of a class as selection sees it (see lanes
and selection). A copy that came back late is the head of its class while
it is at the front of its class's returned copies and no other copy of its
queue is in flight, and it is judged from then on like the head of a
queue, with the same settling time. A returned copy behind the front is
not a head, and is judged when it reaches the front.

A head copy that the rule drops is taken in the first cycle, from the one
in which its flag is current, in which no lane selects and the drop path
has room. Among several such heads, the one of the lowest port and class
goes first. The drop never waits for a window, a change or a step.

The drop is decided when the copy is taken, which is when it leaves its
queue. A copy is taken only while fewer than two earlier copies wait in the
drop path for ``sev_ready_i`` (a copy reaches it two cycles after its
taking), and a copy taken is dropped whatever the gates do later.
Until it is taken, the rule is judged again in every cycle with the run
figures of that cycle. A head copy that meets the rule while the drop path
is full is therefore kept when ``windows_known`` falls first, as it does
from the second cycle after a change request. It is judged again once the
figures include the table of the new list: it is dropped then if it fits
neither list, and otherwise waits for its window.

A dropped copy is taken from its queue, or from the front of its class's
returned copies when it came back late. It gives one ``STAT_EGRESS_DROP``
event with reason ``DROP_TOO_LONG`` and one release, and counts in
``DROPPED`` and ``TOO_LONG`` of its port. It is not in the projection and
is not charged.

Credit-based shaper
-------------------

Every class queue of every port has a shaper. Its credit is a signed
quantity in bits, held with 16 fraction bits in 40 bits. Its idle slope is
given in bits per core cycle as an unsigned fixed-point value with 16
fraction bits, so a rate of R bit/s is programmed as
floor(R x 2^16 / 360 x 10^6). A rate of 2 Gb/s is 364,088, and the
resolution is 5.5 kb/s.

W are the wire bytes of the copy as admission counts them. wire_length is
the copy's length after its tag edits, without FCS or padding.

Every core cycle an enabled shaper updates its credit c as follows, with I
the idle slope and hi and lo the bounds from its registers.

.. list-table::
   :header-rows: 1

   * - Case
     - New credit
   * - A copy of the class was selected two cycles before
     - max(c + I - 8W + R, -lo)
   * - Else, a late copy of the class returned two cycles before
     - c + I + R
   * - Else, the queue or the lane's returned copies hold a copy of the class
     - min(c + I, hi)
   * - Else, c >= -I
     - 0
   * - Else
     - c + I

R is 8W of a late copy of the class whose record was taken two cycles
before, and zero otherwise. A copy selected again after it came back late
is charged again.

The credit accrues while the copy is on the wire and the copy is charged all
its bits at selection. Over a frame this is the same as accruing the idle
slope while waiting and the send slope (idle slope minus port rate) while
sending, so the send slope needs no register. The charge is taken when the
copy is selected, which is ahead of the wire by what the transmit FIFO
holds. A disabled shaper holds its credit at zero.

The shaper prepares its addend and its clamp bounds one cycle ahead, so a
new idle slope is used from the second cycle after ``IDLE_SLOPE`` takes it.

Projection of selected bytes
----------------------------

The scheduler keeps, per lane, the wire bytes W of the copies selected on
the lane and not yet accounted. W is added from the copy's entry in the
cycle after the selection
and removed when the copy's tx record returns (late or not), when the copy
is dropped, or, for the host lane, when the copy's last beat has left on
the host output. ``PROJECTION`` of a port reads the sum of its two lanes.
Admission uses the lane figures.

Read slots
----------

The store offers one read slot every four cycles, and ``rd_slot_i`` is high
in the cycle before the slot. The read engine presents at most one request
in that cycle, for one cell of one lane. The store returns the cell's four
words with ``rd_word_lane_i`` and ``rd_word_index_i``, and the cell's link
with word 0. The link of a cell must arrive no later than three cycles after
the request, so that a lane can read its next cell in the next slot. The
store meets this with word 0 three cycles after the request. The first slot
can come long after reset, because the store offers none while it sweeps its
own RAMs, and copies may already be waiting for it.

A lane may request a cell when its copy has cells left, the next cell is
known, and the lane's FIFO has room. Room is the FIFO's free space as
reported, less the words requested and not yet returned, less 2 words for
the delay of the space count. A cell needs room for its words (four, or
fewer at the end of the copy). The first cell of a copy needs room for the
copy's first two cells (or the whole copy if it is shorter) and fewer than
8 copies in the lane's pending FIFO and returned copies together, a returned copy
on its way again counting once (for the host lane, a free entry in its copy
FIFO).

Read priority
^^^^^^^^^^^^^

Among the lanes that may request, the read engine serves these groups in
order, round robin within each group:

1. the lane in a start burst,
2. 10 Gb/s ports: express lanes starting a copy,
3. 10 Gb/s ports: urgent lanes,
4. 1 Gb/s ports: urgent lanes and express lanes starting a copy,
5. other line lanes (preemptable lanes starting a copy, express lanes
   starting a copy of a class that is not scheduled while their pending
   FIFO holds a copy, and lanes whose copy has started and that are not
   urgent),
6. the host lane.

A copy of a scheduled class (its bit set in the store's ``SCHED``
register) starts in group 2 or 4 whatever the lane's pending FIFO (see tx
records) holds. Any other express copy starts there only while the pending
FIFO is empty, which means that every earlier copy of the lane has returned
its tx record. A lane that carries a stream of best-effort copies, as the
express lane of a port left on the reset lane map does, therefore gets that
rank once per copy sent and starts its other copies in group 5. A second
scheduled copy selected while the first is still pending keeps its rank,
because in group 5 it would wait behind every preemptable start.

Every slot in which some lane may request carries a request. Within a group,
the slot goes to the first lane that may request after the lane that the
group served last, in lane order and wrapping at the end. The later cells of
a start burst are served in group 1 and leave the turn of the other groups
where it was.

On 1 Gb/s ports the urgent lanes and the express starts share one round
robin, so that each waits for every other 1 Gb/s lane at most once. Ranking
1 Gb/s express starts above 1 Gb/s urgent lanes would shorten the start
wait but could hold the third cell of a 1 Gb/s start burst beyond the two
cells already in its FIFO.

A preemptable lane does not request the first cell of a copy while the
express lane of its port holds a copy whose first word has not yet reached
its FIFO. Admission of that express copy counted only the preemptable copies
selected before it, so a preemptable copy selected later must not reach the
MAC first and hold the wire.

A lane is urgent when its copy has started (its first cell has been
requested), it still has cells to read, and its FIFO level is below the
low-water mark. The level is the lane's depth (32 words, the port's
core-side FIFO and crossing together) less the reported
free space, plus the words requested and not yet returned. The mark is 16
words on a 10 Gb/s port and 12 words on a 1 Gb/s port.

A copy on a line lane starts with a burst. Its first two cells (one if the
copy has one cell) are read in consecutive slots, and no other copy of a line
lane starts during the burst. This is the start threshold: the MAC sees the
copy's first word only 4 cycles before the second cell follows, and at most
9 slots (100 ns) pass before the third cell is requested, while the preamble
and two cells take at least 102.4 ns to send at 10 Gb/s. The third cell of
a 10 Gb/s copy waits after its burst slot for the start and burst slots of
both 10 Gb/s express lanes and the three other 10 Gb/s lanes once.

Bounds
^^^^^^

The bounds below hold with the store's link latency above, with every lane
of the switch loaded and no egress oversubscribed. Express lanes carry
cyclic streams, and the scheduled classes of a port select at most two
copies for its express lane within any 1 us (two motion streams that reach
the port at one cycle start). A lane that carries more best-effort copies
gets its start rank once per copy sent (see read priority). A slot is 4
cycles (11.1 ns). A stored cell of 64 bytes takes at least 4.3 slots to send
at 10 Gb/s and 43 slots at 1 Gb/s (60 bytes, after a tag strip), so two
sending 10 Gb/s ports take at most 46.5% of the slots and all ten ports
65.1%.

A lane waits from the cycle in which it may request. Ahead of it are the
slot in progress, the second cell of a burst that the slot in progress
started, the lanes of the groups above it, and each other lane of its own
group once, with the second cell of its burst where that lane starts a
copy.

.. list-table::
   :header-rows: 1

   * - Lane
     - Worst wait to its request
     - Words sent in that time, at most
     - Low-water mark
   * - 10 Gb/s, starting an express copy
     - 4 slots (the slot in progress and its burst slot, the start and
       burst slots of the other 10 Gb/s express lane), 44.4 ns
     - none (no copy of the lane on the wire)
     - 16 words
   * - 10 Gb/s, urgent
     - 9 slots (the slot in progress and its burst slot, the start and
       burst slots of both 10 Gb/s express lanes, the three other 10 Gb/s
       lanes), 100 ns
     - 8 words, plus 2 for the read latency and the crossing
     - 16 words
   * - 1 Gb/s, starting an express copy
     - 64 slots, 711 ns (see below)
     - none (no copy of the lane on the wire)
     - 12 words
   * - 1 Gb/s, urgent
     - 66 slots, 733 ns (see below)
     - 6 words, plus 2 for the read latency and the crossing
     - 12 words

A copy that is not scheduled takes the start rank of a 10 Gb/s express lane
only 10 slots or more after the lane's previous start, because every start
keeps the pending FIFO busy until its tx record returns, after the read
latency, the crossing and the MAC start (55.9 ns) and at least 72 bytes on
the wire (57.6 ns). Scheduled copies add at most two ranked starts per lane
within 1 us. The start rows do not change, because the other lanes of a
group are each served once before the waiting lane.

The urgent 10 Gb/s row of the table holds only while no scheduled copy
starts behind a pending one during the wait. Otherwise each 10 Gb/s express
lane can rank two starts that are not scheduled, 10 slots apart, and both
scheduled copies within the wait, which makes it 21 slots (233.3 ns). An
urgent lane then sends up to 19 words plus 2, which the 16-word mark does not
cover. This shortfall is a known issue of the read priority.

Groups 2 and 3 take slots from a 1 Gb/s lane in two ways. A 10 Gb/s
express lane starts only with an empty FIFO, and each start costs its start,
its burst slot and two urgent slots before the level reaches the mark. Each
10 Gb/s preemptable lane has at most one urgent slot pending. Beyond these
10 slots, groups 2 and 3 take at most the 46.5% of the slots that two
sending 10 Gb/s ports need, since every later start of an express lane
follows the wire. Scheduled copies that start behind a pending copy can
add 8 slots to these 10 (two starts with their burst slots on each 10 Gb/s
express lane), which the two 1 Gb/s rows below do not include. A 1 Gb/s lane also waits for the slot in progress and its
burst slot and the 15 other 1 Gb/s lanes once each. An express start also
waits for the burst slots of the 7 other 1 Gb/s express lanes (34 slots on
the 53.5% of the slots that groups 2 and 3 leave, 64 slots in all), and an
urgent lane for those of up to 8 (35 slots, 66 in all).

Over any 10 slots the two 10 Gb/s express lanes take at most 4 slots and a
1 Gb/s burst slot at most 1, which leaves 5 for the urgent 10 Gb/s lanes,
more than the 4.7 cells that two 10 Gb/s ports can send in that time. An
urgent 10 Gb/s lane sends at most 8 words while it waits, so its level
stays above zero until its last cell has been read, and express lanes that
start new copies cannot hold back a preemptable copy already on the wire. A
1 Gb/s lane sends its first cell in 576 ns with its preamble, and the two
cells of its burst in 1,088 ns, which covers the 733 ns of its urgent wait.

Path bound from selection to the wire
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Admission adds the worst time from the selection of a copy to the start of
its preamble on an empty line, which ``PATH`` holds per port and lane. Its
reset values are the sums below plus a reserve of 6 cycles (16.7 ns),
rounded up to the next ns: 137 and 815 ns for express lanes, 3,348 and
3,359 ns for preemptable lanes (10 and 1 Gb/s).

.. list-table::
   :header-rows: 1

   * - Term
     - 10 Gb/s
     - 1 Gb/s
   * - selection to the first possible request, 3 cycles and up to 4 to
       the next slot
     - 19.4 ns
     - 19.4 ns
   * - slots taken by others before the first cell, express lane (the
       start row of the table above)
     - 44.4 ns
     - 711.1 ns
   * - slots taken by others before the first cell, preemptable lane (293
       slots, see below)
     - 3,255.6 ns
     - 3,255.6 ns
   * - read latency and FIFO write, 4 cycles
     - 11.1 ns
     - 11.1 ns
   * - core-side tx FIFO, T_f (see below)
     - 0
     - 0
   * - clock crossing and MAC start, 7 line cycles (the crossing up to 3,
       the tag editor 3, the framer 1)
     - 44.8 ns
     - 56 ns
   * - express, D_e
     - 119.7 ns
     - 797.6 ns
   * - preemptable, D_p
     - 3,330.9 ns
     - 3,342.1 ns

T_f is the time a word spends in the port's core-side tx FIFO (Tx lane
path in the clocking notes). An express copy that is not scheduled starts
in its group only with an empty pending FIFO, so the lane holds no earlier
word, and the first words of the copy go straight into the crossing. A
scheduled copy that starts behind a pending one can find words of that copy
ahead of it, but it cannot reach the wire before the earlier copy ends,
which admission counts in B_e. A word behind others in the core-side FIFO
takes 2 more core cycles, which delays no start. The reserve in the
``PATH`` reset values covers a copy that finds its lane otherwise.

Before a preemptable lane reads its first cell, the 10 express lanes may
fill their FIFOs (8 cells each). Then come one slot in progress, one burst
slot, the first cell and burst of each of the 9 other preemptable lanes and
2 urgent slots queued at the start, 102 slots in all. Urgent service of
lanes that send meanwhile takes at most 65.1% of the slots, so this wait
stretches to 293 slots.

A copy that is slower than the bound is still never sent after its close,
because MAC tx checks its latest start.

Express latency budget
^^^^^^^^^^^^^^^^^^^^^^

The latency targets count from the last ingress byte of an express frame to
its egress SFD, with its gate open and only preemptable traffic competing on
its egress port. The terms below are the bounds of each stage with every
lane of the switch loaded, as above, and addFragSize 0 at the egress port.
The frame has at most two copies (a replicated stream), and every other
express frame at most 10. Each 10 Gb/s express lane delivers at most one
frame per 64 bytes at line rate. Each term is specified in the section
named.

.. list-table::
   :header-rows: 1

   * - Term
     - 10 Gb/s
     - 1 Gb/s
     - Section
   * - MAC rx and the rx crossing, 7 line cycles and 7 core cycles
     - 64.2 ns
     - 75.4 ns
     - MAC, crossing wrappers
   * - write slots of the frame's last cells, two-cell frames included (5
       slots at 10 Gb/s, 34 at 1 Gb/s)
     - 55.6 ns
     - 377.8 ns
     - store, write side
   * - decision after the last write (one-cell frames), 8 cycles
     - 22.2 ns
     - 22.2 ns
     - forwarding
   * - commit selection, fixed stages and admission, 16 cycles
     - 44.4 ns
     - 44.4 ns
     - store, commit
   * - copies enqueued ahead of the frame's own, and its own two (14 cycles
       at 10 Gb/s, 417 at 1 Gb/s with the 10 Gb/s copies taken by rate)
     - 38.9 ns
     - 1,158.3 ns
     - store, commit
   * - queue head to selection, 10 cycles
     - 27.8 ns
     - 27.8 ns
     - admission
   * - selection behind the other express lanes (1 cycle at 10 Gb/s, 11
       at 1 Gb/s)
     - 2.8 ns
     - 30.6 ns
     - selection
   * - selection to the preamble, D_e
     - 119.7 ns
     - 797.6 ns
     - path bound
   * - preemptable tail that cannot be fragmented, H at k = 0 (147 bytes)
     - 117.6 ns
     - 1,176 ns
     - admission
   * - preamble to SFD, 7 bytes
     - 5.6 ns
     - 56 ns
     - MAC
   * - sum
     - 498.8 ns
     - 3,766.1 ns
     -
   * - target
     - 500 ns
     - 2,000 ns
     -

At 10 Gb/s the bounds meet the target by 1.2 ns, which leaves no margin.
At 1 Gb/s they exceed it by 1,766 ns. The preemptable tail
alone takes 59% of the target, and the waits that scale with the number of
express lanes (write slots, enqueue and read start) add 2,247 ns.
Arbitration cannot remove these, because each of them is the volume of
cells or copies that the other lanes can offer at the same time. Closing
the 1 Gb/s budget needs the preemptable tail to overlap the path, for
example by requesting the cut when the express copy is selected rather
than when it reaches the MAC. The measured figures are in the test plan.

Words and releases
------------------

Each word of a copy goes to its lane's FIFO. The first word carries the
copy's ``tx_edit_t`` in its side field (zero-extended), the second word of
a line copy carries its latest start, every other word has zero side, and
the last word has eof set and ``last_bytes`` from the stored length
(``edit.length``). The MAC applies the edits. Words read past the end of
the copy are discarded.

When every word of the copy's last cell has returned, the lane takes its
next copy. A copy sends one release (head, port, class), at most one per
cycle for the whole unit:

* a line copy whose first word reached its FIFO, when its tx record
  returns with late=0 or when a tx reset drops it (a late copy keeps its
  cells),
* a host copy, or a line copy aborted before its first word, when its last
  cell has returned,
* a copy dropped as too long, when its drop event leaves.

Tx records and events
---------------------

A copy enters its lane's pending FIFO (8 copies per line lane) when its
first word enters the transmit FIFO. The MAC returns one tx record per copy
in order per lane, and the read engine takes one record per cycle, round
robin over the ports. For each record it pops the copy and sends one
statistics event:

* ``sent=1`` gives ``STAT_SENT`` with reason ``DROP_NONE``, the copy's
  ingress timestamp and the record's egress timestamp. If the copy asked for a timestamp (``ts_req``),
  a timestamp event also goes to the host timestamp FIFO with egress=1,
  host_tagged=1, the port, the copy's tag in ``seq_id_or_tag`` and the
  egress timestamp.
* ``sent=0`` and ``late=1`` returns the copy (see late copies) and gives
  no event.
* ``sent=0`` and ``late=0`` gives ``STAT_EGRESS_DROP`` with reason port
  reset.

For a sent copy whose gate had a close in sight at its selection,
``TX_OVERRUN`` of the port counts it when the copy's end is after that close
(now + ``remain`` in the cycle after the selection), both in the same epoch
and the seconds compared modulo 4. This is the transmission overrun of IEEE
802.1Q, 12.29.1.1.1. The end is taken from the record:

* For a copy sent whole (``frag_end.valid`` = 0) it is the SFD timestamp
  plus t(W - 20), with the epoch of the SFD timestamp.
* For a copy that the MAC sent in two or more fragments (``frag_end.valid``
  = 1) it is ``frag_end`` (see Records and counters of the MAC merge) plus
  16 ns at 1 Gb/s and 13 ns at 10 Gb/s, with the epoch of ``frag_end``. The
  express frames, holds and other packets between its fragments thus count,
  and a preempted copy whose own bytes end before the close still counts
  when its last fragment ends after it.

The count changes within 5 cycles of the record being taken.

Since a lane reads the first cell of a copy only while its pending FIFO has
a free entry, the FIFO never overflows. The check is made from the cycle
after the copy is loaded, never from the state of the copy before it. The
copies pending on a lane are those in its transmit FIFO (at most 8, since a
copy takes at least 4 of the 32 words), those inside the MAC (at most 4) and
those whose records are on their way back. When these and the lane's
returned copies reach 8, the lane selects no copy from a queue until a
record returns, and a returned copy that it selects leaves the count.

A record that finds its lane's pending FIFO empty is taken and dropped with
no event, so a stray record never counts against a stream or pops a later
copy. The MAC returns no such record, and an assertion flags one.

Every egress event carries the copy's stream and ingress timestamp. At most
one event leaves per cycle (``sev_valid_o``, ``sev_o``), taken in this
order: a copy aborted by a tx reset, a copy flushed by a tx reset, a tx
record, a host copy sent, a copy dropped as too long. A flush step, a record
that releases and a too-long drop also wait for a cycle in which the read
engine does not release.

``sev_ready_i`` is the statistics unit's ready (see Events in Statistics and
latency). While it is low nothing that gives an event starts: no tx record
is taken (a late record included), the walk after a tx reset waits, no host
copy is taken, no too-long drop leaves, and the read engine does not finish
an aborted copy that must give its own drop event. Each waits in place, so
no event is lost and the order above is kept. A copy that the read engine
started to finish before ``sev_ready_i`` fell still gives its event, which
is why the unit keeps room for two events in flight. Lanes and their reads
go on, so a lane whose pending FIFO fills stops starting copies.

Tx reset of a port
------------------

While ``tx_active_i`` of a port is low, no copy is selected for the port and
no cell is read for its lanes. Words that return for its lanes are
discarded, and a copy that loses a word is aborted. When ``tx_flush_i``
pulses:

* every copy in the port's pending FIFOs becomes a ``STAT_EGRESS_DROP`` with
  reason port reset, one per cycle, unless its record was lost in the
  flush (see below),
* every active copy of the port is aborted. It is released once its
  outstanding cells have returned, with no further reads. It gives a drop
  event itself only if none of its words reached the FIFO, because otherwise
  it is already in the pending FIFO.

The port is served again when both are done and ``tx_active_i`` is high.
Queued and returned copies stay. Every copy is thus counted exactly once as
sent or dropped, and released exactly once.

A tx reset also flushes the records still in the port's record crossing,
although most of their copies left the wire. So that each of these counts
as it ended, the port reports per lane x:

* ``tx_written_i[p][x]``, how many records it wrote for the lane since its
  previous ``tx_flush_i`` pulse (4 bits, wrapping),
* ``tx_sent_i[p][x][k]``, the sent bit of the record written k + 1 records
  before the last one, for k from 0 to 7 (bit 0 is the last record
  written).

Both must be final in the cycle of the pulse, and ``tx_written_valid_i[p]``
is set. In the pulse cycle each lane takes lost = tx_written - records taken
from the crossing since the previous pulse, modulo 16. Every record taken
counts, a record taken in the pulse cycle and a stray record with no pending
copy included. The lost records belong to the first lost pending copies of
the lane, oldest first, so the i-th pending copy (from 0) has the record
whose sent bit is ``tx_sent_i[p][x][lost - 1 - i]``. A pulse that comes
while the walk of an earlier one still waits adds its lost records, with
their sent bits, behind those that walk has not yet reported.

The walk reports each pending copy of the port in order, one per cycle:

* A copy whose lost record was sent is ``STAT_SENT``, released and counted
  in ``SENT``. Its egress timestamp is lost, so the event has reason
  ``DROP_PORT_RESET``, which tells the statistics unit to take no latency
  sample and not to count lat_skipped. Its egress timestamp is the inverse
  of the ingress epoch with seconds and ns zero, so that a reader of the
  epochs alone takes no sample either. No timestamp event is sent for such
  a copy.
* A copy whose lost record was late or discarded (sent=0) is a port-reset
  drop. A late copy is not returned, because its port has been reset, and
  it is not counted in ``LATE``.
* Every other pending copy is a port-reset drop.

With ``tx_written_valid_i`` low no record is taken as lost.

Each copy that the walk reports, as sent or as a drop, ends its flight as a
tx record would. Its length leaves the port's projection, it no longer
counts as in flight for its queue, and a returned copy that had been
selected again leaves the front of its class's returned copies.

Registers
---------

The region is at 0x05000. Every register is 32 bits, and byte strobes are
ignored, so a write always sets the whole word. An access to an unmapped
offset, and a write to a read-only register, ends with an error. Writes take
effect in the cycle after the access, and a new idle slope or bound is used
by the shaper one cycle later.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000 + 4p
     - ``LANE_MAP[p]``
     - RW
     - 0
     - Line port p (0 to 9): bit c set sends class c on the preemptable lane
   * - 0x040 + 4p
     - ``CBS_ENABLE[p]``
     - RW
     - 0
     - Port p (0 to 10): bit c enables the shaper of class c
   * - 0x080 + 4p
     - ``PROJECTION[p]``
     - RO
     - 0
     - Wire bytes selected on port p and not yet accounted
   * - 0x0C0 + 4p
     - ``SENT[p]``
     - RO
     - 0
     - Copies sent on port p, wrapping
   * - 0x100 + 4p
     - ``DROPPED[p]``
     - RO
     - 0
     - Copies of port p dropped after enqueue, wrapping
   * - 0x140
     - ``STATUS``
     - RO
     - 0
     - Bit 0: the queue-entry sweep has finished
   * - 0x144
     - ``FREE_ENTRIES``
     - RO
     - 0
     - Queue entries on the free list (N_QENTRIES when every queue is empty)
   * - 0x148
     - ``HOST_RX_FRAMES``
     - RO
     - 0
     - Frames written to the host rx lane, wrapping
   * - 0x14C
     - ``HOST_RX_ERRORS``
     - RO
     - 0
     - Host frames closed with an error or dropped, wrapping
   * - 0x150
     - ``HOST_TX_FRAMES``
     - RO
     - 0
     - Frames sent on the host output, wrapping
   * - 0x200 + 4q
     - ``QUEUE_LENGTH[q]``
     - RO
     - 0
     - Copies in queue q = 8p + c
   * - 0x400 + 16q
     - ``IDLE_SLOPE[q]``
     - RW
     - 0
     - Idle slope of queue q, bits per core cycle with 16 fraction bits
   * - 0x404 + 16q
     - ``HI_CREDIT[q]``
     - RW
     - 0
     - Bits 22:0, upper credit bound in bits
   * - 0x408 + 16q
     - ``LO_CREDIT[q]``
     - RW
     - 0
     - Bits 22:0, magnitude of the lower credit bound in bits
   * - 0x40C + 16q
     - ``CREDIT[q]``
     - RO
     - 0
     - Signed credit in bits with 8 fraction bits
   * - 0xA00 + 4p
     - ``PATH[p]``
     - RW
     - see the path bound
     - Line port p: bits 15:0 the express path bound D_e, bits 31:16 the
       preemptable path bound D_p, in ns
   * - 0xA40 + 4p
     - ``ADMIT[p]``
     - RW
     - 0x3
     - Line port p: bits 1:0 addFragSize k. Other bits read 0
   * - 0xA80 + 4p
     - ``LATE[p]``
     - RO
     - 0
     - Copies of line port p returned late, wrapping
   * - 0xAC0 + 4p
     - ``TOO_LONG[p]``
     - RO
     - 0
     - Copies of line port p dropped as too long, wrapping
   * - 0xB00 + 4p
     - ``TX_OVERRUN[p]``
     - RO
     - 0
     - Sent copies of line port p that overran their gate, wrapping
   * - 0xC00 + 4q
     - ``MAX_SDU[q]``
     - RW
     - 0
     - Line queue q = 8p + c (p from 0 to 9): bits 13:0, maximum wire
       length, 0 for no limit

Commands for ``TBL_GATE_LIST`` go to the gate engines, which answer them as
the section on scheduled gates says. Any other table command that reaches
the egress side is answered in the next cycle with status
``TBL_BAD_TABLE``.

Reset
-----

A core reset empties every queue, pending FIFO and list of returned copies, and
clears every counter, credit and register but ``PATH`` and ``ADMIT``, which
take the reset values above. The queue-entry RAM is not cleared. A sweep of
N_QENTRIES cycles builds the free list, and ``init_done_o`` rises when it
has ended and the gate engines have swept their RAMs. Register
accesses are served from the first cycle after reset.
