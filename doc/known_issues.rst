Known issues
############

This is the one list of what the block does not do yet, targets it misses,
tests that fail, and weaknesses found by tests, models, synthesis or review.
Each line gives the reason. A failing test named here is also listed in
``dv/known_failures.txt``, so that it runs in CI without failing it.

Features not built
==================

* Frame preemption (802.1Qbu/802.3br MAC merge). The preemptable lanes are
  wired end to end but carry nothing, and MAC tx reads the preemptable lane
  only between frames while the express lane is empty.
* Scheduled gates (802.1Qbv) and length-aware admission. The scheduler has an
  eligibility input per class, held open, and counts the bytes selected but
  not yet sent per port.
* Frame replication and elimination (802.1CB), the drive bridge's sequence
  generation and recovery roles, and R-tag insertion by commit. MAC tx can
  insert and strip R-tags, but commit always asks to keep them.
* Per-stream filtering and policing (802.1Qci). The drop reasons SDU, stream
  gate, meter, FRER discard and too long are defined but never counted.
* Layout (``make pnr``), equivalence of the netlist, netlist simulation from
  unknown values, and the fast corner have not been run. Hold timing has not
  been checked.
* Line and branch coverage is not yet part of CI, and no threshold is set.
  The coverage figure counts the unit tests only, because each top-level test is
  a whole-switch build of several CPU-minutes under Verilator. The cover
  points counted are the RTL's own, not the test plan's.

Targets
=======

* Express latency with competing lower-class load: the target assumes that
  the competing frames are preemptable, and preemption is not built, so an
  express frame waits behind a whole best-effort frame. ``make perf``
  (``tb_perf_latency``) measured 1,296.5 ns worst at 10G (target 500 ns) and
  11,446 ns worst at 1G (target 2,000 ns). Without competing load,
  ``tb_top_express`` measures 222.6 ns at 10G and 1,286 ns at 1G.
* Timing at the slow corner after two synthesis runs (``make synth``): the
  10G receive clock of port 9 misses by 91 ps at three endpoints, in the
  time replica's compare of its estimate with the step time, which synthesis
  built as a slow chain. Port 8's identical replica meets by 200 ps, and the
  first run had missed on port 8 by 128 ps. The planned fix moves that
  compare into the estimate stage. The core clock meets by only 10 ps. See
  ``doc/timing.rst``.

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

* A tx reset also flushes the tx record FIFO, so records of copies sent just
  before the reset are lost and those copies are counted as port-reset drops.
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
* Frames over 32 cells are asserted against, not handled, so the MAC's
  maximum length must stay at or below 2,048 stored bytes.
* The release FIFO holds 16 releases. The egress side releases at most one
  copy per read slot, which keeps it far from full.
* The store's bench never sends events without a stream.

Egress
------

* No test shows that the two-cell start burst is needed: the underrun case
  also passes with one cell.
* Changing a class's lane while it has copies in flight can reorder frames
  of that class, so the specification allows it only while the port is idle.
* Best effort reaches 97 to 98% of the line rate left by the shaped classes
  in ``tb_egress_shapers``. The cause has not been confirmed.
* A tx record with no pending copy is dropped with no count. Only an
  assertion reports it.
* The strict-priority and order checks of the unit bench read the dequeue
  signals inside the egress side.

Statistics and registers
------------------------

* A ``SELECT`` write during a snapshot sweep, and a read of the average,
  hold the whole AXI4-Lite bus (up to about 1,000 and 57 cycles).
* The statistics input FIFOs are 8 deep with no backpressure. A full-rate
  burst on both inputs for more than 16 cycles would overflow (asserted),
  which the ingress and egress event rates do not allow.
* A ``CONTROL`` write in the cycle a timed snapshot starts is specified but
  not tested.
* At the top level, latency statistics are checked against the model within
  two GMII periods per sample, not exactly, because each end is stamped by
  its own replica, which the specification bounds to one period. The exact
  arithmetic of minimum, maximum, sum and average is checked in ``tb_stats``.

Top-level testbench
-------------------

* The invariant that frames in times copies equal frames out plus counted
  drops is checked exactly only for streams without congestion drops. The
  statistics count a frame dropped whole once and each copy refused by a
  queue limit once more, so with congestion the test checks the bounds that
  follow from received, forwarded and transmitted.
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
* The buffer manager proof is bounded to 23 cycles, 9 of them the init
  sweep, so the link-read property is checked in simulation only. It takes
  one frame at a time, and running out of cells, port counters and resets in
  mid-run are not explored.
* The RAM form of the single-clock FIFO and every mid-traffic reset are
  checked in simulation only. The egress queue manager has no proof.

Physical design
---------------

* The cell switch synthesizes to about 1.35 million cells with 888 RAM
  macros, 256 of them in the cell buffer, which will be hard to place.
* Synthesis warns of about 20 array reads that can pass the end of an array,
  most in the store. Their indices stay in range by construction, which
  assertions check in simulation.
