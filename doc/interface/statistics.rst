Statistics and latency
======================

The statistics unit keeps one record per stream and one per port. A stream
record counts the stream's frames and holds its latency figures. A port
record has the same fields and counts the frames and copies that had no
stream, ingress events against their ingress port and egress events against
their egress port. Its drop counters are the per-port drops by reason. The records
are updated by events from commit (one per frame) and from the egress side
(one per copy sent or dropped), and software reads them from a shadow copy
taken by a snapshot.

Records
-------

Records are numbered with the streams first. Record s is stream s for s
below the number of streams (1,024 in the cell switch, 128 in the drive
bridge), and record streams + p is port p, for p from 0 up to the host port.
The cell switch thus has 1,035 records and the drive bridge 131.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Contents
   * - received
     - 48
     - Frames received
   * - forwarded
     - 48
     - Frames enqueued to at least one port
   * - transmitted
     - 48
     - Copies sent on the wire
   * - dropped[r]
     - 48
     - Copies dropped with reason code r, for r from 1 to 10
   * - lat_count
     - 48
     - Latency samples taken
   * - lat_skipped
     - 48
     - Copies sent whose timestamps carry different step epochs
   * - lat_min, lat_max
     - 48
     - Smallest and largest sample in ns, zero while lat_count is zero
   * - lat_sum
     - 56
     - Sum of the samples in ns, modulo 2^56

The widths are chosen so that no counter wraps within a day at line rate.
The ports offer at most 41.7 M frames per second, and the egress side sends
at most as many copies. A frame counter at that rate reaches 3.6 x 10^12 in
a day, below 2^42. The fastest counter is a drop counter that grows by 11
for every frame (see Copy count), so 4.6 x 10^8 per second and 4.0 x 10^13
in a day, below 2^46. Every counter is 48 bits wide, which lasts at least 7 days in that
worst case and 78 days at the frame rate.

A sample is below 2^16 s, or 6.6 x 10^13 ns, so it fits 48 bits. At 41.7 M
samples per second a day gives 3.6 x 10^12 samples, and the 56-bit sum holds
that many samples of up to 20 us on average. Software that measures longer
latencies takes snapshots with clear-on-read more often than the sum can
wrap.

Events
------

Each event names its record (the stream, or the port when it has no stream)
and changes it as follows.

* Ingress event (one per frame from commit). received grows by 1, and
  forwarded by 1 when at least one copy was enqueued. dropped[reason] grows
  by the event's dropped count, dropped[congestion] by its refused count and
  dropped[frer] by its removed count (see Events of the store).
* Sent event (one per copy sent). transmitted grows by 1. If the ingress
  and egress timestamps carry the same step epoch, the sample is added to
  lat_count, lat_sum, lat_min and lat_max. Otherwise lat_skipped grows by 1.
  A sent event with reason ``DROP_PORT_RESET`` is a copy whose tx record a
  tx reset lost, so its egress time is unknown. It adds 1 to transmitted
  only, and leaves the latency fields and lat_skipped unchanged.
* Egress drop event (one per copy dropped after enqueue). dropped[reason]
  grows by 1.

The latency sample is the egress SFD timestamp minus the ingress SFD
timestamp, in ns, computed from the 16 low bits of the seconds as
((sec_out - sec_in) mod 2^16) x 10^9 + ns_out - ns_in and taken modulo 2^48.
A sample is only negative (and so very large) if the two times contradict
each other within one epoch, which a correct time unit never produces.

The unit takes one event per core cycle, and back-to-back events to one
record are exact. The ingress and egress inputs each have an eight-entry
FIFO. When both hold events they are served in turn.

* The ingress input has no backpressure. Commit sends at most one event
  every two cycles, and the turn gives the ingress FIFO at least every
  other cycle, so it never holds more than two events.
* The egress input has a ready, ``eev_ready_o``. It is high while the egress
  FIFO has room for at least three more events. The egress side starts no
  new event while it is low, and at most two events that it started before
  ``eev_ready_o`` fell still arrive, in the next two cycles. Every event is
  taken, so none is ever lost, and an assertion checks that neither FIFO
  overflows.

The egress side holds its tx records, the walk after a tx reset, host copies
sent and too-long drops while ``eev_ready_o`` is low (see Tx records and
events in Egress). A tx reset of every port at once walks up to 8 copies
per lane, one event per cycle, which the ready paces to the rate at which
the unit drains them. The switch produces under a quarter of the unit's
rate on average.

Copy count
^^^^^^^^^^

The drop counters count copies, so that in every stream record the frames
times their copies equal the copies transmitted plus the copies dropped,
exactly, once every enqueued copy has been sent or dropped. Every frame that
commit takes has a copy count D, and each of its D copies is counted exactly
once, in transmitted, in an egress drop or in an ingress drop. A port record
gets the ingress events of its frames without a stream and the egress
events of its copies without a stream, so the sum holds only over all port
records together.

D is 1 for a frame that has no destination. That is a frame dropped at port
reset, at a receive error or with the decision's reason (``DROP_NO_DEST`` or
``DROP_FILTER``), which are steps 1 to 3 of the drop order in Commit of the
store, and a frame whose decision has an empty destination mask, truncated
or not. For every other frame D is the number of ports in its destination
mask M, counting ports 0 to N_LINE_PORTS (the host port) only:

* M is the decision's destination mask.
* When the frame has a stream whose replication entry has generation
  enabled and the frame's ingress port is in the talker mask, M is the
  decision's mask or-ed with the split mask.

M is taken before recovery removes copies and before admission refuses
them. It does not depend on the frame's fate, so it is the same for a frame
that is forwarded, truncated, dropped by policing or by replication, or
refused. A returning copy of a generated stream arrives off the talker
ports, so its M is the decision's mask. Copies to the host port count like
any other copy and leave as sent events.

The D copies of a frame end as follows:

* A frame dropped whole at steps 1 to 7 of commit adds D to
  dropped[reason]. This covers truncation (``DROP_CONGESTION``), the drops
  of policing, a returning copy of a generated stream and a frame whose
  copies recovery all removed (``DROP_FRER``).
* A frame that passes steps 1 to 7 adds the copies that recovery removed
  to dropped[frer]. Its other copies are either enqueued or add to
  dropped[congestion]. They are refused by queue limits, or all dropped
  when the frame finds no cell for its standing reserve.
* Every enqueued copy later gives one sent event or one egress drop event.

For example, a frame of a stream with generation at its ingress port,
decision mask {3} and split mask {0, 1} has D = 3. If queue limits refuse
the copies to ports 0 and 1, the frame adds 2 to dropped[congestion], and
its copy to port 3 is transmitted. If the same frame is truncated,
dropped[congestion] grows by 3.

Commit gives a frame at most N_LINE_PORTS + 1 copies, so no counter grows
by more than 11 for one frame.

Snapshots
---------

A snapshot copies every record into the shadow table as it was at one
instant. It is started by a command (``COMMAND`` bit 0) or when the PTP time
reaches ``SNAP_TIME`` while ``CONTROL`` bit 1 (time arm) is set. The instant
is defined by the events at the unit's inputs:

* A command snapshot contains every event presented before the cycle in
  which the ``COMMAND`` write is answered, and none presented in that cycle
  or later.
* A timed snapshot contains every event presented up to and including the
  cycle after the first core cycle in which the PTP seconds and nanoseconds
  are at or past ``SNAP_TIME``. The epoch and fraction are ignored. The
  hardware then clears the time arm bit.

A sweep then copies the records in order, in cycles in which no event is
waiting. An event to a record that the sweep has not yet copied copies the
record first, with its value before the event, and is then applied. The
shadow table therefore holds exactly the state at the instant, whatever
traffic runs during the sweep. The sweep takes about one cycle per record
when the unit is idle, and longer under traffic.

With ``CONTROL`` bit 0 (clear-on-read) set at the start, each live record is
cleared in the same step that copies it. An event after the instant is then
applied to the cleared record and shows in the next snapshot, so every event
is counted exactly once across consecutive snapshots.

When the sweep ends, ``STATUS`` bit 1 (done) is set, ``SNAP_COUNT`` grows by
1 and the ``SNAPSHOT_DONE`` interrupt source pulses for one cycle.

* A snapshot command written while a sweep runs or before initialization has
  finished is refused with SLVERR and has no effect.
* A timed snapshot that falls due while a sweep runs starts in the cycle
  after that sweep's done pulse, and it contains every event presented up to
  and including that cycle.
* If a command and a due timed snapshot meet in one cycle, the command is
  taken and the timed snapshot follows it.
* A write to ``CONTROL`` in the cycle in which a timed snapshot starts does
  not set the time arm bit.

Reading records
---------------

Software writes a record number to ``SELECT``. The unit loads that record of
the shadow table into a window and answers the write once the window holds
it. The write waits while a sweep or the initialization runs, so a window
never holds a partly copied table. A record number at or above the number of
records is refused with SLVERR and leaves the window unchanged.

Every field is read from the window as a low word at its offset and a high
word four bytes above. Both come from the same loaded record, so a 48-bit or
56-bit value is always consistent, in whichever order its words are read.

A read of ``LAT_AVG`` runs a divider on the window's lat_sum and lat_count,
one quotient bit every two cycles, and answers when it is done (about 114 cycles
later). It returns bits 31 to 0 of floor(lat_sum / lat_count), and zero when
lat_count is zero. ``LAT_AVG`` + 4 returns bits 55 to 32 of the last
quotient.

Initialization
--------------

After reset the unit clears every live and shadow record, one per cycle, and
then reports its initialization done (``STATUS`` bit 2, and core readiness).
Register accesses are served during this time, except that a ``SELECT``
write waits for its end and a snapshot command is refused. A core reset
clears every record.

Tables
------

The unit owns no table. A table command with a number from 0x30 to 0x3F is
answered at once with status BAD_TABLE.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``CONTROL``
     - RW
     - 0
     - Bit 0 clear-on-read, bit 1 time arm (cleared by hardware when the
       timed snapshot starts)
   * - 0x004
     - ``COMMAND``
     - WO
     - 0
     - Writing 1 to bit 0 starts a snapshot. Reads return zero
   * - 0x008
     - ``STATUS``
     - RO, W1C
     - 0
     - Bit 0 sweep busy, bit 1 done (write 1 to clear), bit 2 initialization
       done
   * - 0x00C
     - ``SNAP_COUNT``
     - RO
     - 0
     - Snapshots completed, modulo 2^32
   * - 0x010
     - ``SNAP_TIME_NS``
     - RW
     - 0
     - Nanoseconds of the snapshot time (bits 29 to 0)
   * - 0x014
     - ``SNAP_TIME_SEC_LO``
     - RW
     - 0
     - Seconds of the snapshot time, bits 31 to 0
   * - 0x018
     - ``SNAP_TIME_SEC_HI``
     - RW
     - 0
     - Seconds of the snapshot time, bits 47 to 32 (in bits 15 to 0)
   * - 0x020
     - ``SELECT``
     - RW
     - 0
     - Record in the window
   * - 0x024
     - ``GEOMETRY``
     - RO
     - per variant
     - Bits 15 to 0 number of streams, bits 23 to 16 number of port records
   * - 0x100
     - ``RECEIVED``
     - RO
     - 0
     - received of the window (low word, high word at 0x104)
   * - 0x108
     - ``FORWARDED``
     - RO
     - 0
     - forwarded
   * - 0x110
     - ``TRANSMITTED``
     - RO
     - 0
     - transmitted
   * - 0x118
     - ``LAT_COUNT``
     - RO
     - 0
     - lat_count
   * - 0x120
     - ``LAT_SKIPPED``
     - RO
     - 0
     - lat_skipped
   * - 0x128
     - ``LAT_MIN``
     - RO
     - 0
     - lat_min
   * - 0x130
     - ``LAT_MAX``
     - RO
     - 0
     - lat_max
   * - 0x138
     - ``LAT_SUM``
     - RO
     - 0
     - lat_sum
   * - 0x140
     - ``LAT_AVG``
     - RO
     - 0
     - Average latency, low word (starts the divider); high word at 0x144
   * - 0x180 + 8r
     - ``DROPPED[r]``
     - RO
     - 0
     - dropped[r] for r from 1 to 10 (low word, high word 4 bytes above)

Writes to read-only registers and accesses to other offsets are refused with
SLVERR. Register writes are full words and ignore the byte strobes.
