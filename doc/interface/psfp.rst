Per-stream filtering and policing
=================================

Per-stream filtering and policing (``mtn_psfp``) applies the stream filters,
stream gates and flow meters of IEEE 802.1Q-2018 clause 8.6.5.1 to every
frame that commit hands it. Commit asks once per frame that has a stream and
no earlier drop, and gets the answer exactly four cycles later. The answer is
a drop reason, an internal priority value that replaces the frame's class,
and the drop-eligible mark of a yellow frame.

Each stream handle has one stream filter. A filter checks the frame's SDU
against its maximum, passes it through one stream gate and, where enabled,
one flow meter. Several filters can share a gate or a meter. The sizes are
parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Cell switch
     - Drive bridge
   * - ``N_STREAMS`` (filters)
     - 1,024
     - 128
   * - ``N_STREAM_GATES``
     - 32
     - 8
   * - ``N_METERS``
     - 256
     - 32

Ports
-----

.. list-table:: ``mtn_psfp`` (core domain)
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - core clock and its synchronized reset
   * - ``time_bcast_i``
     - in
     - master time and pending step (``time_bcast_t``), for the stream gates
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - register bus of region ``REGION_PSFP`` (0x09000)
   * - ``tbl_req_i``, ``tbl_rsp_o``
     - in, out
     - table commands for ``TBL_PSFP_FILTER`` (0x18), ``TBL_PSFP_METER``
       (0x19) and ``TBL_PSFP_GATE`` (0x1A)
   * - ``init_done_o``
     - out
     - level, the RAM sweeps after reset are over
   * - ``req_valid_i``, ``req_i``
     - in
     - one request per frame (``psfp_req_t``), at most one every two cycles
   * - ``res_valid_o``, ``res_o``
     - out
     - the answer (``psfp_res_t``), high exactly four cycles after
       ``req_valid_i`` (``PSFP_LATENCY`` in ``mtn_psfp_pkg``)
   * - ``irq_o``
     - out
     - one-cycle pulse when a stream is blocked, a stream gate closes on an
       error, or a gate's configuration change is refused

Requests must not come before ``init_done_o`` is high, and never in two
consecutive cycles. ``req_i.stream`` must be below ``N_STREAMS``. The source
port and class of the request are not used. ``req_i.ts`` is the frame's
ingress SFD time, by which its stream gate judges it.

Frames
------

Each request runs through the following checks in order. The first that
fails gives the drop reason, and later checks do not count the frame.

#. SDU filter. The SDU is the stored length minus the 12 address bytes, so
   the VLAN and R-tags, the EtherType and the payload count, and the FCS does
   not. A frame whose SDU exceeds the filter's maximum (0 means no maximum) is
   dropped with ``DROP_SDU``. With the blocking enable set, such a frame also
   sets the filter's StreamBlockedDueToOversizeFrame state, and from then on
   every frame of the stream is dropped with ``DROP_SDU`` until software
   writes the filter with the state clear.
#. Stream gate. The gate is checked two cycles after the request, by its
   state at the frame's ingress SFD time (see judging a frame). A frame is
   dropped with ``DROP_STREAM_GATE`` when that state is closed, when one of
   the gate's error closes is set, or when that entry has an interval octet
   maximum and the SDU is more than the octets left in it. A frame that
   passes takes its SDU from the octets left of that entry, and the entry's
   internal priority value (IPV), where the entry sets one, becomes
   ``res_o.ipv``.
#. Flow meter, where the filter enables one. A red frame is dropped with
   ``DROP_METER``. A yellow frame is dropped with ``DROP_METER`` when the
   meter drops yellow frames, and otherwise passes with
   ``res_o.drop_eligible`` set.

``res_o.ipv_valid`` and ``res_o.drop_eligible`` are only set for a frame that
passes, and ``res_o.ipv`` is zero when ``res_o.ipv_valid`` is low. A frame
without a meter is never drop eligible, whatever its DEI.

A frame dropped by its SDU filter or its gate still refills its meter, which
changes no color, but it takes no tokens and cannot set MarkAllFramesRed.

Each filter counts its frames in five 32-bit counters that wrap:

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts frames that
   * - matching
     - reached the filter
   * - passing
     - passed the SDU filter and the stream gate
   * - not passing SDU
     - were dropped by the SDU filter, blocked streams included
   * - not passing gate
     - were dropped by the stream gate
   * - red
     - passed the gate and were dropped by the meter

Back-to-back frames of one stream, gate or meter, two cycles apart and from
any ports, see each other's effects exactly: the blocking state, the octets
left, the error closes and the meter's tokens.

Flow meters
-----------

Each meter is a two-rate three-color meter with a committed bucket (CIR, CBS)
and an excess bucket (EIR, EBS) as in MEF 10.3, which the standard cites.
Tokens are bytes with 20 fraction bits, and rates are tokens per core cycle,
so a rate field is bytes per cycle times 2^20 (for example 36,409 for
100 Mb/s at 360 MHz, and a core clock of another frequency scales every
rate with it). A rate field has 24 bits (up to 16 bytes per cycle)
and a bucket size 20 bits of bytes. A meter counts a frame as its stored
length plus the 4-byte FCS, so as the bytes from the destination address to
the FCS.

Meters run on a count of core cycles. We chose it over PTP time so that a
time step neither fills nor drains a meter. Each frame's meter update uses the cycle of
its request. With dt the cycles since the meter's previous frame, at most
2^31 (5.97 s), and L the frame's length in tokens:

* C' = min(CBS, C + CIR x dt), and O = C + CIR x dt - C' is the overflow.
* E' = min(EBS, E + EIR x dt + O) with coupling, and without it
  E' = min(EBS, E + EIR x dt).
* The frame is red when MarkAllFramesRed is set. Otherwise it is green when
  the meter is color-blind or the frame's DEI is clear, and L <= C', and then
  C' - L is kept. Otherwise it is yellow when L <= E', and then E' - L is
  kept. Otherwise it is red.
* A red frame sets MarkAllFramesRed when MarkAllFramesRedEnable is set.

The arithmetic is exact, so the tokens after any run of frames are the same
whatever the gaps between them. An idle time beyond 2^31 cycles counts as
2^31 cycles. This fills every bucket whose size is at most its rate times
2^31 cycles, which holds for any bucket of up to 2^20 bytes at a rate field
of 512 (1.4 Mb/s) or more.

A table write of a meter restarts it: both buckets are full, and
MarkAllFramesRed takes the written value. Writing the meter again is how
software clears MarkAllFramesRed.

Stream gates
------------

All stream gates share one list engine (``mtn_psfp_gate_engine``). Each gate
keeps in flops only what must be seen every cycle: its current entry, the
prefetched next entry with that entry's start time, and the last change with
the state before it. In every cycle each gate compares the start time of its
prefetched entry with the predicted time of the next cycle, as the scheduled
gates do, and takes the entry at that edge. So in the cycle whose master time
is t the gate shows its list's state at t, and a change lands within one core
cycle of its programmed time. The engine then refills the prefetched entry
from the lists and the gate's context, which sit in RAM. It also starts
cycles, takes configuration changes and places every gate at a time step.

Lists and cycles
^^^^^^^^^^^^^^^^

Each entry holds the gate state (open or closed), an IPV (valid bit and
class), an interval octet maximum (0 means no limit) and a time interval in
ns. Each gate has an admin list of 8 entries and two oper banks, so a new
list can be written while the old one runs. Lists run in cycles of the cycle
time, tied to their origin as in the scheduled gates section: entry 0 starts
at the cycle start, every entry at the sum of the intervals before it, an
entry whose offset is at or past the cycle time is not run, and the last
entry inside the cycle holds until the cycle ends.

A gate that is not enabled is open, with no IPV and no octet limit. Clearing
the enable drops the oper list and a pending change. An enabled gate with no
oper list shows its admin gate state and admin IPV, read live, with no octet
limit.

An entry's octets left restart at its interval octet maximum when the entry
starts, in every cycle and also in a list of one entry, and after every time
step.

Configuration change
^^^^^^^^^^^^^^^^^^^^

The ``ConfigChange`` write of a gate's ``COMMAND`` register at time t0 takes
the admin values as the scheduled gates do, with the same change time Tc
(the admin base time, or the first time base + N x cycle at or after
t0 + 4,096 ns), the same acceptance 300 cycles after t0 and the same rules
for the old list's last cycle (extension after t0 + 1,000 ns, cut at Tc).
``CHANGE_NS``, ``CHANGE_SEC_LO`` and ``CHANGE_SEC_HI`` show Tc from at most
300 cycles after t0. A change is refused, and raises the event, in these
cases:

* the gate is not enabled, a change of this gate is pending, a time step is
  pending, or the RAM sweep after reset has not finished,
* a change of any gate is in its first 300 cycles, or the remainder unit of
  changes is still busy with a cancelled one (up to 120 cycles after the
  cancel), because one change is prepared at a time,
* the admin list length is 0 or above 8, the cycle time is below 128 ns, or
  the extension is not below the cycle time,
* at the acceptance, an entry inside the cycle lasts less than 128 ns, the
  last one counted up to the end of the cycle (``CONFIG_PENDING`` then
  falls).

A time step that becomes pending during the first 300 cycles cancels the
change and raises the event.

An old entry that Tc would cut is skipped, and the entry before it holds
until Tc, when the entry would start less than 128 ns before Tc, or less
than 23 us before Tc where its interval is 23 us or more. So a list whose
entries all last the shortest stream gate interval keeps every frame judged
by the state at its SFD across a change (see judging a frame). The rule acts
on entries that start after the acceptance, and an entry already in force
then is cut at Tc whatever its length. Software that needs the rule for
every entry asks for a Tc at least 24 us after the ``ConfigChange`` write. The new list's entry 0 is taken at Tc exactly.

Time steps
^^^^^^^^^^

During the lead of a time step the engine places every enabled gate at the
step point P, with the rules of the scheduled gates: the pending list when
a change is pending and P or ``step_at`` is at or past Tc, otherwise the
oper list, and nothing when no list runs and the change is not yet due. Every
cycle of the old list after a step counts as starting after the acceptance
time. The placed entry is taken at the step edge, so it is shown from the
first cycle after the step. The entry after it is refilled after the step,
so a change that comes less than 128 ns after P can land late by the
refill bound below (44 cycles in the cell switch).

The engine has one remainder unit for each pair of gates (``N_STREAM_GATES``
/ 2 units) besides the one for changes. A unit finds the position of its two
gates in turn. Each takes two engine operations, which wait behind the
refills, and about 90 cycles, most of them for the remainder of the span
from the list's origin to P, one bit a cycle. The engine forms the span, the
cycle start and the extension check for every unit in its own stages. So a
pair is placed in about 190 cycles of the rise of ``step_pending`` when the
refills leave the engine free, inside the lead of 966 ns (347 cycles), and
we kept the lead of the time unit. The reserved cycles of the list engine
keep the placements going under any load of refills. We have not derived a
bound for the case in which every gate runs 128 ns entries through the
whole lead. In ``tb_psfp`` every gate was placed inside the lead in that
case, for steps forward and back.

A gate needs a placement only while it is enabled and its oper list runs or
a change is pending. A step edge that comes before every running gate is
placed is asserted against. A placement that ends after the step edge is
dropped, so it never carries over to a later step.

A step that is already pending in the first cycle after reset is taken like
one that rises in that cycle, and its edge can come at any time. Every gate
is disabled after reset and a change is refused while a step is pending, so
no gate runs a list at that edge and nothing needs a placement.

Judging a frame
^^^^^^^^^^^^^^^

Every gate keeps the time of its last change L (its nanoseconds and the low
three bits of its seconds), the state before it and that state's octets
left. A change is every start of an entry, the first entry of a new list
and every time step (taken at P, also where the state stays the same). A
frame is judged by the previous state when its SFD time is before L, and by
the current state otherwise. The previous state is
forgotten at the second boundary of the master time after the next one
(between 1 s and 2 s after the change), and from then on every frame is
judged by the current state. With no oper list running, a frame is judged by
the admin state.

While an oper list runs, a frame whose timestamp carries another step epoch
than the master time is judged on the time before the last step, however
many changes came after it. At the step edge every enabled gate keeps the
state that it showed, the time of its last change ahead of the step and the
state before that change, each state with its octets left. A frame of the
old epoch is judged by the state before that change when its SFD time is
before it, and by the state shown at the step edge otherwise. Where the
state before that change was already forgotten at the step edge, every frame
of the old epoch is judged by the state shown at the step edge. The gate
keeps these from the step edge until the next step or until it is disabled.
A gate placed just before the end of an entry thus still judges a frame of
the old epoch by the state at its SFD, and so does a gate stepped soon after
the start of an entry. A gate that has not seen a step since it was enabled
judges such a frame by its previous state.

A frame charges the octets left of the entry that judged it, and the error
closes below are set by what that state shows. The outcome does not depend
on the time that the frame waited for commit, as long as every entry of the
list lasts at least the shortest stream gate interval of 23 us. Software
must keep to it, because the engine accepts entries down to 128 ns. The
interval covers the longest frame at 1 Gb/s (2,048 bytes and the preamble,
16,448 ns) and an allowance of 6.5 us from its last byte to the policing
request. The allowance holds the words that a 1 Gb/s lane can buffer on the
way to the write side (5,760 ns for 45 words) and the wait for a write slot
and commit. The 45 words are:

* 4 in the data FIFO of the receive lane crossing,
* 31 of a long frame in the lane's half of the core-side RAM,
* 2 in the crossing's output buffer,
* 8 in the staging FIFO of the write side.

A frame whose SFD came more than one change before its request is judged by
the previous state.

Shortest intervals
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Interval
     - Rule
   * - 128 ns
     - shortest entry accepted in a list, and every change lands within one
       core cycle of its time
   * - 23 us
     - every frame is judged by the state at its SFD time

The 128 ns cover the refill rate. The engine refills one gate per cycle,
round robin among the gates that ask, except in the reserved cycles of the
list engine, and a refill ends at most 7 cycles after the cycle that grants
it. When every gate changes in one cycle the last refill ends
``N_STREAM_GATES`` + ceil(``N_STREAM_GATES`` / 7) + 7 cycles later (44
cycles, 122 ns, in the cell switch, and 17 cycles in the drive bridge).

Shorter entries are refused because the refills alone would then take every
engine cycle. With twelve or more gates at 32 ns entries, placements,
acceptances and table reads would never run.

Error closes
^^^^^^^^^^^^

The two error closes of the standard are kept per gate:

* GateClosedDueToInvalidRx is set, when its enable is set, by a frame that
  passes its SDU filter and is judged by a closed state of the list.
* GateClosedDueToOctetsExceeded is set, when its enable is set, by a frame
  that is judged by an open state and is dropped for the interval octet
  maximum.

While either is set the gate drops every frame, until software clears it
through the gate's ``COMMAND`` register. Each setting is an event.

List engine
^^^^^^^^^^^

The engine takes one operation per cycle, in this order of priority: a
refill, a step placement (context read or entry choice), an acceptance of a
change, a table access of an oper list. One cycle in eight is reserved for
the others: in it a placement, an acceptance or a table access that asks
goes ahead of the refills, in the same order among themselves. Refills and acceptances run through
a pipeline of five stages, and no two of them for one gate are in it at
once. A step edge drops the refills in flight, which are asked again from
the placed position. RAMs sit behind
the RAM wrappers:

.. list-table::
   :header-rows: 1

   * - RAM
     - Rows
     - Contents
   * - admin lists
     - ``N_STREAM_GATES``
     - one gate's 8 admin entries
   * - oper lists
     - 2 x ``N_STREAM_GATES``
     - one bank of 8 entries with their offsets in the cycle
   * - list slots, one RAM per bank
     - ``N_STREAM_GATES`` each
     - beside each bank, its list's origin, cycle time, extension, length and
       10^9 mod cycle time
   * - pending changes
     - ``N_STREAM_GATES``
     - Tc, Tc less 128 ns, the acceptance time and the new list's entry 0
   * - positions
     - ``N_STREAM_GATES``
     - cycle start and entry of the prefetched entry, and whether its cycle
       counts as starting after the acceptance
   * - placements
     - ``N_STREAM_GATES``
     - cycle start and entry found for a time step

A refill reads the gate's context and its oper bank in one cycle, so it
never waits for a walk through the list. A placement compares the position
in the cycle with the eight offsets of the bank side by side.

Registers
---------

Registers are 32 bits at byte offsets in the region. The unit takes an access
in a cycle in which the request is valid and ``ready`` is low, and answers it
in the next cycle. A request stays valid through the cycle of its answer, so a
request that is valid in that cycle is taken one cycle later. A read returns
the values of the cycle in which it is taken, which for ``STATUS`` is the
gate's state at that cycle's master time. Write strobes are ignored. A write
to a read-only register and an access to an undecoded offset end with
``error``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x000
     - ``STATUS``
     - RO
     - bit 0: the RAM sweeps are over
   * - 0x004
     - ``GEOMETRY``
     - RO
     - bits 15:0 ``N_STREAMS``, bits 23:16 ``N_STREAM_GATES``
   * - 0x008
     - ``EVENTS``
     - W1C
     - sticky events: bit 0 a stream was blocked, bit 1
       GateClosedDueToInvalidRx was set, bit 2 GateClosedDueToOctetsExceeded
       was set, bit 3 a configuration change was refused. An event in the
       cycle of the clearing write stays set
   * - 0x00C
     - ``METERS``
     - RO
     - ``N_METERS``
   * - 0x100 + 0x40 g
     - gate g
     - 
     - the registers of stream gate g below

.. list-table:: Registers of stream gate g, at 0x100 + 0x40 g
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x00
     - ``CONTROL``
     - RW
     - bit 0 gate enable, bit 1 admin gate state open, bit 2 admin IPV
       valid, bits 6:4 admin IPV, bit 8 GateClosedDueToInvalidRxEnable, bit 9
       GateClosedDueToOctetsExceededEnable, bits 19:16 admin list length (1
       to 8)
   * - 0x04
     - ``CYCLE``
     - RW
     - admin cycle time in ns
   * - 0x08
     - ``EXTENSION``
     - RW
     - admin cycle time extension in ns
   * - 0x0C
     - ``BASE_NS``
     - RW
     - admin base time, ns (bits 29:0)
   * - 0x10
     - ``BASE_SEC_LO``
     - RW
     - admin base time, seconds bits 31:0
   * - 0x14
     - ``BASE_SEC_HI``
     - RW
     - admin base time, seconds bits 47:32 (bits 15:0)
   * - 0x18
     - ``COMMAND``
     - WO, reads 0
     - bit 0 ConfigChange, bit 1 clear GateClosedDueToInvalidRx, bit 2
       clear GateClosedDueToOctetsExceeded
   * - 0x1C
     - ``STATUS``
     - RO
     - bit 0 an oper list runs, bit 1 ConfigPending, bit 2 gate open now,
       bit 3 IPV valid now, bits 6:4 IPV now, bit 8
       GateClosedDueToInvalidRx, bit 9 GateClosedDueToOctetsExceeded, bits
       19:16 current oper entry
   * - 0x20, 0x24, 0x28
     - ``CHANGE_NS``, ``CHANGE_SEC_LO``, ``CHANGE_SEC_HI``
     - RO
     - ConfigChangeTime of the last accepted change

The admin values are taken at the ConfigChange write. Bit 2 of ``STATUS``
shows the list's state only, and a gate held closed by an error close still
shows its list's state there. A clear in the same cycle as a frame that sets
the same error close leaves it clear, and the frame is dropped.

Tables
------

Every table answers WRITE and READ. Any other operation, and an index beyond
the table, answers ``BAD_INDEX``. Fields not named read as zero and are
ignored on write.

.. list-table:: ``TBL_PSFP_FILTER`` (0x18), index = stream handle
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 15:0
     - maximum SDU in bytes, 0 for none
   * - 0
     - 16
     - StreamBlockedDueToOversizeFrameEnable
   * - 0
     - 17
     - StreamBlockedDueToOversizeFrame, written as given
   * - 0
     - 31
     - write only: clear the five counters
   * - 1
     - 7:0
     - stream gate
   * - 1
     - 15:8
     - flow meter
   * - 1
     - 16
     - flow meter enable
   * - 2 to 6
     - 31:0
     - read only: matching, passing, not passing SDU, not passing gate, red

A filter write that names a gate that does not exist, or an enabled meter
that does not exist, is refused with ``BAD_INDEX`` and changes nothing.

.. list-table:: ``TBL_PSFP_METER`` (0x19), index = meter
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 23:0
     - CIR, bytes per cycle x 2^20
   * - 1
     - 23:0
     - EIR, bytes per cycle x 2^20
   * - 2
     - 19:0
     - CBS in bytes
   * - 3
     - 19:0
     - EBS in bytes
   * - 4
     - 0
     - coupling flag
   * - 4
     - 1
     - color mode: 1 color-aware, 0 color-blind
   * - 4
     - 2
     - drop yellow frames
   * - 4
     - 3
     - MarkAllFramesRedEnable
   * - 4
     - 4
     - MarkAllFramesRed
   * - 5
     - 31:0
     - read only: committed tokens, bytes with 12 fraction bits
   * - 6
     - 31:0
     - read only: excess tokens, bytes with 12 fraction bits

.. list-table:: ``TBL_PSFP_GATE`` (0x1A), index = gate x 32 + list x 16 + entry
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 0
     - gate state, 1 open
   * - 0
     - 1
     - IPV valid
   * - 0
     - 6:4
     - IPV
   * - 1
     - 31:0
     - time interval in ns
   * - 2
     - 23:0
     - interval octet maximum in bytes, 0 for none
   * - 3
     - 31:0
     - read only, oper list: start of the entry in the cycle, ns

List 0 is the admin list and list 1 the oper list, which is read-only: a
write to it answers ``BAD_INDEX``. Entries 8 to 15 do not exist.

Tables and frames
-----------------

A command takes effect in one cycle, and frames in flight see it as follows.

* Filter write: a request in the same cycle or earlier uses the old
  configuration. The blocking state takes the written value, also over a
  frame of the stream that blocks it in the same cycle. The counter clear is
  done in a cycle with no counter write-back, and a frame of the stream
  already past its counter read counts from zero.
* Filter read: the configuration and the counters are read in two cycles
  chosen to miss the frames' own accesses. The counters include every frame
  answered two cycles or more before the response.
* Meter write: done in a cycle with no meter write-back. Frames of the meter
  whose state was read in that cycle or before and not yet written back are
  metered with the old configuration and state, each seeing the ones before
  it, and their updates are dropped. Later frames find the meter restarted.
  The frames of a meter thus split at one point into an old run and a new
  run.
* Meter read: returns the state in the RAM, which misses the frames of the
  last three cycles.
* Gate entries: a write of an admin entry changes no running list. The oper
  list reads as the bank in force and changes only at a configuration
  change. An admin access waits one cycle when a change reads the admin list
  in the same cycle.

Reset and initialization
------------------------

Core reset clears all state. After reset the unit sweeps its RAMs, which
takes ``N_STREAMS`` cycles for the filters (and less for the meters and the
admin and oper lists, 2 x ``N_STREAM_GATES`` cycles), and then raises
``init_done_o``. From then on every filter has no SDU
limit, no blocking, gate 0 and no meter, every gate is disabled and so open,
and every meter is zero. A table command is answered after the sweep. Register
accesses are served from the first cycle after reset.
