Known issues
############

This is the one list of what the block does not do yet, targets it misses,
tests that fail, and weaknesses found by tests, models, synthesis or review.
Each line gives the reason. A failing test named here is also listed in
``dv/known_failures.txt``, so that it runs in CI without failing it.

Features not built
==================

* Layout (``make pnr``), equivalence of the netlist, netlist simulation from
  unknown values, and the fast corner have not been run. Hold timing has not
  been checked.
* ``make coverage`` is not part of ``make ci`` and has not passed on this
  tree, so line and branch coverage is unmeasured in CI. It builds one Verilator
  model per top-level harness and runs the top-level tests in it, but no
  complete run has finished. The cell switch harness ``tb_top`` builds, and
  every test in it stops at time zero on a null handle in
  ``tb_top_merge_verify`` (``watch_verifies`` waits on a partner's merge
  receiver before the partner registers it), so there are no cell switch
  counts. The only counts are those of ``tb_bridge_ring`` alone, 74.6% of the
  drive bridge's lines and 65.5% of its branches, without
  ``tb_bridge_smoke`` and ``tb_bridge_regs``.
* ``make coverage`` does not fit the 12 minutes of four jobs aimed at in CI.
  The cell switch harness is about 300 MB of C++: its Verilator step took
  about 10 CPU-minutes, which no job count shortens, and its compile at
  ``-O0`` about 20 more. ``tb_top_trap`` ran 3.4 CPU-minutes under
  Verilator at ``-O0`` and ``tb_bridge_ring`` 3 at ``-O1``. From these we
  expect the whole target to need about two CPU-hours, roughly 35 minutes of
  four jobs.
* Under Verilator's random start, which also reaches the testbench's own
  variables, ``tb_bridge_ring`` fails (a frame that is no motion copy reaches
  node 0), so the coverage runs start every variable at zero.
* ``make ci`` misses the half hour on 8 cores. ``.ci/run`` took 2,226 s (37
  minutes) on 8 cores in a clean clone, in a run whose first 9 minutes
  shared the machine with an earlier run that was being stopped. Its longest
  parts are the whole-switch tests, 67 s (``tb_top_trap``) to 625 s
  (``tb_top_gates``) of CPU a seed, the six short line-rate runs (124 s to
  523 s each), the mutants (416 s with two jobs) and the equivalence proof
  of M44 (about 9 minutes). The whole is about 300 CPU-minutes, so a machine
  of 2 cores would need about two and a half hours, past the 120 minutes a
  CI run is given. The full-size line-rate runs left CI for ``make perf``,
  whose two 1,518-byte runs take about two CPU-hours each.
* Express latency at 10 Gb/s with every feature on and every port at line
  rate misses the 0.5 us target (see ``tb_perf_tsn_1518`` below). The
  specification's bound for an express lane with every lane loaded is 790
  ns. At 1 Gb/s the same runs stay under 1.1 us against 2 us.
* Express latency with only preemptable traffic competing meets its target
  in ``tb_perf_latency`` with ``addFragSize`` 0. At ``addFragSize`` 3
  the MAC's share alone exceeds the 2 us target at 1 Gb/s (2.22 us measured
  by ``tb_mac_merge_gmii``), which follows from the standard's larger
  minimum fragment.
* Timing at the slow corner with every unit in (``make synth``): the cell
  switch meets the core clock in the fifth run (+13 ps on ideal clocks, +9
  ps by the estimate of the layout). The drive bridge misses: its last run
  left 56 failing core endpoints, worst -220 ps, in the flow meter (47) and
  the port gate timelines (9), and misses by 48 ps by the estimate. The
  same meter meets in the cell switch and alone. See ``doc/timing.rst``.
* Commit now holds policing and replication, which add 12 cycles, and an
  express frame can wait behind up to 7 frames already in those stages
  (DR-9 allowed one).

Failing tests
=============

Each of these is in ``dv/known_failures.txt``.

* ``tb_perf_tsn_1518`` (seed 1): with every feature on, one express frame of
  1,952 took 551.5 ns from its last ingress byte to its egress SFD at 10
  Gb/s, against the 500 ns target. No frame was lost. The specification's
  path bound for an express lane with every lane of the switch loaded is 790
  ns at 10 Gb/s, so the target holds only while fewer lanes compete for read
  slots.
* ``tb_perf_tsn_1518`` in ``make perf-short`` (seed 1, listed as
  ``tb_perf_tsn_1518.1.short``): one express frame also takes 551.5 ns at 10
  Gb/s, and with a twentieth of the frames no frame is preempted on ports 6
  and 7, which the test requires of every port. No frame was lost.
* ``tb_sched`` (seeds 1 to 4 and 6) and ``tb_sched_windows`` (seed 2):
  ``hold_remain`` reads 0 in single samples taken 0.1 to 18 us before the
  hold next rises, with the hold low and no change or step pending, where
  the gates specification gives the time to that rise less
  ``HOLD_ADVANCE`` and 6 ns. Admission is only pessimistic in those cycles.
* ``tb_sched`` (seeds 1 and 4): a preemptable class 1 copy selected when its
  class closes 200 ms later carries no latest start, because ``remain`` is
  all ones past 2^24 - 1 ns. Express frames of two classes loaded without
  a pause keep it off the wire until 7 to 40 us after its class closed, and
  MAC tx has nothing to check it against. A latest start for such copies
  (the saturated bound, for example) would close this.
* ``tb_sched`` (seed 3) and ``tb_sched_sr1`` (seed 1): a head copy that fits
  no window of the running list is dropped 400 cycles to 4.8 us after it
  could be (in ``tb_sched_sr1`` a copy back at the front of its lane after
  a forced late return, 4.8 us after the Tc of the list it does not fit).
  The specification drops it as soon as its admission flag is current.

Weaknesses
==========

Time and crossings
------------------

* The bundled-data synchronizer can lose or repeat the value in flight when
  its source side alone is reset (the last value is always delivered), and
  drops it when its destination alone is reset. It carries state and time
  snapshots only, never events.
* The pulse synchronizer can lose a pulse, or add one, when one side alone is
  reset.
* The crossing FIFOs are flop arrays, because the platform has no two-clock
  macro. Synthesis attributes about a third of the gates to them.
* The time replica runs about 0.3 line periods ahead of the master on
  average. A synchronizer that resolves late in silicon adds a line period
  to a snapshot's age, which simulation does not model.
* An offset step never raises PPS and ends a pulse in progress. A negative
  step below zero wraps the seconds modulo 2^48. A capture input must stay
  high and low for at least two core cycles.
* The two-flop synchronizer has a cover point but no assertion, because
  reset pulses shorter than a clock defeat every useful one.
* No test reaches a capture in the first nanoseconds of a second, a step
  whose time is less than two increments past a second boundary, or a wrap
  of the low octet counter word. These branches were checked only by
  throw-away benches when the paths were shortened for timing.
* "Seconds minus one" in the replica and the master wraps at second 0, which
  matters only near the epoch.

MAC
---

* A frame cut by a core reset while in its padding or FCS leaves as a good
  frame with no record, because the core has forgotten it.
* A received PAUSE can take effect one frame late, because the tag editor may
  already hold the next copy's first words.
* An XGMII frame that starts on lane 4 is stamped with the column time, 3.2 ns
  early, which is inside the one-period bound.
* Link fault detection is simplified: one fault ordered set raises the fault
  and 128 columns without one clear it.
* An rx reset in mid-frame on GMII counts the rest of the frame as one
  alignment error.
* The two octet counters share one high-word latch, so software must read the
  low word first.
* A tx underrun cannot be prevented by the MAC. It relies on the read
  engine's start rule, and is counted if it happens.
* The count of records written and the ring of their sent bits are tx-domain
  flops that only the core reset clears. A tx reset that lands on the clock
  edge of a record write leaves the count before or after that record, so
  the copy may count as a port-reset drop although it left the wire, and
  when the count takes the record but the ring does not, the record reads
  with the sent bit of the record eight before it.

Forwarding
----------

* Table commands, learning and aging use only cycles without a header, so a
  header in every cycle would hold them back. The store offers at most one
  header per write slot, which leaves three free cycles in four.
* The FDB engine serves one request at a time, about 51 million per second
  against 41.7 million frames per second.
* Stream identification also runs for host frames sent with a port mask.
  There is no flush-by-port FDB command. A full aging pass takes at least
  4,096 cycles.
* The unit test of the pipeline and its model were written by the same
  engineer. The top-level model is the independent check.

Store
-----

* Room is judged from counts up to three cycles old, so a pool or reserve
  can exceed its size by up to three cells. The default register budget
  keeps the buffer from running out.
* Reserve cells are charged at every destination port, and the per-class
  cell limit counts every queued copy in full.
* An express frame can wait behind two frames at commit (the one being
  enqueued and the one in the commit stage), one more than the plan allows.
* The release FIFO holds 16 releases. The egress side releases at most one
  copy per read slot, which keeps it far from full.
* The store's bench never sends events without a stream.

Egress
------

* No test shows that the two-cell start burst is needed: the underrun case
  also passes with one cell.
* Changing a class's lane while it has copies in flight can reorder frames
  of that class, so the specification allows it only while the port is idle.
* A tx record with no pending copy is dropped with no count. Only an
  assertion reports it.
* A late copy whose record a tx reset lost is dropped as a port-reset drop
  rather than returned for a later window, and it is not counted in
  ``LATE``.
* While the statistics ready is low the tracker takes no tx record, a late
  one included, so a long hold of the statistics input can delay late
  copies and fill a lane's pending copies. No test holds it longer than 60
  cycles at a time.
* The strict-priority and order checks of the unit bench read the dequeue
  signals inside the egress side.

MAC merge
---------

* Which two octets of the mCRC are complemented ("CRC exclusive-ORed with
  0000FFFF") has not been checked against the text of IEEE 802.3, clause 99.
  The MAC complements the first two octets sent, as do two public
  implementations (the frame preemption dissector of Wireshark and the
  Ethernet fragment FCS of the INET framework). A partner that reads the
  standard the other way would fail every mCRC check.
* The latest start is checked when MAC tx picks a copy, up to 64 ns ahead of
  the first data byte on GMII, so the check is conservative.
* XGMII cuts a fragment only after whole 8-byte beats, so frames of up to 123
  data bytes are never cut there and the longest express wait is 127 bytes.
* GMII has no link indication, so only a settings change or a tx reset
  restarts verification there. A continuation fragment still goes out during
  a received PAUSE.
* A frame waiting between fragments at a core reset is given up with no tx
  record and no count, and the partner counts an assembly error.
* A hold shorter than about two tx cycles may not be counted. A PAUSE frame
  received as preemptable is delivered as data. The content of a verify
  mPacket is not checked.
* The XOFF refresh test allows each XOFF to wait up to 3,000 byte times for
  the packets ahead of it. The specification gives no bound for that wait
  while a frame is being preempted.

Gates and scheduler
-------------------

* Until the walk of a pending list has ended (up to 538 cycles after the
  request), only the running list's windows count for the too-long rule, so
  a head copy that fits only the new list is dropped if it reaches the head
  in that time.
* Express frames can keep a preemptable copy off the wire past its latest
  start in gate cycle after gate cycle (one copy of ``tb_sched`` seed 3 came
  back late five times). The check that no copy comes back late more than
  three times runs in ``tb_sched_windows`` only, where the express load is
  light.
* The scheduler testbench does not model which copies compete for a lane,
  so the check that a head copy that fits leaves within two gate cycles
  runs only in the parts of ``tb_sched_windows`` where one class per lane is
  loaded.
* Departures from IEEE 802.1Q in the list engine: a ConfigChange while one is
  pending is refused and counted, the admin values are taken at the request,
  the cycle time extension must be below the cycle time, entries must last
  32 ns or more, and a change is accepted 300 cycles after its request.
* After a step, an entry that starts less than 31 ns after the new time can
  land up to 11 cycles late, and hold ignores its advance for those cycles.
* ``remain`` and ``hold_remain`` are 0 for 8 cycles after a new list takes
  effect and after a step, while the run table read passes its pipeline. A
  run that lasts more than 2^20 - 1 ns past the end of the current entry is
  taken as ending there.
* While a change is pending, a class that stays open through a whole old
  cycle and into the next one, which the change extends to Tc, is bounded
  by that cycle's regular end. Only the cycle in progress is checked for
  the extension.
* A step that takes a pending list into force before its run table is built
  (at most 256 cycles after the acceptance) leaves every class at ``remain``
  0 until the walk ends.
* The window figures take ``HOLD_ADVANCE`` when the list is walked, so a
  later change of the advance is seen by the too-long rule only with the
  next list. A hold advance must still stay within the eight entries of the
  lookahead that drives ``hold``.
* With ``EXTERNAL_GATES`` (testbenches only) the window figures are
  measured from the gate status that the testbench drives, not taken from a
  run table.
* A step that becomes pending while a change is being prepared cancels the
  change and counts it as an error.
* A copy selected while its class has no close within 2^24 - 1 ns carries
  no latest start. A step announced after the selection can bring a close
  near, and the copy can then start after it, because MAC tx checks only a
  valid latest start. The scheduler testbench's new checks show it in
  ``tb_sched`` seeds 1 and 4.
* A copy behind an earlier copy of its queue in flight still takes that
  copy's latest start when it is earlier, so that order holds. It can then
  be late although it would have fit its own window, but it is never given
  a latest start that has already passed.
* A late copy at the front of its lane blocks the returned copies of other
  classes behind it, because the lane keeps one returned FIFO.
  ``TX_OVERRUN`` misses a preempted frame stretched only by the express
  frames between its fragments.
* Line copies release their cells at the tx record, so the store holds up to
  about 8 more copies per line lane than before.

Per-stream filtering and policing
---------------------------------

* Each stream gate is still a list engine of its own, about 4,450 um2 each
  by synthesis of one engine, so the 32 stream gates of the cell switch are
  most of the policing unit's area. The engines drop the time left and the
  hold and share the time terms, but each keeps its remainder unit, its
  three flop RAMs and its change and step pipelines. A shared remainder unit
  would not serve a step in time.
* In a one-entry stream gate list the interval octet count restarts only at
  a configuration change or a step.
* Meters run on a count of core cycles, not on PTP time, so a step neither
  fills nor drains them.
* No top-level test reaches the two error closes of a stream gate.
  ``tb_top_psfp_change`` changes one gate's list and steps the time, with no
  octet limit and both steps after the change. The state of a stream gate
  after a step back to before its change time is not specified.

Frame replication and elimination
---------------------------------

* The recovery tick is a count of core cycles, not PTP time, so the latent
  error periods of each function count core-cycle ticks.
* A sweep visit tests a record against the tick current at the visit, so a
  tick that comes while a sweep runs is seen by the records visited after
  it, one sweep early. The unit test keeps ticks far apart from sweeps.
* The latent period compare added to the recovery update stage has not been
  timed by synthesis since it was added.
* Individual recovery has two records per stream, one for the configured
  ingress port and one for every other port.
* The host port, like the MAC tag editor, looks for the R-tag only at byte
  12 or behind one 0x8100 or 0x88A8 tag, while the parser also finds it
  behind two tags or behind an S-tag of another configured TPID. Such a copy
  keeps its R-tag when the strip mask names its port, and an insert puts a
  second R-tag ahead of the first.
* Yellow frames and the class override are tested at store level only with
  forced policing answers.
* The unit test keeps frames clear of the recovery tick, and latent tests
  and ``RESETS`` timing are checked only with frames out of the sweep window.
  The switch's own sequence generation is not taken through a wrap at the
  top level (``tb_top_frer_wrap`` wraps a remote talker's numbers), because
  that takes 65,536 frames.
* The ring test covers one three-node layout and one break pattern.

Statistics and registers
------------------------

* A ``SELECT`` write during a snapshot sweep, and a read of the average,
  hold the whole AXI4-Lite bus (up to about 1,000 and 57 cycles).
* The egress ready keeps room for three events, one more than the egress
  side needs, because the merge drains the FIFO at least every other cycle.
  This costs no throughput at the rates the switch produces.
* A ``CONTROL`` write in the cycle a timed snapshot starts is specified but
  not tested.
* Frames that enter from the host port have no monitored ingress stamp, so
  exact latency statistics are checked for streams from line ports only.

Top-level testbench
-------------------

* Tx records are matched to frames on the wire by order, so a missing record
  shifts the later matches. ``tb_top_merge_verify`` has partners that answer
  verify late or never, with ``addFragSize`` 1 and 2, but few preemptions on
  GMII and none at ``addFragSize`` 3.
* One cover point of the test plan is not reached at the top level. A tx
  record lost in a tx reset cannot be made from the pins, because every
  record has crossed by the time the reset is seen (``tb_tx_written_gmii``
  and ``tb_tx_written_xgmii`` cover it in the port). A gate change in the
  middle of a frame is reached by ``tb_top_gate_midframe`` only, because
  in ``tb_top_gates`` length-aware admission keeps frames clear of the
  classes that a change closes.
* ``tb_bridge_ring`` breaks and repairs its links only between frames, so
  that every copy arrives whole and its statistics are exact. A link cut in
  the middle of a frame is not tested on the ring. Its latency figures are
  checked for count and order only.
* The model has no buffer admission. In ``tb_top_exhaust`` best-effort loss
  is allowed and bounded by the counters, and only motion frames must arrive.
* Copies that end within 16 core cycles of an offset step may be counted on
  either side of it, because the step's command cycle is estimated.
* After a core reset the only loss check is each MAC's not-ready count,
  because the reset clears the statistics of frames lost inside the core.
* Learning is tested with frames sent one at a time where it could race a
  lookup, and aging is checked outside the window between one and two aging
  periods.
* ``tb_top_cell`` scales the motion periods down to 25 us and 100 us to keep
  the run short.
* Host port traffic is checked by the scoreboard but not decoded by tshark.
* The top-level register tests do not check the exact reset value 0 of
  ``FREE_CELLS`` and ``FREE_ENTRIES``, the reset value of the port ``STATUS``
  bits 3 and 4, or reads of ``COUNTER_CLEAR``. The register header test
  checks reads and reset values only, on the cell switch only.

Protocol models
---------------

* The MAC merge model uses frames of one to three 64-byte units, so the
  fragment count never wraps and the 123-byte tail that cannot be fragmented
  is not modelled. Verify and respond take no wire time, and link down and
  reset are not modelled.
* The FRER model uses a sequence space of 8 (16 ran past five minutes), one
  compound stream, and member records that never time out. Counters, latent
  error detection, sequence generation and R-tag handling are left out.
* Recovery delivers each number at most once only if the reset timeout is
  longer than the skew between the paths. This is a rule for software that
  the design will not enforce.

Formal proofs
-------------

* The clock-crossing FIFO proofs are bounded, at 60 steps with resets at any
  time and 64 steps with resets in service. They reach one handshake and the
  traffic after it, but not a second handshake after a reset in service. The
  unbounded proof did not finish in 400 s. The proof with resets at any time
  found a stale acknowledge completing a new request, which is fixed and
  replayed by ``tb_fv_async_fifo_cex``. Random simulation never hit it.
* The buffer manager proof at 8 cells is bounded to 23 cycles. The link-read
  property is proved only in a 4-cell run bounded to 30 cycles, in which the
  environment reads at every chance and never splices, so link reads after
  cells have come back through a splice are checked in simulation only.
  It takes one frame at a time, and running out of cells at full size, port
  counters and resets in mid-run are not explored.
* The queue manager proof is bounded to 14 cycles, 5 of them the init sweep,
  and uses 3 of its 16 queues with 4 entries. Beyond that depth the solver
  time more than doubles per cycle, and ABC ``pdr`` did not finish the
  unbounded proof in five minutes.
* The sequence recovery proof is bounded to 14 cycles, which reach a few
  frames after the first configuration write. The next step did not finish
  in two minutes. It checks the pass decision of two functions with numbers
  from a window of 8. Counters, latent error detection, table reads and
  tagless frames are not proved.
* The RAM form of the single-clock FIFO and every mid-traffic reset are
  checked in simulation only.
* The eqy proof of M44 is split by eqy into about 1,700 partitions, one per
  bit of the wide records and counters, and takes most of the formal target's
  time. Grouped into fewer partitions, it left partitions that the solvers
  did not finish in a few minutes.
* The SymbiYosys miter of M50 did not finish within the 15 minutes that
  ``make formal`` gives a proof. After 14 minutes its model was still being
  converted for the solver, so ``make formal`` fails while M50 is listed in
  ``dv/mutants/equivalent.tsv``.

Mutants
-------

The table holds 75 rows. M47 to M84 come from a second draw over every RTL
file that had no row, about one row per 300 lines of logic, with the small
files of a unit drawn as one group (``dv/mutants/draw --seed second-draw
--plan dv/mutants/draw_groups.txt``). The gate engine and scheduler files
were left out of that draw because they were being rewritten, and so were
the models of the PDK's RAM macros (``rtl/common/asap7/``), which are not
taped out. From this draw on, a line is drawn only if its text is unique in
its file, so that the runner can still find it after edits above it.

* M61 survives with no test, proof or waiver. Both waivers are taken, so it
  is listed by id in ``dv/known_failures.txt``, and ``make mutants`` reports
  it as a surviving known issue instead of failing. The requirement that
  every survivor be killed or proved is not met for it.
* M61 keeps a stale lost-record count when a tx reset of
  a port comes after a walk that ended with records left over. A count is
  left over only when a tx reset finds more lost records on a lane than
  copies pending there. That needs the MAC to write a record for a copy that
  is not pending, which the specification rules out and the tracker flags
  as ``RecordWithoutCopy`` when such a record is taken. While every record
  belongs to a pending copy, each walk step takes one lost record, the
  count is zero when the walk ends, and both sides agree. A monitor of the
  stale state in a copy of the mutant saw none in five runs of
  ``tb_egress_resets`` and ``tb_egress_resets_multi``, whose tx resets
  found lost records 22 times in one of them. A proof would need a model of the MAC's records, which we
  have not written, and both waivers are taken.
* M50 (``rd_req_i`` raised in every read slot) makes the buffer manager read
  a link in every slot. This changes ``rd_next_o`` only outside word 0 of a
  read cell, where the specification leaves it undefined, and delays the
  free-list prefetch by one cycle at most, never past the next slot grant.
  eqy cannot prove it because the outputs do differ, so a SymbiYosys miter
  of the store and its mutated copy checks the defined outputs instead,
  bounded at 24 cycles at one line port with 8 cells. Its cover task reaches
  word 0 of a read cell at cycle 13. The bounded proof has not finished yet.
  Reading and flattening the two stores takes about 5 minutes. Bitwuzla
  then took over a minute a cycle from cycle 10 and Yices from cycle 7, and
  ABC, after 9 minutes of conversion, was at cycle 7 when we stopped it. No
  run found a failure. The miter stays in ``dv/mutants/equivalent/`` but
  is not listed in ``dv/mutants/equivalent.tsv``, so ``make formal`` does not
  run it, and M50 takes the waiver that M35 left (below).
* M62 adds a loop pass that writes past the end of ``lane_projection_q``,
  which changes nothing. eqy proves it at one line port in about 90 s once
  every matched net is grouped into one partition. With a partition for
  each bit it had not finished on the tracker in any of five tries of up to
  10 minutes.
* M17 stays waived. eqy cannot prove it, because its two sides differ only
  while ``stage_count_q`` is 3, which no run from reset reaches, and eqy
  starts the mutated side from any state.
* M84 is proved equivalent at one port of each kind with the bridge's table
  sizes, not at the size of the cell switch.
* M35 and M45 left the table. The gate engine split moved M35's line into
  another file, and the per-function latent periods left M45's text in two
  places in its file. M35 had been waived, so its waiver went to M50. The
  equivalence proofs of ``dv/mutants/equivalent.tsv`` run in ``make
  formal``.
* M53 and M83 needed new checks. ``tb_store_pool`` sends one frame longer
  than an 8-cell pool and checks that the pool holds exactly 8 cells, and
  ``tb_top_regs`` and ``tb_bridge_regs`` check that AXI4-Stream ``tready``
  stays low during a core reset.
* Nine rows have left the mutant table because rewrites removed their lines
  or left their text in several places (M08, M13, M14, M18, M35, M36, M37,
  M38, M45). M37
  had survived and was not proved equivalent before its line went.
* Inside ``make ci`` on 8 cores the mutants run with two jobs beside the
  other targets. The whole table of 77 rows, M35 and M45 included, took
  427 s there.

Physical design
---------------

* With every unit in, the cell switch synthesizes to about 3.35 million
  cells and 755 RAM macros (``make synth``), 589 of them small register
  files, which will be hard to place.
* Synthesis warns of about 20 array reads that can pass the end of an array,
  most in the store. Their indices stay in range by construction, which
  assertions check in simulation.
