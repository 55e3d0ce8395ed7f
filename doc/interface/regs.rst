Registers and host receive buffer (``tbr_regs``)
------------------------------------------------

``tbr_regs`` terminates the AXI4-Lite port, answers window 0 itself and
forwards windows 1 to 6 over the configuration bus. It also holds the host
receive buffer: two rings of 4,096 words of 32 bits (16 KiB each), one per
receive port, each in a one-port RAM. A frame is written into its port's ring
as it arrives, behind a header slot of four words. The duplicate-discard
verdict then either commits it, which writes the header and makes the frame
visible to the host, or rewinds the ring over it. A commit-order FIFO of port
tags hands committed frames to the AXI4-Stream receive port in the order of
their verdicts across both rings.

Ports
~~~~~

The table lists the ports of ``tbr_regs``. All ports are in the core domain.

.. list-table::
   :header-rows: 1
   :widths: 22 6 30 42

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
   * - ``i_axil_*``, ``o_axil_*``
     -
     - AXI4-Lite
     - register port, 20-bit address, 32-bit data
   * - ``o_axis_tvalid``, ``i_axis_tready``, ``o_axis_tdata``,
       ``o_axis_tkeep``, ``o_axis_tlast``
     -
     - AXI4-Stream
     - host receive frames (``o_axis_rx_*`` of the block)
   * - ``o_cfg``
     - out
     - ``cfg_req_t [UNIT_N-1:1]``
     - configuration requests to the units of windows 1 to 6
   * - ``i_cfg``
     - in
     - ``cfg_rsp_t [UNIT_N-1:1]``
     - configuration responses
   * - ``i_rx_word``
     - in
     - ``rx_word_t [PORT_N-1:0]``
     - receive stream of each port
   * - ``i_rx_end``
     - in
     - ``rx_end_t [PORT_N-1:0]``
     - frame-end record of each port
   * - ``i_cls``
     - in
     - ``cls_result_t [PORT_N-1:0]``
     - classification result of each port
   * - ``o_dd_req``
     - out
     - ``dd_req_t [PORT_N-1:0]``
     - duplicate-discard request of each port
   * - ``i_verdict``
     - in
     - ``dd_verdict_t [PORT_N-1:0]``
     - duplicate-discard verdict of each port
   * - ``o_phy_delay_ns``
     - out
     - ``[PORT_N-1:0][15:0]``
     - PHY delay of each port, from PHY_DELAY_A and PHY_DELAY_B
   * - ``i_irq``
     - in
     - ``[IRQ_N-1:0]``
     - interrupt levels of ``tbr_gsub`` (IRQ_SUB) and ``tbr_tx`` (IRQ_TX)
   * - ``o_irq``
     - out
     - 1
     - interrupt, high while any enabled status bit is set

Register access
~~~~~~~~~~~~~~~

The AXI4-Lite port holds one write and one read at a time. The write address
and write data are taken independently, each into its own register, and
``awready`` or ``wready`` is low while that register is full. Both stay full
until the write response has been taken, so a second write is not accepted
before the first has its ``bvalid`` and ``bready`` handshake. A read address
is held the same way until its ``rvalid`` and ``rready`` handshake.
``awready``, ``wready`` and ``arready`` are registered. They are low during a
core reset and in the first cycle after it, and high from the second cycle
after it while their register is empty. ``bresp`` and ``rresp`` read OKAY
while their valid is low.

Accesses are executed one at a time. An access is pending once its address
(and, for a write, its data) has been taken. When the executor is free and a
write and a read are both pending, the write is executed first. Otherwise
accesses are executed in the order in which they became pending. The outcome
of an access depends on its window (address bits [19:16]) as listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Access
     - Outcome
   * - window 7 to 15, read or write
     - DECERR, read data zero; nothing is forwarded
   * - write in window 0 to 6 with ``wstrb`` other than 0xF
     - SLVERR; nothing is written or forwarded
   * - window 0, implemented address
     - OKAY; executed by ``tbr_regs``
   * - window 0, write of an RO register
     - SLVERR; nothing is written
   * - window 0, unimplemented address
     - SLVERR; a read returns zero and a write changes nothing
   * - window 1 to 6
     - forwarded on the configuration bus; OKAY, or SLVERR when the unit
       answers with ``err``, in which case read data is zero

Address bits [1:0] are ignored. The error cases above (DECERR and a partial
``wstrb``) execute in one cycle. When the executor is idle, their response
(``bvalid`` or ``rvalid``) therefore rises two cycles after the cycle of the
last address or data handshake of the access. A window-0 access is registered
like a forwarded access and executed in the cycle after it starts, so its
response rises three cycles after that handshake. A register write is visible
from the cycle in which ``bvalid`` rises.

A forwarded access raises ``valid`` of the unit's ``o_cfg`` element one cycle
after the access starts, with ``write``, ``addr`` (bits [15:0] of the AXI
address with bits [1:0] cleared) and ``wdata``. All six ``o_cfg`` elements
carry the same ``write``, ``addr`` and ``wdata`` and only the addressed unit
sees ``valid``. The request is held until the cycle in which the unit raises
``ack``. ``valid`` falls in the next cycle, together with the rise of the AXI
response, and stays low for at least one cycle before the next request. So at
most one configuration request is open at a time, and a read and a write for
the configuration bus are serialized. A unit must answer every request. An
access whose unit never answers holds the executor, and with it every later
access.

Register map
~~~~~~~~~~~~

Window 0 holds the registers listed below. Offsets are byte addresses inside
the window (AXI addresses 0x00000 to 0x0FFFF). Every address not listed is
unimplemented. Bits not listed read as zero and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 16 40

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ID
     - RO
     - 0x5442_5250
     - block identification (ASCII "TBRP")
   * - 0x004
     - VERSION
     - RO
     - 0x0001_0000
     - [31:16] major, [15:0] minor
   * - 0x008
     - SCRATCH
     - RW
     - 0x0000_0000
     - global control word, no effect on the block
   * - 0x010
     - IRQ_STATUS
     - RO, W1C
     - see below
     - interrupt status
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0x0000_0000
     - [3:0] enable of each IRQ_STATUS bit
   * - 0x018
     - RX_HEADROOM
     - RW
     - 0x0000_0C80
     - [12:0] fill threshold in words for normal frames (reset 3,200)
   * - 0x020
     - RING_STATUS_A
     - RO
     - 0x0000_0000
     - ring A fill and frames, fields below
   * - 0x024
     - RING_STATUS_B
     - RO
     - 0x0000_0000
     - ring B fill and frames
   * - 0x030
     - PHY_DELAY_A
     - RW
     - 0x0000_0000
     - [15:0] PHY receive delay of LAN A in ns, drives ``o_phy_delay_ns[0]``
   * - 0x034
     - PHY_DELAY_B
     - RW
     - 0x0000_0000
     - [15:0] PHY receive delay of LAN B in ns, drives ``o_phy_delay_ns[1]``
   * - 0x040
     - TS_A_NS
     - RO
     - 0x0000_0000
     - [31] valid, [29:0] nanoseconds of the last good frame's SFD on LAN A;
       a read takes the snapshot of TS_A_SEC_LO and TS_A_SEC_HI
   * - 0x044
     - TS_A_SEC_LO
     - RO
     - 0x0000_0000
     - seconds [31:0] of the snapshot
   * - 0x048
     - TS_A_SEC_HI
     - RO
     - 0x0000_0000
     - [15:0] seconds [47:32] of the snapshot
   * - 0x050
     - TS_B_NS
     - RO
     - 0x0000_0000
     - as TS_A_NS, for LAN B
   * - 0x054
     - TS_B_SEC_LO
     - RO
     - 0x0000_0000
     - as TS_A_SEC_LO, for LAN B
   * - 0x058
     - TS_B_SEC_HI
     - RO
     - 0x0000_0000
     - as TS_A_SEC_HI, for LAN B
   * - 0x100 to 0x12C
     - receive counters of LAN A
     - RO, WC
     - 0x0000_0000
     - twelve counters, table below
   * - 0x180 to 0x1AC
     - receive counters of LAN B
     - RO, WC
     - 0x0000_0000
     - twelve counters, table below

A write to an RO register is answered SLVERR and changes nothing. W1C bits are
cleared by writing one and are unchanged by writing zero. WC registers are
cleared by a write of any value.

IRQ_STATUS has the bits below. A level bit follows its source with one cycle
of delay and ignores writes. A sticky bit is set by its event and stays set
until it is cleared by a write of one. An event and a clearing write in the
same cycle leave the bit set.

.. list-table::
   :header-rows: 1
   :widths: 8 16 12 64

   * - Bit
     - Name
     - Kind
     - Set while or when
   * - 0
     - RX_AVAIL
     - level
     - at least one committed frame has not been completely transferred on
       the receive stream (RING_STATUS_A or RING_STATUS_B FRAMES not zero)
   * - 1
     - RX_DROP
     - sticky
     - a frame for the host is dropped for no room or above the headroom
       on either port (counters HOST_DROP_ROOM and HOST_DROP_HEADROOM)
   * - 2
     - SUB
     - level
     - ``i_irq[IRQ_SUB]`` is high (subscription supervision event)
   * - 3
     - TX
     - level
     - ``i_irq[IRQ_TX]`` is high (transmit event)

``o_irq`` is registered and is high one cycle after any bit of IRQ_STATUS is
set together with its IRQ_ENABLE bit.

RING_STATUS_A and RING_STATUS_B have the fields below. Both are updated every
cycle with one cycle of delay.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Content
   * - [12:0]
     - FILL
     - words in use (0 to 4,096), as defined under "Ring fill" below
   * - [24:16]
     - FRAMES
     - frames accepted by their verdict and not yet completely transferred
       (0 to 256)

TS_A_NS and TS_B_NS hold the SFD time stamp of the last frame with a good
status on their port, whether or not the frame is for the host. Bit 31 is set
once the port has received a good frame since reset. A read of TS_x_NS
returns the nanoseconds and copies the seconds of the same time stamp into
the snapshot that TS_x_SEC_LO and TS_x_SEC_HI return, so a read of TS_x_NS
followed by TS_x_SEC_LO and TS_x_SEC_HI gives one consistent time stamp even
when a frame arrives between the reads. A time stamp update in the cycle of
the TS_x_NS read is not seen by that read.

Receive counters
~~~~~~~~~~~~~~~~

Each port has the twelve counters listed below, at offset 0x100 for LAN A and
0x180 for LAN B. Every counter is 32 bits wide and saturates at 0xFFFF_FFFF.
A write of any value clears it.

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - Offset
     - Name
     - Counts frames
   * - +0x00
     - RX_GOOD
     - ending with a good status (no status bit set)
   * - +0x04
     - RX_CRC_ERR
     - with ``crc_err`` set
   * - +0x08
     - RX_RX_ER
     - with ``rx_er`` set
   * - +0x0C
     - RX_RUNT
     - with ``runt`` set
   * - +0x10
     - RX_OVERSIZE
     - with ``oversize`` set
   * - +0x14
     - RX_OVERFLOW
     - with ``overflow`` set
   * - +0x18
     - RX_ABORT
     - with ``abort`` set
   * - +0x1C
     - HOST_DROP_ROOM
     - good and for the host, dropped because the ring was busy, full or
       held 256 frames
   * - +0x20
     - HOST_DROP_HEADROOM
     - good, for the host and normal, dropped above the headroom threshold
   * - +0x24
     - HOST_PRP
     - kept by the ring and accepted by a verdict with ``prp`` set
   * - +0x28
     - HOST_NON_PRP
     - kept by the ring and accepted by a verdict with ``prp`` clear
   * - +0x2C
     - DD_DISCARD
     - kept by the ring and refused by their verdict (``host_accept`` clear)

A frame with several status bits set is counted by each of them. Every good
frame for the host is counted by exactly one of HOST_DROP_ROOM,
HOST_DROP_HEADROOM, HOST_PRP, HOST_NON_PRP and DD_DISCARD. A good frame whose
classification has ``to_host`` clear is counted by RX_GOOD only. A counter
read shows a frame end from the second cycle after the frame-end record, and
a verdict from the third cycle after the verdict.

Host receive buffer
~~~~~~~~~~~~~~~~~~~

Ring positions are counted in words, modulo 4,096. A committed frame occupies
its four-word header slot and the ``ceil(length / 4)`` words of its bytes,
contiguous in its ring, where ``length`` is the header's length field. The
next frame's header slot follows the last of these words.

**Writing.** The frame's start word is written at the position after the
header slot and every later word of the frame at the next position. Every
word is written, FCS and RCT included, as long as the frame is still a
candidate for the host. A frame stops being a candidate, and none of its
remaining words is written, when:

* its start word arrives while the port's previous kept frame is still
  undecided (the ring is busy, see below);
* one of its words does not fit, that is, the ring fill would exceed 4,096
  words.

A word of the receive stream outside a frame (after a reset, before a start
word) is ignored, and the end of such a frame counts as a frame that was not
a candidate. An end word with ``nbytes`` zero carries no byte and is not
written.

**Ring fill.** The fill of a ring is the number of words from the oldest word
not yet transferred on the receive stream (the release position) to the last
word written. It counts the header slot of a frame once one of its words has
been written, and of a kept frame waiting for its verdict. A word is released
when its beat is transferred with ``tvalid`` and ``tready``, not when it is
read from the RAM.

**End of frame.** In the cycle of the frame-end record the ring decides
whether it keeps the frame. It uses the last classification result that
arrived after the frame's start word, up to and including the cycle of the
end word. A result in the cycle of a start word belongs to an earlier frame. A
frame without a result is treated as a class miss (``to_host`` set, normal,
class 0). The frame is kept when all of the following hold, and otherwise it
is rewound at once:

* its status is good;
* ``to_host`` is set;
* it is still a candidate, at least one of its words was written, and the
  ring holds fewer than 256 accepted frames;
* it is express, or it is normal and the ring fill including its end word is
  at most RX_HEADROOM.

An express frame is therefore dropped only when it does not fit. A good frame
for the host that is not kept is counted as HOST_DROP_ROOM when the third
rule fails and as HOST_DROP_HEADROOM when only the fourth rule fails. Frames
with a bad status are never kept and never committed.

**Duplicate-discard request.** Exactly one cycle after each frame-end record,
``o_dd_req`` of the port is valid for one cycle with the record's source MAC,
length and trailer, ``good`` set when no status bit is set, ``stored`` set
when the ring kept the frame or the frame's ``to_host`` is clear, and ``vlan``
clear (the duplicate-discard side sets it). A request is
issued for every frame-end record, including frames that were not candidates.

**Verdict.** ``i_verdict`` is registered and acts in the cycle after it
arrives. Verdicts are matched to requests in request order. A verdict for a
frame that was not kept changes nothing in the ring. For a kept frame:

* ``host_accept`` set: the frame is accepted. Its port tag enters the
  commit-order FIFO, HOST_PRP or HOST_NON_PRP counts it, and its commit
  starts (below). The ring position after the frame becomes the header slot
  of the next frame, which frees the FCS words and, when ``prp`` is set, the
  RCT words at once.
* ``host_accept`` clear: the ring is rewound to the frame's header slot and
  DD_DISCARD counts it.

From the cycle after a kept frame's end word until the cycle in which its
commit starts or it is rewound, the ring is busy. A start word that arrives in
that time is dropped for the whole frame. When the header writer is idle, the
busy time ends in the cycle after the verdict, so a start word two cycles
after the verdict is written.

**Commit.** The header writer writes the four header words of the accepted
frame into its slot. Data words have priority on the RAM port: a header word
is written in a cycle in which the port has no data word to write, and waits
in its register otherwise, so neither is lost when the next frame's words
arrive during a commit. With no data word in the way, the four header words
are written in the four cycles after the commit starts, and the frame becomes
readable in the cycle after the fourth. The header writer holds one header at
a time. A frame accepted while the previous header is still being written
waits, still busy, and its commit starts in the cycle after the previous
header is complete.

**Reads.** Reads for the receive stream use the cycles in which the ring's
RAM port has no write. Each ring has its own RAM port, so traffic on one port
never delays reads of the other ring.

**Order.** The commit-order FIFO takes the port tag of each accepted frame in
the order of the verdicts. When both ports' verdicts accept a frame in the
same cycle, the LAN A frame is ahead. The receive stream delivers frames in
the order of the FIFO. Within a ring this is also the order of the ring.

**Ring full.** A ring holds at most 256 accepted frames, so the commit-order
FIFO (512 entries) never fills. Frames of at least 64 bytes never reach this
limit, because each occupies at least 18 words.

Receive stream
~~~~~~~~~~~~~~

Each committed frame is one packet on ``o_axis_*`` in the format of
"Receive frames": the four header words followed by ``ceil(length / 4)`` data
beats. ``tkeep`` is 0xF on every beat but the last data beat, where it is
0x1, 0x3, 0x7 or 0xF for ``length`` modulo 4 equal to 1, 2, 3 or 0. ``tlast``
is set on the last beat. ``tvalid`` may fall between beats of a packet while
the ring's RAM port is taken by writes. ``i_axis_tready`` may be held low for
any time. While it is low the rings keep filling, since the receive stream
cannot be stopped, and the fill rules above drop frames.

The header fields are filled as follows. ``length`` is the frame-end record's
length minus 4 (FCS), minus a further 6 when the verdict has ``prp`` set.
``port`` is the ring. ``PRP frame``, ``wrong LAN``, ``LanId`` and ``RCT
sequence number`` come from the verdict and are zero when ``prp`` is clear.
``express``, ``traffic class``, ``classification hit`` and ``classification
entry`` come from the classification result (the entry is zero on a miss).
Words 2 and 3 hold the frame-end record's SFD time stamp.

Reset
~~~~~

A core reset returns every register and counter to its reset value, empties
both rings and the commit-order FIFO, ends any open configuration request and
drops both AXI4-Lite transactions in progress without a response. ``tvalid``
is low during reset. A packet cut by the reset ends without ``tlast``, and the
first beat after the reset is the first header word of a frame. After the
reset, each port ignores its receive stream until the next start word.

Assertions and proof
~~~~~~~~~~~~~~~~~~~~

The RTL carries concurrent assertions for the AXI4-Lite and AXI4-Stream
handshakes, the configuration bus rules, the one-cycle ``o_dd_req`` timing,
the FIFO counts and the ring pointer invariants.

``make formal`` proves the host buffer with SymbiYosys
(``dv/formal/regs/regs_rxbuf_prove.sby``). The proof has no bound: it closes
by k-induction over two steps. It covers both rings at a depth of 16 words
with at most 2 accepted frames each, frames of 1 to 3 words with any status
and end-word byte count, free express bits, verdicts in request order with up
to two requests open per port, a free RX_HEADROOM, free ``tready`` and resets
at any time. A scoreboard in the proof harness takes the accepted frames in
verdict order and shows that each one leaves the receive stream exactly once,
in that order, with its own header fields, words, ``tkeep`` and ``tlast``,
that every accepted frame not yet delivered is still held by its ring, and
that no frame with a bad status is kept. The RTL assertions of the rings and
of the reader are proved in the same run. A cover run at a depth of 8 words
(``regs_rxbuf_cover.sby``) reaches accepts on both ports in one cycle, a full
ring and a frame delivered after its ring wrapped, within 24 cycles.

Every top-level simulation checks part of the same at full size, by
assertions bound to ``tbr_regs_rxbuf`` from dv/sva/tbr_proof_sva.sv: every
beat belongs to an accepted frame not yet delivered (``a_beat_expected``),
each header names the port of the oldest one (``a_header_port``), and each
ring holds exactly its accepted frames until their last beat is taken
(``a_held``).
