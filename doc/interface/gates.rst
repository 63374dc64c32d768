Scheduled gates
===============

Every line port has a gate engine that runs an 802.1Q gate control list
(clause 8.6.9) on the master PTP time of the core domain. The engines sit in
``mtn_gates``, inside the egress unit, and hand the scheduler the state of
each port's eight class gates every cycle, together with the time left until
each open gate closes and the MAC hold request of the port.

Each engine is one instance of the generic list engine ``mtn_gate_list``. It
holds an admin list and two oper banks of 256 entries in single-port RAMs,
prepares a requested change while the old list runs, computes each next gate
change ahead of time from a short queue of upcoming entries, and moves to
the right entry at once when the time is stepped. Beside each oper bank it
keeps a run table, built when the list is prepared, that gives for every
entry the time to each class's next close, so the time left is exact for
any list. The stream gates of the per-stream policing unit follow the
same list rules in one list engine of their own.

Gate lists
----------

A list has up to 256 entries. Each entry holds the states of the eight class
gates (bit c set: class c open), a time interval in nanoseconds (32 bits)
and an operation (``gate_op_e``): SetGateStates, Set-And-Hold-MAC or
Set-And-Release-MAC. A list runs in cycles of its cycle time C (ns, 32 bits;
we chose nanoseconds over the numerator and denominator of the standard).
Entry 0 starts at the cycle start and entry i at the sum of the intervals
before it, its offset. An entry whose offset is at or past C is not run. The
last entry that starts inside the cycle holds its gates until the cycle
ends, whether its interval is shorter or longer than what is left.

Each list is tied to the time at which it took effect, its origin. Its cycles
start at origin + k x C for every integer k, so the grid also extends before
the origin, which matters after a step back.

* While ``GATE_CONTROL.ENABLE`` is clear every gate is open, hold is low
  and no list runs. Clearing it drops the oper list and a pending change.
* While it is set and no list has taken effect yet, the gates are
  ``ADMIN_GATE_STATES``. A class that a write opens is open from the
  second cycle after the write is taken. A class that a write of
  ``ADMIN_GATE_STATES`` or the setting of ``ENABLE`` closes stays open for
  a while, as admin closes below describe.
* An entry lasts at least 32 ns. The engine refuses a list that breaks this
  for an entry inside the cycle, counting the interval or, for the last
  entry inside the cycle, the time to the cycle end.

Timing of the status
--------------------

``gate_status_o[p]`` is a register. The engine predicts the time of the next
cycle from ``time_bcast_i.now`` and the nominal increment of the time unit
(2 ns plus 0xC71C71C7 / 2^32 ns), so that in the cycle in which
``time_bcast_i.now`` shows the time t (with its fraction), ``open`` is the
state of the list at t. An entry that starts at T is therefore visible from
the first cycle whose time is at or past T. A rate adjustment of the time
unit can move a change by at most one cycle.

``remain[c]`` in that cycle is 0 when class c is closed. Otherwise it is the
time from t to the next close of c, rounded down to whole nanoseconds and
capped at 2^24 - 1. The next close is the earliest of these:

* the next close of c in the running list, from its run table (see run
  tables),
* while a change is pending and the running list keeps c open until Tc: Tc
  if the first entry of the new list closes c or the new list's run table is
  not valid yet, and otherwise Tc plus the run of c from the new list's
  first entry,
* while a change is being prepared, the earliest change time the request
  allows (t0 + 4,096 ns), for every class,
* ``step_at``, from the second cycle after ``time_bcast_i.step_pending``
  rises until the step, for every class.

With cycles counted from the cycle of t0 (in which the ``CONFIG_CHANGE``
write's ``ready`` is high), the earliest change time bounds ``remain`` from
cycle 3 and ``hold_remain`` from cycle 4, both through cycle 303. Tc takes
its place in both from cycle 304, four cycles after the acceptance, so the
two bounds never act in the same cycle.

The running list keeps c open until Tc when its next close is at or after
Tc, and also when the cycle in progress is the one that the change extends
to Tc and c stays open to the end of that cycle's last entry.

``remain[c]`` is all ones only when no close is due within 2^24 - 1 ns: the
gates are disabled, or no list runs and no change is pending, or c is open in
every entry of the running list and neither a change nor a step is pending.

The value is exact with these exceptions, in each of which it is below the
truth:

* A run that goes on for more than 2^20 - 1 ns past the end of the current
  entry counts as ending there.
* In the first 5 cycles of an entry, a run that goes on for more than
  2^20 - 1 ns past the entry's start counts as ending there.
* In the first 8 cycles of a new oper list (from the cycle of
  ``changed_o``) and in the first 8 cycles after a step, a class may report
  0 while the run table's read passes its pipeline. The value is exact from
  the ninth cycle.
* While the running list's own run table is not valid, every class reports
  0. This happens only after a step that takes a pending list into force
  before its walk has finished.

``hold_remain`` gives the time left before the MAC hold may rise. In the
cycle of time t, with R the start of the next entry of the running list
whose hold level is set, it is

  R - ``HOLD_ADVANCE`` - 6 - t

in nanoseconds, rounded down, 0 when that is negative and capped at 2^24 -
1, with ``hold_limited`` set. The 6 ns are the margin by which ``hold`` may
rise early (see MAC hold), and ``HOLD_ADVANCE`` is the value in force. The
value therefore reaches 0 in the cycle in which ``hold`` may first rise, and
never earlier. It is 0 in every cycle in which ``hold`` is high. A release
entry shows from the first cycle whose time is at or past its start, as any
entry does, so in the last cycle before it ``hold`` is still high and
``hold_remain`` is 0, and from the next cycle on it gives the time to the
next rise.

Whatever the new list holds, a change being prepared bounds
``hold_remain`` at the earliest change time less ``HOLD_ADVANCE`` and 6 ns,
a pending change at Tc less the same (in the cycles given for ``remain``),
and a pending step at ``step_at``. ``hold_limited`` is clear, and
``hold_remain`` all ones, when the gates are disabled, when no list runs and
none is pending, and when no entry of the running list sets the hold level
and neither a change nor a step is pending. The exceptions listed for
``remain`` hold for ``hold_remain`` too, and only they make it read below
the rule above.

Run tables
----------

Each oper bank has a run table with one row per entry that starts inside
the cycle. We build it when the list is copied into the bank, from the
entry offsets, the gate states and the hold levels of the list:

* ``end``: the offset of the entry's end in the cycle, which is the next
  entry's offset, or the cycle time for the last entry inside the cycle
  (its truncation or extension to the cycle end),
* ``after[c]``: the time from the entry's end to the next close of class c,
  counting the list as repeating without end, saturated at 2^20 - 1 ns. It
  is 0 when the next entry closes c,
* ``hold_after``: the time from the entry's end to the start of the next
  entry whose hold level is set, saturated the same way, and 0 when the next
  entry sets it.

The time spent in the entry is not stored. With S the start of the cycle
in progress, the next close of an open class c is S + ``end`` + ``after[c]``
of the current entry. The run of c from the start of an entry that opens it
is its open window, and the engine records per class:

* ``window[c]``: the longest open run of c in the cycle, wrapping across the
  cycle end, saturated at 2^20 - 1 ns (saturated when c is open in every
  entry),
* ``free_window[c]``: the longest time, over the entries that open c while
  their hold level is clear, from the entry's start to the earlier of the
  next close of c and the next hold rise (the start of the next entry that
  sets the hold level, less the ``HOLD_ADVANCE`` in force when the table is
  built and less the 6 ns by which hold may rise early, as for
  ``hold_remain``), and 0 when there is none. A hold that never comes, or
  comes 2^20 - 1 ns or more after the entry's start, does not limit it.

The table is built in two passes. The copy of the admin list into the bank
(the first pass, forward) also finds, per class, the offset of the first
entry inside the cycle that closes it and the offset of the first entry
that sets the hold level, which is the state at the wrap across the cycle
end. A walk backward from the last entry inside the cycle to entry 0 then
writes the rows, one entry per cycle, and the records of the windows. It
starts when the copy has ended and ends at most 2 x 256 + 16 cycles after
t0, later by one cycle for each bank read of a step search (18 at most),
which goes first. Table commands and the lookahead give way to the walk
while it reads the bank. The walk takes longer than the 300 cycles to the
acceptance, which we kept, so a list can be accepted before its table is
valid.

Each run table has a valid flag. It is cleared when a change request is
taken for its bank or the gates are disabled, and set when the walk ends.
Until the flag is set, every class that the running list keeps open
until Tc closes at Tc at the latest, and the pending list takes no part in
the window figures below. Tc is at least 4,096 ns (1,474 cycles) after t0,
so the walk always ends well before Tc, unless a step takes the pending
list into force first (see time steps).

The table of a pending list is being built from the request until its
valid flag is set. Meanwhile the window figures cannot tell whether a copy
fits the new list, so ``windows_known`` is clear from the second cycle
after the cycle in which the request is taken until the figures include
the new table, and no copy is dropped for its window in that time. A
change that is refused at its acceptance, cancelled by a step or dropped
with the enable ends the build, and ``windows_known`` follows the running
list again from the second cycle after.

The figures that the scheduler takes (``gate_runs_o[p]``, a
``gate_runs_t``) are registered with the gate status:

.. list-table::
   :header-rows: 1

   * - Field
     - Contents
   * - ``windows_known``
     - a list runs, its run table is valid, and no table of a pending list
       is being built
   * - ``window[c]``
     - the larger ``window[c]`` of the running list and of a pending list
       whose table is valid, ns, 20 bits
   * - ``free_window[c]``
     - the larger ``free_window[c]`` of the same lists, ns, 20 bits
   * - ``hold_limited``
     - a hold rise is in sight
   * - ``hold_remain``
     - ns until ``hold`` may rise, 24 bits

Without a running list with a valid table, while the table of a pending
list is being built, and while the gates are disabled, ``windows_known`` is
clear and the scheduler drops no copy for its window. With no list running
the gates follow ``ADMIN_GATE_STATES`` until Tc, so a pending list alone
does not judge a copy. The window figures follow a new table from the
second cycle after its walk ends, and a list that leaves (at Tc or at a
step) from the second cycle after.

A time step needs no walk, because the rows are relative to the cycle
start. The position found during the step lead gives the entry and S.

MAC hold
--------

Each entry that starts inside the cycle has a hold level. Set-And-Hold-MAC
sets it and Set-And-Release-MAC clears it. A SetGateStates entry keeps the
level of the entry before it, and the SetGateStates entries before the first
hold or release entry of the list take the level of the last such entry in
the cycle (0 if there is none), so the level wraps with the cycle. This also
holds in the first cycle after a change.

``hold`` is high in the cycle of time t when the level is set at some time
in [t, t + ``HOLD_ADVANCE``], so it rises ``HOLD_ADVANCE`` ahead of a hold
entry and falls when a release entry starts. The end of the window is taken
up to 6 ns late, so hold can rise up to 6 ns early, and a new
``HOLD_ADVANCE`` is used from the fourth cycle after its write. Release is
not advanced. A hold advance must stay within the lookahead of eight
entries. ``free_window`` takes the ``HOLD_ADVANCE`` in force when the run
table is built, so software writes it before ``CONFIG_CHANGE``.

Configuration change
--------------------

Software writes the admin list through the table interface and the admin
registers, then writes 1 to ``CONFIG_CHANGE``. The engine takes the request
in the cycle in which the write's ``ready`` is high. We call the time of
that cycle, in whole nanoseconds with its fraction dropped, t0. It refuses
the request, counts it in ``CONFIG_CHANGE_ERROR`` within two cycles and
changes nothing else in these cases:

* ``GATE_CONTROL.ENABLE`` is clear, a change is pending, a time step is
  pending or being placed, the RAM sweep after reset has not finished, or
  the remainder unit is still busy with a cancelled change (up to 120
  cycles after the cancel),
* ``ADMIN_LIST_LENGTH`` is 0 or above 256,
* ``ADMIN_CYCLE_TIME`` is below 32 ns, or ``ADMIN_CYCLE_EXTENSION`` is not
  below ``ADMIN_CYCLE_TIME``.

Otherwise ``CONFIG_PENDING`` is set and the admin values are taken at t0.
Later writes of the admin registers and list do not change the pending
change. The change time is computed with the setup margin of 4,096 ns:

* with F = t0 + 4,096 ns, Tc is ``ADMIN_BASE_TIME`` if that is at or after
  F, and otherwise the first time ``ADMIN_BASE_TIME`` + N x C (N a whole
  number, C the admin cycle time) at or after F,
* ``CONFIG_CHANGE_TIME`` shows Tc from at most 300 cycles after t0 on.

The engine copies the admin list into its free oper bank and checks the
entry lengths, then walks the copy backward to build its run table (see run
tables). It accepts the change exactly 300 cycles after t0. If the
list breaks the 32 ns rule, it counts the error then and clears
``CONFIG_PENDING``. A time step that becomes pending during these 300 cycles
cancels the change and counts an error. A request refused in the cycle in
which the engine counts such an error is counted too, so the count then
rises by two.

The old list runs until Tc. Let A = t0 + 1,000 ns (the acceptance time,
shortly after the engine has taken the change), and let C and E be the old
cycle time and cycle time extension:

* a cycle of the old list that starts at S at or after A ends at Tc if
  Tc <= S + C + E, so a last cycle is extended by up to E rather than
  followed by a short one,
* a cycle that started before A ends at Tc if Tc <= S + C, and runs to its
  regular end otherwise,
* after a cycle that ends at Tc no old cycle starts.

At Tc the new list becomes the oper list with Tc as its origin, and runs from
its entry 0. An old entry cut by Tc may last less than a cycle, and is then
skipped, so the new list still starts in the first cycle at or past Tc.
``CONFIG_PENDING`` falls and ``irq_change_o`` pulses in the cycle after the
first cycle of the new list. A change with no list running starts the same
way at Tc.

Each engine keeps a change generation of ``GATE_GEN_W`` (15) bits, which is
0 after a core reset and wraps. It advances by one when the engine accepts a
change, for an admin close (see admin closes), and when the scheduler asks
for it for a copy held past its latest start (see latest start in the
egress section). A request that is refused, at once or at its acceptance,
or that a step or the enable cancels before its acceptance, leaves it as it
was. ``mtn_gates`` gives it as ``gate_generation_o[p]``, a register that
shows the new value of an acceptance from the cycle 300 cycles after t0. A
request is taken only when the preparation of the previous one has ended,
and the other advances keep 300 cycles from every advance and request, so
two advances lie at least 298 cycles (828 ns) apart, and the generation
comes back to a value no sooner than 2^15 x 298 cycles (27 ms) after it left
it. The scheduler and MAC tx use it to find the copies selected before a
change (see latest start in the egress section).

Admin closes
------------

A write of ``ADMIN_GATE_STATES`` while no list runs, or a write that sets
``GATE_CONTROL.ENABLE``, can close a class with copies of it already
selected. Such copies carry no latest start (gates disabled) or the
saturated bound, so the engine marks them with a generation advance of
their own and closes the class only once the new generation has reached
MAC tx.

* From the cycle after such a write is taken (the cycle of its ``ready``),
  every class that it closes is in the waiting set of the port: each class that
  was open in ``ADMIN_GATE_STATES`` and is closed in the new value, or for
  ``ENABLE`` going from 0 to 1, each class closed in ``ADMIN_GATE_STATES``.
  Waiting classes stay open.
* The engine advances the generation for the waiting set in the first
  cycle a in which the set is not empty, no class is closing, and neither a
  generation advance nor a ``CONFIG_CHANGE`` request was taken in the 300
  cycles before a. The waiting classes become the closing set in cycle
  a + 1. The new generation shows from cycle a + 3.
* The closing classes close in cycle a + 363, 360 cycles (1,000 ns) after
  the new generation shows. From cycle a + 2 until then, ``remain`` of each
  is bounded by the time to that cycle, counted at 711/256 ns a cycle and
  rounded down.
* A write that opens a waiting or closing class takes it out of its set.
  Clearing ``ENABLE`` or a list taking effect empties both sets.

A waiting class, and a closing class in cycle a + 1, reports ``remain`` as
if no close were due. The copies selected then carry the old generation and
come back late.

The rule on requests keeps every advance at least 298 cycles from the
acceptance of a change, since an acceptance comes 299 cycles after its
request. A write that closes classes while a change is pending but no list
runs is handled the same way, because the gates follow
``ADMIN_GATE_STATES`` until Tc.

Time steps
----------

A step of the time unit is announced by ``time_bcast_i.step_pending``, at
least 966 ns before it is applied (its lead is 1,000 ns from the command).
During the lead each engine computes its position at P = ``step_at`` plus
the signed step offset, with a shift-and-subtract remainder unit (one bit a
cycle) and a binary search of the entry offsets. This takes at most 230
cycles (639 ns),
including the wait for a change computation that the step cancels. The
position is taken at the step edge, the first edge at which the time
reaches ``step_at``.

* The list placed is the pending list when a change is pending and P or
  ``step_at`` is at or past Tc, and the change then takes effect at the
  step at the latest. Otherwise it is the oper list. With no list running
  and both before Tc, the step changes nothing.
* The cycle start is S = P - ((P - origin) mod C). For the old list of a
  pending change, if Tc <= S + E, the cycle at S does not exist, and the
  position is in the extended cycle that started at S - C.
* The entry is the last one inside the cycle whose offset is at most P - S,
  and its state is shown from the first cycle after the step.
* Every cycle of the old list after a step counts as starting after A.

The run table gives ``remain`` and ``hold_remain`` from the ninth cycle
after the step. A step that takes a pending list into force while its walk
still runs leaves every class at ``remain`` 0 until the walk ends, at most
256 cycles.

The next entry after P can land up to eleven cycles late if it starts less
than 31 ns after P, while the lookahead is rebuilt. A step that is not
taken at its predicted edge, because the time unit ran off its nominal
increment, is taken one cycle late when the step epoch changes.

Once the position is found, the engine reads on through the entries after
it, at most eight, in the order in which the lookahead will hold them,
until one sets the hold level. This takes at most 32 cycles more. The
entries read are those of P's cycle and of the next cycle of the same list.
After a step into the old list of a pending change, the old cycles are read
up to Tc, old entries at or after Tc are passed over, and the entries of
the new list's first cycle follow from Tc. ``hold`` follows the MAC hold
rule from the first cycle after the step with the entry found, until the
rebuilt lookahead has reached it.

Reset
-----

A core reset returns every register to its reset value, disables every
port's gates and drops the lists, a pending change and a step in
preparation. The engines then clear their three list RAMs in a sweep of 256
cycles, after which ``GATE_STATUS.INIT_DONE`` and ``init_done_o`` are set.
Register accesses are answered from the first cycle after reset, table
commands wait for the sweep, and a ConfigChange during the sweep is refused.

Differences from the standard
-----------------------------

We kept to the list state machines of 802.1Q where verification can follow
them cycle by cycle, and chose as follows elsewhere:

* The admin values are taken at the ConfigChange request, not at Tc, and a
  request while a change is pending is refused and counted instead of
  replacing it.
* A base time earlier than the request plus the setup margin counts as a
  base time in the past.
* The cycle time is in nanoseconds, the extension must be below it, and
  every entry lasts at least 32 ns.
* Whether the extension applies is decided per old cycle against the
  acceptance time A, as above.
* The hold level of the first cycle after a change wraps within the new
  list, as in every later cycle, instead of carrying over from the old one.

Registers
---------

``REGION_GATE`` (0x07000) holds 0x100 bytes per line port, port p at
p x 0x100. Registers are 32 bits and writes are full words. Every access is
answered one cycle after it is taken. Reads of an unmapped offset or port and
writes to an unmapped or read-only offset answer with ``error`` and change
nothing. Times are split into nanoseconds (30 bits), the low 32 bits of the
seconds and the high 16 bits of the seconds.

.. list-table:: Gate registers of one port
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``GATE_CONTROL``
     - RW
     - 0
     - [0] ``ENABLE``, GateEnabled
   * - 0x04
     - ``ADMIN_GATE_STATES``
     - RW
     - 0xFF
     - [7:0] AdminGateStates
   * - 0x08
     - ``ADMIN_LIST_LENGTH``
     - RW
     - 0
     - [8:0] AdminControlListLength
   * - 0x0C, 0x10, 0x14
     - ``ADMIN_BASE_NS``, ``ADMIN_BASE_SEC_LO``, ``ADMIN_BASE_SEC_HI``
     - RW
     - 0
     - AdminBaseTime
   * - 0x18
     - ``ADMIN_CYCLE_TIME``
     - RW
     - 0
     - AdminCycleTime in ns
   * - 0x1C
     - ``ADMIN_CYCLE_EXTENSION``
     - RW
     - 0
     - AdminCycleTimeExtension in ns
   * - 0x20
     - ``HOLD_ADVANCE``
     - RW
     - 0
     - holdAdvance in ns, used live
   * - 0x24
     - ``CONFIG_CHANGE``
     - RW
     - 0
     - [0] write 1: ConfigChange. Reads 0
   * - 0x28
     - ``GATE_STATUS``
     - RO
     - 0
     - [0] ``CONFIG_PENDING``, [1] ``RUNNING`` (an oper list runs),
       [2] ``INIT_DONE``, [23:16] ``ENTRY`` (current oper entry)
   * - 0x2C, 0x30, 0x34
     - ``CHANGE_TIME_NS``, ``CHANGE_TIME_SEC_LO``, ``CHANGE_TIME_SEC_HI``
     - RO
     - 0
     - ConfigChangeTime
   * - 0x38
     - ``CONFIG_CHANGE_ERROR``
     - RO
     - 0
     - ConfigChangeError, saturating
   * - 0x3C
     - ``TICK_GRANULARITY``
     - RO
     - 28
     - TickGranularity in tenths of ns (one core cycle, rounded up)
   * - 0x40
     - ``OPER_GATE_STATES``
     - RO
     - 0xFF
     - [7:0] the gate states now
   * - 0x44
     - ``OPER_LIST_LENGTH``
     - RO
     - 0
     - OperControlListLength, 0 while no list runs
   * - 0x48, 0x4C, 0x50
     - ``OPER_BASE_NS``, ``OPER_BASE_SEC_LO``, ``OPER_BASE_SEC_HI``
     - RO
     - 0
     - OperBaseTime, the admin base time taken with the running list
   * - 0x54
     - ``OPER_CYCLE_TIME``
     - RO
     - 0
     - OperCycleTime, 0 while no list runs
   * - 0x58
     - ``OPER_CYCLE_EXTENSION``
     - RO
     - 0
     - OperCycleTimeExtension, 0 while no list runs

Gate list table
---------------

The lists are table ``TBL_GATE_LIST`` (0x20). Bits 7 to 0 of the index
select the entry, bit 8 the oper list (1) or the admin list (0), bits 12 to
9 the port, and bits 15 to 13 must be zero.

.. list-table:: Entry of ``TBL_GATE_LIST``
   :header-rows: 1

   * - Data bits
     - Field
   * - 31:0
     - time interval in ns
   * - 39:32
     - gate states, bit c for class c
   * - 41:40
     - operation (``gate_op_e``)
   * - 95:64
     - read of an oper entry: its offset in the cycle, 0xFFFFFFFF past
       2^32 - 1. Zero for admin entries

* ``TBL_OP_WRITE`` and ``TBL_OP_READ`` of the admin list and
  ``TBL_OP_READ`` of the oper list answer ``TBL_OK``. A write of the oper
  list, another operation, a port beyond the last line port or nonzero bits
  15 to 13 answer ``TBL_BAD_INDEX``, and another table id
  ``TBL_BAD_TABLE``.
* Commands wait for the RAM sweep after reset (256 cycles). An admin access
  waits while the engine copies the admin list for a change (up to 262
  cycles after the request), and an oper read waits while a step search
  reads the same bank. Other commands end within four cycles.
* The oper list reads as written to the bank of the list in force. Before
  any change every entry reads zero, as after the RAM sweep.

List engine
-----------

``mtn_gate_list`` runs one list with the behaviour above, and ``mtn_gates``
adds the registers and the table decode. Inside the engine,
``mtn_gate_prepare`` takes a change and copies the list, ``mtn_gate_step``
finds the position at a step, ``mtn_gate_timeline`` runs the entries,
``mtn_gate_runs`` builds the run tables and ``mtn_gate_remain`` gives the
time left. The engine's outputs are registered
and follow the same timing for any number of gates. With ``HOLD_OPS`` = 0
``hold_o`` stays low, and with ``REMAIN`` = 0 ``remain_o`` and
``hold_remain_o`` stay all ones, ``windows_known_o`` and ``hold_limited_o``
stay low, and no run table is built. Times are
``mtn_gate_pkg::gate_time_t`` (48 bits of seconds and 30 bits of nanoseconds
below 10^9). All ports are in the core domain, and ``change_i`` is the
request that the register section calls t0.

The terms that depend on the master time alone are formed once by the
wrapper and shared by its engines: the predicted times of the next four
cycles, the step point and whether it is due (``gate_clock_t``, from
``mtn_gate_pkg::clock_next`` registered every cycle), and the current time
plus the setup margin and plus the acceptance time (``time_add`` of
``time_bcast_i.now``, not registered). The margin (4,096 ns) and the
acceptance time (1,000 ns) are ``MARGIN_NS`` and ``ACCEPT_NS`` of
``mtn_gate_pkg``. The step fields of ``time_bcast_i`` must hold while
``step_pending`` is high, which the wrappers assert.

.. list-table:: ``mtn_gate_list`` parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Description
   * - ``N_GATES``
     - 8
     - gate states per entry
   * - ``EXTRA_W``
     - 2
     - bits of other payload per entry, returned with the current entry
   * - ``DEPTH``
     - 256
     - entries per list
   * - ``HOLD_OPS``
     - 1
     - 1: ``extra[1:0]`` is a ``gate_op_e`` and drives ``hold_o``
   * - ``LOOKAHEAD``
     - 8
     - upcoming entries kept for ``remain_o``
   * - ``REMAIN``
     - 1
     - 1: run tables, time left and window figures. 0: none of them
   * - ``ACCEPT_CYCLES``
     - 300
     - acceptance delay of a change
   * - ``MIN_INTERVAL_NS``
     - 32
     - shortest entry

.. list-table:: ``mtn_gate_list`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - core clock and reset
   * - ``time_bcast_i``
     - in
     - master time and pending step (``time_bcast_t``)
   * - ``clock_i``
     - in
     - shared time terms (``gate_clock_t``)
   * - ``now_margin_i``, ``now_accept_i``
     - in
     - ``time_bcast_i.now`` plus ``MARGIN_NS`` and plus ``ACCEPT_NS``
   * - ``enable_i``
     - in
     - level, the list's gate enable. Low: all gates open, no list runs,
       a pending change is dropped
   * - ``admin_gates_i``, ``admin_extra_i``
     - in
     - gate states and payload while no oper list runs
   * - ``admin_base_i``, ``admin_cycle_i``, ``admin_extension_i``,
       ``admin_length_i``
     - in
     - admin base time, cycle time (ns, 32 bits), cycle time extension (ns,
       32 bits) and list length (0 to 256), taken at ``change_i``
   * - ``hold_advance_i``
     - in
     - ns, 32 bits, read live
   * - ``admin_close_i``, ``admin_left_i``
     - in
     - classes of an admin close, and the ns from the output cycle to their
       close, which bound ``remain_o`` of those classes
   * - ``change_i``
     - in
     - one-cycle pulse, ConfigChange
   * - ``change_errors_o``
     - out
     - errors counted in this cycle, 0 to 2: a refused request, and the
       change in preparation refused for its list or cancelled
   * - ``pending_o``
     - out
     - level, ConfigPending
   * - ``change_time_o``
     - out
     - ConfigChangeTime of the last accepted change
   * - ``accepted_o``
     - out
     - one-cycle pulse when a change is accepted, 299 cycles after
       ``change_i``
   * - ``changed_o``
     - out
     - one-cycle pulse in the cycle whose state is the first of the new list
   * - ``running_o``
     - out
     - level, an oper list runs
   * - ``oper_base_o``, ``oper_cycle_o``, ``oper_extension_o``,
       ``oper_length_o``
     - out
     - oper copies of the admin values
   * - ``entry_o``
     - out
     - index of the current oper entry
   * - ``tbl_valid_i``, ``tbl_write_i``, ``tbl_oper_i``, ``tbl_entry_i``
     - in
     - table request, held until ``tbl_done_o``. ``tbl_oper_i`` selects the
       oper list, which is read-only
   * - ``tbl_gates_i``, ``tbl_extra_i``, ``tbl_interval_i``
     - in
     - entry to write
   * - ``tbl_done_o``, ``tbl_refused_o``
     - out
     - one-cycle end of a request, and its refusal (a write of the oper list)
   * - ``tbl_gates_o``, ``tbl_extra_o``, ``tbl_interval_o``, ``tbl_offset_o``
     - out
     - entry read, with its start offset in the cycle for oper entries,
       valid with ``tbl_done_o``
   * - ``init_done_o``
     - out
     - level, the RAM sweep after reset is over
   * - ``open_o[N_GATES]``
     - out
     - registered gate states
   * - ``remain_o[N_GATES]``
     - out
     - registered, ns until the gate closes or may close, 24 bits
   * - ``hold_remain_o``, ``hold_limited_o``
     - out
     - registered, ns until ``hold_o`` may rise (24 bits), and whether a
       rise is in sight
   * - ``window_o[N_GATES]``, ``free_window_o[N_GATES]``
     - out
     - registered window figures of the running and pending lists, ns, 20
       bits, saturating
   * - ``windows_known_o``
     - out
     - registered, the window figures come from a list and no table of a
       pending list is being built
   * - ``hold_o``
     - out
     - registered MAC hold request, advanced by ``hold_advance_i``
   * - ``extra_o``
     - out
     - registered payload of the current entry
