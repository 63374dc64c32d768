Egress queues, scheduler and read engine
========================================

Commit hands every copy of a frame to the egress side as one enqueue. The
copy waits in a class queue of its egress port until the scheduler selects
it for one of the port's two transmit lanes. The read engine then reads its
cells from the buffer into the lane's transmit FIFO, keeps it until the MAC
returns its tx record, and reports it to the statistics unit as sent or
dropped. Copies for the host port go the same way into an internal FIFO and
leave on the host AXI4-Stream output.

Queues
------

Each of the 11 ports (10 line ports and the host) has eight class queues,
one per class. A queue is a linked list of copy entries in the queue-entry
RAM, and its head, tail and length are kept in flops. Every queue always
ends in an empty entry, so an enqueue is one RAM write: the copy goes into
the tail entry, which is linked to a new empty entry taken from the free
list. A selected copy leaves its queue and its entry returns to the free
list at once.

* The egress side accepts one enqueue per cycle and never refuses one.
  Commit admits at most N_QENTRIES copies (4,096 in the cell switch), and
  the RAM holds N_QENTRIES + 88 entries for the empty tails.
* An entry is free from the selection of its copy on. The store keeps the
  copy's charges until the release, so the egress side never holds more
  entries than commit has admitted. It asserts that the free list never
  runs empty.
* Copies of one queue are selected in enqueue order.

Lanes and selection
-------------------

Every line port has an express lane and a preemptable lane, and the
``LANE_MAP`` register of the port says which classes use the preemptable
lane. After reset every class is express. The host port has one lane.

Each lane holds at most one active copy, the one being read. When a lane
has none, the scheduler selects the highest class of the lane that is
eligible:

* its queue holds a copy,
* its gate is open (there are no gates yet, so every gate is open),
* its shaper is disabled or its credit is zero or more,
* its port is in service, which means that the port's tx side is active
  and no tx reset of the port is still being cleaned up.

One copy is selected per cycle. Lanes are served round robin, express
lanes before preemptable lanes and the host lane last. The copy's entry is
read in the selection cycle and the copy is active on its lane in the next
cycle.

A class should be moved to the other lane only while its port is idle. A
copy already active on the old lane is still sent there, so the next copy of
the class can leave first on the new lane.

Credit-based shaper
-------------------

Every class queue of every port has a shaper. Its credit is a signed
quantity in bits, held with 16 fraction bits in 40 bits. Its idle slope is
given in bits per core cycle as an unsigned fixed-point value with 16
fraction bits, so a rate of R bit/s is programmed as
floor(R x 2^16 / 360 x 10^6). A rate of 2 Gb/s is 364,088, and the
resolution is 5.5 kb/s.

The wire bytes of a copy are W = max(wire_length, 60) + 24, where 24 counts
the preamble and SFD, the FCS and the minimum IFG. wire_length is the
copy's length after its tag edits, without FCS or padding.

Every core cycle an enabled shaper updates its credit c as follows, with I
the idle slope and hi and lo the bounds from its registers.

.. list-table::
   :header-rows: 1

   * - Case
     - New credit
   * - A copy of the class was selected two cycles before
     - max(c + I - 8W, -lo)
   * - Else, the queue holds a copy
     - min(c + I, hi)
   * - Else, c >= -I
     - 0
   * - Else
     - c + I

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

``PROJECTION`` of a port holds the wire bytes W of the copies selected on
the port and not yet accounted. W is added at selection and removed when the
copy's tx record returns, when the copy is dropped, or, for the host port,
when the copy's last beat has left on the host output. Length-aware
admission is meant to use this figure to project when a new copy can start.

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
copy's first two cells (or the whole copy if it is shorter) and a free entry
in the lane's pending FIFO (for the host lane, its copy FIFO).

Read priority
^^^^^^^^^^^^^

Among the lanes that may request, the read engine serves these groups in
order, round robin within each group:

1. the lane in a start burst,
2. urgent lanes of 10 Gb/s ports,
3. urgent lanes of 1 Gb/s ports,
4. other express lanes,
5. other preemptable lanes,
6. the host lane.

Every slot in which some lane may request carries a request. Within a group,
the slot goes to the first lane that may request after the lane that the
group served last, in lane order and wrapping at the end. The later cells of
a start burst are served in group 1 and leave the turn of the other groups
where it was.

A lane is urgent when its copy has started (its first cell has been
requested), it still has cells to read, and its FIFO level is below the
low-water mark. The level is the FIFO depth (32 words) less the reported
free space, plus the words requested and not yet returned. The mark is 16
words on a 10 Gb/s port and 12 words on a 1 Gb/s port.

A copy on a line lane starts with a burst. Its first two cells (one if the
copy has one cell) are read in consecutive slots, and no other copy of a line
lane starts during the burst. This is the start threshold: the MAC sees the copy's first
word only 4 cycles before the second cell follows, and at most 5 slots
(55.6 ns) pass before the third cell is requested, while two cells take at
least 96 ns to send at 10 Gb/s.

Bounds
^^^^^^

The bounds below hold with the store's link latency above. A slot is 4
cycles (11.1 ns). A stored cell of 64 bytes takes at least 4.3 slots to
send at 10 Gb/s and 43 slots at 1 Gb/s (60 bytes, after a tag strip).

.. list-table::
   :header-rows: 1

   * - Lane
     - Worst wait from urgent to its request
     - Words sent in that time, at most
     - Low-water mark
   * - 10 Gb/s, urgent
     - 5 slots (one slot of a burst, three other 10 Gb/s lanes, one slot in
       progress), 55.6 ns
     - 5 words, plus 2 for the read latency and the crossing
     - 16 words
   * - 1 Gb/s, urgent
     - 44 slots (one slot of a burst, 16 slots to fill the four 10 Gb/s
       lanes, then 15 other 1 Gb/s lanes on the 57% of slots that two
       sending 10 Gb/s ports leave), 490 ns
     - 4 words
     - 12 words

An urgent 10 Gb/s lane that has been served gets a cell at least every 4
slots (16 cycles), and sends a cell in no less than 17 cycles, so its level
does not fall further while it is urgent. The level of a started copy
therefore stays above zero until its last cell has been read, and express
lanes that start new copies cannot hold back a preemptable copy already on
the wire.

Words and releases
------------------

Each word of a copy goes to its lane's FIFO. The first word carries the
copy's ``tx_edit_t`` in its side field (zero-extended), and the last word
has eof set and ``last_bytes`` from the stored length (``edit.length``).
The MAC applies the edits. Words read past the end of the copy are
discarded.

When every word of the copy's last cell has returned, the read engine sends
one release (head, port, class) and the lane takes its next copy. At most
one release leaves per cycle.

Tx records and events
---------------------

A copy enters its lane's pending FIFO (8 copies per line lane) when its
first word enters the transmit FIFO. The MAC returns one tx record per copy
in order per lane, and the read engine takes one record per cycle, round
robin over the ports. For each record it pops the copy and sends one
statistics event:

* ``sent=1`` gives ``STAT_SENT`` with the copy's ingress timestamp and the
  record's egress timestamp. If the copy asked for a timestamp (``ts_req``),
  a timestamp event also goes to the host timestamp FIFO with egress=1,
  host_tagged=1, the port, the copy's tag in ``seq_id_or_tag`` and the
  egress timestamp.
* ``sent=0`` gives ``STAT_EGRESS_DROP`` with reason port reset.

Since a lane reads the first cell of a copy only while its pending FIFO has
a free entry, the FIFO never overflows. The check is made from the cycle
after the copy is loaded, never from the state of the copy before it. The
copies pending on a lane are those in its transmit FIFO (at most 8, since a
copy takes at least 4 of the 32 words), those inside the MAC (at most 4) and
those whose records are on their way back. When these reach 8 the lane
waits for a record before it starts the next copy.

A record that finds its lane's pending FIFO empty is taken and dropped with
no event, so a stray record never counts against a stream or pops a later
copy. The MAC returns no such record, and an assertion flags one.

Every egress event carries the copy's stream and ingress timestamp. At most
one event leaves per cycle, taken in this order: a copy aborted by a tx
reset, a copy flushed by a tx reset, a tx record, a host copy sent.

Tx reset of a port
------------------

While ``tx_active_i`` of a port is low, no copy is selected for the port and
no cell is read for its lanes. Words that return for its lanes are
discarded, and a copy that loses a word is aborted. When ``tx_flush_i``
pulses:

* every copy in the port's pending FIFOs becomes a ``STAT_EGRESS_DROP`` with
  reason port reset, one per cycle,
* every active copy of the port is aborted. It is released once its
  outstanding cells have returned, with no further reads. It gives a drop
  event itself only if none of its words reached the FIFO, because otherwise
  it is already in the pending FIFO.

The port is served again when both are done and ``tx_active_i`` is high.
Queued copies stay queued. Every copy is thus counted exactly once as sent or
dropped, and released exactly once.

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

The egress side owns no table. A table command for numbers 0x20 to 0x2F is
answered in the next cycle with status ``TBL_BAD_TABLE``.

Reset
-----

A core reset empties every queue and clears every counter, credit and
register. The queue-entry RAM is not cleared. A sweep of N_QENTRIES cycles
builds the free list, and ``init_done_o`` rises when it ends. Register
accesses are served from the first cycle after reset.
