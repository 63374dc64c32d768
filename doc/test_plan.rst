Top-level test plan
###################

The top-level tests drive the cell switch (``mtn_cell_switch``) from its pins
only. Link partners, the host and a transaction-level model of the switch are
written from the interface specification, and no test looks inside the
design. Every test is self-checking, runs on fixed seeds from a random
register state of the switch core, with assertions on, and prints
``PASS <test>`` only when all of its checks ran and passed. A cycle watchdog
fails a test that hangs.

Testbench
=========

The harness (``dv/top/tb_harness.sv``) holds the switch and these models:

* Eight GMII and two 64-bit XGMII link partners. Each receive clock runs on
  its own grid, up to 30 ppm off nominal, while the shared transmit
  references are nominal. A partner sends frames with preamble, SFD, FCS and
  a 12-byte gap (XGMII starts on lane 0 or 4 with a deficit idle count, so
  the average gap stays 12 bytes), and checks every frame it receives for
  preamble, SFD, FCS and control characters.
* An AXI4-Lite host with write, read and the table command sequence of the
  register section, and an AXI4-Stream host that sends and receives frames
  behind their metadata headers, with random ``tvalid`` gaps and random
  ``tready`` backpressure.
* Talkers: cyclic motion streams (VLAN tagged, PCP 7, identified by
  destination address and VID), a camera sending bursts of 1,518-byte frames
  and a grandmaster sending Sync and Follow_Up.

Every frame carries an 8-byte trailer with a marker and a frame id, so a
copy can be matched after its header has been edited. When the last byte of
a frame reaches the switch, the model decides it (classification, trap and
filter rules, FDB with learning and aging, VLAN membership and tags, stream
identification) and the scoreboard records the expected copy for each egress
port. Each frame leaving the switch is matched by id and compared byte for
byte, and order is checked per ingress port, egress port and class. At the
end of a test nothing may be left expected, and the statistics records are
read after a snapshot and compared with the model's counters.

The model keeps the PTP time as a function of the core cycle count, with
rate changes and steps as new segments. The master adds its first increment
at the third core edge after the reset input rises. Each partner notes the
core cycle count at the timestamp point of the MAC section: on receive the
edge that samples the first byte after the SFD, on transmit the edge that
launches it, plus 3.2 ns when that byte is in XGMII lane 4. Timestamps of the
switch (host metadata, host timestamp FIFO) must be within one line-clock
period of the model's time of the same point.

Latency figures are computed by the model from those times. Minimum,
maximum and sum are checked to two GMII periods per sample, because the
switch stamps each end with its own replica, which the specification bounds
to one period. Count and skipped count are exact, except for copies with an
end within 16 core cycles of a step edge, which may fall on either side. The
model keeps those apart and the bounds take them either way.

The per-stream invariant is read from the switch's statistics. For a stream
whose frames each make C copies, without congestion drops, received x C
equals transmitted plus dropped plus C - 1 for each frame dropped whole. The
statistics count a frame dropped whole once and each copy refused with it
once more, so with congestion drops the test checks the bounds that follow
from received, forwarded and transmitted.

Stimulus captures are written by ``dv/tests/cases/gen_cases.py`` (scapy) as
pcapng files, which the testbench reads. Every line egress port is captured
to a pcap file in ``build/dv``, and ``dv/scripts/pcap_check`` decodes the
captures with tshark at the end of each test to check FCS, framing and
lengths (tags are compared byte for byte by the scoreboard). A missing
tshark fails the test, and captures that pass are removed. Frames that a MAC
cuts on purpose (``tx_er`` or an error character) are allowed only inside
the loss window of a reset test, and are left out of the capture.

Tests
=====

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - Test
     - What it checks
     - Review findings
   * - ``tb_top_bfm``
     - The link partners looped back on themselves: framing, FCS, XGMII
       start on lane 4, clock drift and line rate of the senders. No switch
       is present.
     -
   * - ``tb_top_smoke``
     - One frame from port 0 to port 1 after programming VLAN 1 and one
       static FDB entry.
     -
   * - ``tb_top_unicast``
     - Static entries for every port, tagged and untagged frames of every
       size from all ports at once, XGMII starts on both lanes, and from
       each port one frame with a wrong FCS and one with a receive error,
       each counted once as a receive-error drop of its port.
     -
   * - ``tb_top_learning``
     - Flooding of unknown destinations, learning of every source, unicast
       to learned stations, a station move and aging.
     -
   * - ``tb_top_vlan``
     - PVID, priority tags, ingress filtering, egress tagging and untagging
       per port, an unknown VID.
     -
   * - ``tb_top_flood``
     - Broadcast, unknown unicast, multicast with static masks and unknown
       multicast from every port, with learning off.
     -
   * - ``tb_top_trap``
     - gPTP and LLDP from every port go to the host only, with ingress port,
       reason and an ingress timestamp within one line period. Other
       link-local frames are dropped and counted as filter drops.
     -
   * - ``tb_top_host``
     - Host frames with a port mask leave exactly those ports unchanged,
       host frames without one are forwarded, and line frames reach the host
       station once it is learned. Random ``tvalid`` and ``tready``.
     -
   * - ``tb_top_tsfifo``
     - The host sends Sync and Pdelay_Resp with tags to every line port. The
       FIFO returns each tag once with its port and a time within one line
       period of the wire time, and nothing returns to the host.
     - DR-2
   * - ``tb_top_ptp_step``
     - Four offset steps while four streams run, some frames held behind a
       backlog across a step. Latency count and skipped count equal the
       model's, and timestamps after each step are within one line period.
     - DR-7
   * - ``tb_top_streams``
     - 1,024 destination-keyed streams with random keys are all accepted,
       the CAM count register equals the inserts placed in the CAM, and
       per-stream counters match the model under traffic.
     - DR-12
   * - ``tb_top_reset_core``
     - Core reset in mid-traffic on all ports. No duplicate or malformed
       frame leaves, every frame that started while the core was not ready
       is counted by its MAC, the first access after reset (presented in the
       first cycle) reads the reset value, and traffic after reprogramming
       is delivered in full.
     - DR-5
   * - ``tb_top_reset_port``
     - Rx and tx reset of a 1G port and of a 10G port in mid-traffic. Per
       stream, frames received equal frames sent plus frames dropped, the
       sent count equals what the partners saw, and the ports carry traffic
       again.
     - DR-6
   * - ``tb_top_exhaust``
     - A 10G broadcast flood into nine ports and three 1G ports sending
       full-size frames to one 1G port, while two PCP 7 motion streams run.
       No motion frame is lost, best-effort frames are lost only with a
       counted drop, and none is duplicated.
     - DR-8
   * - ``tb_top_express``
     - Bursts of broadcast floods from every other port ahead of express
       frames to a 10G and a 1G port. Latency from last ingress byte to
       egress SFD is measured and must meet 0.5 us and 2 us.
     - DR-9
   * - ``tb_top_cell``
     - Robot and drive talkers in their windows, the camera, the
       grandmaster and mixed traffic at once. Every motion frame arrives
       within its period, and per-stream counters match the model.
     -
   * - ``tb_perf_linerate_64``, ``tb_perf_linerate_1518``,
       ``tb_perf_linerate_mixed``
     - Zero loss with all ports at line rate and no egress oversubscribed
       (port p sends to port p xor 1), over 2,000 frames per 1G port and
       20,000 per 10G port. ``+divide=N`` shortens a run for debugging only.
     -
   * - ``tb_perf_latency``
     - Express latency to a 10G and a 1G port with best-effort frames of
       every size in class 0 on the same ports, until the MAC merge exists.
     -

The ``tb_perf_*`` runs are long and have their own make target.

Cases planned with later units
==============================

These review cases need frame replication, gates, the MAC merge or the
meters, which are not part of the block yet. Each becomes a directed test
when its unit is built.

.. list-table::
   :header-rows: 1
   :widths: 12 58 30

   * - Finding
     - Case
     - Testbench
   * - DR-1
     - Link partners loop each split copy of a generated stream back around
       the ring. Every sequence number is delivered once, returning copies
       count as FRER discards, and the talker's FDB entry does not move.
     - top level
   * - DR-3
     - Express frames offered just before a gate close behind a preemptable
       frame too short to fragment, with preemption on and off. No express
       frame ends after its close.
     - scheduler, top level
   * - DR-4
     - A mid-run configuration change that closes a class open before it,
       with long frames offered just before the change time.
     - scheduler, 1,000-cycle top-level run
   * - DR-10
     - All express lanes loaded and frames offered near gate closes. No frame
       ends on the wire after its gate closes.
     - top level
   * - DR-11
     - Both copies of one sequence number committing back to back through
       meter and recovery, and synthesis of the loops at 360 MHz.
     - FRER unit, synthesis
   * - SR-1
     - A 1G port with preemption. Class 0 frame P is selected with its gate
       closing 5 us later, then a 1,518-byte express frame overtakes it at
       the MAC. P must not start after its gate closes, and returns to the
       core for a later window. The same with a MAC hold and with a received
       pause frame.
     - scheduler, top level
   * - SR-2
     - Offset steps of -1 s and of +1.7e9 s while gate lists, stream gates
       and a pending configuration change run. Every gate takes the position
       its base and cycle time give at the new time, at the step.
     - scheduler, top level
   * - SR-4
     - A drive bridge listener receives stream S from both ring directions
       with individual recovery on. Each number is delivered once, the second
       copy counts as an FRER discard, and latent error detection reports no
       lost path.
     - FRER unit, drive bridge top level

Measured figures
================

The figures below come from the runs named, on seed 1 unless noted.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Run
   * - Loss at line rate, 64-byte frames
     - 0
     - 0 of 56,000 (1.35 ms simulated)
     - ``tb_perf_linerate_64``
   * - Loss at line rate, 1,518-byte frames
     - 0
     - 0 of 56,000 (24.6 ms simulated)
     - ``tb_perf_linerate_1518``
   * - Loss at line rate, mixed sizes
     - 0
     - 0 of 56,000 (13.1 ms simulated)
     - ``tb_perf_linerate_mixed``
   * - Express latency behind 64-byte flood bursts, 10G and 1G
     - 0.5 us, 2 us
     - 223 ns, 1,286 ns
     - ``tb_top_express``
   * - Express latency behind best-effort frames up to 1,514 bytes, 10G and
       1G
     - 0.5 us, 2 us
     - 1,297 ns, 11,446 ns (missed, no MAC merge yet)
     - ``tb_perf_latency``
   * - Ingress timestamp error, GMII and XGMII
     - one line period
     - 5.3 ns, 5.3 ns (seeds 1 and 2)
     - ``tb_top_trap``
   * - Egress timestamp error (host timestamp FIFO), GMII and XGMII
     - one line period
     - 5.1 ns, 4.4 ns
     - ``tb_top_tsfifo``
   * - Destination-keyed streams accepted, held in the CAM
     - 1,024
     - 1,024, 6
     - ``tb_top_streams``

Cover points
============

The model counts these points as frames pass, and every test prints its
counts at the end (``cover <point>: <count>``).

* Stored size 60, 61 to 1,513, and 1,514 or more, tagged and untagged.
* Each decision rule: host port mask, gPTP, LLDP, link-local trap, filter,
  broadcast, FDB hit, unknown unicast and unknown multicast.
* Each egress tag edit: keep untagged, keep tag, strip, insert, and VID
  rewrite of a priority tag.
* Learning of a new station and a station move.
* Drop reasons decided by the model (receive error, no destination, filter).
* A latency sample skipped across a step, and one next to a step.
* XGMII start on lane 4 at ingress, and host ``tready`` low inside a frame.

Some points are reported by their test instead: the CAM count after the
stream table load (``tb_top_streams``), the port-reset and congestion drops
per stream (``tb_top_reset_port``, ``tb_top_exhaust``), the not-ready drops
per port (``tb_top_reset_core``), and the measured latencies and worst
timestamp errors.
