Design review
#############

The plan of the switch was reviewed before design work began, by reviewers
who had taken no part in it and had only the requirements and the plan. They
worked concrete cases through it, recomputed its budgets, and reported only
faults that they could show with a failing case. A second review of the plan
added five cases later. Every finding below changed the plan or the
specification, and each names the test or run that covers it.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A generated stream split east and west comes back around the ring,
       is numbered and split again, and circulates for ever. The talker's
       FDB entry also moves to the ring port.
     - high
     - Sequence generation and splitting apply only to frames from the
       stream's talker ports. A generated stream's frame arriving on any
       other port is an FRER discard and is not learned.
     - ``tb_bridge_ring`` (three drive bridges, copies returning around
       the ring are dropped and counted, talkers' FDB entries stay), ``tb_frer``.
   * - DR-2
     - The host sends a Sync with a port mask and a timestamp request, but
       the tx record has no tag and the trap sends the Sync back to the host.
     - high
     - The request tag travels with the copy to its tx record, and tagged
       records feed the host timestamp FIFO. Port-mask frames bypass lookup
       and trap.
     - ``tb_top_tsfifo``
   * - DR-3
     - An express frame is admitted just before its gate closes behind a
       123-byte preemptable frame that is too short to fragment, and ends
       after the close.
     - medium
     - The express projection adds the preemptable tail that cannot be
       fragmented, or all selected preemptable bytes when preemption is off.
     - ``tb_sched_dr3``, ``tb_egress_gates``, ``tb_mac_merge_gmii`` and
       ``tb_mac_merge_xgmii`` (the MAC side).
   * - DR-4
     - A configuration change at Tc closes class 0, but a long class 0 frame
       admitted just before Tc holds the wire far past it.
     - medium
     - While a change is pending, a class closed by the new list's first
       entry closes at Tc at the latest.
     - ``tb_sched_dr4``, ``tb_sched_run`` and ``tb_top_gates`` (1,000 gate
       cycles with a mid-run change).
   * - DR-5
     - A core reset leaves the line side of a crossing FIFO with its old
       pointer, so the core re-reads committed words and joins headless
       words to the next frame.
     - high
     - A reset on either side flushes both sides of the FIFO through a
       handshake. MACs drop and count frames until the core is ready and
       resume at a frame boundary.
     - ``tb_async_fifo``, ``tb_mac_gmii`` and ``tb_top_reset_core``
   * - DR-6
     - A tx reset loses a copy on the wire and one in the FIFO with no record
       and no drop, and the lane's credits never return.
     - medium
     - Each tx lane keeps its read but untransmitted copies until their
       records return. A tx reset counts each as a port-reset drop and the
       flush restores the FIFO space. Frames lost to an rx reset are counted.
     - ``tb_egress_resets`` and ``tb_top_reset_port``
   * - DR-7
     - A 1 ms offset step reaches the replicas only with their next
       snapshot, so a Sync 20 ns later is stamped 1 ms early, and a 2-bit
       epoch repeats after four steps.
     - medium
     - A step is applied at a master time a fixed lead after the write and
       reaches every replica before that time. The step epoch is 16 bits.
     - ``tb_time_replica`` and ``tb_top_ptp_step``
   * - DR-8
     - A 10G broadcast flood of 64-byte frames uses all queue entries with
       11% of the cells, and a class 7 motion frame finds no entry.
     - high
     - Queue entries are charged like cells, with a reserve per port for
       scheduled classes and a shared pool.
     - ``tb_store_entries`` and ``tb_top_exhaust``
   * - DR-9
     - Eleven flood frames end just ahead of a 10G express frame, and two
       queue writes per copy put 209 cycles in front of it.
     - high
     - Express lanes commit first, an enqueue is one write to a pre-linked
       tail entry, and refused copies cost no cycle.
     - ``tb_store_traffic`` and ``tb_top_express``
   * - DR-10
     - A 10G express frame admitted to end exactly at its gate close waits
       for read slots and the clock crossing, and leaves after the close.
     - high
     - Admission uses the specification's worst-case path from selection to
       the wire for the frame's lane.
     - ``tb_sched_dr10``, ``tb_top_gates``.
   * - DR-11
     - A color-aware two-rate meter updated in one cycle for back-to-back
       frames of one stream needs about 3.2 ns against the 2.78 ns period.
     - medium
     - Commit takes a frame every two cycles, so each per-stream update has
       two cycles with forwarding.
     - ``tb_psfp`` and ``tb_frer`` (back-to-back frames of one meter and one
       stream every second cycle), ``tb_store_frer``. Synthesis of the
       loops: see the timing note, which lists what still fails.
   * - DR-12
     - 1,024 destination-keyed streams in 256 sets of 4 ways overflow the
       32-entry CAM by about 200.
     - medium
     - Larger stream tables. The second review sized them again (case
       SR-3).
     - ``tb_fwd_stream_load`` and ``tb_top_streams``

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - A preemptable frame is selected while its gate is open, then a later
       1,518-byte express frame overtakes it at the MAC, so it starts about
       9 us after its gate closed. A MAC hold or a received pause frame
       delays it the same way.
     - high
     - Each copy carries its latest start time, and MAC tx checks it just
       before the start. A late copy returns to the core in order for a
       later window, so its cells stay referenced until its SFD.
     - ``tb_sched_sr1`` (late copies return in order), ``tb_egress_gates``,
       ``tb_mac_gmii`` (late copies at the MAC), ``tb_sched`` (saturated
       latest start, returned copies per class, too-long drop of a returned
       copy), ``tb_top_gate_long_window``.
   * - SR-2
     - An offset step of -1 s leaves a gate list waiting a second for its
       next change, and a first synchronization to 1.7e9 s leaves it hours
       behind.
     - high
     - During the step's lead time, each gate list (stream gates and
       pending changes included) computes its position at the new time
       from its base and cycle time, and switches to it at the step.
       Admission treats the step as a possible close.
     - ``tb_gate_engine`` and ``tb_sched`` (steps of -1 s and +1.7e9 s
       during a gate run, a pending change included, and a step forward to
       just before a close more than 2^24 ns away and back),
       ``tb_top_gate_long_window``.
   * - SR-3
     - 1,024 streams of one key type in 512 sets of 4 ways overflow by
       about 38 entries on average, so most random stream sets do not fit
       the 32-entry CAM.
     - medium
     - Each cell-switch stream table has 1,024 sets of 4 ways, which leaves
       an expected overflow of about 4 entries.
     - ``tb_fwd_stream_load`` and ``tb_top_streams``
   * - SR-4
     - Both ring copies of a stream share one handle and one recovery
       record, so individual recovery discards the second copy as a repeat
       and latent error detection reports a healthy path as lost.
     - medium
     - Individual recovery is kept per handle and ingress port, and
       sequence recovery per compound stream, which several handles can
       share. The two RAMs are sized separately.
     - ``tb_frer`` (two handles sharing one compound stream),
       ``tb_bridge_ring`` (no latent error on a healthy ring, one with a path
       down).
   * - SR-5
     - A 10G preemptable frame in progress runs its transmit FIFO dry while
       express lanes on nine other ports take every read slot.
     - high
     - Lanes with a frame on the wire and a FIFO under its low mark are
       served first, and each lane starts a copy only above a start
       threshold that covers the worst read wait.
     - ``tb_egress_underrun``

Third review
============

The changes of a later round were reviewed the same way, from the
requirements and the changed specification only: copies counted per frame
in the drop counters, copies counted as sent after a tx reset from the
port's count of records written, R-tag edits on host copies, the head copies
of the egress queues held in flops, and the scheduler's too-long rule. The
review ended as the round closed, and TR-2 to TR-5 were fixed in the
round after it.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TR-1
     - A copy whose record a tx reset flushed is reported as sent by the
       walk, but the specification ended a copy's flight only at a record or
       a drop, so the copy would stay in flight and its queue's returned copy
       would never become eligible again.
     - high
     - The walk already ends the flight in the design. The specification
       now says that a copy reported by the walk, as sent or as a drop,
       ends its flight as a record would.
     - not covered. ``tb_tx_written_gmii`` and ``tb_tx_written_xgmii``
       check each copy's outcome in the tracker, but no test sends on the
       same queue after a lost record.
   * - TR-2
     - A 1,514-byte express copy needs its class open for 13.1 us, and the
       class is open for 20 entries of 1 us. ``remain`` never exceeds the
       eight entries of the lookahead, so the copy is never admitted, and
       the window lasts long enough, so the too-long rule never drops it.
     - high
     - Each list gets a run table, built by a backward walk before the
       list becomes oper, which gives the time to every class's next close
       for any list. The too-long rule compares each head copy with the
       longest usable window of its class, and the ``ADMIT`` window count
       is gone.
     - ``tb_gate_engine`` (exact time left past eight entries),
       ``tb_sched_windows``, ``tb_top_gates`` (a window of 17 entries)
   * - TR-3
     - A preemptable copy selected 60 ns before a hold reaches MAC tx under
       the hold, comes back late after the release, and is selected again in
       the next gate cycle, without end.
     - medium
     - A preemptable copy on a port with preemption active is admitted
       only if its first fragment ends before the next hold less the hold
       advance, and its class's usable window is the run clear of holds, so
       a class open only under a hold has its head copy dropped.
     - ``tb_gate_engine`` (time to the hold, hold-free windows),
       ``tb_sched_windows``, ``tb_sched`` (``hold_remain`` in every cycle,
       with a change pending and prepared)
   * - TR-4
     - Ten ports reset their tx side together with ingress at line rate.
       The walks send 160 egress events, one per cycle, and the eight-entry
       statistics FIFO reaches 19.
     - medium
     - The statistics unit has a ready on its egress input, low while fewer
       than three entries are free. Tx records, the walk after a tx reset
       and the read engine's own drops wait for it. Ingress events never
       wait.
     - ``tb_stats`` (ready held low in long bursts),
       ``tb_egress_resets_multi`` (all ten ports reset together),
       ``tb_top_reset_alltx``
   * - TR-5
     - A late copy's record is lost in a tx reset, and the copy is counted
       as sent although it never left.
     - medium
     - Each port lane keeps the sent bit of its last eight records, and
       the walk reports a lost record as sent only when that bit is set. A
       lost late or discarded record is a port-reset drop.
     - ``tb_tx_written_gmii``, ``tb_tx_written_xgmii``,
       ``tb_egress_resets_multi``, ``tb_top_reset_alltx``
   * - TR-6
     - A second tx reset of a port 50 cycles after the first, while the
       first walk waits, sets the lost count to zero, so copies that left
       count as port-reset drops.
     - low
     - A pulse that comes while an earlier walk still waits adds its lost
       records to those that walk has not reported.
     - ``tb_tx_written_gmii``, ``tb_tx_written_xgmii`` (a second reset 10
       to 60 cycles after the first pulse, with the walk held back)
   * - TR-7
     - A frame tagged 0x88A8 then 0x8100 gets its R-tag at byte 16 on the
       host port, while the MAC specification said "after the VLAN tags that
       leave the port", which reads as byte 20.
     - low
     - The MAC also inserts at byte 16, after the tag at byte 12 only. The
       MAC specification now says so, and that the second tag is payload.
     - ``tb_host_rtag`` (double-tagged frames); no line-port test sends a
       double-tagged R-tag stream

Review of the closure changes
=============================

The changes planned for timing closure (lane FIFO depth in core-domain RAM,
write and read slots ranked by speed, express copies first at enqueue, run
tables for admission, one shared stream gate engine, backpressure on the
statistics input, oversize frames) were read by one reviewer in the same
way. CR-1 to CR-5 are fixed.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR-1
     - A tx reset of a 10G port in mid-copy flushes the crossing but not a
       core-side RAM FIFO behind it, so the MAC joins the rest of one copy
       to the next copy's sideband and sends it with a good FCS.
     - high
     - Fixed: the rx lanes cross through shallow data and sideband FIFOs
       into one core-side RAM per port, which the rx and core reset
       handshakes empty, rx back to the last frame boundary. The tx lanes
       keep their depth in a core-side RAM FIFO behind a shallow crossing
       and a sideband FIFO, which are emptied while any crossing FIFO of the
       port's tx lanes is out of service. Credits reload only after the
       flush, and the egress side skips the port until its walk ends.
     - ``tb_mac_gmii`` and ``tb_mac_xgmii`` (rx, tx and core resets with the
       lane paths full, an access in the first cycle of service),
       ``tb_top_reset_lanes``, ``tb_top_reset_port``, ``tb_top_reset_core``,
       ``tb_top_reset_alltx``
   * - CR-2
     - The 10G express latency budget left out the 1G express lanes served
       ahead of a 10G one at the write side, the second burst slot, the
       enqueue of one frame's copies and the tag edit, about 520 ns in all.
     - high
     - The write side serves 10G express lanes first, and the budget lists
       every term. The read slots serve urgent lanes and express starts of
       one speed in one round robin, 10G first, and commit enqueues express
       copies first. The egress specification's budget comes to 480 ns at
       10G, and to 2,446 ns at 1G, which misses 2 us on paper (listed).
     - ``tb_perf_cyclic`` (an express stream into every egress port at once
       against preemptable load at line rate), ``tb_perf_tsn_1518`` and
       ``tb_perf_tsn_mixed`` with the stage monitor (breakdown in
       ``doc/test_plan.rst``)
   * - CR-3
     - A 292-byte copy of a class open 2,500 ns per cycle at 1 Gb/s is
       shorter than the window but never fits with the path bound, so it is
       neither sent nor dropped. A preemptable class open only between holds
       behaves the same.
     - high
     - The usable window is the open run less the lane's path bound, and
       for a preemptable class with preemption active the run up to the
       next hold less the hold advance, against its first fragment.
     - ``tb_sched_windows``, ``tb_gate_engine``
   * - CR-4
     - A change whose base time is in the past takes effect before the walk
       of the new list has finished, so admission reads stale values and
       admits a frame into the new list's closed window.
     - medium
     - Each run table has a valid flag. Until it is set every class closes
       at Tc at the latest, and no copy is dropped for its window until the
       new table is valid. It is then judged against both lists.
     - ``tb_sched_change``, ``tb_top_gate_midframe``, ``tb_sched`` (no drop
       during the walk of a 256-entry list)
   * - CR-5
     - A stream gate judged at commit drops a frame that ended inside its
       window when the commit waited under load, and passes it when idle.
     - medium
     - Judge the gate, and take its internal priority, at the frame's
       ingress SFD time, with each gate's last change time and previous
       state kept. The judgement is exact when every entry lasts at least
       20 us (see RR-5 and RR-6).
     - ``tb_psfp`` (frames with their SFD next to a stream gate change, sent
       soon after their end and after the longest commit wait),
       ``tb_top_psfp_change``, ``tb_top_psfp_window`` (outcome and internal
       priority of each edge frame seen in the egress queues, idle and under
       load)

Findings of the admission and latency round
===========================================

These faults were found while the scheduler, tracker and read-slot changes
were specified, built and tested, by reading the specification and by the
scheduler testbench's new checks. Each is fixed.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AR-1
     - A preemptable copy selected while its class closes more than
       2^24 - 1 ns later carries no latest start. A step then brings the
       close near, and express load keeps the copy back until 7 to 77 us
       after its class closed. A latest start 2^21 ns or more ahead was also
       formed in 22 bits and came out early.
     - high
     - Every copy of a gated port carries a latest start, the saturated
       bound past the range of ``remain``, formed in 26 bits. A step changes
       the epoch, so MAC tx returns every copy it has not started.
     - ``tb_sched`` (saturated latest start), ``tb_top_gate_long_window``
   * - AR-2
     - A copy selected before a configuration change request still waits
       in its lane at Tc, behind more than about 510 bytes of express
       copies at 1 Gb/s, and starts with its class closed by the new list.
     - high
     - Each accepted change advances a gate change generation of the port.
       Every copy carries the generation of its selection, and MAC tx
       returns a copy of another generation late, to be admitted again.
     - ``tb_sched_closing``, ``tb_gate_engine`` (generation count),
       ``tb_mac_gmii`` and ``tb_mac_xgmii`` (copies of an older generation)
   * - AR-3
     - A late copy at the front of a lane's one returned FIFO waits for its
       window, and the returned copies of other classes behind it can
       neither go nor be dropped as too long.
     - medium
     - Returned copies are kept as one list per class in a store per lane,
       and the front copy of each class is eligible on its own.
     - ``tb_sched`` (returned copies per class, too-long drop of a returned
       copy), ``tb_sched_sr1``
   * - AR-4
     - ``TX_OVERRUN`` misses a preempted frame that the express frames
       between its fragments stretch past its close.
     - low
     - The tx record carries the end time of the last fragment, and the
       overrun count compares it with the close.
     - ``tb_sched`` (``TX_OVERRUN`` of a preempted copy)
   * - AR-5
     - While a change is prepared, ``hold_remain`` is bounded from the
       time one cycle before its output cycle, so it reads 2 ns high, and
       the preparation bound stays 5 cycles past the acceptance, 43 us below
       the Tc bound.
     - low
     - The hold bound is taken against its own output cycle and ends in the
       cycle in which Tc reaches the output. The gates specification gives
       the cycles.
     - ``tb_sched`` (``hold_remain`` while a change is prepared)

Review of the admission and latency round
=========================================

The specification as changed by that round (read slots and write slots by
speed, commit, path bounds and the latency budget, the gate change
generation, saturated latest starts, ``hold_remain``, the too-long rules,
the per-class returned copies, ``TX_OVERRUN`` and the shared stream gate
engine) was read by one reviewer with the requirements and the plan only.
RR-1 is fixed in part, RR-5, RR-10 and RR-13 are open and listed in
``doc/known_issues.rst``, and the others are fixed.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - Id
     - Failing case
     - Severity
     - Fix, or the fix proposed
     - Covered by
   * - RR-1
     - The 1 Gb/s express budget sums to 2,446 ns against 2 us: a write
       slot behind the other 1G express lanes, a read start behind 64 slots
       (D_e 800 ns) and a 123-byte preemptable tail. A two-cell frame on
       aligned 1G ports waits a second write round as well.
     - high
     - Partly fixed: 10G express starts rank above urgent 10G lanes, and the
       write-slot term counts two-cell frames (5 and 34 slots). The 1G
       budget still misses (2,869 ns).
     - ``tb_egress_underrun``, ``tb_perf_latency``, ``tb_perf_tsn_1518``
       (full size)
   * - RR-2
     - D_e at 1G assumes one express copy per lane. A 10G port left on the
       reset lane map sends best-effort 64-byte frames as express, and its
       starts hold a 1G express start for about 75 slots (918 ns against
       800 ns), so best-effort load delays a scheduled frame.
     - medium
     - Fixed: an express lane takes the start rank only while its pending
       FIFO is empty. LR-1 shows a fault of this fix.
     - ``tb_egress_express``
   * - RR-3
     - A copy selected in the cycle after an acceptance carries the new
       generation, but the tx domain still holds the old one for up to 200
       ns, so MAC tx returns it late, which the specification says does not
       happen. The scheduler testbench then saw the next copy of the same
       queue, checked once the new generation had crossed, sent ahead of it.
     - high
     - Fixed: MAC tx finds a copy late only when its generation is behind
       the tx domain's, modulo 2^15.
     - ``tb_sched`` (order across an acceptance, and the order check of the
       random part), ``tb_mac_gmii`` and ``tb_mac_xgmii`` (a copy behind is
       late)
   * - RR-4
     - Setting ``GATE_CONTROL.ENABLE`` or writing ``ADMIN_GATE_STATES``
       while no list runs closes a class without a new generation, so a
       copy already selected (without a latest start, or with the saturated
       bound) starts with its class closed.
     - medium
     - Fixed: an admin close waits for a generation advance and closes the
       class 1,000 ns after the new generation shows.
     - ``tb_gate_engine`` (admin closes), ``tb_sched`` (admin close of a
       held copy), ``tb_top_gate_admin``
   * - RR-5
     - A preemptable ingress frame held by express frames or a hold of the
       sender reaches policing over 20 us after its SFD, so it is judged by
       the state before the last change, not at its SFD.
     - medium
     - Judge the gate at header lookup, or bound reassembly with a timeout.
     - none
   * - RR-6
     - A change cuts an old entry to under 20 us at Tc, or a step places a
       gate just before an entry end, so a frame sees two changes and is
       judged by the wrong state.
     - medium
     - Fixed: an old entry of 20 us or more that Tc would cut below 20 us is
       skipped when it starts after the acceptance, and each gate keeps its
       state at the last step edge for frames of the old epoch.
     - ``tb_psfp`` (a change 10 us into a 30 us entry, a step to 300 ns
       before an entry end, old-epoch frames after every step)
   * - RR-7
     - Twelve or more stream gates with 32 ns entries need more than one
       refill a cycle, so placements, acceptances and table commands of the
       shared engine never run.
     - medium
     - Fixed: entries and cycles under 128 ns are refused, and one engine
       cycle in eight goes to placements, acceptances and table reads when
       one asks.
     - ``tb_psfp`` (lists under 128 ns refused, every gate at 128 ns entries
       with oper reads, an acceptance and steps forward and back)
   * - RR-8
     - Eight multicast 1G express frames of nine copies each end in
       consecutive write slots ahead of a 10G express frame, which then
       waits about 53 cycles at enqueue instead of the 24 budgeted.
     - medium
     - Fixed: 10G express frames have their own staging FIFO and enqueue
       register ahead of 1G express frames (14 cycles). The 1G wait of 94
       cycles is budgeted.
     - ``tb_store_rate64``, ``tb_store_rate65``, ``tb_store_rate1518``,
       ``tb_store_frer``, ``tb_top_express``
   * - RR-9
     - The selection round robin across ports can add up to nine cycles to
       a 10G express selection, about 25 ns beyond the budget.
     - low
     - Fixed: selection serves 10G express lanes first (1 cycle). The 1G
       term is 11 cycles.
     - ``tb_sched``, ``tb_perf_latency``
   * - RR-10
     - ``TX_OVERRUN`` at 10G adds a fixed 13 ns to ``frag_end`` where the
       last FCS byte ends 7 to 16 ns after it, so a copy 2 ns past its
       close is missed and one 5 ns before it is counted.
     - low
     - Have the MAC report the exact end.
     - none
   * - RR-11
     - The read-wait table gives 6 slots at 10G and 64 at 1G, but an urgent
       preemptable lane can wait 7 and 66.
     - low
     - Fixed: urgent lanes have rows of their own (9 slots at 10G, 66 at
       1G).
     - ``tb_egress_underrun``
   * - RR-12
     - A copy with the saturated latest start held by PAUSE refreshes for
       about 3 s passes the check of seconds modulo 4 and starts whatever
       its gate state.
     - low
     - Fixed: a port with a copy in flight past its latest start across a
       second boundary gets a generation advance, so MAC tx finds the copy
       late at any age.
     - ``tb_sched`` (copy held past its latest start across seconds)
   * - RR-13
     - A larger ``HOLD_ADVANCE`` written while a list runs leaves the
       too-long rule on stale hold-free windows, so a head copy is neither
       sent nor dropped until the next change.
     - low
     - Clear ``windows_known`` on the write until the table is rebuilt.
     - none
   * - RR-14
     - A head copy flagged too long while the statistics input is not ready
       meets a change request, and the specification both drops it and
       keeps it.
     - low
     - Fixed: a too-long copy is dropped once it is taken into the drop
       path, and judged again every cycle until then, so a change request
       keeps it.
     - ``tb_sched_held_drop``

Review of the lane crossing round
=================================

The specification as changed by the round that moved the lane depth into
core-side RAM (the rx lane crossing and the tx lane path), ranked the
express copies by speed at the read slots, commit and selection, and
reworked the stream gate engine, was read by one reviewer with the
requirements and the plan only, before all of it had landed.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - Id
     - Failing case
     - Severity
     - Fix, or the fix proposed
     - Covered by
   * - LR-1
     - Two express motion copies reach one 10G port together under
       preemptable line-rate load. The second is selected while the first
       is still pending, so it may start only in the preemptable group and
       waits up to 293 slots, while admission projected it with D_e. It
       reaches the MAC after its latest start, so best-effort load delays a
       scheduled frame.
     - high
     - Fixed: copies of the classes set in the store's ``SCHED`` register
       take the start rank whatever the pending FIFO holds, and other
       express copies only while it is empty, so RR-2 stays fixed. The
       longer urgent 10G wait that this allows (21 slots) is not yet covered
       by the 10G low-water mark.
     - ``tb_egress_express`` (class 7 and class 6 copies to one 10G port in
       one cycle under preemptable load)
   * - LR-2
     - A 10G preemptable copy with both strips, its burst read, then the
       starts and bursts of both 10G express lanes and three urgent lanes:
       its third cell is requested at 100 ns against 100.8 ns of wire time,
       and with a crossing of 3 read clocks it underruns.
     - medium
     - Open: a three-cell burst or a higher rank costs a slot of the 10G
       D_e, which has 1.2 ns of margin, and a three-cell start at the MAC is
       not built.
     - none
   * - LR-3
     - An rx reset with the core stalled: a frame whose words are still in
       the data FIFO, and a complete frame behind it, are removed with the
       flush and counted nowhere, although the MAC counted them received.
     - medium
     - Fixed: each rx lane counts the frames ended toward it in the rx
       domain, cleared only by a core reset. A frame counted as received is
       counted there in the same cycle, even while the MAC still holds its
       last word. At the flush the core side gives the ended frames never
       moved into the RAM on ``rx_lost_o``, and the store counts them as
       port-reset drops.
     - ``tb_mac_gmii``, ``tb_mac_xgmii`` (rx reset with seven ended frames
       behind a held core, and the reset sweeps), ``tb_top_mac_counts_reset``
       (rx resets 2 to 30 line periods after a frame's last byte).
   * - LR-4
     - The data and sideband FIFOs of an rx lane flush by separate
       handshakes. A sideband entry moved into the RAM after the cut, or
       read ahead of a word that the reset then removes, pairs every later
       sideband entry with the wrong word.
     - medium
     - Fixed: (a) cannot happen, because a sideband entry moves only with
       its word at the data FIFO head. For (b), no RAM read is granted in a
       lane's flush cycle, and a side entry already read for a cut frame is
       dropped on the flush pulse. Assertions pair each side entry with its
       word.
     - ``tb_mac_gmii``, ``tb_mac_xgmii`` (rx reset swept over a frame's
       start and end, and the core's release swept around the flush). The
       two FIFOs cannot flush a cycle apart in simulation.
   * - LR-5
     - With the new rx crossing a 1G lane holds 45 words (5,760 ns), so a
       2,048-byte 1G frame can reach policing more than 20 us after its SFD
       and see two stream gate changes.
     - medium
     - Fixed in the specification and the policing constants: an allowance
       of 6.5 us, and a shortest stream gate interval and skip rule of 23
       us, with Tc at least 24 us after the request. The interval stays a
       rule for software.
     - ``tb_psfp`` (a change 21.5 us into a 25 us entry, commit waits up to
       6.5 us)
   * - LR-6
     - The 1G enqueue term allows one frame of each other express lane, but
       10G express frames of ten copies every 24 cycles take the enqueue
       register ahead of 1G ones, so a 1G express frame can wait about 414
       cycles.
     - medium
     - Fixed in the specification: the term is bounded by the 10G copy rate,
       417 cycles, and the 1G sum is 3,766 ns.
     - none (no test asserts the figure)
   * - LR-7
     - The merged 10G budget reserved T_f, took the old rx crossing term and
       counted 0 to 3.2 ns from preamble to SFD, where 7 bytes take 5.6 ns.
     - medium
     - Fixed in the specification: T_f is 0 for a start in the express
       group, the rx term is 7 line and 7 core cycles and the SFD term 5.6
       ns. The sum is 498.8 ns, which leaves no margin.
     - express latency runs (``tb_perf_*``)
   * - LR-8
     - The MAC notes were edited to say that XGMII transmit always starts on
       lane 0, against the deficit idle count and lane 4 starts that the
       transmit section and the RTL use.
     - medium
     - Fixed: the lane 4 transmit stamp rule was restored.
     - ``tb_mac_xgmii``, ``tb_perf_linerate_64``
   * - LR-9
     - A frame of the old step epoch with its SFD in a closed entry before
       the last change ahead of the step is judged by the state kept at the
       step edge, and passes.
     - medium
     - Fixed: at the step edge each gate also keeps its last change before
       the step and the state before it, and an old-epoch frame with its SFD
       before that change is judged by that state.
     - ``tb_psfp`` (old-epoch frames from the entry before the step's,
       closed to open and open to closed), ``tb_top_psfp_change``
   * - LR-10
     - The test table accepts a start 200 ns before the PAUSE time, where
       the rule allows none.
     - low
     - Fixed in the testbench: both PAUSE cases check that no copy starts
       before the wire time of the PAUSE frame's last FCS byte plus the
       PAUSE time.
     - ``tb_mac_gmii``, ``tb_mac_xgmii`` (PAUSE received, PAUSE with the
       next copy in the tag editor)
   * - LR-11
     - After a step every stream gate needs a refill, so a gate whose
       placed entry ends 10 ns after the step changes up to 44 cycles late.
     - low
     - Open: a refill operation per gate at the step overruns the step lead
       with 128 ns entries on every gate, so the next entry has to come out
       of the placement itself.
     - ``tb_psfp_step_ends``, ``tb_psfp_bridge_step_ends`` (a step to 10 to
       120 ns before an entry end on every gate), failing and listed
   * - LR-12
     - A tx word that arrives while the last queued word of its lane is in
       the RAM read register could bypass into the crossing ahead of it.
     - low
     - No fault: the lane counts a word read from the RAM until it is in the
       crossing. The rule is now stated, and an assertion checks each lane's
       word order at the crossing.
     - ``tb_mac_gmii``, ``tb_mac_xgmii`` (a word in the cycle after the last
       RAM read), the ``WordOutOfOrder`` assertion
   * - LR-13
     - The preemptable rx crossing wait is given as one cycle for the write
       and one for the read, but after a stall the express lane writes its
       backlog first, about 12 cycles.
     - low
     - Fixed in the specification: the bound is the express lane's backlog,
       about 12 write cycles at 10G and up to 32 reads.
     - none (text)
   * - LR-14
     - An admin close lands 1,000 ns after its generation shows, but a copy
       of the class that MAC tx started just before the new generation
       arrived can still be on the wire long after the close.
     - low
     - Open: close after the longest frame of the port as well, or hold the
       class's starts at MAC tx from the write.
     - none
