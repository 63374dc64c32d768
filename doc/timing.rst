Timing at 360 MHz
=================

We synthesize the whole cell switch (``mtn_cell_switch``) and the drive
bridge (``mtn_drive_bridge``) flat, with the
ASAP7 RVT standard cells at the slow corner (SS) and the platform's SRAM and
register-file macros, which the RAM wrapper selects when
``MTN_ASAP7_MACROS`` is defined. The clocks and port delays are those of
``syn/mtn_cell_switch.sdc`` and ``syn/mtn_drive_bridge.sdc``. The first two
runs below are of the cell switch alone, before the gates, the MAC merge,
policing and replication were in.

.. list-table::
   :header-rows: 1

   * - Clock
     - Period (ps)
     - Contents
   * - ``core``
     - 2,778
     - Everything between the lane FIFOs, host ports, registers, time master
   * - ``gmii_rx0`` to ``gmii_rx7``
     - 8,000
     - Receive side of each 1G port
   * - ``xgmii_rx0``, ``xgmii_rx1``
     - 6,400
     - Receive side of each 10G port
   * - ``gmii_tx``, ``xgmii_tx``
     - 8,000, 6,400
     - Transmit side of the 1G and 10G ports

Every port bit has a minimum and a maximum delay against the clock of its
interface, except the resets and the capture inputs, which are asynchronous.
Every input but the clocks is driven by a BUFx2, and every output carries
1 fF, about one BUFx4f input. Every clock has 40 ps of uncertainty for setup
and 10 ps for hold. The clocks are asynchronous to each other, and every path
between two of them is bounded as described under Clock crossings. Synthesis
is set to build the buffer trees of wide nets into the netlist, under a
fan-out limit of 24.

Every run before the seventh was made with earlier constraints, which put
the clocks in asynchronous groups and gave no port loads, driving cells or
clock uncertainty. The seventh run is the first with the constraints
described here.

``make synth`` runs synthesis and prints the figures below. Before the gates,
policing and replication were in, it took 9 to 16 minutes on 8 cores and up
to 5 GB of memory. With every unit in, the cell switch takes 36 minutes and
9.1 GB on 3 threads, 27 minutes of it for the crossing reports (see the
seventh run). The tools and their settings are
described in ``tools/README.rst``.

Method
------

Synthesis gives two figures, and we report both:

* The estimate of the layout counts wires by a rough placement, the clock
  tree and the port buffers. Synthesis sizes every path to just meet the
  clock under this estimate and trades the rest of the time for area.
* The timing of the written netlist takes ideal clocks and wires by fan-out
  alone. It is stricter on paths that synthesis sized tightly, so we use it to
  list the paths that are closest to the clock.

Both variants must meet the core clock by both figures. The drive bridge is
sized to 90% of the core period under the estimate, for the reason given in
the sixth run, and its slack is reported against the full period.

Clock crossings
---------------

Every path between two clocks goes through one of the crossing wrappers: the
two-flop synchronizer, the pulse synchronizer, the bundled-data synchronizer
and the crossing FIFO. Each of them is correct only while its crossing paths
are short, so we bound these paths instead of cutting them.

* Every path between two clocks has a maximum delay of one core period
  (2,778 ps) on the data path alone. The core is the fastest clock, so the
  bound is at most the faster period of any pair. The few paths between a
  port's receive and transmit clocks get the same, tighter bound.
* Hold is not checked between clocks, because their edges have no fixed
  relation.
* The reset synchronizers take a reset of any clock at once and release it
  through their own two stages, so their clear pins have a false path.

The constraints also name the registers of the wrappers, with the same bound
and the reason why it is enough.

.. list-table::
   :header-rows: 1

   * - Crossing
     - Registers named
     - Why one core period is enough
   * - Gray pointers and the flush handshake (request, acknowledge and
       fences) of the crossing FIFO, the request and acknowledge of the
       bundled-data synchronizer, and the toggle of the pulse synchronizer
     - Paths into the first stage (``meta_q``) of ``u_*_pointer_sync``,
       ``u_*_fence_sync``, ``u_request_sync``, ``u_acknowledge_sync`` and
       ``u_sync``
     - The skew between the bits of a pointer stays below one period of
       either clock, so the first stage never samples two pointer changes at
       once.
   * - Crossing FIFO words
     - ``memory_q`` of the rx lanes' ``u_data`` and ``u_side`` and of the tx
       records' ``u_records`` to the core clock, and of the tx lanes'
       ``u_words`` and ``u_side`` to the transmit clocks
     - A word is written on the edge that advances its pointer and is read
       at least two read cycles after the pointer reaches the synchronizer.
   * - Bundled data: the rx and tx settings, the counter increments, the
       pause, generation and merge status, and the time snapshots of every
       replica
     - From ``src_data_q`` and ``src_marked_q`` to ``dst_data_q`` and
       ``dst_valid_q``
     - The data changes only with its request and is copied at least two
       destination cycles after the request reaches the synchronizer.

The other synchronizers carry levels or Gray-coded counts, such as the tx
records' written count, and have the clock-pair bound alone.

Synthesis and OpenROAD's timer read the same file. Neither takes
``set_max_delay -datapath_only`` or ``set_bus_skew``, so the bound is
``set_max_delay -ignore_clock_latency`` with ``set_false_path -hold`` between
each pair of clocks. In both tools a clock group or a false path removes a
path before any maximum delay can bound it, so the clocks are not put in
asynchronous groups. Synthesis does not time hold, so the hold false paths
count only in the layout's timing. ``make synth`` fails when synthesis drops
a constraint, for example a bound whose list names nothing, and it prints
every crossing endpoint by clock pair and by the register that starts its
worst path.

Results
-------

The netlist has 1,348,035 cells, of which 338,660 are flops, and an area of
485,622 um2. By the estimate of the layout every clock is met, and the
least slack is 77 ps on the core clock, in the store's commit stage.

The timing of the netlist by clock follows.

.. list-table::
   :header-rows: 1

   * - Clock
     - Endpoints
     - Failing
     - Worst slack (ps)
   * - ``core``
     - 445,190
     - 0
     - 85
   * - ``gmii_rx0`` to ``gmii_rx7``
     - 9,527 each
     - 0
     - 1,570 (``gmii_rx1``)
   * - ``xgmii_rx0``
     - 9,869
     - 4
     - -128
   * - ``xgmii_rx1``
     - 9,869
     - 0
     - 78
   * - ``gmii_tx``
     - 79,070
     - 0
     - 1,606
   * - ``xgmii_tx``
     - 20,552
     - 0
     - 88
   * - Output ports, all clocks
     - 342
     - 0
     - 845

The paths with the least slack by the estimate are these.

.. list-table::
   :header-rows: 1

   * - Slack (ps)
     - Start
     - End
   * - 77
     - ``u_store.u_commit.selected_q``
     - ``u_store.u_commit.ft_entry_o[17]``
   * - 120
     - ``u_time.u_clock.apply_q``
     - ``u_time.u_clock.ns_q[29]``
   * - 296
     - ``u_egress.u_host_tx.state_q[0]``
     - ``m_axis_tkeep_o[5]``
   * - 609
     - ``s_axis_tkeep_i[1]``
     - ``u_egress.u_host_rx.host_word_o[195]``

Area by unit
------------

The figures below come from runs that keep every module
(``make synth-cell_switch SYN_HIERARCHY=units`` and
``make synth-drive_bridge SYN_HIERARCHY=units``, 4 threads each), on the
tree of the sixth run before its meter change, and so before the lane FIFO
and stream gate changes that follow it. Cells and flops are per instance,
area and macros for all instances of a unit. The bridge's total is 1% below
its flat run of the same tree (run A of the sixth run), and the timing of
these runs is not used. The cell switch took 558 s of CPU and 6.7 GB, the
drive bridge 238 s and 2.1 GB.

Cell switch (3,057,283 cells, 714,742 flops, 987,603 um2):

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells each
     - Flops each
     - Area in all (um2)
     - Macros in all
   * - Egress (``mtn_egress``)
     - 1
     - 1,166,082
     - 247,509
     - 299,088
     - 20 fakeram7_256x256, 80 fakeram7_256x32, 128 fakeregfile_128x64,
       4 fakeregfile_64x64
   * - Store (``mtn_store``)
     - 1
     - 526,936
     - 120,083
     - 284,467
     - 32 fakeram7_2048x39, 323 fakeregfile_128x64, 31 fakeregfile_64x64
   * - Statistics (``mtn_stats``)
     - 1
     - 26,036
     - 4,953
     - 115,409
     - 23 fakeram7_2048x39, 126 fakeregfile_128x64
   * - Forwarding (``mtn_fwd_pipeline``)
     - 1
     - 57,826
     - 12,044
     - 95,167
     - 26 fakeram7_2048x39
   * - 1G port (``mtn_port``)
     - 8
     - 123,366
     - 32,404
     - 149,529
     - none
   * - 10G port (``mtn_port``)
     - 2
     - 130,165
     - 32,686
     - 38,943
     - none
   * - Time (``mtn_time_unit``)
     - 1
     - 14,640
     - 4,173
     - 2,566
     - none
   * - Host timestamp FIFO (``mtn_ts_fifo``)
     - 1
     - 1,838
     - 512
     - 758
     - 2 fakeregfile_64x64
   * - Registers (``mtn_regs``)
     - 1
     - 3,561
     - 821
     - 605
     - none
   * - Reset synchronizers (``mtn_reset_sync``)
     - 21
     - 3
     - 2
     - 17
     - none

The cell switch has 795 macros: 81 of 2,048 x 39, 20 of 256 x 256, 80 of
256 x 32, 577 register files of 128 x 64 and 37 of 64 x 64.

Drive bridge (825,427 cells, 201,041 flops, 233,522 um2):

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells each
     - Flops each
     - Area in all (um2)
     - Macros in all
   * - Store (``mtn_store``)
     - 1
     - 238,225
     - 61,615
     - 62,694
     - 8 fakeram_256x128, 39 fakeregfile_128x64, 15 fakeregfile_64x64
   * - Egress (``mtn_egress``)
     - 1
     - 253,917
     - 56,387
     - 61,614
     - 4 fakeram7_256x256, 16 fakeram7_256x32, 16 fakeregfile_128x64,
       4 fakeregfile_64x64
   * - Forwarding (``mtn_fwd_pipeline``)
     - 1
     - 39,094
     - 7,916
     - 47,223
     - 10 fakeram7_2048x39, 24 fakeram7_256x32
   * - 1G port (``mtn_port``)
     - 2
     - 123,582
     - 32,404
     - 37,346
     - none
   * - Statistics (``mtn_stats``)
     - 1
     - 21,707
     - 4,802
     - 20,379
     - 7 fakeram_256x128, 28 fakeregfile_128x64
   * - Time (``mtn_time_unit``)
     - 1
     - 14,568
     - 4,173
     - 2,547
     - none
   * - Host timestamp FIFO (``mtn_ts_fifo``)
     - 1
     - 1,695
     - 508
     - 753
     - 2 fakeregfile_64x64
   * - Registers (``mtn_regs``)
     - 1
     - 3,144
     - 821
     - 562
     - none
   * - Reset synchronizers (``mtn_reset_sync``)
     - 5
     - 3
     - 2
     - 4
     - none

The drive bridge has 173 macros: 10 of 2,048 x 39, 4 of 256 x 256, 40 of
256 x 32, 15 of 256 x 128, 83 register files of 128 x 64 and 21 of 64 x 64.

After the lane crossings moved into RAM
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The same run of the drive bridge on the tree with the rx and tx lanes in
core-side RAM, the reworked stream gates and the express ranks
(``make synth-drive_bridge SYN_HIERARCHY=units``) gives 743,715 cells,
178,036 flops and 224,677 um2 with 185 macros, against 825,427 cells,
201,041 flops and 233,522 um2 with 173 macros before. Each port
(``mtn_port``) now has 76,597 cells and 19,118 flops, and the lane RAMs add
6 register files of 64 x 64 to it. The flat run of the same tree
(``make synth-drive_bridge``) meets the core clock by 14 ps on ideal clocks
and by 287 ps by the estimate of the layout, with 752,609 cells. The flat run of the cell switch on the same tree
(``make synth-cell_switch``) gives 2,600,623 cells, 592,069 of them
registers, against 3,014,473 cells and 713,472 flops before, and misses the
core clock at 334 endpoints, worst -174 ps on ideal clocks and -35 ps by the
estimate. The worst paths run into the hold bound of the port gate remainder
units (``hold_limited_o``) and from commit admission into the frame table
entry (-164 ps).

Flop arrays over 4,096 bits
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The RAM wrapper builds arrays of up to 4,096 bits from flops and larger ones
from macros. We counted the flops of every register array in the netlists
of the runs above. These arrays are larger than 4,096 bits and still built
from flops:

.. list-table::
   :header-rows: 1

   * - Array
     - Cell switch
     - Drive bridge
     - Reason
   * - Tx lane crossing FIFO (``mtn_port``, ``g_tx_lane[*].u_fifo.memory_q``),
       32 words of 198 bits
     - 20 of 6,208 flops
     - 4 of 6,208 flops
     - The words are written in the core clock and read in the tx clock, and
       the PDK has no RAM with two clocks. Synthesis removes four bits of
       every word. Its memory limit of 8,192 bits is set for these FIFOs.
   * - Head copy of each queue (``u_queue_mgr.head_copy_q``), 88 queues of
       166 bits
     - 14,608
     - 3,984 (24 queues)
     - The scheduler reads the wire length of every head copy in every cycle,
       and a dequeue sends the copy from these flops while the RAM reads the
       entry behind it.
   * - Last update time of each meter (``u_meter.last_q``), 256 of 32 bits
     - 8,192
     - 1,024 (32 meters)
     - Each cycle reads it for the frame and for the idle scan and writes it
       for the frame and for a table write. The elapsed time must also be
       ready when the state read returns.
   * - Last latest start of each line queue (``u_latest.last_latest_q``), 80
       of 64 bits
     - 5,120
     - 1,024 (16 queues)
     - A copy reads the entry of its queue and writes it back in one cycle, so
       the next copy of the queue, one cycle later, sees it.
   * - Stream gate configuration (``u_gates.cfg_q``), 32 gates of 154 bits
     - 4,928
     - 1,232 (8 gates)
     - Every gate's enable and admin state are read in every cycle, and a
       frame check reads its own gate's fields in the same cycle as a
       register access reads another gate's.

Failing paths
-------------

The table lists every path that failed the timing of the netlist in the
runs of this note, before and after the fix below. Names are below
``u_core``.

.. list-table::
   :header-rows: 1

   * - Clock
     - Start
     - End
     - Slack (ps)
     - Unit
     - Fix
   * - ``core``
     - ``u_egress.u_scheduler.g_cbs[68].u_cbs.charge_q``
     - ``u_egress.u_scheduler.g_cbs[68].u_cbs.credit_q[39]``
     - -62, 28 endpoints in 15 shapers
     - Egress
     - Made, now met
   * - ``xgmii_rx0``
     - ``g_port[8].u_port.u_rx_time.time_q[17]``
     - ``g_port[8].u_port.u_rx_time.time_q[109]``
     - -128, 4 endpoints
     - Time replica in the port
     - Made, see the second run
   * - ``core``
     - ``g_port[0].u_port.u_rx_counts.u_sync.dst_valid_q``
     - ``g_port[0].u_port.u_counters.rx_octets_q[63]``
     - -16 in one run, met in the last
     - MAC counters
     - Made, see the second run

The time replica of port 8 misses by 128 ps at a period of 6,400 ps, so its
logic is about 6.5 ns deep. The replica of port 9 meets by only 78 ps, so
the path is tight on both 10G ports rather than faulty on one.

Fixes
-----

* Egress, credit-based shaper (``mtn_cbs``). The credit loop added either
  the idle slope or the idle slope less the pending charge, chosen by
  ``charge_q``. Synthesis merged the two sums into one adder with a
  multiplexed operand, so ``charge_q`` and its buffer tree came before the
  carry chain. The addend is now chosen a cycle earlier into ``step_q``,
  which replaces ``delta_q``, so the adder starts on flops. No flop was
  added. After the fix no core endpoint fails, and the core clock meets by
  85 ps in the timing of the netlist. The credit is the same in every cycle,
  except that a new idle slope now applies one cycle later, as the clamp
  bounds already did (see the credit-based shaper in the egress
  interface). The egress tests give the
  same shaped rates as before.
* Time replica (``mtn_time_replica``, not changed here). The path adds the
  line period to the fraction and nanoseconds, wraps the nanoseconds at
  10^9 with a carry into the 48-bit seconds, and then compares the result
  (``next_slow``) with the received estimate over 110 bits to choose the
  next time. We suggest keeping ``sec + 1`` and a nanosecond wrap flag in
  registers prepared a cycle ahead, and comparing the estimate with a
  registered copy of the half-rate time, so that the adder and the compare
  no longer follow each other.
* MAC counters (``mtn_mac_counters``, not changed here). The 64-bit octet
  counter adds the synchronized octet count in the same cycle in which the
  synchronizer presents it. We suggest registering the count once after the
  synchronizer, or splitting the counter into two 32-bit halves with a
  registered carry.
* Store commit (``mtn_commit``, not changed here). It has the least slack
  by the estimate (77 ps) from the lane selection to the frame-table entry.
  Commit takes a frame every two cycles, so the entry can be built in the
  cycle after the selection.

Second run
----------

We changed five modules and ran synthesis twice more on the whole design.
The last run is reported here. An intermediate run, with only the first,
second and fourth changes below, still failed 13 core endpoints, which led
to the other two.

* Time replica (``mtn_time_replica``). The estimate less half a line period
  is registered beside the estimate (``estimate_slow_q``). The correction
  compares it with ``time_q`` itself, so the 110-bit compare no longer
  follows the half-rate adder. The adder also wraps both nanosecond sums,
  with and without the fraction carry, before the carry picks one. The
  replica takes the same value as before in every cycle, and an assertion
  checks the new compare against the old one at every correction.
* MAC counters (``mtn_mac_counters``). The synchronized increments are
  registered once, as zero when no transfer arrives, and a clear selects
  after the adder instead of before it. The 64-bit octet counters add in two
  32-bit halves with a registered carry between them. A low-word read
  latches the high half plus the pending carry, so every read returns a value
  that the counter held. Counters and ``irq_error_o`` now move one core
  cycle later, which the MAC interface allows.
* Time master and capture (``mtn_time_clock``, ``mtn_time_capture``). Both
  chose the seconds or the seconds less one by the sign of a registered
  nanosecond difference, and synthesis put the 48-bit decrement after the
  sign. The seconds less one are now registered a stage earlier. In the
  master the threshold seconds settle one cycle later, two cycles after the
  step registers load, well inside the four arming cycles. An assertion
  checks that they have settled while a step is pending.
* Store commit (``mtn_commit``). Pool queue entries were granted by a loop
  that counted them port by port. Each port now counts the requests below
  it on its own, and the copy count is the reserved copies plus the lesser
  of the pool requests and the room. The outputs are the same in every
  cycle.

Synthesis counted 1,375,637 cells, of which 341,816 are flops, in
488,833 um2. About 2,700 of the new flops are ours, mostly the registered
increments of the counters and the registered estimates of the replicas.
The rest came from other units that changed in the same tree. By the
estimate of the layout every clock is met, and the least slack is 23 ps on
the core clock, in the statistics update stage. The commit stage is no
longer among the four latest paths (23 to 36 ps), and we have no separate
figure for it.

The timing of the netlist by clock follows.

.. list-table::
   :header-rows: 1

   * - Clock
     - Endpoints
     - Failing
     - Worst slack (ps)
     - First run (ps)
   * - ``core``
     - 449,882
     - 0
     - 10
     - 85
   * - ``gmii_rx0`` to ``gmii_rx7``
     - 9,755 each
     - 0
     - 1,678 (``gmii_rx2``)
     - 1,570
   * - ``xgmii_rx0``
     - 10,151
     - 0
     - 200
     - -128
   * - ``xgmii_rx1``
     - 10,151
     - 3
     - -91
     - 78
   * - ``gmii_tx``
     - 80,894
     - 0
     - 1,788
     - 1,606
   * - ``xgmii_tx``
     - 21,116
     - 0
     - 196
     - 88
   * - Output ports, all clocks
     - 342
     - 0
     - 854
     - 845

The intermediate run had met both 10G receive clocks (249 and 792 ps) and
failed these core paths, which the last two changes removed:

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack (ps)
   * - ``u_time.g_capture[0].u_capture.corrected_ns_raw_q[30]``
     - ``u_time.g_capture[0].u_capture.stamp_q[109]``
     - -129
   * - ``g_port[3].u_port.u_counters.rx_octets_q[0]``
     - ``g_port[3].u_port.u_counters.rx_octets_q[63]``
     - -80
   * - ``u_time.u_clock.early_ns_raw_q[30]``
     - ``u_time.u_clock.early_sec_q[47]``
     - -59
   * - ``g_port[3].u_port.u_counters.tx_octets_q[0]``
     - ``g_port[3].u_port.u_counters.tx_octets_q[63]``
     - -45

Still failing
^^^^^^^^^^^^^

* ``xgmii_rx1``, 3 endpoints, worst -91 ps, from
  ``g_port[9].u_port.u_rx_time.estimate_q[2]`` to ``time_q[109]``.
  Synthesis built the compare of the estimate with ``step_at`` (which skips
  a correction that would jump over a step) as a ripple chain of about
  3.4 ns. It then shared one adder between the half-rate and the full-rate
  next time and chose its operand by that compare, so the compare runs into
  the seconds carry. The same replica on port 8 meets by 200 ps, so the path
  is at the edge on both 10G ports. We plan to make that compare in the
  estimate stage, against ``step_at`` less the estimate latency, derived
  ahead with the other step values, so that nothing but flops and the epoch
  checks feeds the adder. This needs another synthesis run and was not made.
* The core clock meets by 10 ps only, with no single unit in the lead.

Tests
^^^^^

With these changes ``tb_time_replica``, ``tb_time_unit``, ``tb_mac_gmii``,
``tb_mac_xgmii``, ``tb_ts_fifo``, every store test, ``tb_top_cell`` and
``tb_top_exhaust`` pass, and lint and the elaboration checks are clean. The
unit tests do not reach three of the changed branches: a capture taken in
the first nanoseconds of a second, a step whose ``step_at`` lies less than
two increments after a second boundary, and a wrap of the low octet word.
We checked each with a bench of its own against a model, and each caught a
deliberate fault in the new logic, but those benches are not in the tree.

Third run, every unit in
------------------------

Before this run we changed the paths that the second run left failing or
close, and the macro choice:

* Time replica (``mtn_time_replica``). The compare with ``step_at`` is made
  in the estimate stage, on the snapshot before the latency is added, against
  ``step_at`` less the latency, derived a cycle after the step is adopted. An
  assertion checks it against the old compare in every cycle that uses it.
* Every compare of two times (seconds, nanoseconds and fraction) goes
  through ``clock_at_or_after`` of the package, which compares 16-bit chunks
  side by side and merges them in order, because synthesis built the plain
  110-bit compare as one ripple chain.
* Time master (``mtn_time_clock``). The addend set is chosen a cycle ahead
  from two registered sets, and the fraction carry is found a cycle ahead
  from the next fraction and the next set. A new increment now takes effect
  one cycle later than before, which the specification states. Assertions
  check the chunked compares against the plain ones.
* Statistics divider. Each quotient bit takes two cycles, a subtract cycle
  and a select cycle, so an average read takes about 114 cycles.
* RAM wrapper. The macro choice counts the placement halo of 2 um on every
  side and 10 um2 of routing per pin, so each 4,096 x 128 cell-buffer bank is
  built from 8 macros of 2,048 x 39 instead of 64 macros of 256 x 32.

Runs of the drive bridge alone, in the same tree, showed the master's step
select and fraction carry on the critical path and led to the third and
fourth items.

The run reported here has every unit in, both variants (``make synth``).

.. list-table::
   :header-rows: 1

   * - Figure
     - Cell switch
     - Drive bridge
   * - Cells, of which flops
     - 3,350,445, 778,170
     - 877,387, 204,524
   * - Area (um2)
     - 974,769
     - 226,448
   * - RAM macros
     - 755 (81 of 2,048 x 39, 80 of 256 x 32, 589 register files of
       128 x 64, 5 of 64 x 64)
     - 161
   * - Core clock, failing endpoints, worst slack
     - 28,593, -638 ps
     - 217, -216 ps
   * - Line clocks, worst slack
     - +756 ps (``xgmii_rx1``) or more
     - +1,605 ps or more

The 10G receive replica path that failed before now has 836 and 756 ps of
slack. The cell buffer takes 32 macros instead of 256.

The core clock fails in the new units. Of the 28,593 failing endpoints of
the cell switch, 15,635 are in the store and 12,940 in egress, and nearly all
of them are in the gate list engines: the ten port gate engines and the 32
stream gates of policing, which reuse the same engine. The worst paths run
from the change and step registers of an engine to its step placement sums
(``change_time_q`` to ``step_span_q``, ``step_q`` to ``step_start_q``), and
through the look-ahead of the timeline (``walk_end_q``, ``left_q``,
``bound_q``). The rest are in the egress queue lengths (``head_length_q``,
``length_q``), the queue-entry RAM address and the tx tracker's returned
copy counts, with 13 endpoints in the time master (-365 ps) and 5 in
statistics (-214 ps). A single gate engine synthesized alone had met the
clock by 5 ps, so its paths had no margin for the whole design.

The policing unit grew the cell switch by more than half. Each stream gate
is a whole list engine, and the 32 of them are most of its area.

Fixes after the third run
^^^^^^^^^^^^^^^^^^^^^^^^^

We pipelined the gate list engine and shortened two egress paths, and
measured each unit alone with synthesis, at the same corner and clock.

* Gate list engine (``mtn_gate_list``, ``mtn_gate_timeline``,
  ``mtn_gate_modulo``, ``mtn_gate_pkg``). The step placement, the change
  preparation and the modulo unit take more cycles (the step computation now
  needs at most 230 cycles, within the step lead), the time left to a close no
  longer subtracts seconds, the look-ahead compares are made side by side, and
  wide compares and adds are written as parallel-carry logic. A port engine
  alone went from -172 ps to +163 ps on ideal clocks (+254 ps by the
  estimate of the layout), a stream gate engine from -192 ps to +298 ps (+200
  ps). Gate changes, ``remain`` and hold keep their timing to the cycle.
* Egress (``mtn_queue_mgr``, ``mtn_scheduler``). The head lengths load off
  the dequeue path, and the dequeue arbiter finds the granted lane's class
  by a tree search. The egress unit alone went from 375 to 145 failing
  endpoints, but its worst path, the read enable of the queue-entry RAM
  behind the selection of one of 88 head pointers, went from -96 ps to -109
  ps. A real fix needs a registered dequeue stage or a head pointer per lane
  carried through the arbiter.

A first synthesis of the whole cell switch with these changes was stopped
after 58 minutes, before it had finished its optimization.

Fourth run, after the fixes
---------------------------

We ran ``make synth`` again on the same tree, with three threads on a
shared machine. The cell switch took 67 minutes (2,716 s of CPU, 11.4 GB of
memory), most of it in the parallel-carry logic of the 42 gate engines, and
the drive bridge 8 minutes.

.. list-table::
   :header-rows: 1

   * - Figure
     - Cell switch
     - Drive bridge
   * - Cells, of which flops
     - 3,706,154, 823,094
     - 957,226, 215,214
   * - Area (um2)
     - 1,017,763
     - 236,486
   * - RAM macros
     - 755 (81 of 2,048 x 39, 80 of 256 x 32, 589 register files of
       128 x 64, 5 of 64 x 64)
     - 161
   * - Core clock by the estimate of the layout
     - missed by 135 ps on one path, next worst +119 ps
     - met, +33 ps
   * - Core clock on ideal clocks, failing endpoints, worst slack
     - 76, -140 ps
     - 100, -178 ps
   * - Line clocks, worst slack
     - +389 ps (``xgmii_rx0``) or more
     - +1,605 ps or more

The gate engines no longer fail alone, and the egress entry-RAM read enable
that missed in the egress unit alone is not among the failing paths of the
whole design. What is left:

* Flow meters (``mtn_psfp_meter``). In the cell switch the refill, color and
  charge stage misses by 140 ps (``c3_state_q`` to ``r4_state_q``, three
  adders in a row), and it is the one path that the estimate misses. In the
  drive bridge, whose meter RAM is small, the refill product misses by 178
  ps (``c2_elapsed_q`` through the multiplier and its clip to
  ``c3_add_e_q``).
* Gate timelines of the ports (``close_q``, 60 endpoints, -17 ps) and the
  step key of one stream gate (-7 ps) in the cell switch.
* One statistics path in the drive bridge (-1 ps).

We then changed the meter. Stage 3 forms every sum it needs side by side
(the refilled levels, the overflow into the excess bucket, and each level
less the frame length) and selects among them, so the loop holds one adder
instead of three. Stage 2 no longer clips the product. It registers the
low 40 bits and a flag that the product reached 2^40, and stage 3 builds
the clipped amount from them. Synthesized alone with 256 meters, the meter
meets the clock by 53 ps by the estimate of the layout. On ideal clocks its
stage 3 meets and the flag of stage 2 misses by 90 ps (the RAM read, the
multiplier and the test of its high bits). The whole design has not been
synthesized again after this change.

Changes after the fourth run
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each was measured with synthesis of its unit alone, with the clocks and port
delays of ``syn/mtn_cell_switch.sdc``.

* Egress queues (``mtn_queue_mgr``). The head copy of each of the 88 queues
  is held in flops. The scheduler's late selection reaches only one-bit
  flags and one register stage, and in the next cycle the copy leaves from
  the head flops while the RAM reads the entry behind it, with its address
  and read enable from flops. An empty queue holds no RAM entry, so the
  queue-entry RAM is 4,096 deep. No cycle count seen at the ports changed.
  The egress unit alone went from 353 failing endpoints (worst -105 ps) to
  3, all in the host receive error counter (-87 ps), which was then moved a
  cycle behind its event. The nearest paths left by the estimate of the
  layout are the tx tracker's overrun end (+5 ps) and the returned-copy
  select in ``mtn_egress`` (+8 ps). The head copies add about 13,000 flops,
  and the unit's area fell by 2,000 um2 because 36 register-file macros went.
* Stream gates (``mtn_psfp_gates``, ``mtn_gate_list``). The engine takes a
  parameter that removes the time-left logic, which stream gates never
  use, and the terms that depend only on the master time are formed once
  per set of engines. Policing alone went from 173,585 to 166,270 um2 and
  from 681 to 441 s of synthesis CPU. The change arithmetic was not shared
  between stream gates, because a time step needs every gate's position
  within the step lead, and one calculation takes about 80 cycles.

Fifth run
---------

We synthesized both variants again with the changes above and the
scheduler and gate timeline changes that followed (a preemptable class is
not eligible under a MAC hold, and the lookahead walk moves on as it reads
the last entry of a cycle). The cell switch took 2,015 s of CPU and 11.1 GB.

.. list-table::
   :header-rows: 1

   * - Figure
     - Cell switch
     - Drive bridge
   * - Cells, of which flops
     - 3,714,331, 828,134
     - 972,986, 217,559
   * - Area (um2)
     - 1,011,966
     - 236,410
   * - RAM macros
     - 719 (81 of 2,048 x 39, 80 of 256 x 32, 553 register files of
       128 x 64, 5 of 64 x 64)
     - 153
   * - Core clock by the estimate of the layout
     - met, +9 ps
     - missed by 3 ps
   * - Core clock on ideal clocks, failing endpoints, worst slack
     - 0, +13 ps
     - 55, -239 ps
   * - Line clocks, worst slack
     - +849 ps (``xgmii_rx0``) or more
     - +1,605 ps or more

The cell switch meets the core clock at the slow corner, by both figures.

In the drive bridge the meter is worse than before: its product flag misses
by 239 ps (``c2_elapsed_q`` through the multiplier), and stage 3 by 212 ps
from the flag registers, which drove a select at the head of every sum. The
port gate timelines miss by up to 70 ps (``span_end_sum_q`` from
``walk_slot_q``), on the path that the faster walk after the last entry of a
cycle changed. The same paths meet in the cell switch. One statistics path
misses by 3 ps.

After this run the meter's full flags were moved to the final selects of
stage 3. The spill into the excess bucket is formed twice, with the low
product bits and with a full refill, and the flag picks one. Synthesized
alone with 256 meters, the meter then meets by 80 ps by the estimate of the
layout (stage 3 by 130 ps) and misses by 47 ps on ideal clocks, in the
product flag of stage 2.

A last run of the drive bridge alone with that change (970,563 cells,
236,356 um2) did not gain from it. It misses by 48 ps by the estimate of the
layout and by 220 ps on ideal clocks at 56 endpoints: 47 in the meter
(stage 3 from ``c3_state_q`` at -220 ps, the product flags at -195 ps) and
9 in the port gate timelines (-64 ps). The same meter meets in the cell
switch and alone. The sixth run below gives the reason. The cell switch was
not synthesized again.

Policing unit with the shared stream gate engine
------------------------------------------------

We synthesized the policing unit (``mtn_psfp``) alone at the cell switch's
sizes, keeping every module, before and after the stream gates moved to one
shared list engine. Each run took about 6 minutes. The timing of a run that
keeps every module is not a sign-off figure.

.. list-table::
   :header-rows: 1

   * - Figure
     - 32 list engines
     - Shared engine
   * - Cells
     - 1,105,776
     - 230,772
   * - Flops
     - 207,914
     - 47,629
   * - Area
     - 171,523 um2
     - 54,042 um2
   * - RAM macros
     - 40 of 128 x 64
     - 40 of 128 x 64 and 31 of 64 x 64
   * - Failing core endpoints
     - 9,218 (9,151 in the gates), worst -315.9 ps
     - 2, both in the meter, worst -44.8 ps

The 17 remainder units of the new engine take 7,979 um2 and the per-gate
state 6,589 um2. The gate RAMs have 32 rows in macros of 64, so about half
of each macro is unused. Neither variant has been synthesized whole since
this change, nor since this tree's changes to the read and write slots,
commit, the scheduler and the tx tracker. The returned-copy select of
``mtn_egress`` that the fourth run names is gone, because the returned
copies moved to a store per lane in the tx tracker, and the overrun end has
one more pipeline stage.

Sixth run, the drive bridge
---------------------------

The drive bridge missed the core clock on ideal clocks in every run of this
note, while the cell switch met it in the fifth run with the same meter. The
reason is the aim of synthesis, not the meter's sizes. Synthesis sizes every
path to just meet its aim and gives the rest of the time to area. As its
manual describes, where only one clock group can miss, it aims at the layout
estimate alone. Where two groups can miss, as the core clock and the 10G
receive clocks of the cell switch, it aims at the lower of the estimate and
the netlist timing on ideal clocks. The bridge's only line clocks are 1G
clocks with 1.2 ns or more to spare, so its core clock is sized by the
estimate alone. The netlist timing leaves the buffering of wide logic nets to
layout, which the estimate counts, and reads up to 280 ps worse on paths at
the estimate's edge. In the meter such a net is each bit of the elapsed time,
which drives about 50 gates of the two products.

The bridge's smaller sizes change one thing in the meter: its configuration
and state RAMs (32 entries) are flop arrays instead of register-file macros.
Their read mux is in stage 1, behind the read register, so it does not reach
the loop, and the meter alone at 32 meters meets the estimate as it does at
256.

We changed the meter and the synthesis aim of the bridge:

* Meter (``mtn_psfp_meter``). The loop back from stage 3 passes only the
  forwarding select in stage 2, so stage 2 now also sums the state with the
  configuration terms (committed less CBS, the levels less the length, excess
  plus committed less CBS, and so on). Stage 3 adds at most the two refills
  to these registered partial sums, one carry-save level and one adder where
  there were three levels and one adder. The product is built only up to bit
  41. A refill counts as full when the leading ones of rate and time add up
  to 41 or more, or else when bit 41 is set, so the multiplier's carry
  network ends at bit 41 instead of bit 55. The loop keeps its two cycles and
  the meter its latency.
* Meter overflow. The old meter took a committed refill of 2^40 tokens or more
  as exactly 2^40 tokens in the overflow to the excess bucket. Where CBS and
  EBS add up to more than 2^40 tokens (1 MiB), that left the excess bucket
  short. For example, with CBS = EBS = 1,048,575 bytes, coupling, CIR at 16
  bytes a cycle and 2^20 idle cycles, it then held 718 bytes where the rule of
  the policing interface gives 1,048,575. A full refill is now one of 2^41
  tokens or more, above CBS + EBS, so the overflow is exact below it and fills
  the excess bucket above it.
* Synthesis aims the bridge's layout estimate at 90% of the core period
  (``tools/tools.mk``). The reported slack is still against the full period
  of 2,778 ps. The cell switch keeps the full period as its aim.

A testbench outside the tree ran the old and the new meter side by side on
random frames, with bucket sizes that add up to at most 1 MiB, and found no
difference in color, drop, written state or table reads: 320,000 frames in
two runs, with idle-time widths of 20 and 32 bits, 7,661 committed and
7,733 excess refills of 2^40 tokens or more, and 84,445 spills. The example
above gives 1,048,575 bytes in the new meter.

The port gate timelines, which failed in the fifth run, had no failing
endpoint in any run of this tree, so ``mtn_gate_timeline`` is unchanged.

.. list-table::
   :header-rows: 1

   * - Run
     - Make target, tree
     - Cells, flops
     - Area (um2)
     - Core clock by the estimate
     - Ideal clocks, failing endpoints, worst slack
   * - A
     - ``make synth-drive_bridge SYN_THREADS=4``, before the meter change
     - 833,601, 201,523
     - 233,382
     - missed by 11 ps
     - 50, -196 ps
   * - B
     - the same, with the meter's stages changed
     - 833,413, 201,737
     - 233,419
     - met, +18 ps
     - 110, -97 ps
   * - C
     - the same as B, with an aim of 93%
     - 838,463, 201,737
     - 233,727
     - met, +162 ps
     - 0, +75 ps
   * - D
     - ``make synth-drive_bridge SYN_THREADS=4``, the tree of C
     - 838,463, 201,737
     - 233,727
     - met, +162 ps
     - 0, +75 ps
   * - E
     - before the meter change, with an aim of 93%
     - 837,882, 201,523
     - 233,681
     - met, +233 ps
     - 1, -42 ps
   * - F
     - with the meter's stages and overflow changed, an aim of 93%
     - 836,388, 201,739
     - 233,640
     - met, +202 ps
     - 13, -57 ps
   * - G
     - the same as F, with an aim of 90%
     - 835,771, 201,739
     - 233,665
     - met, +306 ps
     - 0, +31 ps
   * - H
     - ``make synth-drive_bridge SYN_THREADS=4``, the tree of G
     - 835,771, 201,739
     - 233,665
     - met, +306 ps
     - 0, +31 ps

Runs B, C, E, F and G were made with a copy of the tree and its scripts in the
build folder, A, D and H with the committed tree. Each run took 190 to 240 s
of CPU and up to 2.7 GB. The line clocks met in every run with at least 1.2 ns
to spare. Runs C and D wrote the same netlist, and so did G and H. Run E shows
that the aim alone is not enough, because the full flag of the old product
(``c2_elapsed_q`` to ``c3_refill_c_full_q``) still misses. In run F the exact
overflow changed the meter's stage 3 a little, and 13 of its endpoints missed
by up to 57 ps, which led to the aim of 90%. In run G the least slack by the
estimate is 28 ps against the aim, in a port gate run table and in meter stage
2, and on ideal clocks 31 ps, so the bridge meets with little room. Run G has
0.3% more cells and 0.1% more area than run B.

In run A the meter had 46 failing endpoints (stage 3 from ``c3_state_q`` at
-196 ps, the product flags at -129 ps), the host transmit FIFO 3
(``m_axis_tready_i`` to ``u_host_tx.u_words`` at -187 ps) and a port gate
remainder unit 1 (-29 ps). In run B the meter improved to -65 ps and 22
endpoints, but paths elsewhere moved to the edge of the estimate and failed
instead: 76 endpoints in the port gate remainder units (``u_remain``,
-97 ps), 7 in the stream gates (-73 ps), 4 in the tx tracker and 1 in a
shaper. Each of them meets by the estimate and fails on ideal clocks only
where synthesis has sized it to the estimate's edge, so we changed the aim
rather than these paths.

Cell switch in this tree
^^^^^^^^^^^^^^^^^^^^^^^^

We synthesized the cell switch flat once, with the meter's stages changed
and before the overflow change, at the full period
(``make synth-cell_switch SYN_THREADS=4``). It took 1,175 s of CPU and 34
minutes on a loaded machine. It has 3,014,473 cells, of which 713,472 are
flops, and 983,612 um2. The core clock misses by 63 ps by the estimate and
by 197 ps on ideal clocks, at 83 endpoints. The line clocks meet with at
least 617 ps (``xgmii_rx1``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Failing endpoints
     - Worst slack (ps)
     - Worst path
   * - Commit admission (``u_commit.u_admit``)
     - 13
     - -197
     - ``u_commit.a`` to ``u_admit.ft_entry_o``, ``sev_o``, ``refused_o``
   * - Port gate remainder units (``u_remain``)
     - 46
     - -163
     - ``elapsed3_q`` to ``hold_limited_o`` and ``remain_o``
   * - Port gate step (``u_step``)
     - 3
     - -83
     - ``step_slot_q`` to ``step_key_q``
   * - Meter (``u_meter``)
     - 21
     - -58
     - stage 3 to ``r4_state_q``, and the committed full flag

Because the estimate misses, synthesis sized the whole core clock to what it
could reach, so the meter's endpoints may follow from the two worst units.
The commit admission and the gate units are outside this change. The cell
switch has not been synthesized with the overflow change.

Seventh run, crossing bounds
----------------------------

The first runs of this section were made with the new constraints on the
RTL of commit 7445083, before the gate engine kept the hold through a
change acceptance and a step and before the MAC counted ended frames in its
rx lanes. The runs on the RTL with those changes follow at the end of the
section.

We synthesized the drive bridge with the crossing bounds, the port loads and
the clock uncertainty (``make synth-drive_bridge SYN_THREADS=3``). It took
222 s of CPU and 2.6 GB. It has 744,775 cells, of which 178,045 are
registers, and 224,548 um2. The core clock meets by 324 ps by the estimate
of the layout, still aimed at 90% of the period, and by 116 ps on ideal
clocks, with the 40 ps of uncertainty counted.

.. list-table::
   :header-rows: 1

   * - Clock
     - Endpoints
     - Failing
     - Worst slack (ps)
   * - ``core``
     - 321,769
     - 0
     - 116
   * - ``gmii_rx0``, ``gmii_rx1``
     - 11,808 each
     - 0
     - 1,720 (``gmii_rx1``)
   * - ``gmii_tx``
     - 34,702
     - 0
     - 913
   * - Output ports, all clocks
     - 138
     - 0
     - 665

The endpoints of each clock include the crossing paths that end there, so
the least slack of ``gmii_tx`` is that of a crossing (913 ps), not of the
line logic. Every crossing endpoint meets its bound:

.. list-table::
   :header-rows: 1

   * - Crossing
     - Endpoints
     - Worst slack against 2,778 ps
   * - Gray pointers, flush handshake, requests, acknowledges and pulse
       toggles into their synchronizers
     - 236
     - 2,584
   * - Other level and Gray-count synchronizers (tx records' written and
       sent counts, rx end-of-frame counts, ready, hold, congestion and
       status levels), under the clock-pair bound alone
     - 76
     - 2,330
   * - Crossing FIFO words, tx lanes into ``gmii_tx``
     - 2,357
     - 913
   * - Crossing FIFO words, rx lanes into ``core``
     - 428
     - 1,345
   * - Crossing FIFO words, tx records into ``core``
     - 12,303
     - 1,020
   * - Bundled data, of which 1,144 endpoints are the replicas' time
       snapshots
     - 1,798
     - 1,726
   * - All crossings
     - 17,198
     - 913

Every crossing path either ends at the first stage of a synchronizer or
starts at a crossing FIFO word or a bundled-data register. The reset
synchronizers' clear pins are the only ends between two clocks without a
bound, by their false path. Synthesis applied every constraint of the file.

We also ran OpenROAD's timer (``sta``) by hand on the same netlist, with the
same slow-corner libraries. It read every line of
``syn/mtn_drive_bridge.sdc`` without an error or a warning.
Its lists by register name found 238 synchronizer inputs, 12,512 crossing
FIFO word registers and 1,800 bundled-data registers. It times the same
17,198 crossing endpoints as ``max_delay`` paths, all met with at least
1,241 ps, and finds no hold path between two clocks. The core clock meets by
554 ps there. Its only failing checks are recovery checks at asynchronous
set and clear pins, because synthesis leaves the reset nets unbuffered for
layout. Its ``check_setup`` names the reset and capture inputs, which have
no input delay, and the first stages of the two capture synchronizers, which
only the capture inputs reach, as unconstrained.

Cell switch with the crossing bounds
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The same run of the cell switch (``make synth-cell_switch SYN_THREADS=3``)
took 902 s of CPU and 9.1 GB, and 36 minutes in all, of which the crossing
reports took 27. It has 2,596,251 cells, of which 593,393 are registers, and
937,248 um2. The core clock misses by 15 ps by the estimate of the layout
and by 172 ps on ideal clocks, at 475 endpoints, against 334 endpoints and
-174 ps with the earlier constraints. The misses are in the same units: 466
endpoints in the port gate remainder units (``u_remain``, ``remain_o``,
``hold_remain_o`` and ``hold_limited_o`` from ``elapsed3_q``) and 9 in the
meter (-97 ps, ``c2_elapsed_q`` to the excess refill). The line clocks meet
with at least 478 ps (``xgmii_rx1``), and the outputs with 791 ps.

Every one of the 143,954 crossing endpoints meets its bound:

.. list-table::
   :header-rows: 1

   * - Crossing
     - Endpoints
     - Worst slack against 2,778 ps
   * - Gray pointers, flush handshake, requests, acknowledges and pulse
       toggles into their synchronizers
     - 1,204
     - 2,584
   * - Other level and Gray-count synchronizers, under the clock-pair bound
       alone
     - 388
     - 2,104
   * - Crossing FIFO words, tx lanes into ``gmii_tx`` and ``xgmii_tx``
     - 11,790
     - 845
   * - Crossing FIFO words, rx lanes into ``core``
     - 2,156
     - 1,098
   * - Crossing FIFO words, tx records into ``core``
     - 119,426
     - 756
   * - Bundled data, of which 5,720 endpoints are the replicas' time
       snapshots
     - 8,990
     - 1,764

OpenROAD's timer was not run on the cell switch's netlist.

Both variants after the hold and rx count changes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

We ran ``make synth-drive_bridge SYN_THREADS=3`` and ``make
synth-cell_switch SYN_THREADS=4`` again on commit cdbe912, which holds the
gate engine and MAC changes. The commits after it change only tests and
documents.

.. list-table::
   :header-rows: 1

   * - Figure
     - Drive bridge
     - Cell switch
   * - Cells, registers
     - 751,839, 178,877
     - 2,671,458, 597,763
   * - Area (um2)
     - 225,531
     - 945,480
   * - Core clock by the estimate of the layout
     - +324 ps
     - -603 ps
   * - Core clock on ideal clocks
     - +134 ps, none failing
     - -549 ps, 4,470 endpoints failing
   * - Line clocks, least slack
     - +894 ps (``gmii_tx``)
     - +600 ps (``xgmii_rx0``)
   * - Crossing endpoints, least slack against 2,778 ps
     - 17,199, +894 ps
     - 143,954, +559 ps, none failing

The cell switch's worst path is again inside the remainder unit of a port
gate engine (``elapsed3_q`` to ``hold_limited_o``), whose RTL did not
change. It now misses by far enough that synthesis gives up the clock as out
of reach and sizes every path only to the worst miss, so the store (476
endpoints, -430 ps in the stream gate change check and the meter) and the tx
tracker fail with it. The changes add 7,064 cells to the drive bridge (two
ports), and the cell switch grows by 75,207 cells, part of it from that
sizing. The remainder unit has to be cut into shorter stages before the cell
switch can meet the core clock.

Eighth run, shorter remainder stages
------------------------------------

The remainder unit (``mtn_gate_remain``) took the time left from the
elapsed time in its output stage: a 35-bit subtraction with saturation,
then the minimums against the admin close, the step and the change floor.
We moved the subtraction a stage earlier. Stage 1 takes the time of the
output cycle from ``ahead_time``, a prediction five nominal edges ahead
that the shared clock terms now carry, and stage 2 registers the elapsed
time. Stage 3 registers each gate's time left and the hold's, clamped to 24
bits, so the output stage holds one 24-bit compare after each register. No
cycle seen at the engine's ports changed.

We synthesized the unit inside a one-port ``mtn_gates``, with the time
broadcast registered at its input, 40 ps of setup uncertainty and the
other ports delayed by 0.3 of the period. A period of 2,340 ps leaves
2,300 ps to every path, which gives layout room at 2,778 ps.

.. list-table::
   :header-rows: 1

   * - Period
     - Figure
     - Before
     - After
   * - 2,778 ps
     - Ideal clocks, estimate, latest path
     - +40 ps, +117 ps, ``elapsed3_q`` to ``remain_o``
     - +47 ps, +48 ps, ``tag2_q`` to ``left3_q``
   * - 2,340 ps
     - Ideal clocks, estimate
     - -84 ps (``elapsed3_q`` to ``hold_limited_o``), +15 ps
     - +7 ps, +37 ps, every endpoint met
   * - 2,778 ps
     - Cells
     - 59,970
     - 58,531

Both variants were then synthesized on the RTL of commit dce351e, which
holds this change. The drive bridge (``make synth-drive_bridge
SYN_THREADS=2``, 154 s of CPU and 2.2 GB) has 751,846 cells, of which
178,577 are registers, and 225,518 um2. The core clock meets by 175 ps on
ideal clocks and by 391 ps by the estimate of the layout, whose latest path
is now the new stage 3 of a remainder unit (``tag2_q`` to ``left3_q``). The
line clocks meet with at least 860 ps (``gmii_tx``), and the 17,197
crossing endpoints with at least 803 ps.

The cell switch (``make synth-cell_switch SYN_THREADS=2``)
took 626 s of CPU for synthesis, 8.0 GB and 32 minutes in all. It has
2,640,874 cells, of which 596,234 are registers, and 942,849 um2. The core
clock misses by 69 ps by the estimate of the layout, whose latest path is in
the meter (``c3_refill_e_q`` to ``r4_state_q``), and by 154 ps on ideal
clocks at 124 endpoints. The miss is 2.5% of the period, so synthesis no
longer gives the clock up and sizes the other paths to it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Failing endpoints
     - Worst slack (ps)
     - Worst path
   * - Meter (``u_meter``)
     - 25
     - -154
     - ``c2_elapsed_q`` to ``c3_refill_e_full_q``, and ``c3_refill_e_q``
       to ``r4_state_q`` (-69 ps)
   * - Port gate remainder units (``u_remain``)
     - 96
     - -63
     - ``hold2_q`` to ``hold_left3_q``
   * - Shaper (``u_cbs``)
     - 2
     - -21
     - ``step_q`` to ``credit_q``
   * - Stream gate change check (``u_change``)
     - 1
     - -0.4
     - ``copy_q`` to ``short_q``

Against the run on commit 7445083 (-172 ps on ideal clocks and -15 ps by
the estimate, 475 endpoints), the ideal-clock figure is 18 ps better and
the estimate 54 ps worse. The remainder units' output registers no longer
fail. Their new stage 3 does, in the hold bound, where the compare of the
two hold offsets and the clamp meet in one mux. The line clocks meet with
at least 215 ps (``xgmii_rx1``), the outputs with 789 ps, and the 143,954
crossing endpoints with at least 691 ps (``gmii_tx`` to ``core``).

After these runs stage 2 also registers which hold offset is lower, so
stage 3 picks between the two clamped hold bounds by a flag. Alone at
2,340 ps the unit then meets by 71 ps on ideal clocks and by 63 ps by the
estimate, and the latest path of the estimate lies outside it. Neither
variant has been synthesized with this change.

Notes
-----

* Where synthesis leaves the trees of wide nets to layout, the timing of
  the netlist shows about 10,000 failing core endpoints (worst -1,703 ps,
  from commit to the 33 rows of the queue-entry RAM) that are only
  unbuffered nets. The estimate counted those trees and called the clock
  met in both cases.
* The run that keeps every module times each module against budgets at
  its ports and shows a miss of 83 ps from ``u_regs.access_req_q`` to the
  register ports of the MACs. That path has no such budget in the flat run,
  so we do not count it.
* Up to the fourth run the queue-entry RAM had 4,184 rows (4,096 entries
  and one empty tail per queue), built of 33 rows of macros. It is now 4,096
  deep, 32 rows, and the egress unit's register-file macros went from 164
  to 128.
* The first two runs had 888 macros, 256 of them in the cell buffer. The
  third run has 755, 32 of them in the cell buffer.
* The other units were being changed while we ran synthesis, so the figures
  hold for the tree of the last run only.
* The flop counts of the arrays over 4,096 bits come from the register names
  of the netlists, grouped by array.

Not run
-------

* Layout, so no timing after clock tree synthesis and routing, and no check
  of the crossing bounds on routed wires. The estimate is known to differ
  from a layout by a few percent either way.
* Hold timing and the fast corner. Synthesis times setup at one corner only.
* Equivalence of the netlist with the RTL and a simulation of the netlist.
* A cell switch that meets the core clock in this tree (see the seventh
  and eighth runs), and OpenROAD's timer on its netlist.
