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
   * - ``lane_valid_i``, ``lane_word_i``, ``lane_ready_o``
     - in, in, out
     - one ``lane_word_t`` stream per ingress lane (lane 2p express and
       2p+1 preemptable of line port p, lane 2*N_LINE_PORTS the host)
   * - ``rx_flush_i``
     - in
     - one pulse per line port: the rx side of the port was reset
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
     - table commands 0x10 to 0x1f (none is defined)
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - registers of region ``REGION_BUF`` (0x04000)
   * - ``init_done_o``
     - out
     - high once the free list has been built after reset

Write side
----------

Every lane has a staging FIFO of 8 words in the core domain. A lane asks for
a write slot when it holds a whole cell (four words) or the end of a frame,
and only if the cell is admitted (see Admission). The arbiter decides in
phase 3 for the slot that starts in the next cycle. It serves the express
lanes first, then the preemptable lanes, then the host lane. The express
lanes and the preemptable lanes each have a round-robin pointer, which
holds a port number and is reset to port 0. Within its group the arbiter
grants the first asking lane at or above the pointer's port, wrapping from
port N_LINE_PORTS - 1 to port 0, and then moves the group's pointer to the
port after the granted one. A grant to the other group or to the host lane
leaves the pointer where it is. The lane that holds the slot in progress
does not ask for the next one, so one lane gets at most every other slot,
which is still twice the rate of a 10 Gb/s lane.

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

Sizing
^^^^^^

At full line rate on every port the write slots are busy 46% of the time
with 64-byte frames, 88% with 65-byte frames (two cells each) and 61% with
1,518-byte frames. A lane and its MAC hold 24 words between them (8 staged,
16 in the MAC's rx FIFO), which is 110 cycles (27 slots) of a 10 Gb/s lane
and ten times that on a 1 Gb/s lane. An express lane waits at most 10 slots
for a cell (every other express lane and the slot in progress). A
preemptable lane is served, round robin, in the slots that the express lanes
leave. The tests below show no loss at full line rate on every port with
64-byte, 65-byte and 1,518-byte frames, with each frame on a randomly chosen
lane of its port.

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
   the port holds fewer than ENTRY_RESERVE[c] reserved entries of class c.
3. The remaining copies take entries from the entry pool, in port order,
   while the pool has room. The others are refused.

A refused copy is removed from the copy mask at no cycle cost and counted
in the frame's ingress event and in the port's refused counter. Its reserve
cells at that port are returned. A frame whose copies are all refused is
dropped as congestion. The entries committed never exceed ENTRY_POOL plus
the reserves, so the egress side never runs out of entries when ENTRY_POOL +
(N_LINE_PORTS + 1) x (sum of ENTRY_RESERVE over the scheduled classes) <=
N_QENTRIES. The default pool is N_QENTRIES with no reserves.

Every charge of a copy (its entry, its reserve cells at its port and its
cells in the queue count) is returned by its release. The pool cells of a
frame are returned when its last copy is released or when it is dropped.

Commit
------

Commit takes a frame when the frame's last word is in the buffer and its
decision has arrived. It takes one frame every two cycles at most, and only
while no committed frame is waiting for the enqueue stage. The express lanes
are served first, round robin among them. The preemptable lanes and the host
lane share a second round robin. Within a lane frames commit in arrival
order. An express frame that is ready waits at most for the frame being
enqueued and the frame already in the commit stage.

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
     - truncated, or no cell for the standing reserve cell, or every copy
       refused
   * - 5
     - ``DROP_NO_DEST``
     - empty destination mask in a decision without a reason

A dropped frame's chain goes back to the free list. A kept frame is written
to the frame table (tail, cell count, references = copies, its reserve and
pool cells, the ports whose entry came from a reserve, the ingress port) and
its copies are enqueued one per cycle in port order. The stages between
selection and enqueue are registered, so stages for per-stream filtering and
replication can be placed between the drop checks and admission.

Each copy carries the head cell, the class, the stream, the ingress
timestamp, the ingress port, the host reason and the host timestamp request.
The tag edit for port p follows the decision:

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
   * - any other case
     -
     - ``VLAN_KEEP``
     - stored length

Host copies (port N_LINE_PORTS) are always ``VLAN_KEEP``. The edit carries the
classified VID, PCP and DEI, the stored length, ``RTAG_KEEP`` and the
decision's R-tag sequence number.

For every frame that had a decision, commit sends one ingress event
(``STAT_INGRESS``, reason, ingress port, stream, copies enqueued, copies
refused). A good frame sends a learn request (source MAC, classified VID,
ingress port) when its decision has ``learn`` set, and a gPTP event (ingress,
port, message type, sequence id, ingress timestamp) when it has
``ptp_event`` set.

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
are served from the first cycle after reset.

An rx reset of port p (``rx_flush_i[p]``) acts on both lanes of the port at
the end of any write slot of the lane:

* The frame in reception is closed and dropped at commit as port reset,
  with its decision's stream in the ingress event.
* Every frame in the staging FIFO is discarded. Those whose first cell had
  not been written have no decision, so they are counted only in the port's
  port-reset counter.
* Complete frames waiting for commit are committed as usual.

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
       5 refused copies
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
       in bursts (copies of one frame released in consecutive cycles), and
       two rx resets in mid-frame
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
   * - ``tb_store_arbiter``
     - write-slot order over 300 batches of lanes released in the same
       cycle: express before preemptable before host, and round robin within
       each group from the pointer tracked across batches
