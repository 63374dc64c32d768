Time unit
=========

The time unit (``mtn_time_unit``) keeps the master PTP time of the switch in
the core domain. The time has 48 bits of seconds, 30 bits of nanoseconds and
a 32-bit fraction of a nanosecond, plus a 16-bit step epoch that every
timestamp carries. Every core clock adds a programmable increment. Software
reads the time, changes the increment, and steps the time by an offset or
sets it. The unit also drives the PPS output and timestamps the two capture
inputs.

Each line clock domain that stamps frames has its own replica
(``mtn_time_replica``). A replica receives master snapshots over a
bundled-data crossing, runs on its nominal line period between them, and
applies every step when its own time reaches the step's time, so that all
replicas step together.

Ports
-----

.. list-table:: ``mtn_time_unit`` (core domain)
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - core clock and its synchronized reset
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - register bus of region ``REGION_TIME`` (0x01000)
   * - ``now_o``
     - out
     - master time (``ptp_time_t``), the value after the last clock edge
   * - ``bcast_o``
     - out
     - master time and the pending step (``time_bcast_t``), to every replica
   * - ``pps_o``
     - out
     - pulse per second
   * - ``capture_i[1:0]``
     - in
     - asynchronous capture inputs, rising edges are stamped
   * - ``irq_capture_o[1:0]``
     - out
     - level, high while the capture FIFO holds a stamp
   * - ``irq_pps_o``
     - out
     - one-cycle pulse at each second boundary

.. list-table:: ``mtn_time_replica``
   :header-rows: 1

   * - Port or parameter
     - Description
   * - ``PERIOD_NS_Q16``
     - nominal line period in ns with 16 fraction bits (524288 for 8 ns,
       419430 for 6.4 ns)
   * - ``CORE_PERIOD_NS_Q16``
     - nominal core period, default 182044 (2.7778 ns)
   * - ``core_clk_i``, ``core_rst_ni``, ``bcast_i``
     - core side, ``bcast_i`` from ``bcast_o``
   * - ``line_clk_i``, ``line_rst_ni``
     - line clock and its synchronized reset
   * - ``time_o``
     - replica time (``ptp_time_t``) in the line domain
   * - ``valid_o``
     - low from a line reset until the first snapshot has been loaded

Master time
-----------

After reset the time is zero, the epoch is zero and the increment is
2.777... ns (``INCR_NS`` = 2, ``INCR_FRAC`` = 0xC71C71C7), which is one
period of 360 MHz. Every clock edge adds ``INCR_NS`` nanoseconds and
``INCR_FRAC`` / 2^32 of a nanosecond, carrying into the seconds at 10^9 ns.

Software changes the rate by writing ``INCR_FRAC`` and then ``INCR_NS``. The
fraction is held until the nanosecond write, so both parts change together.
The new increment is first added at the fourth clock edge after the edge
that raises ``reg_rsp_o.ready`` for the ``INCR_NS`` write.

A read of ``TIME_NS`` returns the nanoseconds and latches the seconds, the
fraction and the epoch of the same instant into ``TIME_SEC_LO``,
``TIME_SEC_HI`` and ``TIME_FRAC``, so a read of the low word first gives an
atomic time.

Steps and sets
--------------

A step adds a signed offset (``STEP_*``, sign and magnitude, nanoseconds
below 10^9). A set loads the time in ``SET_*``. Both are started by a write
to ``COMMAND`` and applied later, at a scheduled time:

* The command time is ``now_o`` in the cycle that takes the write, with its
  fraction dropped. ``step_at`` is the command time plus 1,000 ns (the lead).
  The lead is long enough for every replica to receive the step in a
  snapshot, which takes well under 100 ns.
* A set is turned into a step whose offset is the set value minus the
  command time. After a set the time is therefore the set value plus the time
  elapsed since the command, and the fraction runs on unchanged.
* The master applies the step at the first clock edge whose result, without
  the step, is at or past ``step_at``. That edge adds the increment plus the
  offset and advances the epoch by one. Seconds wrap modulo 2^48, so a
  negative step must not take the time below zero.
* From the command until the step edge ``STATUS.PENDING`` is set.
  ``bcast_o.step_pending`` rises within twelve cycles of the command and
  stays high until the step edge.
  ``STEP_AT_NS`` and ``STEP_AT_SEC_LO`` show ``step_at`` to reads taken
  from 6 cycles after a step command or 12 cycles after a set command.
  Earlier reads show the previous command's ``step_at``.
* A command written while a step is pending is refused, and so is
  ``COMMAND`` = 2 with ``STEP_NS`` at or above 10^9, and any value other than
  1 and 2. A refused command answers with ``error`` and sets
  ``STATUS.REFUSED``. It changes nothing else, so software waits for
  ``PENDING`` to clear before it issues the next command.

Every timestamp carries the epoch, so a latency computed across a step can
be recognised by its two epochs.

PPS and captures
----------------

With ``CONTROL.PPS_EN`` set, ``pps_o`` rises at the clock edge at which the
time enters a new second by counting, and falls at the first edge at which
the nanoseconds reach ``PPS_WIDTH``. It is high exactly while ``now_o.ns`` is
below ``PPS_WIDTH`` in such a second. A step never raises ``pps_o`` and
ends a pulse in progress. ``irq_pps_o`` is high for the one cycle in which
``now_o`` shows the first value of a new second reached by counting,
whether or not PPS is enabled.

Each capture input is synchronized by two flops and its rising edges are
detected, while ``CONTROL.CAPn_EN`` is set. The stamp is the time at which
the edge was seen minus 1.5 increments, which removes the average delay of
the synchronizer. The stamp is within half a clock period of the instant at
which the input rose (1.39 ns at 360 MHz), and ``CAPn_NS`` drops its
fraction. The input must stay high and low for at least two clock periods.

Stamps enter a four-entry FIFO within eight cycles of the input edge. A
read of ``CAPn_NS`` returns the oldest stamp with ``VALID`` set, removes it,
and latches its seconds and epoch into ``CAPn_SEC_LO`` and ``CAPn_SEC_HI``.
A read of an empty FIFO returns zero. An edge that finds the FIFO full is
lost and counted in ``CAPn_STATUS.OVERFLOW``, which saturates at 255 and is
cleared by any write to ``CAPn_STATUS``. ``irq_capture_o[n]`` is high while
the FIFO is not empty.

Registers
---------

Registers are 32 bits at byte offsets inside the 4 KB region. Writes are
full words and ``wstrb`` is ignored. Every access is answered one cycle
after it is taken, from the first cycle after reset. Reads of an unmapped
offset and writes to an unmapped or read-only offset answer with ``error``
and change nothing.

.. list-table:: Time unit registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``TIME_NS``
     - RO
     - 0
     - [29:0] ns of the time now. A read latches the three registers below
   * - 0x004
     - ``TIME_SEC_LO``
     - RO
     - 0
     - [31:0] latched seconds, low word
   * - 0x008
     - ``TIME_SEC_HI``
     - RO
     - 0
     - [15:0] latched seconds [47:32], [31:16] latched epoch
   * - 0x00C
     - ``TIME_FRAC``
     - RO
     - 0
     - [31:0] latched fraction
   * - 0x010
     - ``INCR_NS``
     - RW
     - 0x2
     - [7:0] ns per clock. A write also applies the held ``INCR_FRAC``
   * - 0x014
     - ``INCR_FRAC``
     - RW
     - 0xC71C71C7
     - [31:0] fraction per clock. A write is held until the next
       ``INCR_NS`` write, and a read returns the fraction in use
   * - 0x018
     - ``CONTROL``
     - RW
     - 0x1
     - [0] ``PPS_EN``, [1] ``CAP0_EN``, [2] ``CAP1_EN``
   * - 0x01C
     - ``PPS_WIDTH``
     - RW
     - 100,000,000
     - [29:0] PPS high time in ns
   * - 0x020
     - ``SET_NS``
     - RW
     - 0
     - [29:0] ns of the set value
   * - 0x024
     - ``SET_SEC_LO``
     - RW
     - 0
     - [31:0] seconds of the set value, low word
   * - 0x028
     - ``SET_SEC_HI``
     - RW
     - 0
     - [15:0] seconds [47:32]
   * - 0x030
     - ``STEP_NS``
     - RW
     - 0
     - [29:0] ns of the offset magnitude, below 10^9
   * - 0x034
     - ``STEP_SEC_LO``
     - RW
     - 0
     - [31:0] seconds of the offset magnitude, low word
   * - 0x038
     - ``STEP_SEC_HI``
     - RW
     - 0
     - [15:0] seconds [47:32], [31] ``NEGATIVE``
   * - 0x040
     - ``COMMAND``
     - WO
     - 0
     - [1:0] 1 set, 2 step. Reads return 0
   * - 0x044
     - ``STATUS``
     - RO, W1C
     - 0
     - [0] ``PENDING`` (RO), [1] ``REFUSED`` (W1C), [31:16] epoch now (RO)
   * - 0x048
     - ``STEP_AT_NS``
     - RO
     - 0
     - [29:0] ns of the last ``step_at``
   * - 0x04C
     - ``STEP_AT_SEC_LO``
     - RO
     - 0
     - [31:0] seconds of the last ``step_at``, low word
   * - 0x050, 0x060
     - ``CAPn_NS``
     - RO, read pops
     - 0
     - [29:0] ns of the oldest stamp, [31] ``VALID``
   * - 0x054, 0x064
     - ``CAPn_SEC_LO``
     - RO
     - 0
     - [31:0] seconds of the stamp last popped, low word
   * - 0x058, 0x068
     - ``CAPn_SEC_HI``
     - RO
     - 0
     - [15:0] seconds [47:32], [31:16] epoch of the stamp last popped
   * - 0x05C, 0x06C
     - ``CAPn_STATUS``
     - RO, write clears
     - 0
     - [2:0] stamps held, [15:8] ``OVERFLOW``. Any write clears ``OVERFLOW``

Replicas
--------

The core side of a replica offers a snapshot of ``bcast_i`` whenever its
crossing is ready, so a new snapshot arrives every round trip of the
handshake (about three line clocks and three core clocks). The replica adds
the nominal age of a snapshot on arrival, which is one core period plus 4.5
line periods, to get an estimate of the master time.

* Between snapshots the replica adds ``PERIOD_NS_Q16`` every line clock.
* A snapshot estimate ahead of the replica is taken at once. One behind it
  slows the replica for that clock to half a period, and never further, so
  the replica time never goes backwards between steps.
* The synchronizer phase makes a single estimate uncertain by half a line
  period. The replica stays within half a line period of the master, plus
  the drift of the line clock over one round trip. In simulation with line
  clocks sweeping +-100 ppm and the master rate changed by +200 and -150 ppm,
  the worst error was 4.0 ns at 8 ns and 3.2 ns at 6.4 ns. The replica runs
  ahead of the master by about 0.3 line period on average.
* A replica adopts the pending step of a snapshot of its own epoch. It
  applies the step at the first line edge whose result, without the step, is
  at or past ``step_at``, and advances its epoch. A snapshot estimate that
  would carry it past ``step_at`` is skipped for that clock, so the step is
  never jumped over.
* Snapshots taken before a step that the replica has already applied
  (epoch one lower) are ignored. A snapshot one epoch ahead is ignored while
  the replica still holds the step, and loaded otherwise.

A snapshot is loaded directly, which may move the time backwards, when the
replica has no time yet, when it is the first snapshot after a core reset,
or when its epoch differs from the replica's by more than one.

Resets
------

* A core reset returns the master to time zero, epoch zero and the reset
  values of every register, drops a pending step and empties both capture
  FIFOs. Replicas keep running and ``valid_o`` stays high. Each replica loads
  the first snapshot after the reset, so its time jumps to the restarted
  master time.
* A line reset of one replica sets its ``valid_o`` low and its time to zero.
  The replica loads the first snapshot that arrives after the reset (in the
  test, well within 300 ns) and then tracks the master as before. A step that
  was pending is learned again from the next snapshot. Other replicas and the
  master are not affected.

Verification
------------

``tb_time_unit`` checks the master against a model edge by edge: the
increment and the exact edge of a rate change, steps forward and back and
sets with their epochs and step edges, the refused command, PPS level and
interrupt at each second, captures on both inputs against the instant of the
input edge, FIFO order, level and overflow, every register's reset value,
read and write, unmapped offsets, and an access in the first cycle after
reset. ``tb_time_replica`` runs two replicas (8 ns and 6.4 ns) on drifting
clocks and compares them with the master at every line edge through rate
changes, four steps, a line reset and a core reset. Both run with random
initial register state.
