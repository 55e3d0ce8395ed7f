=====================================
HSR header parser (``tbr_hsr_parse``)
=====================================

.. sectnum::

``tbr_hsr_parse`` turns the header extract and the frame-end record of one
``tbr_gmii_rx`` port into the node's header record (``hsr_hdr_t``) and end
record (``hsr_end_t``). It finds the HSR tag, takes the path, LSDU size and
sequence number from it, classifies the destination and source MAC against
the node's settings and checks the LSDU size against the received length.
The unit has one register stage. The node has two instances,
``g_parse[PORT_A]`` and ``g_parse[PORT_B]``.

Ports
=====

The table lists the ports. The parameter ``PORT`` (``PORT_A`` or ``PORT_B``)
selects the enable bit of ``i_cfg.port_enable`` that applies to the port. All
ports are in the core domain.

.. list-table::
   :header-rows: 1
   :widths: 16 6 22 56

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_clk``
     - in
     - 1
     - core clock
   * - ``i_rst_n``
     - in
     - 1
     - core reset, active low, synchronous
   * - ``i_cfg``
     - in
     - ``hsr_cfg_t``
     - settings from ``tbr_hsr_regs`` (own MAC, multicast filter, port
       enables)
   * - ``i_hdr``
     - in
     - ``rx_hdr_t``
     - header extract of ``tbr_gmii_rx``
   * - ``i_end``
     - in
     - ``rx_end_t``
     - frame-end record of ``tbr_gmii_rx``
   * - ``o_hdr``
     - out
     - ``hsr_hdr_t``
     - header record, one per frame
   * - ``o_end``
     - out
     - ``hsr_end_t``
     - end record, one per frame
   * - ``o_count``
     - out
     - ``hsr_parse_count_t``
     - count events, one-cycle pulses

Timing
======

Let H be the cycle of ``i_hdr.valid`` and E the cycle of ``i_end.valid`` of a
frame. ``o_hdr.valid`` is high for one cycle at H + 1 (``HSR_PARSE_LAT``) and
``o_end.valid`` for one cycle at E + 1, for every frame, whatever its status
or the settings. ``tbr_gmii_rx`` gives every frame a header extract in or
before the cycle of its end record, so H ≤ E. The header extract of the next
frame comes after E, also while the port empties a backlog, because it never
comes before that frame's start word. ``o_end.hdr`` holds the same header
record that ``o_hdr`` carried, with ``valid`` cleared, including when H = E.
The fields of ``o_hdr`` stay unchanged until the next header record, and
those of ``o_end`` until the next end record. The count pulses of a frame are
high in the cycle of its ``o_end.valid``.

The settings are sampled in cycle H. A change of ``i_cfg`` between H and E
does not change the frame's end record.

Header record
=============

The header record is formed from ``i_hdr`` and ``i_cfg`` as the table gives.
MAC addresses hold their first byte on the wire in bits [47:40], as in
``rx_hdr_t``. The node's own MAC ``i_cfg.own_mac`` uses the same order.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Value
   * - ``accept``
     - ``i_cfg.port_enable[PORT]``
   * - ``vlan``
     - ``i_hdr.key.vlan`` (bytes 12 and 13 are 0x8100)
   * - ``has_tag``
     - ``i_hdr.key.ethertype`` is 0x892F, which is the EtherType after the
       source MAC, or after the VLAN tag when ``vlan`` is set
   * - ``dst``, ``src``
     - ``i_hdr.key.dst``, ``i_hdr.src``
   * - ``group``
     - bit 0 of the first destination byte (``dst[40]``) is set
   * - ``own_dst``
     - ``dst`` equals the own MAC and ``group`` is clear
   * - ``own_src``
     - ``src`` equals the own MAC
   * - ``to_host``
     - ``accept``, not (``has_tag`` and ``own_src``), and the destination is
       taken: ``own_dst``, the broadcast address, or ``group`` with the
       multicast filter bit of the destination set
   * - ``path``
     - ``i_hdr.key.payload[31:28]``, the first four bits after the EtherType
   * - ``lsdu``
     - ``i_hdr.key.payload[27:16]``, the LSDU size
   * - ``seq``
     - ``i_hdr.key.payload[15:0]``, the sequence number

``path``, ``lsdu`` and ``seq`` are copied whether or not the frame is tagged,
and have a meaning only when ``has_tag`` is set. Bytes that a short frame does
not carry read as zero, as in the header extract.

``to_host`` includes ``accept`` and excludes tagged frames of the node's own
source, so that a frame of a disabled port and an own frame that returns from
the ring are never stored for the host nor delivered, whatever their
destination. The forwarding candidate (``accept``, ``has_tag``, not
``own_src``, not ``own_dst``) and the frame-end access (``accept``,
``has_tag``, not ``own_src``) are formed by the units behind from the fields
above.

Multicast filter
----------------

The filter index of a destination is bits [5:0] of the CRC-32 of IEEE 802.3
computed over the six destination bytes in wire order, taken as the 32-bit
FCS value that a frame made of those six bytes alone would carry, with FCS
byte 0 in bits [7:0]. This is the value that ``zlib.crc32`` returns for the
six bytes. Filter bit i is bit i of ``i_cfg.mcast_filter`` (bit i mod 32 of
MCAST_LO for i below 32, of MCAST_HI otherwise). The broadcast address is
always taken, whatever its filter bit. The table gives examples.

.. list-table::
   :header-rows: 1

   * - Destination
     - FCS value
     - Index
   * - 01-15-4E-00-01-00
     - 0xB04E74BB
     - 59
   * - 01-15-4E-00-01-01
     - 0xC749442D
     - 45
   * - 01-00-5E-00-00-01
     - 0x264B3A01
     - 1
   * - FF-FF-FF-FF-FF-FF
     - 0x41D9ED00
     - 0

The index is formed as a fixed XOR network of the 48 destination bits in the
cycle of ``i_hdr.valid``, followed by a 64-to-1 select of the filter bit.

End record
==========

The end record is formed from ``i_end`` and the frame's header record as the
table gives.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Value
   * - ``hdr``
     - the frame's header record, ``valid`` clear
   * - ``good``
     - no bit of ``i_end.status`` is set
   * - ``status``, ``length``, ``ts``
     - ``i_end.status``, ``i_end.length`` (bytes from the destination MAC
       through the FCS) and ``i_end.ts``
   * - ``lsdu_err``
     - ``has_tag``, and ``lsdu`` + 18 + (4 if ``vlan``) differs from
       ``length``

The expected LSDU size is the length less the FCS (4 bytes), the destination
and source MAC and the tag EtherType (14 bytes), and the VLAN tag (4 bytes)
when there is one. The comparison is made without wrap-around, so a tagged
frame shorter than 18 bytes always has ``lsdu_err`` set. ``lsdu_err`` is set
whatever the frame's status, and a frame cut as oversize usually has it set.

Count events
============

Each field of ``o_count`` pulses for one cycle with ``o_end.valid`` when its
condition holds. A frame of a disabled port is counted only as received.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Event
     - Condition
   * - ``received``
     - every end record
   * - ``crc_err``
     - ``accept`` and not ``good`` (CRC error, RX_ER, runt, oversize,
       overflow or abort)
   * - ``own_removed``
     - ``accept``, ``good``, ``has_tag`` and ``own_src``
   * - ``untagged``
     - ``accept``, ``good`` and not ``has_tag``
   * - ``lsdu_err``
     - ``accept``, ``good`` and ``lsdu_err``

A frame with a bad status is counted as ``crc_err`` only, so each accepted
frame is counted in ``crc_err`` or in at most two of the other three events
(``own_removed`` with ``lsdu_err``).

Reset
=====

A core reset clears ``o_hdr.valid``, ``o_end.valid`` and ``o_count``. The
other fields of the records carry no reset and take their values at the first
header and end record. A frame whose header extract arrived before the reset
and whose end record arrives after it is not possible, because
``tbr_gmii_rx`` is reset by the same core reset and closes no frame that was
cut by it.
