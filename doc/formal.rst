Formal proofs
=============

We prove with SymbiYosys, at small sizes, the properties that random
simulation reaches least often: FIFO order with nothing lost or duplicated,
the flush handshake of the clock-crossing FIFO, and the ownership of cells in
the buffer manager. Each target has a harness in ``dv/formal/`` that wraps the
RTL unchanged, drives it from free inputs and holds the properties. The RTL is
read with ``SYNTHESIS`` defined, so the prover sees none of the modules' own
concurrent assertions, only the harness properties.

Every harness property is one combinational expression. Under ``FORMAL`` it
is an immediate assertion. Otherwise the same expression is a concurrent
assertion on the clock, and a small testbench (``tb_fv_<name>``) drives the
harness with random stimulus in the simulator. The testbench also samples each
expression itself and counts the events that exercise it, so a run that checks
nothing fails.

Running
-------

``make formal`` runs every proof and cover listed in ``dv/formal/tests.mk``
and fails on a failed assertion, an unreached cover, an undecided induction or
a run past ten minutes. Work directories and logs go to ``build/formal/``.
The simulation runs are ordinary tests (``make test-tb_fv_sync_fifo`` and so
on).

Proof results
-------------

A BMC depth counts solver steps. For the single-clock harnesses a step is one
clock cycle. The clock-crossing harness steps a global clock, and each of its
two clocks needs at least two steps for one rising edge.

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
     - under 1 s
   * - ``sync_fifo.flops4_prove``
     - ``mtn_sync_fifo``, 4 x 4 bits
     - smtbmc, Boolector
     - k-induction, depth 8, proved
     - under 1 s
   * - ``async_fifo.bmc_in_service``
     - ``mtn_async_fifo``, 2 x 5 bits
     - ABC ``bmc3``
     - bounded, 64 steps
     - 161 s
   * - ``async_fifo.bmc_any_reset``
     - ``mtn_async_fifo``, 4 x 8 bits
     - ABC ``bmc3``
     - bounded, 60 steps
     - 201 s
   * - ``buffer_mgr.bmc``
     - ``mtn_buffer_mgr``, 8 cells, 2 ports
     - ABC ``bmc3``
     - bounded, 23 cycles
     - 26 s

Each bounded run has a cover run at the same size and depth, which shows
what the depth reaches (see below). The whole target took 203 s with
five runs in parallel (``make -j5``).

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
during the flush handshake, and has no cover run. Neither depth reaches a
second handshake after a reset in service. That case is left to
``tb_fv_async_fifo``, which resets each side a few hundred times in
mid-traffic and follows every other reset with a second one of either side
while the handshake is still running. ABC ``pdr`` did not finish the
unbounded proof in 400 s.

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
``mtn_buffer_mgr`` with 8 cells. One frame is received at a time: a taken cell
is linked behind the frame's tail in the next phase 0, a closed frame is
committed and parked in one of two slots, and a parked frame is spliced back
through the drop or release queue (both in one cycle when both slots go). The
read engine reads the link of a parked frame's head in a read slot. The
harness acts only where the interface allows, so it needs no assumptions. It
proves, after the initial sweep:

- the free head is a valid cell that the environment does not hold, so no
  cell is handed out twice
- free cells plus cells held by the environment equal ``N_CELLS`` whenever
  both splice queues are empty
- cells in reception equal the cells of the open frame
- free, in-reception and held counts sum to ``N_CELLS``
- a link read returns the link that the environment wrote

The initial sweep takes 9 of the 23 cycles. The cover run shows two splices
in the same cycle as a take at step 18, and a take with three cells already
held at step 21. The first link read can be checked at cycle 26, beyond the
depth, so the last property holds in the proof only vacuously and is checked
in simulation. A depth of 27 did not finish in 200 s.

What is not covered
-------------------

- The egress queue manager has no harness.
- The unbounded proofs hold only for the flop branch of ``mtn_sync_fifo``.
  The other results are bounded to the depths above.
- The clock-crossing proofs are bounded at 60 and 64 steps, which reach one
  handshake and the traffic after it but not a second handshake.
- The buffer manager harness receives one frame at a time and parks at most
  two, so interleaved frames from several lanes, free-list exhaustion and the
  port use counters are left to the store tests. Its 23 cycles cover a few
  takes and splices only, and no link read.
- Reset in mid-operation is not explored in the single-clock and buffer
  manager proofs beyond the initial reset. The simulation runs reset both.
