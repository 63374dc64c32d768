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
       ``tb_mac_gmii`` (late copies at the MAC).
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
       during a gate run, a pending change included).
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
       ``tb_sched_windows``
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
way. CR-3 and CR-4 are fixed. The others belong to changes that are not
built yet, and ``doc/known_issues.rst`` lists them.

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
     - The core-side FIFO and the sideband queue are flushed by the same
       reset handshake, credits are reloaded after it, and the scheduler
       skips the port until its lost copies are counted. The lane FIFOs are
       still flop arrays with no core-side RAM FIFO, so this applies when
       that change is built.
     - not built
   * - CR-2
     - The 10G express latency budget left out the 1G express lanes served
       ahead of a 10G one at the write side, the second burst slot, the
       enqueue of one frame's copies and the tag edit, about 520 ns in all.
     - high
     - The write side serves 10G express lanes first, and the budget lists
       every term.
     - not built (``tb_perf_tsn_1518`` misses the 10G target)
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
       at Tc at the latest and the pending list takes no part in the
       too-long rule.
     - ``tb_sched_change``, ``tb_top_gate_midframe``
   * - CR-5
     - A stream gate judged at commit drops a frame that ended inside its
       window when the commit waited under load, and passes it when idle.
     - medium
     - Judge the gate, and take its internal priority, at the frame's
       ingress SFD time. The stream gates are still judged at commit.
     - not built
