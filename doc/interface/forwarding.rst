Forwarding pipeline
===================

The forwarding pipeline (``mtn_fwd_pipeline``) takes the first cell of every
frame from the store and returns one forwarding decision for it. It accepts
one header in every cycle with no backpressure and answers each header exactly
seven cycles later (``FWD_LATENCY``), so decisions leave in header order. The
pipeline parses the header, classifies its VID, looks up the VLAN table, the
FDB and both stream identification tables, applies the trap and filter rules,
and picks the class.

The tables are kept in RAM. Software reaches them through the table command
interface, and the FDB is also written by hardware learning and aging. None of
this maintenance ever delays a lookup: commands, learning and aging use only
cycles in which no header reads the tables.

.. list-table:: Table sizes
   :header-rows: 1

   * - Table
     - Cell switch
     - Drive bridge
     - Organization
   * - VLAN table (``TBL_VLAN``, 0x02)
     - 4,096 VIDs
     - 4,096 VIDs
     - indexed by VID
   * - FDB (``TBL_FDB``, 0x01)
     - 4,096 entries
     - 4,096 entries
     - 1,024 sets x 4 ways, hashed
   * - Stream identification (``TBL_STREAM_ID``, 0x03)
     - 2 x 1,024 sets x 4 ways, 32-entry CAM
     - 2 x 64 sets x 4 ways, 32-entry CAM
     - hashed, shared overflow CAM
   * - Stream configuration (``TBL_STREAM_CFG``, 0x04)
     - 1,024 handles
     - 128 handles
     - indexed by stream handle

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``hdr_valid_i``, ``hdr_i``
     - in
     - One header per cycle at most (``hdr_req_t``). Only the host header
       fields of a frame from the host port (port ``N_LINE_PORTS``) are used.
       The ingress timestamp is not used.
   * - ``dec_valid_o``, ``dec_o``
     - out
     - One decision (``decision_t``) seven cycles after each header
   * - ``learn_valid_i``, ``learn_i``
     - in
     - Learning request from commit, one per cycle at most, no backpressure
   * - ``tbl_req_i``, ``tbl_rsp_o``
     - in, out
     - Table commands for tables 0x00 to 0x0F
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - Registers of region 0x03000
   * - ``init_done_o``
     - out
     - High once the table sweep after reset has finished
   * - ``irq_learn_drop_o``
     - out
     - High for one cycle after each cycle in which a learning request was
       dropped

Headers must not arrive before ``init_done_o`` is high. The port of a header
is at most ``N_LINE_PORTS``.

Parsing
-------

The parser reads the first ``header_bytes`` bytes of the header. Bytes past
that count read as zero. MAC addresses are written with the first byte on the
wire as the most significant byte (01-80-C2-00-00-0E is 0x0180C200000E).
Multi-byte fields are big-endian.

* The destination address is bytes 0 to 5 and the source address bytes 6 to
  11.
* The field at byte 12 is an outer VLAN tag when it holds 0x8100 or the S-tag
  TPID (``S_TPID``, 0x88A8 after reset). Its TCI gives PCP (bits 15 to 13),
  DEI (bit 12) and VID (bits 11 to 0).
* After an outer tag, a field of 0x8100 is an inner tag. Its TCI is skipped.
  A third tag is not recognized.
* After the tags, a field of 0xF1C1 is an R-tag of six bytes. The sequence
  number is in its last two bytes.
* The next field is the EtherType. 0x88F7 is gPTP and 0x88CC is LLDP.
* The gPTP message type is the low nibble of the first byte after the
  EtherType, and the sequence ID is bytes 30 and 31 after it.
* A destination of 01-80-C2-00-00-00 to 01-80-C2-00-00-0F is a reserved
  link-local address. Its low nibble selects a bit of ``LINK_LOCAL_TRAP``.

A header is malformed when ``header_bytes`` is smaller than the end of the
EtherType field, or, for gPTP, smaller than the end of the sequence ID. Every
frame received on a line port is long enough, so in practice only short host
frames can be malformed.

The outer tag decides the frame's classification.

* A frame is VLAN-tagged when it has an outer tag with a non-zero VID. Its
  VID is that VID.
* A frame is priority-tagged when its outer tag has VID 0. It takes the PVID
  of its ingress port, like an untagged frame.
* PCP and DEI come from the outer tag when there is one. Otherwise PCP is the
  port's default PCP and DEI is 0.

Decision rules
--------------

The rules are applied in this order, and the first that matches decides the
destination set. Line frames come from ports 0 to ``N_LINE_PORTS - 1`` and
host frames from port ``N_LINE_PORTS``.

#. A host frame whose metadata has ``use_mask`` set bypasses lookup and trap.
   Its destination set is the metadata mask without the host port.
#. A malformed header is dropped with ``DROP_FILTER``.
#. A gPTP line frame goes to the host port only, with host reason ``PTP``.
#. An LLDP line frame goes to the host port only, with host reason ``LLDP``.
#. A line frame to a reserved link-local address goes to the host port with
   host reason ``LINK_LOCAL`` when its bit of ``LINK_LOCAL_TRAP`` is set, and
   is dropped with ``DROP_FILTER`` otherwise.
#. A frame that its port's acceptable frame types refuse is dropped with
   ``DROP_FILTER``. Tagged-only refuses untagged and priority-tagged frames.
   Untagged-only refuses VLAN-tagged frames.
#. With ingress filtering on, a frame whose port is not a member of its VID
   is dropped with ``DROP_FILTER``.
#. Otherwise the frame is forwarded. The lookup mask is ``BC_MASK`` for the
   broadcast address, the FDB entry's port mask on an FDB hit, and otherwise
   ``MC_FLOOD_MASK`` for a multicast address or ``UC_FLOOD_MASK`` for a
   unicast address. The destination set is the lookup mask and the VID's
   member mask, without the ingress port. An FDB entry for the broadcast
   address is never used.

After the rules, ``to_host`` is the host bit of the destination set. The host
reason is ``PTP``, ``LLDP`` or ``LINK_LOCAL`` for the traps. For a forwarded
frame that reaches the host it is ``FORWARD`` on an FDB hit and ``UNKNOWN``
for a miss or a broadcast. Whenever the host bit is clear the reason reads
``FORWARD``. A frame with an empty destination set and no other drop reason
gets ``DROP_NO_DEST``. A dropped frame always has an empty destination set.

The class is chosen in this order:

#. the metadata class of a host frame whose ``class_valid`` is set,
#. the stream configuration's class when the frame matched a stream whose
   entry has its class override set,
#. the ingress port's PCP-to-class map applied to the frame's PCP.

Decision fields
---------------

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``head``, ``port``, ``preempt``
     - Copied from the header
   * - ``dest``, ``drop``, ``to_host``, ``host_reason``, ``tclass``
     - From the rules above
   * - ``stream_valid``, ``stream``
     - Result of stream identification, also for dropped frames. The handle
       is 0 when there is no match.
   * - ``vid``, ``pcp``, ``dei``
     - The classified VID, PCP and DEI
   * - ``vlan_tagged``, ``priority_tagged``
     - As defined under parsing. For a host frame sent with ``use_mask``,
       ``vlan_tagged`` is set for any outer tag, VID 0 included, and
       ``priority_tagged`` is 0, so that commit keeps the tag unchanged.
   * - ``untag_mask``
     - The VID's untagged mask. For a host frame sent with ``use_mask`` it is
       0 when the frame has an outer tag and all ports otherwise, so that the
       frame leaves as it was sent.
   * - ``rtag_valid``, ``rtag_seq``
     - R-tag found and its sequence number, 0 without an R-tag
   * - ``learn``
     - Set when rule 8 decided the frame (also with an empty destination
       set), the port has learning enabled and the source address is neither
       multicast nor zero
   * - ``src_mac``
     - Source address
   * - ``ptp_event``
     - A gPTP line frame that is not malformed, with message type 0 to 3
       (Sync, Delay_Req, Pdelay_Req, Pdelay_Resp)
   * - ``ptp_msg_type``, ``ptp_seq_id``
     - For gPTP frames, 0 for all others
   * - ``ts_req``, ``ts_tag``
     - From the metadata of host frames, 0 for line frames

Set hash
--------

The FDB and both stream tables place a key by the same hash. The key is 60
bits, ``{VID, MAC}``, with the VID in bits 59 to 48. The hash is the CRC-16
with polynomial x^16 + x^12 + x^5 + 1 (0x1021), a start value of zero, no
reflection and no final inversion, fed with key bit 59 first. In each step the
register shifts left by one, and 0x1021 is added when the bit shifted out
differs from the key bit. A table of 2^n sets uses the low n bits of the CRC
as its set number.

.. list-table:: Hash examples
   :header-rows: 1

   * - VID
     - MAC
     - CRC
     - Set of 1,024
     - Set of 64
   * - 0x001
     - 00-11-22-33-44-55
     - 0x9BE1
     - 993
     - 33
   * - 0x064
     - 01-80-C2-00-00-0E
     - 0xAAAE
     - 686
     - 46
   * - 0xFFF
     - FF-FF-FF-FF-FF-FF
     - 0xEB6C
     - 876
     - 44

Stream identification
---------------------

One table is keyed by the destination address and the frame's VID, the other
by the source address and the VID. Both are looked up for every header. A
32-entry CAM holds the keys of either type that found their set full, and its
two match ports serve both lookups in the same cycle. A destination match
takes precedence over a source match.

Software inserts and deletes by key. An insert goes to the lowest free way of
the key's set, or to the lowest free CAM entry when the set is full, and fails
with ``TBL_FULL`` when both are full. A key that is already held in its table
or in the CAM gives ``TBL_EXISTS`` and the index of the existing entry. Keys
are never moved between the ways and the CAM, so a CAM entry stays there until
it is deleted. ``STREAM_CAM_ENTRIES`` counts the CAM entries in use.

FDB
---

Each FDB entry holds a key, a port mask, a static bit and a hit bit. A
learned entry has a single port in its mask, and a multicast entry written by
software can have several. One destination lookup is done per header.

Learning
~~~~~~~~

Commit sends a learning request (address, VID, port) for good frames whose
decision allowed it. Requests wait in a queue of eight, and one more can be
in service. A request that finds the queue full is dropped and counted in
``LEARN_QUEUE_DROPS``. A request is served as follows:

* When the key is in the FDB as a static entry, nothing changes.
* When the key is in the FDB as a learned entry, its port mask becomes the
  request's port and its hit bit is set. A station that moved is updated this
  way.
* Otherwise the key is written to the lowest free way of its set as a learned
  entry with its hit bit set. When the set is full the request is dropped and
  counted in ``LEARN_FULL_DROPS``.

Without headers a request takes at most five cycles. The store offers at
most one header per write slot of four cycles, so a request waits at most one
cycle for each of its two table accesses and takes at most seven cycles. That
is 51 million requests per second, above the 41.7 million frames per second
that the ports can offer.

Aging
~~~~~

An aging pass visits every set in order. For every learned entry it clears
the hit bit when the bit is set and removes the entry when it is clear, so an
entry that is not refreshed disappears at the second pass after its last
learning request. Static entries never age.

A pass starts every ``AGE_TIME`` x 4,096 core cycles (11.4 us at 360 MHz).
When a pass is still running at that time, the next one starts as soon as it
ends. ``AGE_TIME`` = 0 stops the timer and clears it. A running pass, and a pass
that was already due, are still completed. ``AGE_PASSES`` counts completed passes. A pass takes at least 4,096
cycles, more while headers arrive.

Maintenance order
-----------------

Table commands, learning requests and aging steps of the FDB are served one at
a time, with a command first, then the oldest learning request, then the next
aging step. Each reads the set, decides and writes the set back with no other
FDB change in between, so they never overwrite each other. Each of them waits
for free cycles, so a long run of headers in consecutive cycles holds them
back for as long as it lasts.

When maintenance and lookups meet on one entry:

* A header presented in the cycle in which ``tbl_rsp_o.done`` is high, or
  later, sees the command's change. A header presented while the command is in
  progress sees either the old or the new entry, never part of each, because
  every entry is written in one cycle.
* A learning request takes effect in the same way, at some time after it was
  received that depends on the header traffic.
* A software insert of a key that is present replaces the entry, static or
  learned, and answers ``TBL_OK``. Learning never changes a static entry, so
  software can pin an address to a port against learning.
* An insert, delete or learning request in the same set as a running command
  is applied in the order in which they were taken, so the last one wins.

Table commands
--------------

Every command answers with one ``tbl_rsp_o`` pulse. Commands wait until the
sweep after reset has finished. A table number 0x00 or 0x05 to 0x0F answers
``TBL_BAD_TABLE``. An operation that a table does not support, an index out
of range or a stream handle of ``N_STREAMS`` or more answers
``TBL_BAD_INDEX`` and changes nothing.

.. list-table:: Operations
   :header-rows: 1

   * - Table
     - WRITE
     - READ
     - INSERT
     - DELETE
     - LOOKUP
   * - ``TBL_FDB``
     - by index
     - by index
     - by key
     - by key
     - by key
   * - ``TBL_VLAN``
     - by VID
     - by VID
     - no
     - no
     - no
   * - ``TBL_STREAM_ID``
     - no
     - by index
     - by key
     - by key
     - by key
   * - ``TBL_STREAM_CFG``
     - by handle
     - by handle
     - no
     - no
     - no

INSERT and LOOKUP return the index of the entry. DELETE returns the index of
the removed entry. A failed INSERT with ``TBL_FULL`` returns the index of way
0 of the full set.
READ and LOOKUP return the entry in the data words. ``TBL_NOT_FOUND`` is the
answer to a DELETE or LOOKUP of an absent key.

.. list-table:: Index formats
   :header-rows: 1

   * - Table
     - Index bits
   * - ``TBL_FDB``
     - 11:10 way, 9:0 set, 15:12 zero
   * - ``TBL_STREAM_ID``, way entry
     - 13 table (0 destination, 1 source), 12 zero, 11:10 way, 9:0 set,
       15:14 zero
   * - ``TBL_STREAM_ID``, CAM entry
     - 13 table, 12 one, 4:0 entry, 15:14 and 11:5 zero
   * - ``TBL_VLAN``
     - 11:0 VID, 15:12 zero
   * - ``TBL_STREAM_CFG``
     - stream handle

In the entry layouts below, bit n is bit n of the 256-bit shadow data (word 0
holds bits 31 to 0). Bits not listed are written as zero and read as zero.
Port masks read as zero above the host port.

.. list-table:: ``TBL_FDB`` entry
   :header-rows: 1

   * - Bits
     - Field
     - Notes
   * - 47:0
     - MAC address
     - the key
   * - 59:48
     - VID
     - the key
   * - 106:96
     - port mask
     -
   * - 125
     - hit
     - Set by INSERT. WRITE takes it from the data.
   * - 126
     - static
     -
   * - 127
     - valid
     - Set by INSERT. WRITE takes it from the data.

.. list-table:: ``TBL_STREAM_ID`` entry
   :header-rows: 1

   * - Bits
     - Field
     - Notes
   * - 47:0
     - MAC address
     - destination or source address, the key
   * - 59:48
     - VID
     - the key
   * - 64
     - table
     - 0 destination key, 1 source key
   * - 105:96
     - stream handle
     -
   * - 127
     - valid
     - read only, set by INSERT

.. list-table:: ``TBL_VLAN`` entry
   :header-rows: 1

   * - Bits
     - Field
   * - 10:0
     - member port mask
   * - 26:16
     - untagged port mask

.. list-table:: ``TBL_STREAM_CFG`` entry
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - class override valid
   * - 6:4
     - class

Registers
---------

Registers are 32 bits. Writes take the whole word and ignore the byte
strobes. An offset not listed, and a write to a read-only register, answer
with an error and change nothing. Counters wrap, and any write clears them.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``STATUS``
     - RO
     - 0
     - Bit 0: the table sweep has finished
   * - 0x004
     - ``S_TPID``
     - RW
     - 0x88A8
     - Bits 15:0: TPID of an outer S-tag
   * - 0x008
     - ``LINK_LOCAL_TRAP``
     - RW
     - 0
     - Bit n traps 01-80-C2-00-00-0n to the host, and a clear bit drops it
   * - 0x010
     - ``UC_FLOOD_MASK``
     - RW
     - line ports
     - Ports that receive unknown unicast
   * - 0x014
     - ``MC_FLOOD_MASK``
     - RW
     - line ports
     - Ports that receive multicast without an FDB entry
   * - 0x018
     - ``BC_MASK``
     - RW
     - line ports
     - Ports that receive broadcast
   * - 0x020
     - ``AGE_TIME``
     - RW
     - 26,367,188
     - Aging period in units of 4,096 core cycles (300 s after reset), 0 stops
       aging
   * - 0x024
     - ``AGE_PASSES``
     - counter
     - 0
     - Completed aging passes
   * - 0x028
     - ``LEARN_QUEUE_DROPS``
     - counter
     - 0
     - Learning requests dropped because the queue was full
   * - 0x02C
     - ``LEARN_FULL_DROPS``
     - counter
     - 0
     - Learning requests dropped because the set was full
   * - 0x030
     - ``FDB_ENTRIES``
     - RO
     - 0
     - Bits 12:0: valid FDB entries
   * - 0x034
     - ``STREAM_CAM_ENTRIES``
     - RO
     - 0
     - Bits 5:0: stream keys held in the CAM
   * - 0x100 + 4p
     - ``PORT_CFG[p]``
     - RW
     - 0x00080001
     - Port p from 0 to ``N_LINE_PORTS`` (the host port is the last)
   * - 0x200 + 4p
     - ``PCP_MAP[p]``
     - RW
     - 0x00FAC688
     - Class of PCP i in bits 3i+2:3i (identity after reset)

.. list-table:: ``PORT_CFG`` fields
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 11:0
     - PVID
     - 1
     - VID of untagged and priority-tagged frames
   * - 14:12
     - default PCP
     - 0
     - PCP of untagged frames
   * - 17:16
     - acceptable frame types
     - 0
     - 0 all, 1 tagged only, 2 untagged and priority-tagged only, 3 all
   * - 18
     - ingress filtering
     - 0
     - Drop frames whose port is not a member of their VID
   * - 19
     - learning
     - 1
     - Decisions of this port may allow learning

Reset and initialization
------------------------

After reset the pipeline sweeps its RAMs for 4,096 cycles and then raises
``init_done_o``. The sweep clears every FDB entry, stream table entry, CAM
entry and stream configuration, and every VLAN entry except VID 1, which has
every port as a member and in its untagged mask. With the register defaults a
switch after reset therefore floods every frame to all line ports in VLAN 1
and learns addresses. Registers are served from the first cycle after reset,
and table commands given during the sweep are answered after it. A reset
empties the learning queue and stops a running aging pass.

Verification
------------

The unit testbench ``tb_fwd_pipeline`` checks every decision against a model
written from this section, with one header per cycle or random gaps. It
covers random keys in the FDB and stream tables, a full FDB set, CAM overflow
until inserts fail, duplicate inserts, deletes, reads and lookups, table
commands racing lookups (both outcomes accepted while the command runs),
learning queue overflow, learning into a full set, moves and static entries,
two aging passes with refreshes between them, VLAN membership, frame types,
the PCP map and the trap rules. It ends with a reset in the middle of headers,
learning requests and a table command, and checks the register access in the
first cycle after it, the reset values, writes to the read-only registers
(refused, values unchanged) and the decisions that follow. It runs
one pipeline at each variant's size (the cell switch with 16 stream sets, so
that sets and the CAM fill quickly) from a random register state on three
seeds.

``tb_fwd_stream_load`` inserts random destination-keyed streams up to the
variant's stream count, looks each of them up and deletes them all again.
Both sizes accept every stream. Both testbenches also build and pass in
Verilator with assertions on.

.. list-table:: Stream table load with random destination keys
   :header-rows: 1

   * - Variant
     - Streams
     - Sets
     - Accepted
     - In the CAM (seed 1, seed 2)
   * - Cell switch
     - 1,024
     - 1,024
     - 1,024
     - 4, 1
   * - Drive bridge
     - 128
     - 64
     - 128
     - 2, 4

Synthesis of the pipeline at the cell switch size, with the tables in RAM
macros, meets the 2.78 ns clock at the slow corner by its own estimate of the
layout (about 54,000 cells, 12,000 of them registers). The pipeline alone has
not been placed and routed.
