Host port
=========

The host port is a pair of 64-bit AXI4-Stream interfaces in the core clock
domain. Frames go in both directions without FCS, and a metadata header of
fixed beats comes ahead of every frame. Byte i of a beat is bits 8i+7 to 8i
and is earlier in the frame than byte i+1.

Frames from the host
--------------------

A frame from the host is one header beat followed by the frame's bytes, with
``tlast`` on the last beat. The header beat must keep all eight bytes.

.. list-table::
   :header-rows: 1

   * - Bits of the header beat
     - Field
     - Meaning
   * - 10:0
     - ``mask``
     - Destination ports, bit p for port p, used when ``use_mask`` is set
   * - 15
     - ``use_mask``
     - 1: send to the ports of ``mask`` without lookup or trap. 0: forward
       the frame like a received one
   * - 18:16
     - ``tclass``
     - Class of the copies, used when ``class_valid`` is set
   * - 19
     - ``class_valid``
     - 1: use ``tclass`` instead of the classification
   * - 31:24
     - ``ts_tag``
     - Tag returned with the egress timestamps of the copies
   * - 32
     - ``ts_req``
     - 1: return the egress timestamp of every copy
   * - other
     - reserved
     - Written as zero

Every beat of the frame except the last keeps all eight bytes. The last
beat keeps bytes 0 to k-1 for some k from 1 to 8. Kept bytes are passed as
they are, and bytes that are not kept are replaced by zero.

Frames are packed two beats to a 128-bit word of the host rx lane. The first
word carries the header in its side field, and the last word carries the
receive status (length and error). A frame shorter than 60 bytes is padded
with zero bytes to 60. The length in the status is then 60. The store stamps
a host frame with the PTP time at which its first word is accepted.

A frame with one of these faults is still written, and closed with the
error bit set, so that commit drops it as a receive error:

* a header beat that does not keep all eight bytes,
* a beat other than the last that does not keep all eight bytes,
* a last beat whose kept bytes are not bytes 0 to k-1, or that keeps none.

The length of such a frame counts every byte up to the last kept byte of the
last beat. A frame that goes on past 2,000 bytes is closed after its first
8 bytes beyond 2,000, with the error bit set and a length of 2,008. The rest
of it is accepted and discarded up to its ``tlast``. A header beat with
``tlast`` set is accepted and dropped. Both faults and every frame closed
with an error are counted in ``HOST_RX_ERRORS``.

``s_axis_tready_o`` is low while the core is not ready (every unit has
finished its sweep after reset). Otherwise it is high while a header is
expected or a frame is being discarded, and while a frame is being written it
is high when the lane can take a word in the next cycle. It does not depend
on ``s_axis_tvalid_i`` or on the beat. While the padding words of a frame
shorter than 60 bytes are written, ``tready`` is low.

Frames to the host
------------------

Copies for the host port are read like those of a line port into a 32-word
FIFO. Each leaves as two header beats followed by the frame as it is stored,
without edits, with ``tlast`` on its last beat.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 3:0
     - Ingress port of the frame
   * - 0
     - 7:4
     - Reason (0 forward, 1 gPTP, 2 LLDP, 3 link-local, 4 unknown
       destination or flood)
   * - 0
     - 8
     - 1 when the frame belongs to a stream
   * - 0
     - 25:16
     - Stream handle
   * - 0
     - 45:32
     - Frame length in bytes
   * - 1
     - 29:0
     - Ingress timestamp, nanoseconds
   * - 1
     - 47:32
     - Ingress timestamp, low 16 bits of the seconds
   * - 1
     - 63:48
     - Ingress timestamp, step epoch

Other header bits are zero. Both header beats keep all eight bytes. Every
frame beat keeps all eight bytes except the last, which keeps bytes 0 to
k-1.

``m_axis_tvalid_o`` and the beat stay stable until ``m_axis_tready_i`` takes
the beat. Holding ``tready`` low stalls only the host lane. Line ports are
not affected, and nothing is lost. The egress timestamp of a host copy is
the PTP time of the cycle in which its first frame beat (the beat after the
two header beats) is taken. It goes to the statistics unit in the copy's
``STAT_SENT`` event. No event goes to the host timestamp FIFO for host
copies.
