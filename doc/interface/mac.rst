Port MAC
========

Every line port has one ``mtn_port``. It holds the receive MAC in the PHY's
receive clock domain, the transmit MAC in the shared transmit clock domain, a
time replica for each of the two, and the port registers and counters in the
core domain. The parameter ``XGMII`` selects a 1 Gb/s GMII port (8 bits at
125 MHz) or a 10 Gb/s XGMII port (64 bits at 156.25 MHz). Both widths share
the packing, PAUSE, tag edit and counter logic and differ only in the
decoder and framer at the pins.

Frames cross into the core through the receive lane crossing and come back
through the two tx lanes, each a core-side FIFO in RAM, a shallow crossing
FIFO and a sideband FIFO with one entry per copy (see Receive lane crossing
and Tx lane path in the clocking notes). Frames are stored without FCS. The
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
   * - ``TX_FIFO_DEPTH``
     -
     - words per tx lane (32), the core-side FIFO and the crossing together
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
   * - ``mm_hold_i``
     - core
     - hold request of the scheduler for the preemptable MAC, a level that
       is synchronized to the tx clock by two flops
   * - ``preempt_active_o``
     - core
     - preemption is active (``MM_STATUS.ACTIVE``) and the tx side is in
       service (``tx_active_o``)
   * - ``gate_generation_i``
     - core
     - change generation of the port's gate engine (``GATE_GEN_W`` bits),
       carried to the tx clock by a bundled-data crossing for the latest
       start check
   * - ``irq_merge_o``
     - core
     - one-cycle pulse when ``MM_STATUS.VERIFY`` changes
   * - ``rx_valid_o[1:0]``, ``rx_word_o[1:0]``, ``rx_ready_i[1:0]``
     - core
     - rx lanes, index 0 express, 1 preemptable
   * - ``rx_flush_o``
     - core
     - pulse when an rx-side reset has flushed the rx lanes
   * - ``rx_lost_o[4:0]``
     - core
     - in the ``rx_flush_o`` pulse, the frames that had ended and were lost
       in the MAC or the rx lanes, zero in every other cycle
   * - ``tx_valid_i[1:0]``, ``tx_word_i[1:0]``, ``tx_ready_o[1:0]``
     - core
     - tx lanes, index 0 express, 1 preemptable. The core-side FIFO takes
       one word a cycle, so ``tx_ready_o[1]`` is low while lane 0 writes a
       word that must wait in it and lane 1 would too
   * - ``tx_space_o[1:0]``
     - core
     - free words in each tx lane, the core-side FIFO and the crossing
       counted together, never more than the truth. Zero while the tx lanes
       are out of service and while the lane's sideband FIFO is full as seen
       from the core
   * - ``tx_active_o``
     - core
     - the tx lanes are in service: every crossing FIFO of both lanes is in
       service and the flush after the last reset has ended
   * - ``tx_flush_o``
     - core
     - pulse when a reset of either side has flushed the tx lanes, with
       ``tx_active_o`` rising in the next cycle
   * - ``txrec_valid_o``, ``txrec_o``, ``txrec_ready_i``
     - core
     - one ``tx_record_t`` per copy, in transmit order
   * - ``tx_written_o[1:0]``
     - core
     - records written into the record FIFO per lane since the last
       ``tx_flush_o``, modulo 16 (see Records written)
   * - ``tx_sent_o[1:0][7:0]``
     - core
     - per lane, the sent bit of each of the last eight records written
       (bit 0 the last one, see Records written)
   * - ``tx_written_valid_o``
     - core
     - ``tx_written_o`` and ``tx_sent_o`` are known, high from the second
       clock edge after a core reset ends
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
character, error characters included, ends the frame as truncated. The SFD
may also be one of the MAC merge delimiters, which are described under MAC
merge receive. This section covers express frames, which carry the SFD.

The receive MAC checks the FCS over every byte after the SFD and packs the
bytes without the FCS into 128-bit lane words. Byte i of a word is
``data[8i+7:8i]`` and comes before byte i+1 on the wire.

- The first word carries ``sof`` and, in ``side``, the ingress timestamp
  (``ts_t``, zero-extended).
- The last word carries ``eof``, ``last_bytes`` (valid bytes minus one) and, in
  ``side``, the ``rx_status_t`` with the length without FCS and ``eop_error``.
- Every frame written to a lane is at least 60 bytes long, so ``sof`` and
  ``eof`` are never in the same word.
- Express frames go to rx lane 0. Preemptable frames are reassembled into
  rx lane 1, with the same word format.

Words are held in the port until the frame reaches 65 bytes with FCS, so a
frame under 64 bytes is never written. After that, word n is written once
16n + 21 bytes have arrived, which shows that it holds no FCS byte and is not
the last data word. The last data word is written when the frame ends, with
the end status.

Room in the lane is the free space of the lane's crossing FIFOs (see
Receive lane crossing in the clocking notes). It is checked per word:

- A frame starts only when the FIFO has at least two free words. Otherwise
  the whole frame is dropped and counted as a lane overflow.
- Every later word except the last needs two free words, so that one is
  always left for a closing word. When only one is left, the word is written
  with ``eof`` and ``eop_error`` set, the rest of the frame is dropped, and the
  frame is counted as a lane overflow. The length in a closing word is the
  number of bytes written.

A frame is written only if the core was ready (``core_ready_i``, synchronized
to the rx clock), the rx lane crossing was in service and the rx replica had its
first snapshot when its SFD arrived. Other frames are dropped whole and
counted as not-ready drops, and the MAC takes the next frame that starts.

Receive errors
~~~~~~~~~~~~~~

Each frame advances exactly one of the first six counters below, in the
order of the table. Errored frames whose first word was written before
their end was seen end with ``eop_error``, and the others are never
written. A lane overflow is counted as well as the frame's own class.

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
     - with ``eop_error`` if over 64 bytes (GMII), or from 72 bytes after a
       start on lane 0 and 73 after a start on lane 4 (XGMII)
   * - under 64 bytes with FCS
     - ``RX_RUNTS``
     - no
   * - over ``MAX_LENGTH`` bytes with FCS
     - ``RX_OVERSIZE``
     - cut at the limit, with ``eop_error``
   * - FCS wrong
     - ``RX_FCS_ERRORS``
     - with ``eop_error`` if over 64 bytes (GMII), or from 72 bytes after a
       start on lane 0 and 73 after a start on lane 4 (XGMII)
   * - none of the above
     - ``RX_FRAMES`` and ``RX_OCTETS``
     - yes, unless it is a PAUSE frame

An oversize frame is cut: the rx lane gets none of the words that start
past ``MAX_LENGTH`` bytes and never more than 128 words (2,048 bytes), the
last word it gets has ``eop_error`` set, and the rest of the frame on the
wire is dropped up to its end. The cut and the count are the same on GMII
and XGMII and for any length, 9,000-byte jumbo frames included. Since the
register cannot exceed 2,048, the store never sees a frame of more than 32
cells. A preemptable frame is cut the same way at ``MAX_LENGTH`` - 4 data
bytes (see below).

Outside frames, a GMII false carrier (``rx_er`` high with 0x0E while
``rx_dv`` is low) and an XGMII column with an unknown control character
advance ``RX_SYMBOL_ERRORS``, once per byte time (GMII) or column (XGMII).
A GMII carrier whose preamble holds a byte other than 0x55 before the SFD,
a GMII carrier that ends before or right after the SFD, an XGMII start with
a wrong preamble or SFD, and an XGMII start on a lane other than 0 or 4
advance ``RX_ALIGNMENT_ERRORS``. Their bytes are ignored up
to the next start. On GMII the first byte other than 0x55 takes the place
of the SFD. When the byte in the place of the SFD follows at least one
0x55 byte (GMII) or a correct preamble (XGMII) and is neither the SFD nor a
MAC merge delimiter, ``RX_MM_SMD_ERRORS`` advances as well.

MAC merge receive
-----------------

The receive side runs the MAC merge sublayer of IEEE Std 802.3, clause 99
(IEEE Std 802.3br), at all times and whatever the merge settings, so a partner
may send express frames, preemptable frames in fragments, and verify and
respond mPackets whenever it likes. The delimiter that takes the place of the
SFD gives the kind of packet. The codes are those of IEEE Std 802.3,
Table 99-1.

.. list-table:: Delimiters
   :header-rows: 1

   * - Delimiter
     - Code
     - Packet
   * - SFD (SMD-E)
     - 0xD5
     - express frame, to rx lane 0
   * - SMD-S0 to SMD-S3
     - 0xE6, 0x4C, 0x7F, 0xB3
     - first or only fragment of a preemptable frame with frame number 0 to 3
   * - SMD-C0 to SMD-C3
     - 0x61, 0x52, 0x9E, 0x2A
     - continuation fragment of frame number 0 to 3, followed by a frag count
       octet
   * - SMD-V
     - 0x07
     - verify mPacket
   * - SMD-R
     - 0x19
     - respond mPacket

A continuation fragment has one 0x55 byte fewer, and its frag count octet
follows the SMD-C, so its data starts where data starts after an SFD. The
frag count octet is 0xE6, 0x4C, 0x7F or 0xB3 for counts 0 to 3. On XGMII the
SMD-C sits in lane 6 and the frag count octet in lane 7 of the start column,
or in lanes 2 and 3 of the next column for a start on lane 4. An XGMII
delimiter that is not in Table 99-1, or an SMD-C that is not in the second last
preamble lane, is an alignment and SMD error like an unknown SFD.

CRC of fragments
~~~~~~~~~~~~~~~~

Every fragment but the last ends with an mCRC in place of the FCS, and the
last one with the FCS of the whole frame. The CRC runs over the frame bytes
from the first data byte of the first fragment to the last data byte of the
current one, as the FCS would if the frame ended there. The mCRC is that FCS
with its first two octets on the wire complemented. Clause 99 states this as
the CRC exclusive-ORed with 0000FFFF, and we take the first two octets sent,
the reading of the Wireshark frame preemption dissector. The transmit side
follows the same rule, so a partner that reads clause 99 the other way fails
every mCRC check with us.

The receive side runs the CRC over every byte of a fragment, its mCRC or FCS
included, and classifies the fragment by the CRC register at its end, in the
reflected form of ``mtn_crc32_d8``: 0xDEBB20E3 is a good FCS, 0xBE2612FF a
good mCRC, and any other value neither. The next fragment continues from the
register value that the good mCRC carries.

Assembly
~~~~~~~~

- SMD-S *n* starts an assembly of frame *n*. The ingress timestamp of the
  frame is taken on the first byte after the SMD-S, as on an SFD. The
  ready check of express frames (core ready, rx lane 1 in service, replica
  time valid) is made here for the whole frame.
- An SMD-C continues the assembly when its frame number is *n* and its frag
  count is the expected one, 0 for the first continuation and one more,
  modulo 4, for each later one. Each such SMD-C counts in
  ``RX_MM_FRAGMENTS`` as it starts.
- A fragment of at least 64 bytes with its mCRC or FCS, without a symbol
  error, that ends with a good mCRC leaves the assembly open for the next
  continuation.
- Such a fragment that ends with a good FCS completes the frame. It counts in
  ``RX_MM_ASSEMBLY_OK``, ``RX_FRAMES`` and ``RX_OCTETS`` (data bytes plus 4),
  or in ``RX_MM_ASSEMBLY_OK`` and ``RX_NOT_READY_DROPS`` when the ready check
  failed.
- Express frames, verify and respond mPackets between two fragments do not
  touch the assembly. Express frames go to rx lane 0 as soon as they end,
  ahead of the preemptable frame they interrupted.

A bad assembly is discarded and counts once in ``RX_MM_ASSEMBLY_ERRORS``. It
never reaches rx lane 1 as a good frame.

.. list-table:: Receive errors of the MAC merge
   :header-rows: 1

   * - Case
     - Seen at
     - Result
   * - SMD-C while no assembly is open
     - the SMD-C
     - ``RX_MM_SMD_ERRORS``, the packet is ignored
   * - SMD-C with another frame number, a wrong frag count, or a frag count
       octet that is not one of the four codes
     - the SMD-C
     - assembly error, the packet is ignored
   * - SMD-S while an assembly is open
     - the SMD-S
     - assembly error for the open one, the SMD-S starts a new assembly
   * - fragment under 64 bytes with its mCRC or FCS
     - the fragment end
     - assembly error
   * - fragment that ends with neither a good mCRC nor a good FCS
     - the fragment end
     - assembly error
   * - symbol error in a fragment (as for express frames)
     - the fragment end
     - assembly error
   * - more data bytes than ``MAX_LENGTH`` - 4
     - the byte that passes the limit
     - assembly error, the rest of the fragment is ignored

After an assembly error no assembly is open, so every later continuation of
the same frame counts as an SMD error. ``RX_FCS_ERRORS``, ``RX_SYMBOL_ERRORS``,
``RX_RUNTS`` and ``RX_OVERSIZE`` count express frames only. A PAUSE frame sent
as a preemptable frame is not recognized and is delivered like any other
frame.

Rx lane 1
~~~~~~~~~

The data bytes of each fragment, without mCRC or FCS, are appended to the
frame at any byte offset, since a fragment may end anywhere in a word. The
words carry the format of rx lane 0: ``sof`` with the timestamp of the SMD-S
in the first word, ``eof``, ``last_bytes`` and the ``rx_status_t`` in the
last one.

- A word is written once a data byte of the next word has arrived, so the
  last word of a frame is written, with ``eof``, within three rx cycles after
  the final fragment ends. Express frames are not held up by this.
- Room in the FIFO is checked as on lane 0. A frame starts only with two free
  words, or it is dropped whole. Every later word but the last needs two free
  words, or it is written as a closing word and the rest of the frame is
  dropped. Both count in ``RX_OVERFLOW_DROPS``.
- When an assembly is discarded after some of its words were written, filler
  words and one closing word follow them, so that the frame has at least four
  words. The closing word has ``eof`` and ``eop_error`` set, ``last_bytes``
  15, and the length 16 x the number of words written, the closing word
  included. Filler and closing words hold undefined data. An assembly
  discarded before any word was written leaves nothing in the lane. So a
  discarded assembly never leaves a frame under 64 bytes, and ``sof`` and
  ``eof`` never share a word.
- An assembly whose ready check failed is never written. A flush of the rx
  lanes while an assembly is open (a core reset) leaves the rest of that
  assembly unwritten in the same way.

Verify and respond
~~~~~~~~~~~~~~~~~~

A verify (SMD-V) or respond (SMD-R) mPacket is good when exactly 64 bytes
follow its delimiter, they end with a good mCRC over the first 60, and no
symbol error occurs. The content of the 60 bytes is not checked. A good one
raises a one-cycle pulse in the rx domain on ``verify_o.verify`` or
``verify_o.respond`` of ``mtn_mac_rx``, which the transmit side takes (see
MAC merge transmit). Other ones are ignored and counted nowhere.

Transmit
--------

The transmit side has two MACs. The express MAC takes the copies of the
express tx lane and the PAUSE frames of the port, the preemptable MAC the
copies of the preemptable tx lane. Each has its own tag editor, padding and
FCS. Both feed one framer, which sends their frames as mPackets and cuts
preemptable frames into fragments when preemption is active (see MAC merge
transmit). While preemption is not active the two MACs share the wire frame by
frame. A copy starts only when all of these hold:

- no received PAUSE time is running,
- the tx record FIFO has room for four records,
- the tx replica has its first snapshot,
- no link fault is being received (XGMII),
- for a preemptable copy, no hold is in effect.

PAUSE frames of the port need none of these but the link check. At each
packet boundary the framer sends the first of these that is ready:

#. the next frame of the express MAC, PAUSE frames included,
#. a respond mPacket, also while a preemptable frame waits between
   fragments, because a hold can keep that frame open for a whole gate
   window,
#. a verify mPacket, when no preemptable frame waits between fragments,
#. the next fragment of a preemptable frame that was cut,
#. a new preemptable copy.

The first word of a copy carries its ``tx_edit_t`` in ``side``. The port
moves it, with the latest start from the second word, into the lane's
sideband FIFO, and the side of every other word is not kept. The edits are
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
     - inserts 0xF1C1, 0x0000 and ``rtag_seq`` after the tag that
       ``VLAN_INSERT`` adds and the tag at byte 12 if it stays, or after
       the source address when there is neither, replacing an R-tag that
       was there

Only the tag at byte 12 counts as a VLAN tag for these edits. A second tag
behind it is treated as payload, so an R-tag is inserted between the two
tags of a double-tagged frame, and R-tags behind two VLAN tags are not
seen. The MAC pads the edited frame with
zero bytes to 60 bytes, appends the FCS and sends it behind seven 0x55 bytes
and the SFD, or as mPackets when it is preemptable and preemption is active.

- GMII: at least 12 idle cycles separate two frames.
- XGMII: every frame starts on lane 0 or 4 and ends with a terminate
  character on the lane after its last FCS byte. The gap from the terminate
  character to the next start is 12 bytes on average, kept by the deficit
  idle count of IEEE 802.3 clause 46, so a single gap is 9 to 15 bytes.
- Both widths send minimum frames back to back at line rate.

Each copy returns one ``tx_record_t`` when its last byte has left: ``sent``,
the lane (``preempt``), the egress timestamp and ``frag_end`` (see Records
and counters of the MAC merge). A copy whose tx lane runs dry
before its end is cut: GMII raises ``tx_er`` for the rest of the frame and
sends a wrong FCS, XGMII sends an error character and a terminate. It is
counted in ``TX_UNDERRUNS`` and returns ``sent`` = 0, and the rest of the copy
is read from the lane and dropped. This cannot happen while the core writes
the copy's words faster than the line takes them.

Records written
^^^^^^^^^^^^^^^

A tx reset flushes the records that the core has not yet taken, although
their copies have left the wire. So that the core can still count those
copies as sent, the port counts the records it writes into the record FIFO,
per lane, and shows the count in the core domain.

- The count is kept in the tx domain, 4 bits per lane, and advances in the
  cycle a record is written. It is cleared by the core reset (through a
  reset synchronizer on the tx clock) and not by the tx reset, so it holds
  the value reached when the tx side went into reset.
- It crosses to the core in Gray code through a two-flop synchronizer. A tx
  reset that lands on the clock edge of a write leaves the count before or
  after that record.
- ``tx_written_o[x]`` is the count of lane x minus its value at the last
  ``tx_flush_o`` pulse, modulo 16, from a flop. It is zero in the cycle
  after a pulse. In the pulse cycle it holds the records written since the
  previous pulse, which is the value egress takes.
- Beside the count, each lane keeps the sent bit of its last eight records
  in an eight-entry ring, written at the entry that the low three bits of
  the count select, so one write changes one bit of the ring and one bit of
  the count. The ring crosses through a two-flop synchronizer beside the
  count. ``tx_sent_o[x][k]`` is the sent bit of the record written k
  records before the last one, rotated in the core domain from the
  synchronized count and registered like ``tx_written_o``. A lost record
  of a copy that was late, or that the MAC discarded, thus reads 0.

No record is written from the moment the tx reset is asserted until the
core has written new words after the flush, because the MAC is reset and
then waits for both lanes to flush. The count has thus been still for many
core cycles when ``tx_flush_o`` pulses, and an assertion checks that it
does not change in that cycle. Egress subtracts the records it has taken,
and a lane never has more than 8 copies between selection and record, so
the lost records are exact modulo 16 and their sent bits are all within
the ring. A tx reset that lands on the clock edge of a write leaves the
ring bit and the count each before or after that record. When the count
takes the record and the bit does not, the record reads with the sent bit
of the record eight before it.

MAC merge transmit
------------------

The framer runs the transmit half of the MAC merge sublayer of IEEE Std
802.3, clause 99 (IEEE Std 802.3br). It uses the delimiters of the receive
side's table (IEEE Std 802.3, Table 99-1) and the CRC rule of its section
on fragment CRCs, so a fragment that is not the last ends with the mCRC of
the frame bytes sent so far and the last one with the FCS of the whole frame.

.. list-table:: Packets sent
   :header-rows: 1

   * - Packet
     - After the start (GMII: seven bytes, XGMII: start character and six
       bytes)
     - Data
   * - express frame, or preemptable frame while preemption is not active
     - 0x55 bytes, SFD
     - frame, FCS
   * - first or only fragment of a preemptable frame
     - 0x55 bytes, SMD-S *n*
     - first bytes of the frame, mCRC, or the whole frame and its FCS
   * - continuation fragment
     - 0x55 bytes but the last, SMD-C *n*, frag count octet
     - next bytes of the frame, mCRC or FCS
   * - verify, respond
     - 0x55 bytes, SMD-V or SMD-R
     - 60 zero bytes, mCRC

- The frame number *n* starts at 0 after a tx reset and advances by one,
  modulo 4, with every frame sent behind an SMD-S. Its continuations carry
  the same *n*.
- The frag count is 0 in the first continuation of a frame and advances by
  one, modulo 4, in each later one.
- Between any two packets the gap of the Transmit section applies (12 idle
  bytes on GMII, the deficit idle count on XGMII). On XGMII every packet
  starts on lane 0 or 4, so the data of a continuation is placed afresh
  behind its start column.

Preemption is active when ``MM_CONTROL.PREEMPT_ENABLE`` is set and either
``MM_CONTROL.VERIFY_DISABLE`` is set or verification has succeeded. A
preemptable frame that starts while preemption is active is sent behind an
SMD-S. One that starts while it is not active is sent behind the SFD and is
never cut. A frame sent behind an SMD-S is finished in continuation fragments
even when preemption stops being active before its end, but it is not cut
again.

Preemption points
~~~~~~~~~~~~~~~~~

A preemptable frame on the wire is cut when a cut is requested and a
preemption point is reached. A cut is requested while the express MAC has a
frame ready to start (its first word at the framer and the start conditions
of the Transmit section met) or while a hold is in effect. A point after data
byte *k* of the frame is legal when both of these hold:

- the current fragment then holds at least 64 x (1 + ``ADD_FRAG_SIZE``) - 4
  data bytes, that is 60, 124, 188 or 252,
- at least 60 data bytes of the frame are left after byte *k*, so the last
  fragment has 64 bytes or more with its FCS.

On GMII every byte can be a point, and the fragment ends at the first legal
point reached while the request stands. On XGMII only the end of a full
eight-byte beat of the frame can be a point, with beats counted from the
first byte of the frame. The fragment's last beat then fills its column, and
its mCRC takes lanes 0 to 3 of the next column with the terminate character
in lane 4. Padding is never cut.

A preemptable frame of fewer than 120 data bytes (124 with FCS) is never cut.
An express frame that becomes ready while the preemptable frame can no longer
be cut waits for the end of that frame. With ``ADD_FRAG_SIZE`` 0 the longest
such wait is a frame of 119 data bytes that has just started, 123 bytes with
its FCS, and on XGMII one of up to 123 data bytes (127 bytes).

Several express frames can follow each other between two fragments. The
next fragment starts only when the express MAC has no frame ready at a packet
boundary and no hold is in effect.

A received PAUSE keeps both MACs from starting a new frame. The continuation
fragments of a frame that was cut still go out, because the frame has
started. Verify and respond mPackets are not held by PAUSE.

Hold and release
~~~~~~~~~~~~~~~~

``mm_hold_i`` is the Set-And-Hold-MAC and Set-And-Release-MAC state of the
port's gate list. It is synchronized to the tx clock by two flops and takes
effect only while preemption is active. While it holds:

- the preemptable MAC starts no frame,
- a preemptable frame on the wire is cut at its next legal point, as if an
  express frame were ready, and its next fragment waits for the release,
- a frame that has no legal point left ends normally,
- express frames go out as usual.

Each rise of the synchronized hold while preemption is active counts once in
``TX_MM_HOLDS``, whether or not a frame was cut.

Verify handshake
~~~~~~~~~~~~~~~~

The verify handshake of clause 99 runs in the tx domain on the settings of
``MM_CONTROL``, ``MM_VERIFY_TIME`` and ``MM_VERIFY_LIMIT``. Received verify
and respond mPackets come from the receive side as pulses through two pulse
synchronizers.

.. list-table:: Verify states
   :header-rows: 1

   * - State
     - ``MM_STATUS.VERIFY``
     - Leaves for
   * - start
     - initial
     - sending, when ``PREEMPT_ENABLE`` is set and ``VERIFY_DISABLE`` is not
   * - sending
     - verifying
     - waiting, when the verify mPacket starts on the wire (at the packet
       boundaries of the Transmit section)
   * - waiting
     - verifying
     - succeeded on a good respond mPacket received. When ``MM_VERIFY_TIME``
       ms have passed since the verify mPacket started, sending again if
       fewer than ``MM_VERIFY_LIMIT`` verify mPackets were sent since the
       start state, failed otherwise
   * - succeeded
     - succeeded
     -
   * - failed
     - failed
     -

- ``MM_STATUS.VERIFY`` reads disabled whenever ``VERIFY_DISABLE`` is set,
  whatever the state.
- A change of any merge setting as seen in the tx domain, a link fault
  received (XGMII, local or remote) and a tx reset return the machine to the
  start state. GMII has no link indication, so there only a new setting or a
  tx reset restarts it.
- The millisecond is 125,000 tx cycles on GMII and 156,250 on XGMII.
- A respond mPacket received in any state but waiting is ignored.
- Every good verify mPacket received while ``PREEMPT_ENABLE`` is set and no
  link fault is received asks for one respond mPacket. Verify mPackets that
  arrive before that respond mPacket has started share it. Clearing
  ``PREEMPT_ENABLE`` drops a request not yet sent.

``MM_STATUS.ACTIVE`` is set while preemption is active as defined above. The
status reaches the core domain through a bundled-data crossing, and
``preempt_active_o`` follows it while ``tx_active_o`` is high.

Latest start
~~~~~~~~~~~~

The second word of every copy carries its ``latest_start_t`` in
``side[$bits(latest_start_t)-1:0]``. The framer checks it against the tx
replica time in the cycle in which it picks the copy for the wire, which is 8
tx cycles (GMII) or one tx cycle (XGMII) before the edge that launches the
copy's first data byte. The check applies to express copies and to the first
fragment of preemptable copies. PAUSE frames carry no latest start, and a
continuation fragment is never late. The copy is late when

- its ``gen`` is behind the port's gate generation in the tx domain,
  whatever ``valid`` says: the tx domain's generation minus ``gen``, modulo
  2^15, is 1 to 2^14 - 1. A copy whose ``gen`` is ahead was selected after a
  change that has not yet crossed, and is not late for it. Or
- ``valid`` is set and the replica epoch differs from ``epoch``, or
- ``valid`` is set and the replica time is after the latest start: the
  replica seconds minus ``sec``, modulo 4, is 1 or 2, or it is 0 and the
  replica nanoseconds are greater than ``ns``.

The gate generation of the tx domain follows ``gate_generation_i`` through
a bundled-data crossing that is always busy, and takes a new value at most
200 ns after it changes in the core domain. It is 0 after a tx reset until
the first transfer arrives. The copies in flight at a tx reset are flushed,
so a copy checked in that time carries the current generation and is either
ahead of 0, or behind it and found late needlessly.

A late copy is not sent. Its remaining words are read from its lane and
dropped, it returns a ``tx_record_t`` with ``sent`` = 0 and ``late`` = 1 at
once, in its lane's record order, and it counts in ``TX_LATE_COPIES`` but not
in ``TX_UNDERRUNS``. The wire stays idle, and the next packet is picked in the
following cycles.

Records and counters
~~~~~~~~~~~~~~~~~~~~

A preempted copy returns one tx record, when the FCS of its last fragment has
left, with the timestamp of its first fragment. Its ``frag_end``
(``frag_end_t``) has ``valid`` set and holds ``ts_of`` of the replica time
one line period before the tx clock edge that launches the last FCS byte of
the last fragment onto the pins (GMII), or the column that holds its
terminate character (XGMII, before the shift of a fragment placed four lanes
later), on the reckoning of the egress timestamp, cut to the epoch, the two
low bits of the seconds and the nanoseconds. The last FCS byte thus ends on
the wire 16 ns after ``frag_end`` on GMII and 7 to 16 ns after it on XGMII.
A copy sent whole, a late copy and a copy that ends with an underrun return
``frag_end`` = 0.
Records follow the order in
which copies end or are found late, so an express copy sent between two
fragments returns its record before the preemptable copy it interrupted,
and each lane's records stay in that lane's order.

- ``TX_FRAMES`` and ``TX_OCTETS`` count a preempted copy once at its end,
  with all its data bytes and the FCS. Preambles, delimiters and mCRCs are
  not counted.
- ``TX_MM_FRAGMENTS`` counts every continuation fragment as it starts.
- Verify and respond mPackets are counted nowhere.
- An underrun in any fragment ends the frame there like an underrun of an
  express frame (GMII ``tx_er`` and a wrong FCS, XGMII an error character),
  and the frame returns ``sent`` = 0.

PAUSE
-----

A received frame with destination 01-80-C2-00-00-01, EtherType 0x8808 and
opcode 0x0001 is a PAUSE frame. It is never written to a lane, whatever its
length. When its FCS and length are good and ``CONTROL.PAUSE_RX`` is set,
its quanta (bytes 16 and 17, most significant first) restart the transmit
PAUSE time. From the end of the PAUSE frame plus up to ten line cycles for
the crossing to the tx domain, no copy starts for quanta x 512 bit times (512 ns on
GMII, 51.2 ns on XGMII). A frame already started is finished, and PAUSE
frames of our own still go out. The framer checks the PAUSE time when it
starts a copy, so this holds for a copy whose first words the tag editor
already holds. Quanta 0 ends the time at once.

With ``CONTROL.PAUSE_TX`` set, the core domain compares ``buffer_use_i`` with
the two thresholds. The port becomes congested when ``buffer_use_i`` reaches
``XOFF_THRESHOLD`` and stops being congested when it falls to
``XON_THRESHOLD``. The level is synchronized to the tx clock.

- On becoming congested the MAC sends XOFF with ``PAUSE_QUANTA``.
- While congested it sends XOFF again each time half of ``PAUSE_QUANTA``,
  rounded down, has run since the last XOFF started.
- On leaving congestion it sends XON (quanta 0).

A PAUSE frame goes out at the next frame boundary, ahead of queued copies. It
carries the destination above, ``SOURCE_MAC`` as source, EtherType 0x8808,
opcode 0x0001 and the quanta, padded with zeros to 60 bytes, and it returns
no tx record. A newer request replaces one not yet sent.

An XOFF starts at the tx clock edge that puts its first preamble byte on
GMII (``tx_en`` rises) or the column holding its start character on XGMII,
and the refresh counts from that edge. With MAC merge active, a PAUSE frame
can wait behind a preemptable fragment or another packet on the wire after
the MAC has taken it, and that wait does not shorten the next interval.

A PAUSE frame that a core reset drops before it starts is requested again,
unless a newer request is waiting. The reset also clears ``PAUSE_TX``, which
withdraws the request once the setting reaches the tx clock domain.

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
  byte after the SFD or after the SMD-S of a preemptable frame's first
  fragment (GMII), or the column holding it (XGMII). For an XGMII frame that
  starts on lane 4 that byte sits in lane 4, so the stamp is the column
  edge's time plus 3.2 ns, the wire time of lane 4. The fraction of the
  replica time takes part in that sum before it is dropped.
- Transmit: the time of the tx clock edge that launches the first byte after
  the SFD, or after the SMD-S of a preemptable frame's first fragment (GMII),
  or the column holding it (XGMII) onto the pins. A copy that starts on lane
  4 is stamped with the column edge, 3.2 ns before the wire time of its
  first byte.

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
     - bits 13:0, longest good frame in bytes with FCS. A write above
       2,048 sets 2,048, which is what reads back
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
   * - 0x024
     - ``MM_CONTROL``
     - RW
     - 0x0
     - bit 0 ``PREEMPT_ENABLE`` (pEnable), bit 1 ``VERIFY_DISABLE``
       (disableVerify), bits 3:2 ``ADD_FRAG_SIZE`` (addFragSize); their effect
       is described under MAC merge transmit
   * - 0x028
     - ``MM_VERIFY_TIME``
     - RW
     - 10
     - bits 7:0, verifyTime in ms; 0 acts as 1 and values above 128 act as 128
   * - 0x02C
     - ``MM_VERIFY_LIMIT``
     - RW
     - 3
     - bits 3:0, verify attempts before the status fails; 0 acts as 1
   * - 0x030
     - ``MM_STATUS``
     - RO
     -
     - bits 2:0 ``VERIFY``: 0 disabled, 1 initial, 2 verifying, 3 succeeded,
       4 failed; bit 3 ``ACTIVE``: preemptable frames are fragmented
   * - 0x100 to 0x138
     - receive counters
     - RO
     - 0
     - see below
   * - 0x180 to 0x19C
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
     - frames received without error, reassembled preemptable frames, PAUSE
       frames and frames dropped for lane overflow included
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
     - frames dropped or cut for lack of room in either rx lane FIFO
   * - 0x12C
     - ``RX_MM_ASSEMBLY_ERRORS``
     - discarded assemblies (aMACMergeFrameAssErrorCount)
   * - 0x130
     - ``RX_MM_SMD_ERRORS``
     - unknown delimiters and SMD-C without an open assembly
       (aMACMergeFrameSmdErrorCount)
   * - 0x134
     - ``RX_MM_ASSEMBLY_OK``
     - preemptable frames completed with a good FCS
       (aMACMergeFrameAssOkCount)
   * - 0x138
     - ``RX_MM_FRAGMENTS``
     - continuation fragments accepted (aMACMergeFragCountRx)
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
   * - 0x194
     - ``TX_MM_FRAGMENTS``
     - continuation fragments sent (aMACMergeFragCountTx)
   * - 0x198
     - ``TX_MM_HOLDS``
     - holds of the preemptable MAC (aMACMergeHoldCount)
   * - 0x19C
     - ``TX_LATE_COPIES``
     - copies not sent because their latest start had passed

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
  ``RX_OVERFLOW_DROPS``, ``RX_MM_ASSEMBLY_ERRORS``, ``RX_MM_SMD_ERRORS`` or
  ``TX_UNDERRUNS``.

``MM_STATUS`` shows the transmit side's ``mm_status_t``, which a bundled-data
crossing brings to the core domain within about 20 tx cycles of a change.
``irq_merge_o`` pulses for one core cycle each time its ``VERIFY`` field
changes. After a core reset the field is compared with disabled, so a port
whose status is not disabled pulses once when the crossing delivers it.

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
  PAUSE frame, until both tx lanes (crossing and sideband FIFOs) have
  flushed, the record FIFO is back in
  service and the core is ready, and then starts with the first word of the
  next copy.
- Increments gathered in the line domains during a core reset are kept and
  counted after it. A line domain sees the reset as soon as it is asserted
  and sends no increment until two of its clocks after the reset ends. An
  increment that was already on its way to the core when the reset was
  asserted is lost with the counters.
- The count of records written is cleared by a core reset, and
  ``tx_written_o`` reads zero at the flush that ends it. The records lost
  with the core side belong to copies that the core has forgotten.
- rx reset: the frame on the wire is lost and not counted. The receive lane
  crossing goes back to the last frame boundary of each lane, and
  ``rx_flush_o`` pulses once in the core domain when it has, so that the
  core drops the partial frame (see Receive lane crossing in the clocking
  notes). Frames that had ended but were lost in the MAC or in the lanes
  are given in ``rx_lost_o`` in the same pulse. On GMII the rest of the
  interrupted frame counts as one alignment error, unless its first byte
  after the reset is a preamble byte or an SFD or SMD value. Such a tail is
  taken as a new packet and counted by the rules for that packet, because
  the decoder cannot tell it from a packet that starts in that cycle. The
  settings return to
  their reset values until the next transfer from the core domain. An open
  MAC merge assembly is dropped and not counted, and the continuation
  fragments of its frame that arrive after the reset count as SMD errors.
- For an rx reset, a frame has ended at the rx clock edge where the receive
  MAC counts it. On GMII that is the second edge after the one that samples
  its last byte. On XGMII it is the first edge after the one that samples
  its terminate, or the second when the frame started on lane 4 and its
  terminate is on lane 5, 6 or 7. A reset asserted after that edge finds
  the frame counted, and a frame that goes to a lane is delivered or
  counted as lost, although its last word may still be in the MAC (see
  Receive lane crossing in the clocking notes). A reset asserted before
  that edge loses the frame uncounted. A preemptable frame ends in the
  same way with its final fragment.
- tx reset: the frame on the wire is cut (``tx_en`` falls, or XGMII goes idle)
  and the copies in the tx lanes (core-side FIFO, crossing and sideband) are
  lost, with no tx record. The tx
  record FIFO flushes too, so records not yet taken by the core are lost,
  and the count of records written keeps its value through the reset.
  ``tx_active_o`` is low until the flush ends and ``tx_flush_o`` pulses once
  then. PAUSE time and the deficit idle count restart from zero. A
  preemptable copy that waits between fragments is lost with the others. The
  frame number restarts at 0 and the verify handshake at its start state.
- An rx or tx reset alone keeps the increments that its domain gathered
  before the reset, and they are counted as they would have been without
  it. They are cleared only when the line domain and the core are both in
  reset. A PAUSE frame, verify mPacket or respond mPacket that
  ended before an rx reset alone still acts on the tx side.
- A core reset while a preemptable frame waits between fragments gives that
  frame up with no record and no count. The partner discards the open
  assembly when the next SMD-S arrives.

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
   * - ``MAX_LENGTH`` writes of 9,000, 0x10100, 2,047 and 2,048, then with
       2,048 a frame of exactly 2,048 bytes with FCS, frames of 2,049 to
       2,057 bytes, 9,000 and 9,600-byte frames and a short frame after
       them, and with 1,000 a 9,000-byte frame
     - read back 2,048, 2,048, 2,047, the limit frame delivered good, every
       longer one cut with ``eop_error`` within 128 words (63 words with
       1,000), ``RX_OVERSIZE``, the next frame good
   * - 40 minimum frames and 20 of 60 to 1,518 bytes back to back at the
       minimum gap (5 bytes before alignment on XGMII), core reading at random
     - every frame delivered with its data and timestamp
   * - XGMII start on lane 4, terminate on every lane from both start lanes
     - every frame delivered
   * - 64 pairs of XGMII frames, one started on lane 0 and one on lane 4
     - the mean stamp error (stamp less wire time of the first byte) of the
       lane 4 frames within 1.6 ns of that of the lane 0 frames
   * - core stalled while six frames arrive
     - each frame delivered whole or counted as overflow, cut frames counted
   * - 40 minimum frames, 40 of 60 to 75 bytes and 12 of 60 to 1,518 bytes
       sent back to back
     - start-to-start time equals line rate within one line cycle, every gap
       12 (GMII) or 9 to 15 bytes (XGMII)
   * - on each tx lane, a word written in the cycle after the core-side FIFO
       reads the lane's last queued word, once in the middle of a 1,000-byte
       copy and once as the first word of the next copy
     - the word is taken in that cycle, every copy leaves whole and in
       order, words enter the crossing in order
   * - every VLAN and R-tag operation on untagged, tagged and R-tagged
       frames, and a 60-byte frame that loses its tag
     - bytes on the wire equal the model, FCS, tx record and egress timestamp
   * - PAUSE received with quanta, long PAUSE then XON
     - no start before the wire time of the PAUSE frame's last FCS byte
       plus the PAUSE time, start within 400 ns after it, XON releases at
       once
   * - PAUSE received 300 ns before the end of a 1,500-byte copy, with the
       next copy's first words already in the tag editor
     - the next copy starts no earlier than the wire time of the PAUSE
       frame's last FCS byte plus the PAUSE time, and within 400 ns after it
   * - buffer use crossing the thresholds
     - no PAUSE below XOFF, XOFF content, refresh at half the quanta, XON at
       the XON threshold
   * - XGMII local fault received
     - remote fault sent back, no frame until the fault clears, status bit
   * - core not ready, rx reset, tx reset and core reset in mid-frame, and
       an underrun
     - drops counted, one flush pulse, no record for lost copies, traffic
       resumes, register access in the first cycle after core reset
   * - core stalled until five complete frames fill the express half of the
       core-side RAM and the first words of a sixth frame and its sideband
       entry wait in the crossing FIFOs, then an rx reset, and again with a
       core reset once the sixth frame has been counted as an overflow
     - rx reset: the five frames delivered whole after the flush handshake,
       one flush pulse, the cut frame never delivered. Core reset: no word
       delivered during the reset, the RAM empty, one not-ready drop. After
       each, a register access in the first cycle and traffic resumes.
   * - core reset held while the frame in progress and the next one end
     - two not-ready drops counted after the reset and no other count
   * - tx reset and core reset while copies are on the wire, in the tag
       editor, the crossing, the core-side FIFO and the sideband FIFO, with
       two new copies written from the first cycle of service
     - the first word is taken in the first cycle of service, the new copies
       leave with their own bytes and edits and return the only records
   * - core reset while a 1,500-byte copy is on the wire and another waits,
       then a copy written before the core is ready
     - the cut frame ends with an error, the waiting copy is never sent, no
       record, nothing starts before the core is ready, one underrun counted

The same testbench covers MAC merge transmit. Its monitor decodes every
packet on the wire from Table 99-1 and reassembles fragments as a link
partner would, computing FCS and mCRC with its own bitwise CRC. For every
packet it checks the preamble length, the delimiter, the frame number and
frag count sequence, the CRC, the minimum fragment sizes and the gap. Whole
frames are then compared with the model and the tx records as above, per
lane, and the merge counters at the end.

.. list-table:: MAC merge transmit cases
   :header-rows: 1

   * - Case
     - Checked
   * - a 1,200-byte preemptable frame and a 100-byte express frame queued as
       it starts, at every ``ADD_FRAG_SIZE``
     - packets S, E, C in that order, first fragment exactly the minimum on
       GMII from ``ADD_FRAG_SIZE`` 1 on, a multiple of 8 bytes on XGMII
   * - three express frames queued during one preemptable frame
     - packets S, E, E, E, C
   * - preemptable frames of 119 and 120 data bytes with an express frame
       queued as each starts
     - the first is not cut, the second (GMII) is cut into 60 and 60 bytes
   * - hold before a preemptable frame, then hold in mid-frame with an
       express frame, release
     - no start while held, cut at the next point, express frame sent, no
       continuation until the release
   * - a 1,518-byte frame with ten express frames queued 150 byte times
       apart
     - at least six fragments, the frag count wraps
   * - 16 (GMII) or 40 (XGMII) preemptable frames of 60 to 1,518 bytes with
       express frames and holds at random times, at a random
       ``ADD_FRAG_SIZE``
     - every packet and frame as above, records, timestamps of the first
       fragment, ``TX_MM_FRAGMENTS`` and ``TX_MM_HOLDS``
   * - copies of both lanes with a latest start passed, of another epoch,
       and in time
     - late records on both lanes and nothing on the wire, the copies in
       time sent, ``TX_LATE_COPIES``, no underrun
   * - verify with a partner that answers, a verify from the partner, one
       unanswered attempt of 1 ms
     - verify mPacket, status verifying then succeeded, active,
       ``irq_merge_o``, respond mPacket sent, status failed after 1 ms,
       initial with preemption off
   * - underrun in a continuation fragment after an express frame
     - the fragment ends with an error, express record sent, preemptable
       record not sent, one underrun counted
   * - PAUSE received while a held frame waits between fragments, then an
       express and a preemptable frame queued and the hold released
     - the continuation goes out during the PAUSE time, the new frames after
       it
   * - hold while preemption is off
     - the preemptable frame goes out behind the SFD, no hold counted
   * - tx reset while a held frame waits between fragments
     - the next frames are whole, the frame number restarts at 0

``dv/mac/tb_mac_merge_reset_gmii``, ``dv/mac/tb_mac_merge_reset_xgmii``,
``dv/mac/tb_mac_xoff_preempt_gmii`` and ``dv/mac/tb_mac_xoff_preempt_xgmii``
run the same testbench on three seeds each, with only the cases below.

.. list-table:: MAC merge reset cases
   :header-rows: 1

   * - Case
     - Checked
   * - underrun in the first fragment of a preemptable frame, no express
       frame queued
     - one SMD-S packet ending with an error, a record with sent and late
       clear on the preemptable lane, one underrun counted, the rest of the
       copy dropped, the next frame whole behind the next frame number
   * - core reset while a held preemptable frame waits between fragments,
       the hold released during the reset, a read in the first cycle after
       the reset
     - the read answered with the reset value, no packet before the core is
       ready, no continuation and no record for the frame given up, the next
       SMD-S one frame number on, counters and merge counters from zero
   * - XOFF refresh while preemptable frames are cut by express frames at
       random times, buffer use held above ``XOFF_THRESHOLD`` for three and a
       half refresh periods
     - XOFF and XON content, every XOFF starting at least half of
       ``PAUSE_QUANTA`` after the previous one and before the partner's PAUSE
       time runs out, every frame and record, the counters

``dv/mac/tb_ts_fifo`` covers the host timestamp FIFO.

``dv/mac/tb_tx_written_gmii`` and ``dv/mac/tb_tx_written_xgmii`` check the
count of records written together with the egress tx tracker, on three seeds
each from a random register state of ``mtn_port``. The testbench feeds
copies of 60 to 300 bytes on both lanes, keeps the tracker from taking
records for most of each round so that they stay in the record FIFO, and
resets the tx side after a random number of copies have left the wire, in
mid-frame or between frames. A copy has left the wire when its monitor has
seen every byte and a good FCS.

.. list-table:: Records written cases
   :header-rows: 1

   * - Case
     - Checked
   * - 24 rounds of copies and a tx reset, up to 6 copies per lane
     - at each ``tx_flush_o`` the count per lane equals the copies that
       left the wire since the previous flush, each copy that left the wire
       is sent (from its record before the flush, with the lost-record
       marks after it), every other copy is a port-reset drop, the
       tracker's sent and drop counters
   * - every eighth round, express copies between copies that are not
       made late by a latest start in another epoch, all records held, the
       reset after every copy has been through the MAC
     - the late copies are port-reset drops, the count includes their
       records
   * - at every flush
     - each known bit of ``tx_sent_o`` against the outcomes of the records
       written, in lane order
   * - core reset with records in the FIFO, in the middle of the rounds
     - ``tx_written_valid_o`` low in the first cycle after the reset, count
       zero at the flush that follows, and exact counts in the next rounds

``dv/mac/tb_mm_rx`` checks the MAC merge receive side on both widths at
once, with the decoders and ``mtn_mac_rx`` behind a byte-level link partner
and lane FIFO models, and the merge registers on ``mtn_mac_counters``. The
partner builds mPackets from Table 99-1 and the CRC rule above, and a model
written from this section predicts every delivery and counter. Timestamps are
checked against the sampling edge of the first byte after the delimiter. Two
more instances loop the transmit pins of a whole ``mtn_port`` back to its
receive pins, one per width, so that the two halves of the sublayer must agree
on the wire. It runs on two seeds.

.. list-table:: MAC merge receive cases
   :header-rows: 1

   * - Case
     - Checked
   * - express frames and unfragmented preemptable frames, random frame
       numbers, XGMII starts on lanes 0 and 4
     - frames on their lanes, data, length, timestamps, counters
   * - 50 frames of up to 1,518 bytes in up to 8 fragments with up to two
       express frames between fragments, core reading at full and reduced rate
     - express frames at once on lane 0, reassembled frames on lane 1
   * - ten fragments of one frame
     - frag count wraps modulo 4
   * - verify and respond mPackets, good and with a bad mCRC, an FCS, 65
       bytes, a symbol error
     - one pulse per good mPacket, none for the others
   * - SMD-C without SMD-S, wrong frag count, unknown frag count code, wrong
       frame number, bad mCRC on the first and on a middle fragment, bad
       final FCS, a 44-byte middle and first fragment, SMD-S before the final
       fragment, symbol error, unknown SMD, assembly over ``MAX_LENGTH``, core
       not ready at the SMD-S, the stale frame across a frame count wrap of
       the protocol model, each followed by a good frame
     - assembly, SMD, fragment and frame counters per the tables, nothing
       good on lane 1 from a bad assembly, closing words with ``eop_error``,
       a four-word closed frame after the short first fragment
   * - 60 random steps mixing all of the above
     - the model's deliveries and counters
   * - 80 random steps under random reading rates and lane flushes, then a
       clean run
     - every frame without ``eop_error`` is one the model expects, in order,
       and the clean run is exact
   * - core stops reading while two 700-byte frames arrive
     - the first cut with ``eop_error``, the second dropped, two overflows,
       later frames whole
   * - lane flush between two fragments, rx reset in mid-fragment
     - nothing written after the flush, not-ready count, no frame of the cut
       assembly, one alignment error on GMII, orphan continuation counted as
       SMD error, next frame whole
   * - merge registers: reset values, access in the first cycle after reset,
       field widths, verify time and limit ends, read-only status
     - values read and sent to the tx settings, status interrupt once per
       change, new counters and the error interrupt
   * - port looped back on itself with preemption enabled and verification
       on, six long preemptable copies each overtaken by an express copy
     - verification succeeds against itself, every frame back unchanged on
       its lane, fragments sent equal fragments received, no assembly or SMD
       error, frame counters
