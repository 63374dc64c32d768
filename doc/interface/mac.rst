Port MAC
========

Every line port has one ``mtn_port``. It holds the receive MAC in the PHY's
receive clock domain, the transmit MAC in the shared transmit clock domain, a
time replica for each of the two, and the port registers and counters in the
core domain. The parameter ``XGMII`` selects a 1 Gb/s GMII port (8 bits at
125 MHz) or a 10 Gb/s XGMII port (64 bits at 156.25 MHz). Both widths share
the packing, PAUSE, tag edit and counter logic and differ only in the
decoder and framer at the pins.

Frames cross into the core through the two rx lane FIFOs and come back
through the two tx lane FIFOs, all of them crossing FIFOs with the flush
handshake described in the clocking notes. Frames are stored without FCS. The
MAC checks the FCS on receive and computes a new one on transmit, because the
transmit side edits tags.

Ports
-----

.. list-table:: ``mtn_port``
   :header-rows: 1

   * - Port or parameter
     - Domain
     - Description
   * - ``PORT``
     -
     - port number, names the instance only
   * - ``XGMII``
     -
     - 0 for GMII, 1 for 64-bit XGMII
   * - ``RX_FIFO_DEPTH``, ``TX_FIFO_DEPTH``
     -
     - words per rx lane FIFO (16) and per tx lane FIFO (32)
   * - ``clk_i``, ``rst_ni``
     - core
     - core clock and its synchronized reset
   * - ``core_ready_i``
     - core
     - every unit has finished its RAM sweep
   * - ``reg_req_i``, ``reg_rsp_o``
     - core
     - register bus of this port's 4 KB region
   * - ``time_bcast_i``
     - core
     - master time for the two replicas
   * - ``buffer_use_i``
     - core
     - cells held by frames received on this port, compared with the PAUSE
       thresholds
   * - ``irq_error_o``
     - core
     - one-cycle pulse when an error counter advances
   * - ``rx_valid_o[1:0]``, ``rx_word_o[1:0]``, ``rx_ready_i[1:0]``
     - core
     - rx lanes, index 0 express, 1 preemptable
   * - ``rx_flush_o``
     - core
     - pulse when an rx-side reset has flushed the rx lanes
   * - ``tx_valid_i[1:0]``, ``tx_word_i[1:0]``, ``tx_ready_o[1:0]``
     - core
     - tx lanes, index 0 express, 1 preemptable
   * - ``tx_space_o[1:0]``
     - core
     - free words in each tx lane FIFO, never more than the truth
   * - ``tx_active_o``
     - core
     - both tx lane FIFOs are in service
   * - ``tx_flush_o``
     - core
     - pulse when a tx-side reset has flushed the tx lanes
   * - ``txrec_valid_o``, ``txrec_o``, ``txrec_ready_i``
     - core
     - one ``tx_record_t`` per copy, in transmit order
   * - ``rx_clk_i``, ``rx_rst_ni``
     - rx
     - receive clock from the PHY and its synchronized reset
   * - ``gmii_rxd_i``, ``gmii_rx_dv_i``, ``gmii_rx_er_i``
     - rx
     - GMII receive pins, read when ``XGMII`` is 0
   * - ``xgmii_rxd_i``, ``xgmii_rxc_i``
     - rx
     - XGMII receive pins, lane k in bits ``[8k+7:8k]`` and control bit k
   * - ``tx_clk_i``, ``tx_rst_ni``
     - tx
     - transmit reference clock and this port's synchronized tx reset
   * - ``gmii_txd_o``, ``gmii_tx_en_o``, ``gmii_tx_er_o``
     - tx
     - GMII transmit pins, driven from flops, low when ``XGMII`` is 1
   * - ``xgmii_txd_o``, ``xgmii_txc_o``
     - tx
     - XGMII transmit pins, driven from flops, idle when ``XGMII`` is 0

Receive
-------

At the GMII pins a frame is a run of ``rx_dv`` high. Any number of 0x55
preamble bytes, none included, may come before the 0xD5 SFD. At the XGMII
pins a frame starts with a start character on lane 0 or lane 4, followed by
six 0x55 bytes and the SFD. The first control character after the SFD ends
the frame. A terminate character there is a normal end. Any other control
character, error characters included, ends the frame as truncated.

The receive MAC checks the FCS over every byte after the SFD and packs the
bytes without the FCS into 128-bit lane words. Byte i of a word is
``data[8i+7:8i]`` and comes before byte i+1 on the wire.

- The first word carries ``sof`` and, in ``side``, the ingress timestamp
  (``ts_t``, zero-extended).
- The last word carries ``eof``, ``last_bytes`` (valid bytes minus one) and, in
  ``side``, the ``rx_status_t`` with the length without FCS and ``eop_error``.
- Every frame written to a lane is at least 60 bytes long, so ``sof`` and
  ``eof`` are never in the same word.
- Only the express lane carries frames. The preemptable rx lane FIFO is in
  place for the MAC merge and stays empty.

Words are held in the port until the frame reaches 65 bytes with FCS, so a
frame under 64 bytes is never written. After that, word n is written once
16n + 21 bytes have arrived, which shows that it holds no FCS byte and is not
the last data word. The last data word is written when the frame ends, with
the end status.

Room in the lane FIFO is checked per word:

- A frame starts only when the FIFO has at least two free words. Otherwise
  the whole frame is dropped and counted as a lane overflow.
- Every later word except the last needs two free words, so that one is
  always left for a closing word. When only one is left, the word is written
  with ``eof`` and ``eop_error`` set, the rest of the frame is dropped, and the
  frame is counted as a lane overflow. The length in a closing word is the
  number of bytes written.

A frame is written only if the core was ready (``core_ready_i``, synchronized
to the rx clock), the rx lane FIFO was in service and the rx replica had its
first snapshot when its SFD arrived. Other frames are dropped whole and
counted as not-ready drops, and the MAC takes the next frame that starts.

Receive errors
~~~~~~~~~~~~~~

Each frame advances exactly one of the first six counters below, in the
order of the table. Frames that passed the 65-byte mark before the error was
known are already in the lane, and they end with ``eop_error`` set. Shorter
ones are never written. A lane overflow is counted as well as the frame's
own class.

.. list-table:: Receive classes
   :header-rows: 1

   * - Case
     - Counter
     - Reaches the core
   * - core not ready, FIFO out of service or no time at the SFD
     - ``RX_NOT_READY_DROPS``
     - no
   * - ``rx_er`` during the frame (GMII), an error or other control
       character before the terminate (XGMII)
     - ``RX_SYMBOL_ERRORS``
     - with ``eop_error`` if over 64 bytes
   * - under 64 bytes with FCS
     - ``RX_RUNTS``
     - no
   * - over ``MAX_LENGTH`` bytes with FCS, or over 2,004
     - ``RX_OVERSIZE``
     - cut at the limit, with ``eop_error``
   * - FCS wrong
     - ``RX_FCS_ERRORS``
     - with ``eop_error`` if over 64 bytes
   * - none of the above
     - ``RX_FRAMES`` and ``RX_OCTETS``
     - yes, unless it is a PAUSE frame

Outside frames, a GMII false carrier (``rx_er`` high with 0x0E while
``rx_dv`` is low) and an XGMII column with an unknown control character
advance ``RX_SYMBOL_ERRORS``. A GMII carrier whose preamble holds a byte other
than 0x55 before the SFD, a GMII carrier that ends before or right after the
SFD, an XGMII start with a wrong preamble or SFD, and an XGMII start on a lane
other than 0 or 4 advance ``RX_ALIGNMENT_ERRORS``. Their bytes are ignored up
to the next start.

Transmit
--------

Between frames the transmit MAC takes, in this order, a pending PAUSE frame,
a copy from the express tx lane, or a copy from the preemptable tx lane when
the express lane is empty. A copy starts only when all of these hold:

- no received PAUSE time is running,
- the tx record FIFO has room for four records,
- the tx replica has its first snapshot,
- no link fault is being received (XGMII).

The first word of a copy carries its ``tx_edit_t`` in ``side``. The edits are
applied in the first 32 bytes of the frame.

.. list-table:: Tag edits
   :header-rows: 1

   * - Operation
     - Effect
   * - ``VLAN_KEEP``
     - no change
   * - ``VLAN_STRIP``
     - removes the tag at byte 12 when it is 0x8100 or 0x88A8
   * - ``VLAN_INSERT``
     - inserts 0x8100 with PCP, DEI and VID after the source address, ahead
       of any tag already there
   * - ``VLAN_REWRITE``
     - replaces PCP, DEI and VID of the tag at byte 12, if there is one
   * - ``RTAG_KEEP``
     - no change
   * - ``RTAG_STRIP``
     - removes the six R-tag bytes (0xF1C1, two reserved bytes, sequence)
       found after the outer VLAN tag, or after the source address
   * - ``RTAG_INSERT``
     - inserts 0xF1C1, 0x0000 and ``rtag_seq`` after the VLAN tags that
       leave the port, or after the source address, replacing an R-tag
       that was there

R-tags behind two VLAN tags are not seen. The MAC pads the edited frame with
zero bytes to 60 bytes, appends the FCS and sends it behind seven 0x55 bytes
and the SFD.

- GMII: at least 12 idle cycles separate two frames.
- XGMII: every frame starts on lane 0 or 4 and ends with a terminate
  character on the lane after its last FCS byte. The gap from the terminate
  character to the next start is 12 bytes on average, kept by the deficit
  idle count of IEEE 802.3 clause 46, so a single gap is 9 to 15 bytes.
- Both widths send minimum frames back to back at line rate.

Each copy returns one ``tx_record_t`` when its last byte has left: ``sent``,
the lane (``preempt``) and the egress timestamp. A copy whose tx lane runs dry
before its end is cut: GMII raises ``tx_er`` for the rest of the frame and
sends a wrong FCS, XGMII sends an error character and a terminate. It is
counted in ``TX_UNDERRUNS`` and returns ``sent`` = 0, and the rest of the copy
is read from the lane and dropped. This cannot happen while the core writes
the copy's words faster than the line takes them.

PAUSE
-----

A received frame with destination 01-80-C2-00-00-01, EtherType 0x8808 and
opcode 0x0001 is a PAUSE frame. It is never written to a lane, whatever its
length. When its FCS and length are good and ``CONTROL.PAUSE_RX`` is set,
its quanta (bytes 16 and 17, most significant first) restart the transmit
PAUSE time. From the end of the PAUSE frame plus up to ten line cycles for
the crossing to the tx domain, no copy starts for quanta x 512 bit times (512 ns on
GMII, 51.2 ns on XGMII). A frame already started is finished, and PAUSE
frames of our own still go out. Quanta 0 ends the time at once.

With ``CONTROL.PAUSE_TX`` set, the core domain compares ``buffer_use_i`` with
the two thresholds. The port becomes congested when ``buffer_use_i`` reaches
``XOFF_THRESHOLD`` and stops being congested when it falls to
``XON_THRESHOLD``. The level is synchronized to the tx clock.

- On becoming congested the MAC sends XOFF with ``PAUSE_QUANTA``.
- While congested it sends XOFF again each time half of ``PAUSE_QUANTA`` has
  run since the last XOFF started.
- On leaving congestion it sends XON (quanta 0).

A PAUSE frame goes out at the next frame boundary, ahead of queued copies. It
carries the destination above, ``SOURCE_MAC`` as source, EtherType 0x8808,
opcode 0x0001 and the quanta, padded with zeros to 60 bytes, and it returns
no tx record. A newer request replaces one not yet sent.

Link faults (XGMII)
-------------------

A sequence ordered set (0x9C on lane 0 or 4 with 0x00, 0x00, 0x01) reports a
local fault at the partner, and 0x00, 0x00, 0x02 a remote fault. Each is
shown in ``STATUS`` from the first such set until 128 columns pass without
one. While a local fault is received, the MAC sends remote fault ordered sets
on lanes 0 and 4 instead of idle and starts no frame. While a remote fault is
received, it sends idle and starts no frame.

Timestamps
----------

Timestamps are ``ts_of`` of the replica time. No arithmetic correction is
applied. Instead, each stamp takes the replica time of a fixed clock edge at
the pins, so that the pipeline behind the pins adds nothing.

- Receive: the time of the rx clock edge that samples, at the pins, the first
  byte after the SFD (GMII) or the column holding it (XGMII). For an XGMII
  frame that starts on lane 4 that byte sits in lane 4, 3.2 ns after the
  column edge.
- Transmit: the time of the tx clock edge that launches the first byte after
  the SFD (GMII) or the column holding it (XGMII) onto the pins. The lane 4
  case is the same as on receive.

With a replica within one line period of the master, every stamp is within
one line period of the wire time of that byte. A frame that starts before the
replica's first snapshot is not written on receive, and no copy starts on
transmit before it.

Registers
---------

Offsets are bytes in the port's region (0x10000 + port x 0x1000). Registers
are written as whole words, and byte strobes are ignored. A write to a
read-only word, and an access to any other offset, answer with an error and
change nothing. A read of ``COUNTER_CLEAR`` returns zero.

.. list-table:: Port registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``CONTROL``
     - RW
     - 0x0
     - bit 0 ``PAUSE_RX``: honour received PAUSE, bit 1 ``PAUSE_TX``: send
       PAUSE
   * - 0x004
     - ``MAX_LENGTH``
     - RW
     - 1522
     - bits 13:0, longest good frame in bytes with FCS; values above 2,004
       act as 2,004
   * - 0x008
     - ``PAUSE_QUANTA``
     - RW
     - 0xFFFF
     - bits 15:0, quanta of XOFF
   * - 0x00C
     - ``XOFF_THRESHOLD``
     - RW
     - 0x1FFF
     - bits 12:0, cells
   * - 0x010
     - ``XON_THRESHOLD``
     - RW
     - 0x0
     - bits 12:0, cells, below ``XOFF_THRESHOLD``
   * - 0x014
     - ``SOURCE_MAC_LOW``
     - RW
     - 0x0
     - bytes 2 to 5 of the PAUSE source address, byte 2 in bits 31:24
   * - 0x018
     - ``SOURCE_MAC_HIGH``
     - RW
     - 0x0
     - bits 15:0, bytes 0 and 1, byte 0 (first on the wire) in bits 15:8
   * - 0x01C
     - ``STATUS``
     - RO
     - 0x0
     - bit 0 congested, bit 1 local fault received, bit 2 remote fault
       received, bit 3 rx side in service, bit 4 tx side in service, bit 5
       received PAUSE time running
   * - 0x020
     - ``COUNTER_CLEAR``
     - WO
     - 0x0
     - writing 1 to bit 0 clears every counter
   * - 0x100 to 0x128
     - receive counters
     - RO
     - 0
     - see below
   * - 0x180 to 0x190
     - transmit counters
     - RO
     - 0
     - see below

.. list-table:: Counters
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x100
     - ``RX_FRAMES``
     - frames received without error, PAUSE frames and frames dropped for
       lane overflow included
   * - 0x104, 0x108
     - ``RX_OCTETS``
     - bytes of those frames from the destination address to the FCS, low
       and high word
   * - 0x10C
     - ``RX_FCS_ERRORS``
     - frames with a wrong FCS
   * - 0x110
     - ``RX_SYMBOL_ERRORS``
     - frames with a symbol error, and symbol errors between frames
   * - 0x114
     - ``RX_RUNTS``
     - frames under 64 bytes with FCS
   * - 0x118
     - ``RX_OVERSIZE``
     - frames over the length limit
   * - 0x11C
     - ``RX_ALIGNMENT_ERRORS``
     - preamble, SFD and start lane errors
   * - 0x120
     - ``RX_PAUSE_FRAMES``
     - good PAUSE frames received
   * - 0x124
     - ``RX_NOT_READY_DROPS``
     - frames dropped while the core or the rx lane was not ready
   * - 0x128
     - ``RX_OVERFLOW_DROPS``
     - frames dropped or cut for lack of room in the rx lane FIFO
   * - 0x180
     - ``TX_FRAMES``
     - frames sent whole, PAUSE frames included
   * - 0x184, 0x188
     - ``TX_OCTETS``
     - bytes of those frames from the destination address to the FCS
   * - 0x18C
     - ``TX_PAUSE_FRAMES``
     - PAUSE frames sent
   * - 0x190
     - ``TX_UNDERRUNS``
     - copies cut by an underrun

Counters are 32 bits and octet counters 64 bits, all wrapping. They live in
the core domain. The line domains gather increments and send them over a
bundled-data crossing, so a frame is counted a few line cycles after its end,
and a read always returns a value that the counter really held.

- A read of an octet low word latches the high word of the same counter, and
  a read of either high word returns the last value latched by either low
  word. Software reads the low word first.
- A clear and an increment in the same cycle leave the counter at the
  increment.
- ``irq_error_o`` pulses when an increment reaches any of ``RX_FCS_ERRORS``,
  ``RX_SYMBOL_ERRORS``, ``RX_RUNTS``, ``RX_OVERSIZE``, ``RX_ALIGNMENT_ERRORS``,
  ``RX_OVERFLOW_DROPS`` or ``TX_UNDERRUNS``.

Settings reach the line domains by a bundled-data crossing that sends them
again and again, within about 20 line cycles of a write. A frame that is on
the wire while a setting changes may see either value, so software changes
settings while the port is idle.

Resets
------

- Core reset: the registers and counters return to their reset values. The
  lane FIFOs flush on both sides. The receive MAC drops the frame in progress
  and every frame that starts until the FIFOs are back in service and the
  core is ready, counting each as a not-ready drop after the reset.
  Register accesses are answered from the first cycle after reset.
- Core reset, transmit side: the MAC takes no further word from the tx
  lanes once the record FIFO leaves service, a few tx clocks after the reset
  is asserted. A frame on the wire that still needs words ends like an
  underrun (GMII ``tx_er`` and a wrong FCS, XGMII an error character and a
  terminate) and counts in ``TX_UNDERRUNS``. A frame already in its padding
  or FCS is finished. No tx record returns for any copy taken before the
  reset, because the core no longer knows it. The MAC sends idle, with no
  PAUSE frame, until both tx lanes have flushed, the record FIFO is back in
  service and the core is ready, and then starts with the first word of the
  next copy.
- Increments gathered in the line domains during a core reset are kept and
  counted after it.
- rx reset: the frame on the wire is lost and not counted. The rx lane FIFOs
  flush, and ``rx_flush_o`` pulses once in the core domain when the flush
  ends, so that the core drops the partial frame. On GMII the rest of the
  interrupted frame counts as one alignment error. The settings return to
  their reset values until the next transfer from the core domain.
- tx reset: the frame on the wire is cut (``tx_en`` falls, or XGMII goes idle)
  and the copies in the tx lane FIFOs are lost, with no tx record. The tx
  record FIFO flushes too, so records not yet taken by the core are lost.
  ``tx_active_o`` is low until the flush ends and ``tx_flush_o`` pulses once
  then. PAUSE time and the deficit idle count restart from zero.

Verification
------------

``dv/mac/tb_mac_gmii`` and ``dv/mac/tb_mac_xgmii`` run one testbench
(``mac_bench``) against a link partner of their own on each side, with the
partner's receive clock 100 ppm fast. Expected frames, FCS values and tag
edits come from a bitwise model written from IEEE 802.3 and the edit table
above. Both run on three seeds from a random register state of
``mtn_port``.

.. list-table:: Cases and checks
   :header-rows: 1

   * - Case
     - Checked
   * - register reset values, an unmapped offset, writes to read-only
       words and outside the region
     - error responses, read-only words unchanged
   * - good frames of every length from 60 to 100 bytes and up to 1,518
     - data, length, timestamp within one line period of the sampling edge
   * - bad FCS, ``rx_er`` or error character, runts, oversize, bad SFD,
       false carrier, idle error character, XGMII start on lane 2
     - delivery and ``eop_error`` per the table, every counter
   * - 40 minimum frames and 20 of 60 to 1,518 bytes back to back at the
       minimum gap (5 bytes before alignment on XGMII), core reading at random
     - every frame delivered with its data and timestamp
   * - XGMII start on lane 4, terminate on every lane from both start lanes
     - every frame delivered
   * - core stalled while six frames arrive
     - each frame delivered whole or counted as overflow, cut frames counted
   * - 40 minimum frames, 40 of 60 to 75 bytes and 12 of 60 to 1,518 bytes
       sent back to back
     - start-to-start time equals line rate within one line cycle, every gap
       12 (GMII) or 9 to 15 bytes (XGMII)
   * - every VLAN and R-tag operation on untagged, tagged and R-tagged
       frames, and a 60-byte frame that loses its tag
     - bytes on the wire equal the model, FCS, tx record and egress timestamp
   * - PAUSE received with quanta, long PAUSE then XON
     - no start before the PAUSE time, start within 400 ns after it, XON
       releases at once
   * - buffer use crossing the thresholds
     - no PAUSE below XOFF, XOFF content, refresh at half the quanta, XON at
       the XON threshold
   * - XGMII local fault received
     - remote fault sent back, no frame until the fault clears, status bit
   * - core not ready, rx reset, tx reset and core reset in mid-frame, and
       an underrun
     - drops counted, one flush pulse, no record for lost copies, traffic
       resumes, register access in the first cycle after core reset
   * - core reset while a 1,500-byte copy is on the wire and another waits,
       then a copy written before the core is ready
     - the cut frame ends with an error, the waiting copy is never sent, no
       record, nothing starts before the core is ready, one underrun counted

``dv/mac/tb_ts_fifo`` covers the host timestamp FIFO.
