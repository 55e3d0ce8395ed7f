Transmit path (tbr_tx)
----------------------

``tbr_tx`` sends the frames of both LANs. Publication frames are built from
templates in a 32 KiB template RAM (64 slots of 512 bytes). The builder reads a
template one word per cycle, patches stNum, sqNum, time-allowed-to-live and the
T field into it, appends pad and the redundancy control trailer (RCT), and
writes the frame into the express buffer of each target LAN in the same cycles.
Host frames arrive on AXI4-Stream and are stored in the normal buffer of each
target LAN, with pad and RCT appended after the last beat. One 16-bit sequence
counter numbers every frame that carries an RCT, so a frame has the same
sequence number on both LANs.

Each LAN has its own express buffer (256 x 64 bits), normal buffer (512 x 64
bits), descriptor queues, transmitter and egress time stamps. The next frame of
a LAN is chosen when its preamble starts, so a cancel still reaches a frame
that has been queued but not yet started, and normal traffic delays an express
frame by at most the frame on the wire and the gap. Express frames queued
ahead of it go first. The choice is crossed into the transmit
clock domain through an asynchronous FIFO of 64-bit words. The GMII
transmitter sends preamble, SFD, data and FCS and reports the launch of each
SFD back to the core, where it is stamped against PTP time.

Ports
~~~~~

The table lists the ports. Ports with the suffix ``_a`` or ``_b`` belong to
LAN A or LAN B and are in that LAN's transmit clock domain. All other ports
are in the core domain.

.. list-table::
   :header-rows: 1
   :widths: 24 6 18 52

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - core clock and reset
   * - ``i_cfg``, ``o_cfg``
     - in, out
     - ``cfg_req_t``, ``cfg_rsp_t``
     - configuration bus, window 6 (0x60000)
   * - ``i_ptp_time``
     - in
     - ``ptp_time_t``
     - PTP time, for egress stamps
   * - ``i_dispatch_valid``, ``o_dispatch_ready``, ``i_dispatch``
     - in, out, in
     - 1, 1, ``dispatch_t``
     - publication frame requests from ``tbr_gpub``
   * - ``i_cancel``
     - in
     - ``cancel_t``
     - one-cycle cancel of a publication state
   * - ``i_axis_tvalid``, ``o_axis_tready``, ``i_axis_tdata``,
       ``i_axis_tkeep``, ``i_axis_tlast``, ``i_axis_tuser``
     - 
     - 1, 1, 32, 4, 1, 12
     - host transmit frames (``i_axis_tx_*`` of the block); ``tuser`` is
       ``host_tx_user_t``
   * - ``i_gmii_tx_clk_a``, ``i_gmii_tx_rst_n_a``
     - in
     - 1
     - transmit clock and reset of LAN A
   * - ``o_gmii_txd_a``, ``o_gmii_tx_en_a``, ``o_gmii_tx_er_a``
     - out
     - 8, 1, 1
     - GMII transmit of LAN A, registered on the rising edge of
       ``i_gmii_tx_clk_a``
   * - ``i_gmii_tx_clk_b``, ``i_gmii_tx_rst_n_b``, ``o_gmii_txd_b``,
       ``o_gmii_tx_en_b``, ``o_gmii_tx_er_b``
     - 
     - 
     - the same for LAN B
   * - ``o_irq``
     - out
     - 1
     - interrupt level, high while any enabled bit of IRQ_STATUS is set

Registers
~~~~~~~~~

The register map of window 6 is given in the table. Offsets are byte
addresses inside the window. A read or write of any other offset is answered
with ``err``; a read then returns zero and a write changes nothing. Bits not
listed read as zero and ignore writes. A write to a read-only register is
answered with ``err`` and changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 13 16 8 11 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - LAN_CTRL
     - RW
     - 0
     - [0] EN_A, [1] EN_B: LAN enabled; [8] LINK_A, [9] LINK_B: link enabled.
       A LAN can be up only while both of its bits are set.
   * - 0x004
     - LAN_STATUS
     - R
     - 0
     - [0] UP_A, [1] UP_B: LAN up; [8] CLK_A, [9] CLK_B: transmit clock alive.
       The CLK bits rise a few cycles after a core reset when the clocks run.
   * - 0x008
     - PHY_DELAY_A
     - RW
     - 0
     - [15:0] transmit delay of the LAN A PHY in ns, added to each egress stamp
   * - 0x00C
     - PHY_DELAY_B
     - RW
     - 0
     - [15:0] the same for LAN B
   * - 0x010
     - IRQ_STATUS
     - R, W1C
     - 0
     - interrupt status, bits below
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - [9:0] enable of each IRQ_STATUS bit
   * - 0x020
     - TPL_COMMIT
     - W
     - 
     - [5:0] slot. A write copies the staging buffer into the slot (section
       on templates).
   * - 0x024
     - TPL_STATUS
     - R
     - 0
     - [0] BUSY: a commit is waiting or copying; [1] COPYING: the copy runs;
       [13:8] SLOT of the last commit written
   * - 0x040
     - TX_FRAMES_A
     - WC
     - 0
     - frames whose SFD was launched on LAN A
   * - 0x044
     - TX_FRAMES_B
     - WC
     - 0
     - the same for LAN B
   * - 0x048
     - FRAGMENTS_A
     - WC
     - 0
     - preambles on LAN A that ended without a frame
   * - 0x04C
     - FRAGMENTS_B
     - WC
     - 0
     - the same for LAN B
   * - 0x050
     - UNDERRUNS_A
     - WC
     - 0
     - frames on LAN A ended with TX_ER because the transmit FIFO ran dry
   * - 0x054
     - UNDERRUNS_B
     - WC
     - 0
     - the same for LAN B
   * - 0x058
     - HOST_ERRORS
     - WC
     - 0
     - host frames dropped for their length or ``tkeep``
   * - 0x05C
     - HOST_DISCARDS
     - WC
     - 0
     - host frames dropped because no LAN of their mask was up
   * - 0x060
     - CANCELS
     - WC
     - 0
     - cancels that marked a descriptor stale or stopped a build
   * - 0x064
     - DISPATCH_DROPS
     - WC
     - 0
     - dispatches accepted without a frame (length out of range, or no LAN of
       the mask up)
   * - 0x068
     - HOST_FRAMES
     - WC
     - 0
     - host frames queued on at least one LAN
   * - 0x06C
     - DISPATCHES
     - WC
     - 0
     - dispatches accepted that started a build
   * - 0x080
     - TS_A_TAG
     - R
     - 0
     - [31] VALID, [30] LOST, [7:0] TAG. The read takes the oldest egress stamp
       of LAN A out of its FIFO (section on egress stamps).
   * - 0x084
     - TS_A_NS
     - R
     - 0
     - [29:0] nanoseconds of the stamp taken by the last TS_A_TAG read
   * - 0x088
     - TS_A_SEC_LO
     - R
     - 0
     - seconds [31:0] of that stamp
   * - 0x08C
     - TS_A_SEC_HI
     - R
     - 0
     - [15:0] seconds [47:32] of that stamp
   * - 0x090 to 0x09C
     - TS_B_TAG to TS_B_SEC_HI
     - R
     - 0
     - the same for LAN B
   * - 0x0A0
     - LAST_A_NS
     - R
     - 0
     - [31] VALID, [29:0] nanoseconds of the last egress stamp of LAN A. The
       read copies the seconds of the same stamp into the snapshot.
   * - 0x0A4
     - LAST_A_SEC_LO
     - R
     - 0
     - seconds [31:0] of the snapshot
   * - 0x0A8
     - LAST_A_SEC_HI
     - R
     - 0
     - [15:0] seconds [47:32] of the snapshot
   * - 0x0B0 to 0x0B8
     - LAST_B_NS to LAST_B_SEC_HI
     - R
     - 0
     - the same for LAN B
   * - 0x1000 to 0x11FC
     - TPL_STAGE
     - RW
     - unknown
     - 128 words of the template staging buffer. Word i holds template bytes
       4i to 4i+3, byte 4i in [7:0].

The counters at 0x040 to 0x06C (access WC) are 32 bits wide and saturate at
0xFFFF_FFFF. A write of any value clears a counter. A read returns, and a
clearing write clears, the value of the cycle after ``valid`` rises on the
configuration bus.

TX_FRAMES_A and TX_FRAMES_B include a frame from the third rising edge of
``i_clk`` after the transmit clock edge that drives its SFD onto GMII, because
the SFD reaches the core through a two-stage synchronizer. When no other
register access is in progress, ``valid`` rises on the edge after the
AXI4-Lite read address handshake, so a read whose address handshake falls on
the first core edge after the SFD returns a count that includes the frame.
The test ``tx_frames_sfd`` of ``make test`` reads the count after 24 frames on
alternate LANs with the handshake on the second core edge after the SFD.

IRQ_STATUS has the bits below. A level bit follows its source with one cycle
of delay and ignores writes. A sticky bit is set by its event and cleared by
writing one to it. An event and a clearing write in the same cycle leave the
bit set. ``o_irq`` is registered and is high one cycle after any bit of
IRQ_STATUS is set together with its bit in IRQ_ENABLE.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 66

   * - Bit
     - Name
     - Kind
     - Set while or when
   * - 0
     - TS_A
     - level
     - the egress stamp FIFO of LAN A is not empty
   * - 1
     - TS_B
     - level
     - the egress stamp FIFO of LAN B is not empty
   * - 2
     - UNDERRUN_A
     - sticky
     - UNDERRUNS_A counts
   * - 3
     - UNDERRUN_B
     - sticky
     - UNDERRUNS_B counts
   * - 4
     - DOWN_A
     - sticky
     - LAN A leaves the up state, for any reason
   * - 5
     - DOWN_B
     - sticky
     - LAN B leaves the up state
   * - 6
     - HOST_DROP
     - sticky
     - HOST_ERRORS or HOST_DISCARDS counts
   * - 7
     - COMMIT_DONE
     - sticky
     - a template copy ends
   * - 8
     - TS_LOST_A
     - sticky
     - an egress stamp of LAN A is lost to a full FIFO
   * - 9
     - TS_LOST_B
     - sticky
     - the same for LAN B

Frame format
~~~~~~~~~~~~

Every frame is sent as its payload (destination MAC through the last byte of
the template or host frame, L bytes), zero pad up to 60 bytes when L is below
60, and the RCT unless it is a host frame with no-RCT set. The RCT follows the
payload and the pad as IEC 62439-3 requires for PRP (clause on the redundancy
control trailer), so it is always the last six bytes before the FCS. A frame
thus has max(L, 60) + 6 bytes with an RCT and max(L, 60) bytes without,
followed by the FCS, and the shortest PRP frame is 70 bytes on the wire. The
RCT bytes are listed below, in the order sent.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Byte
     - Content
   * - 0, 1
     - sequence number [15:8], [7:0]
   * - 2
     - LanId (0xA on LAN A, 0xB on LAN B) in [7:4], LSDUsize [11:8] in [3:0]
   * - 3
     - LSDUsize [7:0]
   * - 4, 5
     - suffix 0x88, 0xFB

LSDUsize is the frame length with the RCT and without the FCS, minus 14, or
minus 18 when bytes 12 and 13 of the frame as sent are 0x81 0x00 (a VLAN tag).
It counts the pad. Both LANs send the same bytes but for the LanId nibble.

The sequence counter is 16 bits wide, starts at zero after a core reset and
wraps. A build takes its number in the cycle after its dispatch is accepted,
so a build that a cancel stops leaves a gap. A host frame takes its number in
the cycle after its last beat. When both take a number in one cycle, the build
gets the lower one. A host frame without RCT takes no number.

Publication frames
~~~~~~~~~~~~~~~~~~

A dispatch is accepted in a cycle in which ``i_dispatch_valid`` and
``o_dispatch_ready`` are both high. ``o_dispatch_ready`` is formed from
registers only and never depends on ``i_dispatch_valid`` or ``i_dispatch``, so
a dispatch may be withdrawn at any time before it is accepted. It is high
while all of the following hold:

* the builder is idle and no template copy runs;
* every LAN that is up has room in its express buffer for a frame of 518 bytes
  (65 words) and a free express descriptor (16 per LAN).

It is low during a core reset and in the first cycle after it.

The target LANs of an accepted dispatch are the LANs of ``lans`` that are up
in the cycle of acceptance. A dispatch with ``length`` below 14 or above 512,
or with no target LAN, is accepted, produces no frame, takes no sequence
number and counts in DISPATCH_DROPS. Otherwise it counts in DISPATCHES and the
builder queues one express descriptor for each target LAN in the cycle after
acceptance, so that a LAN can start the frame while it is still being built.

The builder reads the template of slot ``pub`` one 32-bit word per cycle and
never stalls. Bytes of the template are replaced as listed below, with byte
positions counted from 0 at the first byte of the destination MAC. Each value
is written big-endian, its most significant byte at the offset. The template
holds the tag, the length and the leading zero byte of each field, which are
never touched. A field byte at or beyond ``length`` is not sent. Where two
fields overlap, the later row of the table wins.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Bytes
     - Value
     - Dispatch field
   * - ``off_stnum`` to ``off_stnum`` + 3
     - stNum [31:0]
     - ``stnum``
   * - ``off_sqnum`` to ``off_sqnum`` + 3
     - sqNum [31:0]
     - ``sqnum``
   * - ``off_tal`` to ``off_tal`` + 3
     - time-allowed-to-live [31:0]
     - ``tal``
   * - ``off_t`` to ``off_t`` + 7
     - T [63:0]
     - ``t_field``

Bytes from ``length`` on are the pad and the RCT of the frame format; the
template's own bytes past ``length`` are never sent. The frame is written
into the express buffer of every target LAN in the same cycles, one 64-bit
word every second cycle, in even cycles. With F the frame length, the next
dispatch can be accepted 2·ceil(F/8) + 4 or 2·ceil(F/8) + 5 cycles after the
previous one, 134 or 135 cycles for a 512-byte template (F = 518).

Templates
~~~~~~~~~

Firmware writes a template into the staging buffer (TPL_STAGE) and then writes
the slot number to TPL_COMMIT. The commit copies all 128 words of the staging
buffer into the slot. The old template of the slot is used by every build that
starts before the copy and the new one by every build that starts after it,
so a frame is never built from a mix of the two, and a trip during an update
needs no action from software.

The copy waits while the builder is busy, and it starts only in a cycle in
which the builder is idle and ``i_dispatch_valid`` is low. Once started it
runs for 129 cycles, during which ``o_dispatch_ready`` is low. While a commit
waits or copies, TPL_STATUS.BUSY is set, and every access to TPL_STAGE and
every write of TPL_COMMIT is answered with ``err`` and changes nothing. When the
copy ends, BUSY clears and IRQ_STATUS.COMMIT_DONE is set. A slot that was
never committed holds unknown data.

A dispatch therefore waits at most for one build (134 cycles) or one copy (129
cycles) before it is accepted, never both, because an offered dispatch wins
over a waiting commit. With idle LANs, the worst case from the rise of
``i_dispatch_valid`` to the first SFD is 134 cycles plus the idle latency
below, 318.4 ns.

Host frames
~~~~~~~~~~~

A host frame is one AXI4-Stream packet, packed as in the common part of this
specification. ``tuser`` is taken from the first beat. ``tkeep`` is ignored on
every beat but the last, whose ``tkeep`` must be 0x1, 0x3, 0x7 or 0xF (one to
four bytes). ``o_axis_tready`` is registered. It is low during a core reset
and in the first cycle after it.

While no frame is in progress, ``o_axis_tready`` is low. When ``i_axis_tvalid``
is high, the target LANs are the LANs of ``lans`` that are up in that cycle.
If there is none, the frame is discarded as described below. If every target
LAN has room in its normal buffer for a frame of 1,524 bytes (191 words) and a
free normal descriptor (32 per LAN), ``o_axis_tready`` rises in the next cycle
and stays high until the last beat has been taken. Otherwise it stays low, and
the check is repeated every cycle, with the target LANs formed anew. A LAN
that is down never holds the host back.

After the last beat, ``o_axis_tready`` stays low while the pad and the RCT are
written, about 2 + 2·(words of pad and RCT) cycles, and for two more cycles
before the next frame's check. The frame is queued on each of its target LANs
that is up when it is complete, even if the LAN went down and came up again
meanwhile. A frame is never sent before its last
beat has been taken. It counts in HOST_FRAMES when it is queued on at least one
LAN.

The table lists the frames that are dropped. A dropped frame is consumed in
full, with ``o_axis_tready`` high up to and including its last beat, and
nothing of it is sent. It takes no sequence number. Each dropped frame counts
once, in the cycle after its last beat, and sets IRQ_STATUS.HOST_DROP.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Frame
     - Counter
     - Notes
   * - more than 1,518 bytes
     - HOST_ERRORS
     - From the beat that shows the frame is too long, the beats are taken at
       full rate and thrown away until ``tlast``.
   * - fewer than 14 bytes
     - HOST_ERRORS
     - 
   * - last beat with ``tkeep`` not 0x1, 0x3, 0x7 or 0xF
     - HOST_ERRORS
     - 
   * - no LAN of ``lans`` up when the frame starts
     - HOST_DISCARDS
     - ``o_axis_tready`` rises in the next cycle without a room check.

LAN queues and choice
~~~~~~~~~~~~~~~~~~~~~

Each LAN keeps its express and normal frames in two queues, each in the order
in which the frames were queued. The express buffer and the normal buffer of a
LAN are one-port RAMs of 64-bit words. Writers use them in even core cycles and
the LAN's transmitter reads them in odd cycles, so a build never starves the
frame being sent.

The core holds a frame-queued level for each LAN. It is set while the LAN is
up and either queue holds a frame that is not stale. The transmitter sees it
through a two-stage synchronizer. When its gap has ended and the level is set,
the transmitter raises TX_EN, starts the preamble and sends a next-frame
request back to the core through another two-stage synchronizer. In the cycle
after the synchronizer output changes, the core chooses:

1. the oldest express frame that is not stale; stale express frames ahead of
   it are removed;
2. else the oldest normal frame;
3. else nothing.

The chosen frame leaves its queue and is read into the transmit FIFO of the
LAN, with the LanId nibble of its RCT set. The choice and the first data word
reach the transmitter by the time its fifth preamble byte has been launched,
two byte times (16 ns) before the SFD is due, so the preamble is never
stretched. An assertion checks this margin. When nothing is chosen, the transmitter ends the
burst after seven preamble bytes without an SFD and FRAGMENTS counts.

An express frame may be chosen while it is still being built. The transmitter
reads a word only after the builder has written it, and the builder fills the
buffer eighteen times faster than the wire drains it. Host frames are queued only
once complete.

Stale express frames at the head of a queue are also removed in the
background, one per cycle, so they free their buffer space without waiting
for a choice.

Cancel
~~~~~~

``i_cancel`` with ``valid`` high in cycle c withdraws the state of publication
``pub`` that was dispatched up to and including cycle c. Its effects are:

* every express descriptor of ``pub`` on both LANs is marked stale at the end
  of cycle c+1, and the descriptors of a dispatch accepted in cycle c are
  queued stale, so no choice from cycle c+2 on takes any of them;
* a build of ``pub`` that no LAN has chosen by the end of cycle c+1 stops in
  cycle c+2 and writes nothing more;
* a frame already chosen, or a build already chosen by one LAN, is completed,
  so the frame on the wire stays whole.

A choice is made more than two core cycles after its preamble starts, so no
frame whose TX_EN rises at or after the start of cycle c carries the cancelled
state. A cancel counts in CANCELS when it marks at least one descriptor stale
or stops a build. A cancel for a publication with nothing queued has no
effect.

When a cancel, a dispatch of the same publication and a choice meet in cycle
c, the dispatch is cancelled (its descriptors are queued stale and its build
stops in cycle c+2 unless chosen before), and the choice is made on the queue
as it was at the start of cycle c. It may therefore still take an older
descriptor of that publication, and that frame is sent whole. A dispatch
accepted in cycle c+1 or later is a new state and is not affected.

GMII transmission
~~~~~~~~~~~~~~~~~

Each transmitter sends seven bytes of 0x55, the SFD 0xD5, the frame and the
FCS (CRC-32 of IEEE 802.3 over the frame, complement sent least significant
byte first), with TX_EN high and TX_ER low. TX_EN is low for at least 12
cycles between any two bursts. A frame is sent whole once its SFD has left,
unless the LAN goes down or the FIFO runs dry.

If the transmit FIFO is empty when the next data byte is due, the transmitter
sends that byte slot with TX_EN and TX_ER high and data 0x00, lowers TX_EN in
the next cycle, discards the rest of the frame as it arrives and counts
UNDERRUNS. This does not happen in normal operation.

The idle latency holds for a LAN that is up, with an empty queue and a gap
that has ended. The SFD of a frame whose dispatch is accepted in cycle A
is launched between 3 core cycles plus 72 ns and 3 core cycles plus 80 ns
after the start of cycle A, at most 85.3 ns. For a host frame, cycle A is the
cycle before the frame is queued, which is about 2 + 2·n cycles after its last
beat when the pad and the RCT take n words.

LAN state
~~~~~~~~~

A LAN is up while all of the following hold, and down otherwise:

* EN and LINK of the LAN are set in LAN_CTRL;
* its transmit clock is alive: the core has seen the clock's divided toggle
  change within the last 576 core cycles (1.0 µs);
* its transmit reset is released, as seen through a synchronizer of three
  stages;
* its transmit FIFO is not in a flush, which covers a transmit reset and the
  handshake after it.

When a LAN goes down, in the same cycle its queues are emptied, the frame being
read into its FIFO is abandoned, and the core side of its FIFO is reset for one
cycle, which starts a flush. The flush makes the transmitter end the burst on
the wire in the cycle after it sees the flush, without FCS. A change of the
transmitter's SFD or underrun flag that reaches the core while the LAN is down
is ignored, so a burst cut with at most one byte after its SFD is neither
counted in TX_FRAMES nor stamped, one with two bytes after its SFD may or may
not be, and one with three or more is counted and stamped; a cut frame is
stamped exactly when it is counted. Nothing is queued for a LAN that is down,
and its buffer room is never waited for. The LAN comes up again once all four
conditions hold, which includes the end of the flush handshake. A LAN whose
transmit clock stops is taken down 577 core cycles (1.0 µs) after the last
change of the divided clock reached the core, without a handshake with the
stopped side. Until then its full buffers may hold off the builder and the host
path. When the clock restarts, the waiting flush ends the burst that the clock
stop interrupted after at most three more transmit cycles.

The transmitter's SFD and underrun flags return to zero in the first cycle of
its reset, so a flag that was set changes although no SFD was launched and no
FIFO ran dry. The transmit reset reaches the core through one synchronizer
stage more than the flags, and the LAN goes down in the cycle after. The
return of the flags, launched one transmit cycle after the reset falls, then
finds the LAN down. A flag change that reaches the core while the LAN is down
counts in neither TX_FRAMES nor UNDERRUNS and gives no egress stamp. The SFD
of a frame launched in the last transmit cycle before the reset still reaches
the core while the LAN is up, so the frame is counted and stamped. Both orders
hold with one cycle of synchronizer uncertainty on either signal as long as
the transmit reset reaches the core's synchronizer within a transmit period
less three core periods (2.78 ns) of the transmit clock edge that it follows.

Egress time stamps
~~~~~~~~~~~~~~~~~~

The egress stamp of a frame is the PTP time of the rising edge of its LAN's
transmit clock that launches the SFD byte on ``o_gmii_txd``, plus the LAN's
PHY_DELAY, rounded to whole nanoseconds. The value of ``i_ptp_time`` in a core
cycle is taken as the PTP time of the core clock edge that starts that cycle.

The transmitter toggles a flag on the edge that launches the SFD. The core
passes the flag through a two-stage synchronizer and captures ``i_ptp_time``
in the cycle in which the synchronizer output changes, which starts between
one and two core periods after the launch. The fixed latency removed is 1.5
core periods (2.6087 ns). With rounding, the stamp is the captured time minus
2.1087 ns (-3 ns plus the fraction 0xE42C8591) plus PHY_DELAY, truncated to
whole nanoseconds, and is within ±1.4 ns of the definition at the reset rate
of ``tbr_clk`` (``RATE_NOMINAL``). The latency is removed in nanoseconds of
PTP time, so a rate r adds an error of 2.6087 ns × (r / ``RATE_NOMINAL`` − 1),
and the stamp is within ±4 ns for rates within 10 % of ``RATE_NOMINAL``. A
result below zero or above 999,999,999 ns borrows from or carries into the
seconds.
PHY_DELAY is sampled in the cycle after the capture.

Every stamp of LAN x is kept as the last stamp (LAST_x_NS), and the stamp of a
host frame that asked for one (``ts_req``) is also written, with its tag, into
the egress stamp FIFO of LAN x, 16 entries deep. A frame sent on both LANs
gives one stamp on each. A read of TS_x_TAG takes the oldest entry out of the
FIFO into the snapshot that TS_x_NS, TS_x_SEC_LO and TS_x_SEC_HI return, and
returns VALID set with its tag. When the FIFO is empty the read returns VALID
clear and sets the snapshot to zero. A stamp that finds the FIFO full is lost,
sets IRQ_STATUS.TS_LOST_x, and sets LOST in the next TS_x_TAG read that
returns VALID. A read of LAST_x_NS copies the seconds of the same stamp into
the snapshot that LAST_x_SEC_LO and LAST_x_SEC_HI return, so the three reads
give one consistent stamp. A stamp is stored at most 10 core cycles after the
SFD launch.

Resets
~~~~~~

The table gives the outcome of each reset. A reset may last a single cycle of
its own clock.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Reset
     - Outcome
   * - core
     - Every register, counter, queue and the sequence counter return to their
       reset values, so both LANs are down until LAN_CTRL is written. The
       template RAM and the staging buffer keep their contents. Each
       transmitter sees the flush of its FIFO and lowers TX_EN in the next
       transmit cycle, without FCS. ``o_dispatch_ready`` and ``o_axis_tready``
       are low during the reset and in the first cycle after it.
   * - transmit A or B
     - The transmitter returns to idle in the first cycle of the reset, so the
       frame on the wire is cut, and raises the flush of its FIFO. The core
       sees the flush, takes the LAN down and empties its queues. The LAN
       comes up again when the reset and the flush handshake have ended, about
       40 ns after the end of the reset. The other LAN is not affected.

Proven properties
~~~~~~~~~~~~~~~~~

The proof dv/formal/tx/tx_stale.sby (``make formal``) takes ``tbr_tx`` with
four express and four normal descriptors on each LAN (``TBR_TX_PROOF_SIZE``).
The builder, both lanes with their queues and choice, and the cancel register
are those of the RTL. The registers, templates, host path, stamps, transmit
FIFOs, transmitters and buffer RAMs give free outputs, so LANs go up and down,
host frames are queued and transmit FIFOs take words or flush in any cycle.
Each transmitter raises TX_EN and its next-frame request at any time, at most
once in 92 core cycles (preamble and gap). The publisher is replaced by an
environment under the rules that gpub_core_stale proves of ``tbr_gpub``: the
cancel of an event follows its issue cycle by one cycle, an offered dispatch
carries the latest state of its publication, and an offer holds until it is
taken or is withdrawn in the cycle of a cancel of its publication. States
are counted by events, so a preset, which writes the stNum of a disabled
publication without a cancel, is outside the proof.

One publication is watched. Whenever a LAN chooses an express frame of it
whose state an event has replaced, the transmitter raised TX_EN for that frame
in a cycle before the issue cycle of that event, so no copy of an old state
starts after its successor's event, other than one already started. A frame
more than three states old is never chosen. The proof is bounded at 20
cycles from reset. The cover task tx_reach shows a copy of the old state
chosen after the event, a build stopped by a cancel and a choice on the second
LAN within that depth. A build of the shortest frame takes over 20 cycles, so
within this depth no lane holds two descriptors at once. tx_stale_deep proves
the same property to 34 cycles, which leaves room for a second descriptor to
be queued behind the first, and runs in ``make formal-long``.

Every simulation checks the rule that the proof rests on at full size
(``a_no_cancelled_choice``): from the cycle after the registered cancel of a
publication reaches a lane, no choice takes a descriptor of that publication
that was queued by then.
