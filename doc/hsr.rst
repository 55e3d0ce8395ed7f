=======================================
Tabora HSR node interface specification
=======================================

.. sectnum::

The HSR node (``tbr_hsr``) is a doubly attached HSR node in mode H for a
protection IED. Two GMII ring ports, A and B, run at 1 Gb/s. A ring frame
received on one port is forwarded to the other by cut-through once its HSR tag
has arrived and duplicate discard has answered, so forwarding keeps up with the
line in both directions at once. Frames for this node reach the host once per
source and sequence number, with the HSR tag and the FCS removed. Host frames
from AXI4-Stream get one HSR tag and sequence number and leave on both ports.
Firmware configures the node through AXI4-Lite. The node is usable without
``tbr_prp`` and shares its receive port, clock, wrappers and parts of its
transmit and host logic.

This document specifies what is seen at the node's ports and registers. The
sections of each unit, with the interfaces between units, are in
``doc/hsr/``: ``parse.rst``, ``dd.rst``, ``fwd.rst``, ``tx.rst``,
``host_tx.rst``, ``host_rx.rst`` and ``regs.rst``. The duplicate-discard
models are described in ``doc/hsr/dd_model.rst`` and the proofs in
``doc/hsr/formal.rst``.

Ports
=====

The table lists every port of ``tbr_hsr``. Widths use the constants of
``tbr_pkg`` and ``tbr_hsr_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_clk``
     - in
     - 1
     - core clock, 575 MHz
   * - ``i_rst_n``
     - in
     - 1
     - core reset, active low, synchronous to ``i_clk``
   * - ``i_gmii_rx_clk_a``, ``_b``
     - in
     - 1
     - GMII receive clock, 125 MHz ±100 ppm
   * - ``i_gmii_rx_rst_n_a``, ``_b``
     - in
     - 1
     - receive reset, active low, synchronous to its receive clock
   * - ``i_gmii_rxd_a``, ``_b``
     - in
     - 8
     - GMII receive data
   * - ``i_gmii_rx_dv_a``, ``_b``
     - in
     - 1
     - GMII receive data valid
   * - ``i_gmii_rx_er_a``, ``_b``
     - in
     - 1
     - GMII receive error
   * - ``i_gmii_tx_clk_a``, ``_b``
     - in
     - 1
     - GMII transmit clock, 125 MHz ±100 ppm
   * - ``i_gmii_tx_rst_n_a``, ``_b``
     - in
     - 1
     - transmit reset, active low, synchronous to its transmit clock
   * - ``o_gmii_txd_a``, ``_b``
     - out
     - 8
     - GMII transmit data
   * - ``o_gmii_tx_en_a``, ``_b``
     - out
     - 1
     - GMII transmit enable
   * - ``o_gmii_tx_er_a``, ``_b``
     - out
     - 1
     - GMII transmit error, raised on the last byte of a stomped frame
   * - ``i_axil_*``, ``o_axil_*``
     -
     -
     - AXI4-Lite slave, 20-bit address, 32-bit data (section 9)
   * - ``i_axis_tx_*``, ``o_axis_tx_tready``
     -
     -
     - AXI4-Stream host transmit frames, 32-bit data, 12-bit user (section 8.1)
   * - ``o_axis_rx_*``, ``i_axis_rx_tready``
     -
     -
     - AXI4-Stream host receive frames, 32-bit data (section 8.2)
   * - ``o_irq``
     - out
     - 1
     - interrupt, level, high while any enabled status bit is set

The AXI4-Lite and AXI4-Stream signals are those of ``tbr_prp``
(``doc/interface.rst``, section 1), with the user bits of section 8.1.

Clocks and resets
=================

Domains
-------

The node has the five clock domains of ``tbr_prp``, all asynchronous to each
other. The table lists them.

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Logic
   * - core
     - ``i_clk``
     - ``i_rst_n``
     - every unit, AXI4-Lite, both AXI4-Stream ports
   * - rx A, rx B
     - ``i_gmii_rx_clk_a``, ``_b``
     - ``i_gmii_rx_rst_n_a``, ``_b``
     - GMII receive, CRC check, SFD toggle
   * - tx A, tx B
     - ``i_gmii_tx_clk_a``, ``_b``
     - ``i_gmii_tx_rst_n_a``, ``_b``
     - GMII transmit, FCS append, SFD toggle

Every reset is active low and is asserted and released synchronously to its
own clock. A reset may be as short as one cycle of its own clock. Every
crossing goes through a two-flop synchronizer or a Gray-pointer FIFO with the
flush handshake of ``tbr_prp``. The resets may be released in any order, at
power-up as later. A port whose GMII clock has not run since power-up receives
and sends nothing until that clock has run and the flush handshake of its FIFO
has ended, and the other port works meanwhile.

Reset of one domain alone
-------------------------

A reset of one domain alone has the outcome below. No port accepts a transfer
while the logic behind it is in reset: during a core reset ``awready``,
``wready``, ``arready`` and ``o_axis_tx_tready`` are low and
``o_axis_rx_tvalid`` is low, and GMII receive data is ignored during a receive
reset.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Reset
     - Outcome
   * - core
     - Every register, table, counter, buffer and queue returns to its reset
       value. The node table is cleared before the first frame is looked up
       (``doc/hsr/dd.rst``). Both transmit ports end the frame on the wire
       within one transmit cycle of seeing the core in reset and send nothing
       until frames are queued again. Both receive ports discard frames until
       the core is out of reset and a new SFD is seen.
   * - rx A or B
     - The frame in progress on that port is ended with an abort status. If it
       is being forwarded and has started on the other port, that port ends it
       with TX_ER (stomped); if it has not started, it is dropped. The host
       ring rewinds it, and it writes nothing into the node table. Reception
       restarts at the next SFD after the flush handshake has ended.
   * - tx A or B
     - The frame on the wire is cut. The port counts as down until the reset
       and the flush handshake have ended. While it is down, the forward
       buffer that feeds it is flushed and admits no frame, and every stored
       host frame counts as sent on it. The other port is unaffected.

Frame rules
===========

Frame format
------------

A frame is HSR-tagged when EtherType 0x892F follows the source MAC, or follows
one VLAN tag (TPID 0x8100) that follows the source MAC. The six bytes of the
HSR tag are the EtherType 0x892F, the path and LSDU size word, and the 16-bit
sequence number, each big-endian. The path is four bits, the NetId (three
bits) followed by the LanId (one bit), and the LSDU size is the remaining
twelve bits. The LSDU size is the frame's length without FCS, less 14 bytes,
less 4 bytes more when the frame has a VLAN tag; it counts the HSR tag behind
its EtherType, the frame's own EtherType, the payload and any padding.

Firmware sets the node's own MAC, its NetId, a 64-bit multicast hash filter,
the forwarding enable and an enable of each port (section 9). The hash of a
destination MAC is bits [5:0] of the FCS value computed over its six bytes in
wire order, that is the 32-bit value that would be appended as the FCS of a
frame made of those six bytes alone, with FCS byte 0 in bits [7:0]. A
multicast destination is taken when its filter bit is set. The broadcast
address is always taken.

Handling of a received frame
----------------------------

A frame received on port P, with Q the other port, is handled as the table
gives. A frame received on a disabled port is discarded: it is neither
forwarded nor delivered, makes no table access, and is counted only as
received.

.. list-table::
   :header-rows: 1
   :widths: 38 30 32

   * - Frame on port P
     - Forward to Q
     - To the host
   * - tagged, source MAC is the node's own
     - no, counted as an own frame removed
     - no
   * - tagged, destination is the node's own unicast MAC
     - no
     - first copy of (source, sequence)
   * - tagged, multicast or broadcast destination
     - unless already sent on Q (section 5)
     - first copy, if broadcast or the multicast filter takes it
   * - tagged, other unicast destination
     - unless already sent on Q
     - no
   * - not tagged
     - never, counted as untagged
     - if addressed to the node (own unicast, broadcast or a filtered
       multicast), with no duplicate discard, flagged untagged
   * - CRC error, RX_ER, runt, oversize or abort
     - stomped if already on the wire, else dropped
     - no

HSR supervision frames are tagged multicast frames and follow the same rows.
A tagged frame whose LSDU size differs from its received length is counted as
an LSDU mismatch, flagged to the host, and otherwise handled as any other
frame. A frame is forwarded only when it is admitted to the forward buffer
(section 6). The forwarding enable stops forwarding in both directions.

Duplicate discard
=================

The node keeps one entry for each of up to 1,024 source nodes. An entry holds
the source MAC, one window base (the highest sequence seen in a good frame)
and three 64-frame windows: sent on A, sent on B, and delivered to the host.
A sequence ahead of the base moves all three windows. An entry is forgotten
when its source has not been seen for the forget time (default 400 ms). The
table's organisation, sizes, settings, limits and the outcome of accesses
that meet on one entry are given in ``doc/hsr/dd.rst``.

Each tagged frame that is not the node's own, received on an enabled port,
makes two accesses.

* The header access is made as soon as the sequence number has arrived. It
  decides forwarding and writes nothing, because the frame's CRC is not known
  yet. The frame is forwarded when it was admitted to the forward buffer and
  its sequence is not marked in the window of Q. A sequence ahead of or behind
  the window counts as not marked. A frame addressed to the node's own
  unicast MAC is never forwarded.
* The frame-end access writes only when the frame's status is good. It moves
  the base for a sequence ahead, marks the window of Q when the frame was
  forwarded and not stomped, and decides host delivery for frames whose
  address class sends them to the host. A frame is delivered when the host
  ring stored it whole and its sequence is not marked in the host window; the
  host window is then marked. A frame the ring could not store marks nothing,
  so the other port's copy is still delivered. A frame with a bad status
  writes nothing.

The host window follows the window and restart rules of ``tbr_prp``'s
duplicate discard (``doc/interface/dd.rst``) with ports A and B in place of
LANs A and B. Because a frame's mark lands long before the same port's next
header access, a good frame gets the same forwarding verdict as if it had
been marked at its header.

The outcome for the ring is as follows. Each (source, sequence) is forwarded
at most once on each port while it stays within the window, and the first
admitted good copy of a frame is forwarded. Each (source, sequence) reaches
the host at most once within the window, and the first copy that the ring
stores is delivered. A frame that circulates back after its source has left
the ring is removed by the node that finds it already sent. A bad frame,
whatever its sequence number reads, changes no window.

Forwarding
==========

Each direction (P to Q) has its own forward path with an 8 KiB buffer. A frame
is admitted at its first word when the buffer has room for a maximum frame
(1,536 bytes), port Q is up, port P is enabled and forwarding is enabled. A
frame not admitted is dropped and, if it would have been forwarded, counted as
not admitted. The buffer takes at most 1,536 bytes of a frame. A longer frame
is ended there as oversize, stomped if it has started and dropped otherwise,
and the rest of it is discarded. An admitted frame therefore never overflows
the buffer.

A forwarded frame is ready for port Q from its forwarding verdict on, before
its end has arrived, and its bytes and FCS are sent unchanged. When the end of
the frame shows a CRC error, RX_ER, runt, oversize or abort and the frame has
started on port Q, port Q ends it with TX_ER on its last byte, so that the
next node neither delivers it nor counts it as sent. A node that has already
started it by cut-through stomps it again, so a stomped frame goes on round
the ring until it reaches its source, which removes it as its own. A stomped
frame whose source MAC is no node of the ring is removed by no node and
circulates; this is a known limit of the node. A bad frame that has not
started is dropped from the buffer. A
frame whose data runs dry while it is on the wire (after a receive reset) is
stomped the same way. When port Q goes down, the buffer is flushed. The
details and the outcome of every meeting on the buffer are in
``doc/hsr/fwd.rst``.

A burst of frames shorter than the standard allows, with gaps below its
minimum, can build up a backlog in a receive port, which the port then
releases one word per core cycle (``doc/interface/gmii_rx.rst``). A frame of
the backlog whose end arrives before its forwarding verdict is dropped and
counted in FWD_DROPPED_x. A frame whose start word arrives before the host
verdict of the port's previous frame is not stored for the host, and a good
frame for the host is then counted in RING_DROP_x. Every later frame is
forwarded and delivered as usual.

64-byte frames at the minimum gap are forwarded in both directions at once
with no loss in bursts of up to 500,000 frames, while the host sends nothing
and the egress clock is up to 200 ppm slower than the ingress clock. In a
longer burst the egress falls one frame behind every 5,000 frames, and once
the buffer holds no room for a maximum frame, about one frame in 5,000 is not
admitted.

Transmit
========

Each port chooses its next frame when its preamble starts, from three
sources: frames forwarded from the other port, and local express and local
normal frames from the host. A local express frame goes first, but at most
one express frame goes ahead of a forwarded frame that is waiting. After that
the oldest forwarded frame and the oldest local normal frame go in turn, one
each, while both wait. A forwarded frame therefore waits at most for the frame
on the wire, one local express frame and one local normal frame, with their
gaps, and an express frame waits at most for the frame on the wire and one
forwarded frame.

A local frame gets the HSR tag after its source MAC, or after its VLAN tag
when bytes 12 and 13 hold 0x8100, with the node's NetId, LanId 0 on port A and
1 on port B, the LSDU size and the frame's sequence number. It is padded with
zero bytes to 60 bytes before the FCS, and the FCS is appended. Every frame is
followed by at least a 12-byte gap. The SFD of a local frame that asked for a
stamp is time-stamped and the stamp is pushed into the port's egress stamp
FIFO. A port that is disabled, in transmit reset, or whose transmit clock has
stopped is down. The details are in ``doc/hsr/tx.rst``.

Host interface
==============

Transmit
--------

Host frames arrive on AXI4-Stream TX without FCS and without HSR tag, with
user bits for express, stamp request and stamp tag, and are stored whole in
an express (4 KiB) or a normal (12 KiB) buffer shared by both ports. A frame
takes the next value of one 16-bit sequence counter when it is stored, so both
ports send it with the same sequence. The stream is held off while the buffer
has no room for a maximum frame, and while the oldest stored frame that has
not yet left on every up port is 32 or more sequence numbers behind the next
sequence number to be given. The distance is counted modulo 65,536 and holds
across the wrap of the counter. A port that is down counts every frame as
left, and with both ports down the rule never holds the host off. It keeps
the two copies of a local frame, and express frames that overtake normal
ones, within half of a receiver's 64-frame window of each other, and it also
keeps the frames not yet sent to 32 or fewer. A frame over 1,518 or under 14
bytes is dropped and counted. The user bits, the rules and their outcome are
in ``doc/hsr/host_tx.rst``.

Receive
-------

Frames for the host go into two 16 KiB rings, one per port, with the structure
of the ``tbr_prp`` rings: reserved header slot, commit on the host verdict,
rewind otherwise, commit order across both rings and headroom for normal
frames. The host sees each frame on AXI4-Stream RX with its HSR tag and FCS
removed, behind a header that gives the port, the ingress stamp, the
sequence, the path, the length and the flags. The format is in
``doc/hsr/host_rx.rst``.

Registers
=========

The AXI4-Lite address bits [19:16] select a window of 64 KiB, as in
``tbr_prp``. The table lists the windows.

.. list-table::
   :header-rows: 1

   * - Bits [19:16]
     - Base
     - Unit
     - Contents
   * - 0
     - 0x00000
     - ``tbr_hsr_regs``
     - identification, node settings, enables, multicast filter, status,
       egress stamps, interrupt, counters (``doc/hsr/regs.rst``)
   * - 1
     - 0x10000
     - ``tbr_clk``
     - PTP time, rate, step, set, snapshot, monotonic time
       (``doc/interface/clk.rst``)
   * - 2
     - 0x20000
     - ``tbr_hsr_dd``
     - duplicate-discard settings (``doc/hsr/dd.rst``)
   * - 3 to 15
     - 0x30000
     - none
     - reserved

The access rules, the response of reserved and unimplemented addresses and
the counter rules are stated once in ``doc/hsr/regs.rst`` and hold in every
window. The C header ``include/tbr_hsr_regs.h`` is generated from the
register list ``rtl/hsr_regs/tbr_hsr_regs_map.csv``.

Targets
=======

The table gives the node's targets. ``make test`` measures each of them.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Target
     - Bound
   * - SFD in to SFD out of a forwarded frame, idle egress, untagged and
       VLAN-tagged
     - 500 ns
   * - forwarding of 64-byte frames at the minimum gap, both directions at
       once
     - no loss within the burst of section 6
   * - last host beat to SFD on both ports, idle ports
     - 500 ns
   * - ingress and egress time stamps against the exact SFD time
     - ±4 ns
   * - core clock
     - 575 MHz at the ASAP7 slow corner
