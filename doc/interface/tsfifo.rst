Host timestamp FIFO
===================

The host timestamp FIFO (``mtn_ts_fifo``) hands gPTP timestamps to software.
It sits in the core domain and takes two kinds of event, both
``ts_event_t``: gPTP event messages received on a line port (from commit) and
copies transmitted with a host timestamp request (from the egress side).
Software reads them in arrival order over the register bus, region
``REGION_TSFIFO`` (0x02000).

Ports
-----

.. list-table:: ``mtn_ts_fifo``
   :header-rows: 1

   * - Port or parameter
     - Description
   * - ``DEPTH``
     - entries in the FIFO (64)
   * - ``clk_i``, ``rst_ni``
     - core clock and its synchronized reset
   * - ``rx_valid_i``, ``rx_event_i``
     - gPTP event received, no backpressure
   * - ``tx_valid_i``, ``tx_event_i``
     - tagged copy transmitted, no backpressure
   * - ``reg_req_i``, ``reg_rsp_o``
     - register bus of region 0x02000
   * - ``irq_not_empty_o``
     - level, high while the FIFO holds an entry
   * - ``irq_overflow_o``
     - one-cycle pulse in every cycle that loses an event

Input and overflow
------------------

Both inputs may be valid in the same cycle. Events enter a two-entry input
stage, the received event ahead of the transmitted one, and the stage moves
one event per cycle into the FIFO. An event that finds the stage full is
lost, counted in ``OVERFLOW_COUNT`` and flagged in ``STATUS``. So nothing is
lost while the two inputs together bring at most one event per cycle on
average and the FIFO has room, and the FIFO and the stage hold ``DEPTH`` + 2
events before the first loss.

Entry and reads
---------------

An entry is read as three words. A read of ``ENTRY_POP`` returns word 0 of
the oldest entry, removes it from the FIFO and latches its timestamp, which
``ENTRY_NS`` and ``ENTRY_SEC`` return until the next read of ``ENTRY_POP``. A
read of ``ENTRY_POP`` on an empty FIFO returns 0 and clears the latched
timestamp. Since each read of ``ENTRY_POP`` is one access on the register
bus, an entry is never split or read twice.

.. list-table:: Registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``STATUS``
     - RO, bit 1 W1C
     - 0x0
     - bit 0 not empty, bit 1 overflow (sticky), bits 15:8 entries in the
       FIFO, not counting the input stage
   * - 0x004
     - ``OVERFLOW_COUNT``
     - RO, write clears
     - 0x0
     - events lost, 32 bits
   * - 0x010
     - ``ENTRY_POP``
     - RO, read pops
     - 0x0
     - word 0 of the oldest entry
   * - 0x014
     - ``ENTRY_NS``
     - RO
     - 0x0
     - bits 29:0, nanoseconds of the latched timestamp
   * - 0x018
     - ``ENTRY_SEC``
     - RO
     - 0x0
     - bits 31:16 step epoch, bits 15:0 low 16 bits of the seconds

.. list-table:: ``ENTRY_POP`` word
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 31
     - valid
     - 1 when an entry was popped
   * - 30
     - egress
     - 0 received, 1 transmitted
   * - 29
     - host_tagged
     - 1 when bits 15:0 hold the host's timestamp tag
   * - 28
     -
     - 0
   * - 27:24
     - port
     - line port of the event
   * - 23:20
     - msg_type
     - gPTP message type
   * - 19:16
     -
     - 0
   * - 15:0
     - seq_id_or_tag
     - gPTP sequence id, or the host tag in bits 7:0

Byte strobes are ignored and registers are written as whole words. A write
to ``ENTRY_POP``, ``ENTRY_NS`` or ``ENTRY_SEC``, and an access to any other
offset in the region, answer with an error and have no effect, so a write to
``ENTRY_POP`` pops nothing. A loss and a write that clears
the overflow flag in the same cycle leave the flag set. A loss and a write to
``OVERFLOW_COUNT`` in the same cycle leave the count at the new losses.

Verification
------------

``dv/mac/tb_ts_fifo`` checks every entry against a queue model: reset values
and an access in the first cycle after reset, both inputs in one cycle, a
four-cycle burst of both inputs that loses exactly three events (count,
interrupt pulses, order of the kept ones), random traffic with reads, filling
past ``DEPTH`` + 2, the sticky flag and count clear, pops of an empty FIFO,
and writes to the entry words, which must end with an error and pop nothing.
