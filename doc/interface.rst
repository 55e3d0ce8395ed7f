==========================================
Tabora-PRP interface specification
==========================================

.. sectnum::

Tabora-PRP (``tbr_prp``) is a dual-port PRP network engine for a protection
IED. Two GMII ports, LAN A and LAN B, run at 1 Gb/s. Received frames pass
CRC, classification and duplicate discard before they reach the host receive
buffer and the GOOSE subscription supervisor. Transmitted frames come from the
host over AXI4-Stream and from a hardware GOOSE publisher started by trip
inputs. Firmware configures the block over AXI4-Lite.

This document specifies what is seen at the block's ports and registers, and
the interfaces between its units. The sections of each unit follow the common
part.

Ports
=====

The table lists every port of ``tbr_prp``. Widths use the constants of
``tbr_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 28 8 14 50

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
     - GMII transmit error, raised when the transmit FIFO runs dry
   * - ``i_axil_*``, ``o_axil_*``
     - 
     - 
     - AXI4-Lite slave, 20-bit address, 32-bit data (section 4)
   * - ``i_axis_tx_*``, ``o_axis_tx_tready``
     - 
     - 
     - AXI4-Stream host transmit frames, 32-bit data, 12-bit user (section 5.2)
   * - ``o_axis_rx_*``, ``i_axis_rx_tready``
     - 
     - 
     - AXI4-Stream host receive frames, 32-bit data (section 5.1)
   * - ``i_trip``
     - in
     - 8
     - trip inputs, asynchronous, rising edge starts an event
   * - ``o_sub_data``
     - out
     - 128 x 32
     - dataset bits of each subscription
   * - ``o_sub_quality``
     - out
     - 128 x 3
     - quality of each subscription: [0] valid, [1] expired, [2] out of sequence
   * - ``o_irq``
     - out
     - 1
     - interrupt, level, high while any enabled status bit is set

The AXI4-Lite port has the signals ``awvalid``, ``awready``, ``awaddr``,
``wvalid``, ``wready``, ``wdata``, ``wstrb``, ``bvalid``, ``bready``,
``bresp``, ``arvalid``, ``arready``, ``araddr``, ``rvalid``, ``rready``,
``rdata`` and ``rresp``. The protection type signals are not implemented and
every access is treated alike.

Clocks and resets
=================

Domains
-------

The block has five clock domains, all asynchronous to each other. The table
lists them.

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Logic
   * - core
     - ``i_clk``
     - ``i_rst_n``
     - all units, AXI4-Lite, both AXI4-Stream ports
   * - rx A, rx B
     - ``i_gmii_rx_clk_a``, ``_b``
     - ``i_gmii_rx_rst_n_a``, ``_b``
     - GMII receive, CRC check, SFD toggle
   * - tx A, tx B
     - ``i_gmii_tx_clk_a``, ``_b``
     - ``i_gmii_tx_rst_n_a``, ``_b``
     - GMII transmit, CRC append, SFD toggle

Every reset is active low and is asserted and released synchronously to its
own clock. A reset may be as short as one cycle of its own clock. Every
crossing goes through a two-flop synchronizer or a Gray-pointer FIFO, so no
crossing depends on the phase or frequency of the clocks.

The resets may be released in any order, at power-up as later. A reset acts
on its own domain and reaches the others only through the crossings, with the
outcome given below. A receive port whose GMII clock has not run since
power-up delivers nothing, and a LAN whose transmit clock has not run stays
down. The core side of the port's FIFO stays in its flush until that clock has
run and the GMII side has answered the core's own flush request. The port then
works as after a reset of its GMII domain, and the other ports work meanwhile.

Reset of one domain alone
-------------------------

A reset of one domain alone has the outcome below. In every case no port
accepts a transfer while the logic behind it is in reset, so ``awready``,
``wready``, ``arready`` and ``o_axis_tx_tready`` are low and ``o_axis_rx_tvalid``
is low during a core reset, and GMII receive data is ignored during a receive
reset.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Reset
     - Outcome
   * - core
     - Every register, table, counter, queue and buffer returns to its reset
       value, except contents that a unit section states are undefined after
       a reset (the key, mask and result fields of disabled classification
       entries, and the contents of RAMs behind their valid bits). Both receive ports discard frames until the core is out of reset
       and a new SFD is seen. Both transmit ports end the frame on the wire
       within one transmit cycle of seeing the core in reset (``tx_en`` falls
       without FCS) and send nothing until frames are queued again.
   * - rx A or B
     - The frame in progress on that port is dropped. The core side ends it
       with an end word whose status has abort set, so it reaches neither the
       host nor supervision and touches no table. Reception restarts at the
       next SFD after both sides are out of reset and the flush handshake of
       the port FIFO has ended.
   * - tx A or B
     - The frame on the wire is cut. The LAN counts as down until the reset
       and the flush handshake have ended. While it is down its queues are
       flushed and nothing is queued for it. The other LAN is unaffected.

Every asynchronous FIFO carries both resets. A reset of one side raises a flush
request that is held until the other side acknowledges it, so a reset shorter
than the other side's clock period is never missed. A flush ends only on an
acknowledge that the other side raised after this side's reset, never on one
left from power-up or from an earlier request, and nothing is taken from the
handshake of a side whose reset input is seen low. Both pointers return to
zero under the handshake and neither is trusted while it lasts.

Register access
===============

Windows
-------

AXI4-Lite address bits [19:16] select a unit window of 64 KiB. Bits [15:0] are
the byte address inside it and are passed on the internal configuration bus.
The table lists the windows; each unit section gives its own map.

.. list-table::
   :header-rows: 1

   * - Bits [19:16]
     - Base
     - Unit
     - Contents
   * - 0
     - 0x00000
     - ``tbr_regs``
     - identification, control, interrupts, receive counters, host rings
   * - 1
     - 0x10000
     - ``tbr_clk``
     - PTP time, rate, step, set, snapshot, monotonic time
   * - 2
     - 0x20000
     - ``tbr_classify``
     - classification entries and subscription match entries
   * - 3
     - 0x30000
     - ``tbr_dd``
     - duplicate-discard settings and counters
   * - 4
     - 0x40000
     - ``tbr_gsub``
     - subscription configuration, status, change-event queue
   * - 5
     - 0x50000
     - ``tbr_gpub``
     - publication configuration, binding, events
   * - 6
     - 0x60000
     - ``tbr_tx``
     - LAN control, template window, egress stamps, transmit counters
   * - 7 to 15
     - 0x70000
     - none
     - reserved

Access rules
------------

The rules below hold in every window.

* Registers are 32 bits wide and word aligned. Address bits [1:0] are ignored.
* A write with ``wstrb`` other than 0xF is answered SLVERR and changes nothing.
* A read or write in a reserved window (7 to 15) is answered DECERR with read
  data zero and reaches no unit.
* A read or write of an unimplemented address inside a unit window is answered
  SLVERR. A read then returns zero and a write changes nothing. An address is
  implemented when it is listed in the register map below, with every
  instance of an indexed register.
* A write to a read-only register (RO) is answered SLVERR and changes nothing.
* A read of a write-only register (WO) is answered OKAY with read data zero
  and has no effect.
* A write that a unit refuses for its value (a range named in the unit
  section) is answered SLVERR and changes nothing.
* Bits that a register does not define read as zero and ignore writes,
  unless the unit section says otherwise.
* One read and one write may be outstanding. When a read and a write are both
  pending in the same cycle, the write is taken first.
* The response arrives after a latency that depends on the unit. Software must
  not rely on it.

The access types of the register map are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Access
     - Meaning
   * - RO
     - read only; a write is refused
   * - RW
     - read and write; a read returns the value written, limited to the
       register's fields
   * - WO
     - write only; the write acts
   * - RW1C
     - read; writing one clears a sticky bit, writing zero leaves it, and
       level bits ignore writes
   * - RO, WC
     - counter; a write of any value clears it

Multi-word values
-----------------

A value wider than 32 bits is read atomically. The read of one word, named
below, captures the whole value into a snapshot, and the other words return
the snapshot until the next capture. A capture never sees half of an update.
Time stamps carry whole nanoseconds and no fraction. The table lists every
multi-word value of the map.

.. list-table::
   :header-rows: 1
   :widths: 30 24 46

   * - Value
     - Capturing read
     - Words of the snapshot
   * - ingress stamp of LAN A or B (last good frame)
     - TS_A_NS, TS_B_NS
     - TS_x_SEC_LO, TS_x_SEC_HI (window 0)
   * - PTP time and monotonic time
     - CLK.PTP_FRAC or CLK.MONO_FRAC
     - both clocks: PTP_NS, PTP_SEC_LO, PTP_SEC_HI, MONO_NS_LO, MONO_NS_HI
   * - egress stamp of a host frame
     - TX.TS_A_TAG, TX.TS_B_TAG (takes the oldest entry out of the FIFO)
     - TS_x_NS, TS_x_SEC_LO, TS_x_SEC_HI
   * - last egress stamp of LAN A or B
     - TX.LAST_A_NS, TX.LAST_B_NS
     - LAST_x_SEC_LO, LAST_x_SEC_HI
   * - change event
     - SUB.EVQ_ENTRY0 (takes the head entry out of the queue)
     - EVQ_ENTRY1 to EVQ_ENTRY3
   * - status of subscription s
     - SUB.SUB_STATUS(s)
     - SUB_DATASET(s), SUB_STNUM(s), SUB_SQNUM(s) while the last SUB_STATUS
       read was of s; otherwise they return the present value
   * - enable and active masks of the publications
     - PUB.ENABLED_LO, PUB.ACTIVE_LO
     - ENABLED_HI, ACTIVE_HI
   * - state and configuration of publication p
     - PUB.ST_NUM(p)
     - every other word of the block of p; a word of another block captures
       that block first

A value wider than 32 bits is written through staging registers and committed
by one write, so the datapath never sees half of it. The staging registers keep
their values after a commit. The commits are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 26 40

   * - Staged value
     - Committing write
     - Effect
   * - rate fraction (CLK.RATE_FRAC)
     - CLK.RATE_NS
     - new rate in force
   * - seconds (CLK.SET_SEC_LO, SET_SEC_HI)
     - CLK.SET_NS
     - PTP time set
   * - classification entry (CLS.KEY0 to RESULT)
     - CLS.COMMAND
     - entry written, or loaded into the staging registers
   * - subscription configuration (SUB.STG_CONFIG, STG_TAGS, STG_MEMBER)
     - SUB.SUB_COMMAND
     - configuration committed, or loaded
   * - publication configuration (PUB.STG_LANS to STG_TRIP)
     - PUB.COMMIT
     - configuration of one publication
   * - stNum and sqNum (PUB.STG_ST_NUM, STG_SQ_NUM)
     - PUB.PRESET
     - state of one disabled publication
   * - template (TX.TPL_STAGE)
     - TX.TPL_COMMIT
     - template slot copied

Requests that meet
------------------

The configuration bus carries one request at a time, so two register accesses
never meet inside a unit. A register access can meet the hardware on one
register or table. The outcomes that hold across the map are listed below. The
unit sections give the cases of their own tables and pipelines (commit and
search in ``tbr_classify``, step and set in ``tbr_clk``, requests that meet in
``tbr_gsub`` and ``tbr_gpub``).

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Case
     - Outcome
   * - a read and a write pending in the same cycle
     - the write is executed first
   * - a counter event in the cycle in which a clearing write acts (every
       counter of access RO, WC)
     - the clear acts first and the event is counted, so the counter reads one
       after a single event
   * - a sticky status event in the cycle of a write of one to its bit
       (IRQ_STATUS of window 0 and TX, SUB.EVQ_STATUS overflow)
     - the bit stays set
   * - an ingress stamp, or the time base, updated in the cycle of its
       capturing read (TS_x_NS, CLK.PTP_FRAC, CLK.MONO_FRAC)
     - the read returns the value before the update
   * - a staging write after a commit
     - changes the staging register only; the committed value stays until the
       next commit

Register map
------------

The tables give every register of the block at its AXI4-Lite address, with its
access type and its value after a core reset. An indexed register has its
instances at the address plus the stride times the index. Fields and behaviour
are given in the unit sections. The C header ``include/tbr_prp_regs.h`` gives
the same addresses, reset values and fields for software. The tables, the
header, the testbench offsets and the window 0 constants of the RTL are all
written by ``dv/scripts/gen_regs.py`` from the register list
``rtl/regs/tbr_regs_map.csv``, and ``make lint`` fails when one of them
differs from the list. The test ``regs_map`` of ``make test`` reads every
reset value from the list and probes the refused and unimplemented accesses.

.. include:: interface/regmap.rst

Interrupts
----------

``o_irq`` is the block's only interrupt. It is registered and is high one
cycle after any bit of IRQ_STATUS (window 0) is set together with its
IRQ_ENABLE bit. Two of those bits gather the interrupts of units, as listed
below. A unit interrupt is cleared where it is set.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - IRQ_STATUS bit
     - Source
   * - RX_AVAIL (0)
     - a committed host frame waits on the receive stream
   * - RX_DROP (1)
     - a host frame was dropped for room or headroom (sticky)
   * - SUB (2)
     - the change-event queue holds an entry or SUB.EVQ_STATUS overflow is set
   * - TX (3)
     - a bit of TX.IRQ_STATUS is set together with its TX.IRQ_ENABLE bit

Configuration bus
-----------------

``tbr_regs`` forwards each access to the unit that owns the window over a
request and acknowledge bus (``cfg_req_t``, ``cfg_rsp_t``). The request holds
``valid``, ``write``, ``addr`` (the byte address inside the window) and
``wdata`` stable until the cycle after the unit raises ``ack`` for one cycle.
``ack`` may come in any cycle in which ``valid`` is high, including the first.
``valid`` is low for at least one cycle between requests. ``err`` with ``ack``
makes the AXI response SLVERR. ``rdata`` is taken with ``ack`` on a read and
ignored on a write. A unit answers every request.

Host frame formats
==================

Receive frames
--------------

Each frame delivered to the host is one AXI4-Stream packet on ``o_axis_rx_*``:
four header beats followed by the frame bytes. Bytes are packed little-endian,
so the first byte of the frame is ``tdata[7:0]`` of the first data beat.
``tkeep`` is 0xF on every beat but the last, where it marks the valid bytes from
bit 0 up. ``tlast`` is set on the last beat. The frame bytes run from the
destination MAC to the end of the payload; the FCS is removed, and on a PRP
frame so is the RCT. The header words are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Word
     - Bits
     - Field
   * - 0
     - [15:0]
     - length: frame bytes that follow the header
   * - 0
     - [16]
     - port: 0 LAN A, 1 LAN B
   * - 0
     - [17]
     - PRP frame (valid RCT)
   * - 0
     - [18]
     - express, from classification
   * - 0
     - [21:19]
     - traffic class, from classification
   * - 0
     - [25:22]
     - LanId nibble of the RCT, 0 if not PRP
   * - 0
     - [26]
     - wrong LAN: the LanId does not match the port
   * - 0
     - [27]
     - classification hit
   * - 0
     - [31:28]
     - zero
   * - 1
     - [15:0]
     - RCT sequence number, 0 if not PRP
   * - 1
     - [21:16]
     - classification entry, 0 on a miss
   * - 1
     - [31:22]
     - zero
   * - 2
     - [29:0]
     - ingress time stamp, nanoseconds
   * - 2
     - [31:30]
     - zero
   * - 3
     - [31:0]
     - ingress time stamp, seconds [31:0]

The host sees frames in the order of their duplicate-discard verdicts across
both ports.

Transmit frames
---------------

A host frame is one AXI4-Stream packet on ``i_axis_tx_*`` from the
destination MAC to the end of the payload, without FCS, packed like a receive
frame. ``tuser`` is taken from the first beat and has the fields below.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [1:0]
     - LAN mask: bit 0 LAN A, bit 1 LAN B
   * - [2]
     - no RCT: send the frame without a PRP trailer
   * - [3]
     - time-stamp request: record the egress stamp of each copy
   * - [11:4]
     - time-stamp tag, returned with the egress stamp

Internal interfaces
===================

Every internal interface runs in the core domain. The types are in
``tbr_pkg``. Figure 1 shows how the units are connected.

::

  GMII RX A --> tbr_gmii_rx[A] --word, hdr, end--+--> tbr_regs (rings) --dd_req--> tbr_dd
  GMII RX B --> tbr_gmii_rx[B] --word, hdr, end--+--> tbr_gsub    ^                  |
                       hdr --> tbr_classify --result--> tbr_regs, tbr_gsub          |
                                                    verdict <-------------------------+
  i_trip --> tbr_gpub --dispatch, cancel--> tbr_tx --> GMII TX A, B
  AXI4-S TX ------------------------------> tbr_tx
  tbr_clk --> PTP time, monotonic time, microsecond and millisecond ticks
  AXI4-Lite --> tbr_regs --cfg bus--> every unit

Receive stream
--------------

Each receive port delivers ``rx_word_t`` with no backpressure, at most one word
per cycle and on average one word per 18 core cycles. A frame is a run of
words from ``sof`` to ``eof``; a one-word frame has both. Bytes are packed
little-endian. ``nbytes`` is 4 on every word but the last, which holds 1 to 4
bytes, or 0 on an end word that only closes an aborted frame. The stream
carries every byte from the destination MAC through the FCS.

The header extract ``rx_hdr_t`` is valid for one cycle per frame, once the
first 18 bytes (untagged) or 22 bytes (tagged with TPID 0x8100) have arrived,
or with the end word of a shorter frame, whose missing key bytes read as zero.
An untagged frame presents VLAN 0, VID 0 and PCP 0. The Ethertype is the one
after the tag.

The frame-end record ``rx_end_t`` is valid in the cycle of the ``eof`` word.
It carries the frame length from destination MAC through FCS (saturating at
2047), the status, the six bytes before the FCS, the source MAC and the SFD
time stamp. The status bits are defined below; a frame is good when none is
set.

.. list-table::
   :header-rows: 1

   * - Status
     - Set when
   * - ``crc_err``
     - the FCS does not match
   * - ``rx_er``
     - ``rx_er`` was high with ``rx_dv`` during the frame
   * - ``runt``
     - the frame is under 64 bytes, FCS included
   * - ``oversize``
     - the frame is over 1,536 bytes, FCS included; the stream is cut at the
       first byte over 1,536 and the end word follows
   * - ``overflow``
     - a word found the port FIFO full; the stream ends with that end word
   * - ``abort``
     - the frame was ended by a receive reset or a flush

Classification
--------------

``tbr_classify`` takes each port's header and returns ``cls_result_t`` for that
port at most ``CLS_LAT_MAX`` cycles later, one result per header and in header
order. Consumers hold the last result of each port until the frame ends. On a
frame whose end record shows an error the result is not used.

Duplicate discard
-----------------

``tbr_regs`` issues ``dd_req_t`` for a port exactly one cycle after that port's
frame-end record, with the stored flag of its host ring and the ``vlan`` field
clear. On its way to ``tbr_dd`` the request passes ``tbr_dd_tag``, which sets
``vlan`` from the tag flag of the port's last header extract (``key.vlan``,
held in a register that resets to zero) and adds no cycle. ``tbr_dd`` answers
each request with one ``dd_verdict_t`` on the same port at most
``DD_LAT_MAX`` cycles later, in request order. ``host_accept`` commits the frame
in the host ring. ``sub_accept`` passes it to supervision. A frame whose status
is not good gets neither.

Transmit dispatch and cancel
----------------------------

``tbr_gpub`` offers one ``dispatch_t`` at a time to ``tbr_tx`` with
valid/ready. ``cancel_t`` is a one-cycle broadcast that does not wait for the
dispatch handshake. Its effect in ``tbr_tx`` is stated in the transmit
sections.

Time
----

``tbr_clk`` drives PTP time (``ptp_time_t``) and monotonic time
(``mono_time_t``), both new on every cycle, and one-cycle ticks every
microsecond and every millisecond of monotonic time.

Units
=====

.. include:: interface/clk.rst
.. include:: interface/gmii_rx.rst
.. include:: interface/classify.rst
.. include:: interface/dd.rst
.. include:: interface/regs.rst
.. include:: interface/gsub.rst
.. include:: interface/gpub.rst
.. include:: interface/tx.rst
