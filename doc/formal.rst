Formal proofs
=============

We prove with SymbiYosys, at small sizes, the properties that random
simulation reaches least often: FIFO order with nothing lost or duplicated,
the flush handshake of the clock-crossing FIFO, the ownership of cells in
the buffer manager, order and entry ownership in the egress queues, and the
rule that sequence recovery passes a number at most once while it is in the
history. Each target has a harness in ``dv/formal/`` that wraps the RTL
unchanged, drives it from free inputs and holds the properties. The RTL is
read with ``SYNTHESIS`` defined, so the prover sees none of the modules' own
concurrent assertions, only the harness properties.

Every harness property is one combinational expression. Under ``FORMAL`` it
is an immediate assertion. Otherwise the same expression is a concurrent
assertion on the clock, and a small testbench (``tb_fv_<name>``) drives the
harness with random stimulus on fixed seeds in the simulator, with the same
property set. The testbench also samples each expression itself and counts
the events that exercise it, so a run that checks nothing fails.

Running
-------

``make formal`` runs every proof and cover listed in ``dv/formal/tests.mk``
and one eqy proof for each surviving mutant listed in
``dv/mutants/equivalent.tsv`` (see `Equivalent mutants`_). It
fails on a failed assertion, an unreached cover, an undecided induction, a
mutant that is not proved equivalent, a missing table, proof or mutant line,
a SymbiYosys run past ten minutes (``FORMAL_TIMEOUT``) and an equivalence
proof past fifteen (``EQUIVALENT_TIMEOUT``). Each equivalence proof runs
eqy with two jobs (``EQUIVALENT_JOBS``). Work directories and logs go to
``$(BUILD)/formal/``. The simulation runs are ordinary tests
(``make test-tb_fv_queue_mgr`` and so on).

Proof results
-------------

A BMC depth counts solver steps. For the single-clock harnesses a step is one
clock cycle, and the first step is the reset. The clock-crossing harness
steps a global clock, and each of its two clocks needs at least two steps for
one rising edge. A bounded run shows that no property fails within its depth
and says nothing beyond it.

.. list-table::
   :header-rows: 1

   * - Run
     - Size
     - Engine
     - Kind
     - Wall time
   * - ``sync_fifo.flops3_prove``
     - ``mtn_sync_fifo``, 3 x 4 bits
     - smtbmc, Boolector
     - k-induction, depth 8, proved
     - 2 s
   * - ``sync_fifo.flops4_prove``
     - ``mtn_sync_fifo``, 4 x 4 bits
     - smtbmc, Boolector
     - k-induction, depth 8, proved
     - 2 s
   * - ``async_fifo.bmc_in_service``
     - ``mtn_async_fifo``, 2 x 5 bits
     - ABC ``bmc3``
     - bounded, 64 steps
     - 329 s
   * - ``async_fifo.bmc_any_reset``
     - ``mtn_async_fifo``, 4 x 8 bits
     - ABC ``bmc3``
     - bounded, 60 steps
     - 288 s
   * - ``async_fifo.bmc_any_reset_8``
     - ``mtn_async_fifo``, 8 x 8 bits
     - ABC ``bmc3``
     - bounded, 60 steps
     - 424 s
   * - ``buffer_mgr.bmc``
     - ``mtn_buffer_mgr``, 8 cells, 2 ports
     - ABC ``bmc3``
     - bounded, 23 cycles
     - 51 s
   * - ``buffer_mgr.bmc_links``
     - ``mtn_buffer_mgr``, 4 cells, 2 ports, reads at every chance, no
       splices
     - ABC ``bmc3``
     - bounded, 30 cycles
     - 37 s
   * - ``queue_mgr.bmc``
     - ``mtn_queue_mgr``, 1 line port and the host port (16 queues, 3 of
       them used), 4 entries
     - ABC ``bmc3``
     - bounded, 14 cycles
     - 64 s
   * - ``frer_recovery.bmc``
     - ``mtn_frer_recovery``, 2 functions, 8 sequence numbers from a free
       base
     - ABC ``bmc3``
     - bounded, 14 cycles
     - 24 s
   * - ``equivalent_M33``
     - ``mtn_xgmii_tx``
     - eqy, SAT per partition
     - equivalence, proved
     - 130 s
   * - ``equivalent_M84``
     - ``mtn_switch_core``, one port of each kind, the bridge's table sizes
     - eqy, SAT per partition
     - equivalence, proved
     - 152 s
   * - ``equivalent_M62``
     - ``mtn_tx_tracker``, one line port, returned-copy stores and overrun
       counters as boxes
     - eqy, SAT on one partition
     - equivalence, proved
     - 58 s
   * - ``equivalent_M90``
     - ``mtn_frer_counters``, 1,024 records
     - eqy, SAT per partition
     - equivalence, proved
     - 149 s

Each bounded run has a cover run at the same size and depth, which shows
what the depth reaches (see below). The times above are from one run of
``make -j2 formal`` with one eqy job per proof, on a machine that other work
kept at a load of about 60. That run took 14.5 minutes, and its runs add up
to 29 minutes, 9 of them the M44 proof. The M84 proof did not elaborate in
that run, because two gate engine files then in the tree used identifiers
before their declaration, so the target failed. Its time is from a rerun of
that proof alone, with two eqy jobs, once they elaborated again, and the
time of M62, added to the table later, from a run of that proof alone with
one eqy job. With four jobs the M44 proof was the longest path. A run with
four jobs has not been measured. M44 has since left the mutant table, because the counter loop of
sequence recovery moved to a file of its own (``mtn_frer_counters``), and
its proof is no longer run. The time of M90, drawn over that file, is from a
run of its proof alone with two eqy jobs.

Single-clock FIFO
-----------------

The harness numbers the words from reset or flush and keeps the word whose
number equals a constant chosen by the solver. It proves, at any cycle out of
reset:

- the kept word leaves at its own position with its own data, so nothing is
  lost, duplicated or reordered
- ``count_o`` equals words written minus words read since reset or flush
- ``rd_valid_o`` implies a non-zero count, and ``wr_ready_o`` is high exactly
  when the count is below ``DEPTH``
- a stored word is offered at once (flop storage)
- the kept word sits in the memory slot that the FIFO pointers give, and the
  pointers agree with the count

The last group exists for the induction step and reaches into the FIFO. Depth
3 checks the pointer wrap at a depth that is not a power of two. A cover run
shows the kept word leaving a full FIFO.

The RAM branch of ``mtn_sync_fifo`` is used only above 4,096 bits, so its
smallest instance holds 1,025-bit words. Its harness invariants are written
(output buffer, word in flight, RAM slot), but the solvers make no headway on
words that wide. Yices took four minutes to reach step 6 of the base case, and
Boolector gave no answer in 400 s. The RAM branch is checked in simulation
only, where the harness lets its read valid lag the count by up to two
cycles.

Clock-crossing FIFO
-------------------

Both clocks and both resets are free inputs. A reset lasts at least two edges
of its own clock and is released while that clock is high, which is what the
reset synchronizers upstream deliver. The memory and pointers start from any
value, as they have no reset. Every word carries its write epoch and its number
within the epoch. An epoch ends whenever the write side leaves service. The
read side takes the write epoch when it enters service, and from then on every
word it offers must be the next number of that epoch and must have been
written. This covers order, no duplicate, no word read twice and no word from
before a flush.

Two runs are in ``make formal``. The first allows a reset of either side only
while both sides are in service. The cover run at that size shows a full FIFO
at step 54 and the second word read at step 57. The second run
(``bmc_any_reset``) allows a reset of either side at any time, including
during the flush handshake, and has no cover run. It runs at 4 words, the
depth of a 1 Gb/s tx lane crossing. The same run at 8 words, the depth of a
10 Gb/s tx lane crossing and of every sideband FIFO, takes longer and is in
``make regress`` (``bmc_any_reset_8``). Neither depth reaches a
second handshake after a reset in service. That case is left to
``tb_fv_async_fifo``, which resets each side a few hundred times in
mid-traffic and follows every other reset with a second one of either side
while the handshake is still running. ABC ``pdr`` did not finish the
unbounded proof in 400 s.

The rx lane crossing uses the FIFO at ``DEPTH`` 4 on 1 Gb/s ports, the size
of ``bmc_any_reset``, and at 8 on 10 Gb/s ports. The run with resets at any
time also passed once at ``DEPTH`` 8 and 60 steps (265 s), outside
``make formal`` to keep its time.

Stale acknowledge after a reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The run with resets at any time failed at step 43 on the earlier
handshake, which ``tb_fv_async_fifo_cex`` replays in simulation.

- Stimulus: the write side raises its request and is reset at once. The read
  side still sees the request and acknowledges it. When the write side starts
  again, it sees no acknowledge yet, raises a new request, and takes the late
  acknowledge of the withdrawn one as the answer. It enters service while the
  read side is still isolated, writes one word and is reset again.
- Seen: the read side enters service while the write pointer it sees is
  still zero, then offers the word written before the last reset.
- Expected: the read side offers nothing until the write side has completed a
  new handshake and written a new word.

The handshake now has a fence in each direction. A reset of one side sets a
flag in the other side at once, through that side's reset synchronizer, and
that side resets its own handshake state. It clears the flag one cycle after
its request or acknowledge has gone low. The reset side reads the flag through
a synchronizer and ignores the other side's level until it reads clear. A
request phase bit echoed by the acknowledge would not be enough on its own,
because a reset returns the phase to a value that a late acknowledge can
still carry.

``tb_fv_async_fifo_cex`` is kept as a regression. It fails on the earlier RTL
with the stale word offered at step 43. With the fence it passes, and after
the trace it releases the write reset, runs traffic and requires one flush on
each side and at least 20 words read in order. The random close resets in
``tb_fv_async_fifo`` did not hit the earlier fault in three seeds, so the
replay and the proof are the checks that cover it.

Buffer manager
--------------

The harness plays the write side and the read engine around
``mtn_buffer_mgr``. One frame is received at a time: a taken cell is linked
behind the frame's tail in the next phase 0, a closed frame is committed and
parked in one of two slots, and a parked frame is spliced back through the
drop or release queue (both in one cycle when both slots go). The read engine
reads the link of a parked frame's head in a read slot. The harness acts only
where the interface allows, so it needs no assumptions. It proves, after the
initial sweep:

- the free head is a valid cell that the environment does not hold, so no
  cell is handed out twice
- free cells plus cells held by the environment equal ``N_CELLS`` whenever
  both splice queues are empty
- cells in reception equal the cells of the open frame
- free, in-reception and held counts sum to ``N_CELLS``
- a link read returns the link that the environment wrote

The 8-cell run keeps the whole environment and is bounded at 23 cycles, 9 of
them the init sweep. Its cover run shows two splices in the same cycle as a
take at step 18, and a take with three cells already held at step 21. Its
first link read could be checked at cycle 26, beyond the depth, and a depth
of 27 did not finish in 200 s.

The link-read property is proved in a second run at 4 cells, where the sweep
takes 5 cycles. There the environment reads a link in every read slot in
which slot 0 holds a frame of two cells or more, and never splices, which
keeps the solver fast enough for 30 cycles. Its cover run shows the first
link read checked at step 22, so the run checks the reads of up to three
read slots, of frames of 2 to 4 cells, and every other property along the
way. Link reads of chains built from cells that came back through a splice
are checked in simulation only. At 4 cells with the whole environment, ABC
``bmc3`` took 70 s for step 18 alone, and ABC ``pdr`` did not finish the
unbounded proof in 15 minutes.

Egress queue manager
--------------------

The harness plays the commit stage and the scheduler around
``mtn_queue_mgr``. It enqueues only after the init sweep and while a free
entry is left, as admission guarantees, and dequeues only a queue whose head
is known and that was not dequeued in the cycle before, as the scheduler
does. Every copy carries its queue number and its number within the queue, in
the head cell field and again in the wire length. The harness counts the
copies enqueued and dequeued per queue and the entries taken from and
returned to the free list. It proves, after the init sweep:

- every dequeued copy is the next one of its queue, with its own tags, one
  cycle after its dequeue, so nothing is lost, duplicated or reordered and no
  copy leaves the wrong queue
- every queue length and occupied flag equals the copies enqueued less the
  copies dequeued
- a known head has the wire length of the queue's next copy
- free entries, queued copies and a dequeue still returning its entry sum to
  ``N_QENTRIES``
- the free list never hands out an entry in use and never takes back an entry
  that is free
- a queue that is not empty has its head known again within two cycles of a
  dequeue

The package fixes eight classes, so the smallest instance, with one line port
and the host port, has 16 queues. Interleavings over all 16 made the solver
slow from the eighth cycle on, so the proof lets the environment use three
queues (port 0 classes 0 and 7, port 1 class 1), which still share the
entries, the RAM and the free list with each other. The queue slices are the
same logic for every index. The proof starts in reset and stays out of it,
because the RAM and the head copies have no reset and start from any value,
so a later reset reaches no new state. The RAM holds 4 entries, and the
init sweep takes 5 of the 14 cycles. The cover run shows an enqueue and a
dequeue of one queue in the same cycle with one copy queued (step 7), an
enqueue that takes the last free entry (step 9), and the third copy of a
queue leaving while a head is refilled from the RAM (step 12). The testbench
runs the same properties with every queue in use, on a manager of 4 entries
and one of 32 entries with two line ports, and resets both now and then in
mid-traffic.

Sequence recovery
-----------------

The harness plays the commit stage around ``mtn_frer_recovery`` with two
recovery functions. Each function takes sequence numbers from a window of 8
above its own base, a constant chosen by the solver, so the numbers can wrap
from 65,535 to 0. Frames, their sequence and enable bits, ticks and table
commands are free inputs, and the harness issues frames and commands only
where the interface allows. A configuration write sets the algorithm, the
history length and the reset timeout. The model follows the unit's choice of
the slot that takes the command, so it orders a configuration write among a
function's frames exactly as the unit does.

For each function the model keeps the configuration last written, the
numbers passed since the function last restarted, and the newest of them
(the highest for the vector algorithm, the last for the match algorithm). A
function may restart by its reset timeout once the ticks since its last pass
reach one less than the timeout, and from then on the model forgets what was
passed. The unit's own pass time is up to a cycle older than the model's,
which the one tick covers. The proof shows that a number passed since the
last restart or configuration write is passed again only once it has left
the history: for the vector algorithm once the newest number is the history
length or more ahead of it, for the match algorithm once another number has
passed.

The init sweep takes 2 cycles, and the first configuration write takes
effect at cycle 6 at the earliest. The cover run at the same depth shows, by
step 11, a vector pass behind the newest number inside the history and a
duplicate discarded by each algorithm. The testbench runs the same property on 4
functions with a window of 64 numbers and history lengths up to 40 (cut to
32), with numbers that step forward, repeat, step back a little and jump,
timeouts from 2 to 40 ticks, a quiet function per phase so that its timeout
fires, and function 0 based at 65,504 so that its numbers wrap.

Equivalent mutants
------------------

For every row of ``dv/mutants/equivalent.tsv``, ``dv/formal/equivalent``
writes the mutated file into its own work folder, as the row of
``dv/mutants/mutants.tsv`` gives it, and runs the row's script from
``dv/mutants/equivalent/`` there. The script reads the design from ``rtl/``,
its own files from ``dv/`` and the mutant from ``build/mutants/<id>/`` below
that folder. An eqy script passes only when eqy exits 0 and reports the
designs equivalent. A SymbiYosys miter (``.sby``), used where the two sides
differ only in outputs that the specification leaves undefined, passes only
when sby exits 0 with a pass. A row whose proof or mutant line is missing
fails. Rows added to the table are picked up at the next run, and
``dv/mutants/equivalent/README.rst`` gives the reason and size of each
proof.

M50 and M61 are not proved. M50 is waived and M61 is listed in
``dv/known_failures.txt``. Their bounded miters (``M50.sby``, ``M61.sby``)
are kept in ``dv/mutants/equivalent/`` but are not listed, because neither
proves its mutant within the time ``make formal`` gives a proof. The
folder's README gives what each reached.

What is not covered
-------------------

- The unbounded proofs hold only for the flop branch of ``mtn_sync_fifo``.
  The other results are bounded to the depths above.
- The clock-crossing proofs are bounded at 60 and 64 steps, which reach one
  handshake and the traffic after it but not a second handshake.
- The buffer manager harness receives one frame at a time and parks at most
  two, so interleaved frames from several lanes, free-list exhaustion at
  full size and the port use counters are left to the store tests. Its link
  reads are proved only in the 4-cell run without splices.
- The queue manager proof uses 3 of its 16 queues and 14 cycles, which leave
  9 cycles of enqueues and dequeues after the sweep. Larger managers, every
  queue at once and long runs are checked in simulation only.
- The recovery proof is bounded at 14 cycles, which reach a few frames after
  the first configuration write. It checks the pass decision
  only: the counters, the lost-packet count, latent error detection, table
  reads and frames without a sequence number are not checked, and numbers
  more than 8 apart within one function are not used. Wider windows and long
  runs are checked in simulation only.
- Reset in mid-operation is not explored in the single-clock, buffer manager,
  queue manager and recovery proofs beyond the initial reset. The simulation
  runs reset both.
