==========================================
HSR node registers (``tbr_hsr_regs``)
==========================================

.. sectnum::

``tbr_hsr_regs`` terminates the AXI4-Lite port of the HSR node. It answers
window 0 itself and forwards windows 1 (``tbr_clk``) and 2 (``tbr_hsr_dd``)
over the configuration bus. Window 0 holds the node's settings, the status of
its buffers and ports, the egress stamp FIFOs, the interrupt and the
counters. The AXI4-Lite front end is ``tbr_regs_axil`` of ``tbr_prp`` with
its window count set to three, so the address decoding, the response rules
and the ordering of reads and writes are those of ``tbr_prp``.

Ports
=====

The table lists the ports. All ports are in the core domain.

.. list-table::
   :header-rows: 1
   :widths: 22 6 30 42

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - core clock and reset, active low, synchronous
   * - ``i_axil_*``, ``o_axil_*``
     -
     - AXI4-Lite
     - register port, 20-bit address, 32-bit data
   * - ``o_clk_cfg``, ``i_clk_cfg``
     -
     - ``cfg_req_t``, ``cfg_rsp_t``
     - configuration bus of window 1 (``tbr_clk``)
   * - ``o_dd_cfg``, ``i_dd_cfg``
     -
     - ``cfg_req_t``, ``cfg_rsp_t``
     - configuration bus of window 2 (``tbr_hsr_dd``)
   * - ``o_cfg``
     - out
     - ``hsr_cfg_t``
     - own MAC, NetId, multicast filter, forwarding enable, port enables
   * - ``o_rx_phy_delay_ns``, ``o_tx_phy_delay_ns``
     - out
     - ``[PORT_N-1:0][15:0]``
     - receive and transmit PHY delays
   * - ``o_headroom``
     - out
     - ``HOST_RING_FILL_W``
     - ring fill limit for normal frames
   * - ``i_ptp_time``
     - in
     - ``ptp_time_t``
     - PTP time, not used by window 0
   * - ``i_up``
     - in
     - ``[PORT_N-1:0]``
     - transmit port up
   * - ``i_fwd_fill``
     - in
     - ``[PORT_N-1:0][FWD_ADDR_W:0]``
     - words held in each forward buffer, indexed by the ingress port
   * - ``i_host_status``
     - in
     - ``hsr_host_status_t``
     - host ring and host transmit buffer status
   * - ``o_stamp_pop``
     - out
     - ``[PORT_N-1:0]``
     - takes the oldest entry out of a port's egress stamp FIFO
   * - ``i_stamp_valid``, ``i_stamp_lost``, ``i_stamp``
     - in
     - ``[PORT_N-1:0]``, ``stamp_t``
     - the entry taken, valid in the cycle after ``o_stamp_pop``
   * - ``i_stamp_not_empty``
     - in
     - ``[PORT_N-1:0]``
     - the port's egress stamp FIFO holds an entry
   * - ``i_parse_count``, ``i_dd_count``, ``i_fwd_count``, ``i_tx_count``,
       ``i_rx_count``, ``i_htx_count``
     - in
     - ``hsr_*_count_t``
     - count events, one-cycle pulses
   * - ``o_irq``
     - out
     - 1
     - interrupt, high while an enabled status bit is set

The settings outputs are registers. A write takes effect in the cycle after
the write is executed.

Address decoding and responses
==============================

AXI4-Lite address bits [19:16] select a window of 64 KiB, and bits [15:0]
are the byte address inside it. The table lists the windows.

.. list-table::
   :header-rows: 1

   * - Bits [19:16]
     - Unit
     - Reached by
   * - 0
     - ``tbr_hsr_regs``
     - answered inside the unit
   * - 1
     - ``tbr_clk``
     - ``o_clk_cfg``
   * - 2
     - ``tbr_hsr_dd``
     - ``o_dd_cfg``
   * - 3 to 15
     - none
     - not implemented

The rules below hold for every window of the node. They are the rules of
``tbr_prp``.

* Registers are 32 bits wide and word aligned. Address bits [1:0] are
  ignored.
* An access to windows 3 to 15 is answered DECERR. A read returns zero, and
  the access reaches no unit.
* A write with ``wstrb`` other than 0xF to windows 0 to 2 is answered
  SLVERR and changes nothing.
* An access to an address of windows 0 to 2 that has no row in the register
  list is answered SLVERR. A read returns zero and a write changes nothing.
* A write to a read-only register (RO) is answered SLVERR and changes
  nothing. Counters (RO, WC) are not read-only.
* A read of a write-only register (WO) returns zero and is answered OKAY.
* A write whose value a unit refuses (a range given in the unit's section)
  is answered SLVERR and changes nothing.
* Bits that a register does not define read as zero and ignore writes.
* One read and one write may be outstanding. When both are pending in the
  same cycle, the write is executed first. The response latency depends on
  the unit and software must not rely on it.

The access types are those of ``tbr_prp``: RO (read only), RW (read returns
the value written, limited to the fields), WO (write only), RW1C (writing one
clears a sticky bit, level bits ignore writes) and RO, WC (counter cleared by
a write of any value).

Window 0 registers
==================

The table lists the registers of window 0 at their offsets. The full map of
the node, with windows 1 and 2, is in section 7. Fields are given as
``NAME`` [bits].

.. list-table::
   :header-rows: 1
   :widths: 9 19 9 12 51

   * - Offset
     - Name
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ID
     - RO
     - 0x54424853
     - block identification ("TBHS")
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - MAJOR [31:16], MINOR [15:0]
   * - 0x008
     - SCRATCH
     - RW
     - 0
     - free for software
   * - 0x010
     - IRQ_STATUS
     - RW1C
     - 0
     - interrupt status, section 5
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - interrupt enables, bits as IRQ_STATUS
   * - 0x018
     - RX_HEADROOM
     - RW
     - 0x00000C80
     - WORDS [12:0], host ring fill above which normal frames are not
       stored (3,200 words after reset)
   * - 0x020
     - NODE_CTRL
     - RW
     - 0x00000103
     - EN_A [0] and EN_B [1] enable ports A and B, FWD [8] enables
       forwarding; all set after reset
   * - 0x024
     - NET_ID
     - RW
     - 0
     - NET_ID [2:0], the NetId sent in the path field of local frames
   * - 0x028
     - MAC_LO
     - RW
     - 0
     - own MAC bytes 2 to 5, byte 2 in [31:24]; staged
   * - 0x02C
     - MAC_HI
     - RW
     - 0
     - MAC [15:0], own MAC bytes 0 and 1, byte 0 in [15:8]; the write puts
       the MAC in force
   * - 0x030
     - MCAST_LO
     - RW
     - 0
     - multicast filter bits 31 to 0; staged
   * - 0x034
     - MCAST_HI
     - RW
     - 0
     - multicast filter bits 63 to 32; the write puts the filter in force
   * - 0x040, 0x044
     - RX_PHY_DELAY_A, _B
     - RW
     - 0
     - NS [15:0], receive PHY delay in ns, subtracted from ingress stamps
   * - 0x048, 0x04C
     - TX_PHY_DELAY_A, _B
     - RW
     - 0
     - NS [15:0], transmit PHY delay in ns, added to egress stamps
   * - 0x050
     - PORT_STATUS
     - RO
     - changing
     - UP_A [0], UP_B [1], the transmit port is up
   * - 0x054
     - FWD_FILL
     - RO
     - 0
     - FILL_A [11:0] words in the forward buffer of frames from port A (to
       B), FILL_B [27:16] from port B (to A)
   * - 0x060, 0x064
     - RING_STATUS_A, _B
     - RO
     - 0
     - FILL [12:0] words held and FRAMES [24:16] committed frames in the
       host ring of the port
   * - 0x068
     - HOST_TX_FILL
     - RO
     - 0
     - EXPRESS [10:0] and NORMAL [28:16], words held in the host transmit
       buffers
   * - 0x06C
     - HOST_TX_UNSENT
     - RO
     - 0
     - FRAMES [6:0], host frames stored and not yet sent on every up port
   * - 0x080, 0x090
     - TS_A_TAG, TS_B_TAG
     - RO
     - 0
     - oldest egress stamp of port A or B: TAG [7:0], LOST [30], VALID [31];
       the read takes it out of the FIFO (section 4)
   * - 0x084, 0x094
     - TS_A_NS, TS_B_NS
     - RO
     - 0
     - NS [29:0] of the stamp taken by the last TS_x_TAG read
   * - 0x088, 0x098
     - TS_A_SEC_LO, TS_B_SEC_LO
     - RO
     - 0
     - seconds [31:0] of that stamp
   * - 0x08C, 0x09C
     - TS_A_SEC_HI, TS_B_SEC_HI
     - RO
     - 0
     - SEC [15:0], seconds [47:32] of that stamp
   * - 0x100 to 0x13C
     - counters of port A
     - RO, WC
     - 0
     - section 6
   * - 0x180 to 0x1BC
     - counters of port B
     - RO, WC
     - 0
     - section 6
   * - 0x200
     - HOST_TX_DROP_SIZE
     - RO, WC
     - 0
     - host transmit frames dropped for their length
   * - 0x204
     - HOST_TX_STORED
     - RO, WC
     - 0
     - host transmit frames stored

Settings
--------

The own MAC and the multicast filter are 48 and 64 bits wide and are written
through a staged low word. A write of MAC_LO (MCAST_LO) changes only the
staged word. A write of MAC_HI (MCAST_HI) puts the written high word and the
staged low word in force in the same cycle, so the parsers never see half of
a new value. A read of a low word returns the staged word and a read of a
high word the high word in force. The staged words keep their value after the
commit.

The own MAC, the multicast filter and the port enables are sampled by each
parser at a frame's header, and apply to frames whose header record is formed
after the write. The forwarding enable and a port enable are sampled by the
forward path when a frame starts. Changing the own MAC, the NetId or the
filter while frames pass is allowed but gives no defined outcome for the
frames in flight.

Status registers
----------------

PORT_STATUS, FWD_FILL, RING_STATUS_x, HOST_TX_FILL and HOST_TX_UNSENT return
the value of their input in the cycle the read is executed.

Egress stamps
=============

Window 0 keeps one stamp of each port in a holding register. Whenever the
holding register is empty, or is being read, and the port's FIFO holds an
entry, the unit takes the oldest entry out of the FIFO (``o_stamp_pop``) and
loads it into the holding register in the cycle after.

A read of TS_x_TAG returns the held stamp with VALID set, its tag, and LOST
as the FIFO reported it for that entry (a stamp was dropped because the FIFO
was full before this entry was taken). The same read copies the stamp's
nanoseconds and seconds into TS_x_NS, TS_x_SEC_LO and TS_x_SEC_HI, which
return them until the next TS_x_TAG read, and empties the holding register.
This read of TS_x_TAG is the one that takes the stamp out of the node. Reads
of TS_x_NS, TS_x_SEC_LO and TS_x_SEC_HI take nothing.

When no stamp is held, a read of TS_x_TAG returns zero (VALID 0), and
TS_x_NS, TS_x_SEC_LO and TS_x_SEC_HI return zero until the next TS_x_TAG
read. A stamp is held two cycles after the read that emptied the holding
register when the FIFO had another entry, which is before any later AXI4-Lite
read can execute, so a series of TS_x_TAG reads returns the FIFO's entries in
order with none skipped. A stamp that enters an empty FIFO is held two cycles
after ``i_stamp_not_empty`` rises. A TS_x_TAG read executed in between
returns VALID 0, and the stamp is returned by the next read.

Interrupt
=========

The table lists the bits of IRQ_STATUS and IRQ_ENABLE. ``o_irq`` is high
while a bit is set in both, one cycle after the status bit is set.

.. list-table::
   :header-rows: 1
   :widths: 8 18 12 62

   * - Bit
     - Name
     - Kind
     - Set while, or by
   * - 0
     - TS_A
     - level
     - a stamp of port A is held or waits in its FIFO
   * - 1
     - TS_B
     - level
     - a stamp of port B is held or waits in its FIFO
   * - 2
     - RX_AVAIL
     - level
     - a host ring holds a committed frame
   * - 3
     - RX_DROP
     - sticky
     - a to-host frame that a ring could not store (RING_DROP_x event)
   * - 4
     - NOT_ADMITTED
     - sticky
     - a frame refused by a forward buffer (NOT_ADMITTED_x event)
   * - 5
     - TX_DROP
     - sticky
     - a host transmit frame dropped for its length

A level bit follows its source one cycle later and ignores writes. A sticky
bit is set by its event and cleared by a write of one to it. An event in the
cycle of the clearing write leaves the bit set.

Counters
========

The counters of each port are at the offsets of the table, from 0x100 for
port A and 0x180 for port B. Each counts one event of the unit named, which
gives its exact condition in its own section.

.. list-table::
   :header-rows: 1
   :widths: 9 17 16 58

   * - Offset
     - Name
     - Event
     - Counts
   * - +0x00
     - RECEIVED_x
     - parse ``received``
     - every frame received on the port
   * - +0x04
     - FORWARDED_x
     - fwd ``forwarded``
     - frames of the port that ended on the other port and count as sent
   * - +0x08
     - OWN_REMOVED_x
     - parse ``own_removed``
     - good tagged frames with the own source MAC
   * - +0x0C
     - FWD_DUP_x
     - dd ``fwd_dup``
     - forwarding candidates already sent on the other port
   * - +0x10
     - HOST_DUP_x
     - dd ``host_dup``
     - frames already delivered to the host
   * - +0x14
     - NOT_ADMITTED_x
     - fwd ``not_admitted``
     - frames refused by the forward buffer
   * - +0x18
     - STOMPED_x
     - tx ``stomped``
     - frames sent on the port and ended with TX_ER
   * - +0x1C
     - UNTAGGED_x
     - parse ``untagged``
     - good frames without HSR tag
   * - +0x20
     - LSDU_ERR_x
     - parse ``lsdu_err``
     - good tagged frames whose LSDU size differs from the length
   * - +0x24
     - CRC_ERR_x
     - parse ``crc_err``
     - frames of an enabled port with a bad status
   * - +0x28
     - RING_DROP_x
     - host ``ring_drop``
     - to-host frames the host ring could not store
   * - +0x2C
     - DELIVERED_x
     - host ``delivered``
     - frames of the port committed to the host
   * - +0x30
     - FWD_DROPPED_x
     - fwd ``dropped``
     - frames dropped by the forward buffer: a bad frame that had not
       started, a frame whose end came before its verdict, and every frame
       dropped or cut by a flush (``doc/hsr/fwd.rst``)
   * - +0x34
     - OVERSIZE_CUT_x
     - fwd ``oversize_cut``
     - frames cut as oversize by the forward buffer
   * - +0x38
     - SENT_FWD_x
     - tx ``sent_fwd``
     - forwarded frames sent on the port
   * - +0x3C
     - SENT_LOCAL_x
     - tx ``sent_local``
     - local frames sent on the port

The events of parse, forward and duplicate discard are counted at the port
that received the frame. The events of transmit (STOMPED, SENT_FWD,
SENT_LOCAL) are counted at the port that sent it. HOST_TX_DROP_SIZE and
HOST_TX_STORED count the host transmit events ``tx_drop_size`` and
``tx_stored`` of the node.

Every counter is 32 bits wide and saturates at 0xFFFFFFFF. A write of any
value clears it. An event pulse raises the counter at the end of its cycle,
so a read executed in the cycle of the pulse returns the value before it.
When an event meets the clearing write in the same cycle, the clear acts
first and the event is counted, so the counter reads one after the write.

Register map
============

The tables below give every register of the node at its AXI4-Lite address.
They, the C header ``include/tbr_hsr_regs.h``, the testbench offsets
``dv/tb/hsr/tbr_hsr_tb_regs_map.svh`` and the window 0 constants
``rtl/hsr_regs/tbr_hsr_regs_map_pkg.sv`` are written by
``dv/scripts/gen_regs.py`` from the register list
``rtl/hsr_regs/tbr_hsr_regs_map.csv``, and ``make lint`` fails when one of
them differs from the list. The registers of windows 1 and 2 are specified
in ``doc/interface/clk.rst`` and ``doc/hsr/dd.rst``.

Tables
------

.. include:: regmap.rst

Reset
=====

A core reset returns every register to the reset value of the map, clears
the counters, the sticky interrupt bits, the staged words and both holding
registers of the egress stamps, and drops ``o_irq``. While the core is in
reset, ``awready``, ``wready`` and ``arready`` are low. The settings outputs
take their reset values in the first cycle of the reset, so the node starts
with both ports and forwarding enabled, own MAC 0, NetId 0 and an empty
multicast filter.
