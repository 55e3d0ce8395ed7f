==================================
HSR transmit port (``tbr_hsr_tx``)
==================================

.. sectnum::

``tbr_hsr_tx`` sends the frames of one ring port. It takes three sources in
the core domain: the forward stream of the other port's ``tbr_hsr_fwd``, and
the local express and local normal streams that ``tbr_hsr_host`` offers to
this port. The next frame is chosen when its preamble starts, with the
mechanism of ``tbr_tx`` (``doc/interface/tx.rst``, section on LAN queues and
choice). The chosen frame is shaped into 64-bit words and crossed into the
transmit clock domain through an asynchronous FIFO of eight words, where the
GMII transmitter of ``tbr_tx`` (``tbr_tx_mac``) sends it. Local frames get
the HSR tag, the pad and the FCS on the way. Forwarded frames keep their bytes
and FCS and may end with TX_ER. The egress stamp logic is that of ``tbr_tx``
(``tbr_tx_stamp``). So are the transmitter's flags, the clock monitor and the
port state (``tbr_tx_port_state``), which a LAN of ``tbr_tx`` also uses.

The node has two instances, ``u_tx_a`` with ``PORT`` = ``PORT_A`` and
``u_tx_b`` with ``PORT`` = ``PORT_B``.

Ports
=====

The table lists the ports. ``i_tx_clk``, ``i_tx_rst_n``, ``o_txd``,
``o_tx_en`` and ``o_tx_er`` are in the port's transmit clock domain, and all
other ports are in the core domain.

.. list-table::
   :header-rows: 1
   :widths: 26 8 20 46

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - core clock and reset
   * - ``i_enable``
     - in
     - 1
     - port enable, ``port_enable`` bit of ``hsr_cfg_t``
   * - ``i_net_id``
     - in
     - 3
     - NetId of the HSR tag
   * - ``i_ptp_time``
     - in
     - ``ptp_time_t``
     - PTP time, for egress stamps
   * - ``i_phy_delay_ns``
     - in
     - 16
     - transmit delay of the PHY in ns, added to each egress stamp
   * - ``i_fwd_queued``
     - in
     - 1
     - the forward buffer's head frame has a forward verdict (level)
   * - ``i_fwd_valid``, ``o_fwd_ready``, ``i_fwd_word``
     - in, out, in
     - 1, 1, ``hsr_word_t``
     - forward word stream of the other port
   * - ``i_exp_queued``
     - in
     - 1
     - a stored express frame waits for this port (level)
   * - ``i_exp_valid``, ``o_exp_ready``, ``i_exp_word``, ``i_exp_desc``
     - in, out, in, in
     - 1, 1, ``hsr_word_t``, ``hsr_local_desc_t``
     - local express word stream, descriptor valid with the sof word
   * - ``i_nrm_queued``, ``i_nrm_valid``, ``o_nrm_ready``, ``i_nrm_word``,
       ``i_nrm_desc``
     -
     -
     - the same for local normal frames
   * - ``o_up``
     - out
     - 1
     - port up (section 7)
   * - ``i_stamp_pop``
     - in
     - 1
     - takes the oldest egress stamp out of the stamp FIFO
   * - ``o_stamp_valid``, ``o_stamp_lost``, ``o_stamp``
     - out
     - 1, 1, ``stamp_t``
     - result of the last pop, from the cycle after it until the next pop
   * - ``o_stamp_not_empty``
     - out
     - 1
     - the stamp FIFO holds a stamp
   * - ``o_count``
     - out
     - ``hsr_tx_count_t``
     - one-cycle events (section 6)
   * - ``i_tx_clk``, ``i_tx_rst_n``
     - in
     - 1
     - transmit clock and reset
   * - ``o_txd``, ``o_tx_en``, ``o_tx_er``
     - out
     - 8, 1, 1
     - GMII transmit, registered on the rising edge of ``i_tx_clk``

Frame choice
============

Waiting frames
--------------

A forwarded frame waits while ``i_fwd_queued`` is high. The port keeps the
first two words of the next frame of each local stream in a head buffer of
its own (section 3), and a local frame waits once its sof word and the word
after it are held there. The port reads a local stream while it is up and the
stream's queued level, registered, is high.

The core drives a frame-queued level to the transmitter, registered, which is
high while the port is up and a frame of any source waits. The transmitter
sees it through a two-stage synchronizer. When its gap has ended and the level is set,
it raises TX_EN, starts the preamble and toggles a next-frame request, which
the core sees through another two-stage synchronizer. The core chooses in the
cycle after the synchronizer output changes.

Choice rule
-----------

The choice keeps two bits of state, both zero after a core reset and after the
port goes down:

* ``ahead``: an express frame was chosen while a forwarded frame waited, and no
  forwarded frame has been chosen since;
* ``turn``: the forward stream has the next turn against the normal stream
  when set, the normal stream when clear.

The first row of the table that applies gives the frame chosen and the new
state. An express frame is blocked while a forwarded frame waits and
``ahead`` is set.

.. list-table::
   :header-rows: 1
   :widths: 40 16 22 22

   * - Frames waiting
     - Chosen
     - ``ahead``
     - ``turn``
   * - express, not blocked
     - express
     - set if a forwarded frame waits, else cleared
     - unchanged
   * - express (blocked) and forwarded
     - forwarded
     - cleared
     - normal next
   * - forwarded and normal, ``turn`` forward
     - forwarded
     - cleared
     - normal next
   * - forwarded and normal, ``turn`` normal
     - normal
     - unchanged
     - forward next
   * - forwarded only
     - forwarded
     - cleared
     - normal next
   * - normal only
     - normal
     - cleared
     - forward next
   * - none
     - none
     - cleared
     - unchanged

Each stream is read in order, so the chosen frame is always the oldest of its
source. When nothing is chosen, the core sends a ``none`` word, and the
transmitter ends the burst after seven preamble bytes without an SFD.

The rule gives the bounds below, each counted from the time the frame starts
to wait and each frame with its 12-byte gap:

* a forwarded frame waits at most for the frame on the wire, one express frame
  and one normal frame;
* an express frame waits at most for the frame on the wire and one forwarded
  frame.

Normal frames have no bound of their own while express frames keep arriving,
because express frames go first whenever no forwarded frame is due.

Requests in the cycle of the choice
-----------------------------------

The choice takes ``i_fwd_queued`` as it is in the cycle of the choice, so a
forwarded frame whose level rises in that cycle takes part. A local frame
takes part when its two head words were held at the start of that cycle; a
word that reaches the head buffer in the cycle of the choice counts from the
next choice on. A frame that misses a choice this way waits for the next
preamble. If nothing else was waiting, the preamble ends without a frame.

A forwarded frame whose level falls after it was chosen and before its sof
word has been taken was dropped by ``tbr_hsr_fwd`` (a bad frame that had not
started). The port then sends the ``none`` word in its place, so the preamble
ends without a frame. A forward frame counts as started at the fwd from the
cycle in which its sof word is taken, which is at the earliest the cycle after
the choice.

Reading the streams
===================

Each source has a head buffer of two words. The local head buffers fill
ahead of the choice and go on filling while their frame is sent, so they also
hold the first words of the following frame. The forward head buffer takes
words only from the cycle after a choice of the forward stream up to and
including the frame's eof word, so no forwarded frame starts before it is
chosen. Every ``o_*_ready`` is formed from registers only. Words that a head
buffer takes while it waits for a sof word and that have no sof are dropped;
they can only be the rest of a frame that was cut when the port went down.

The chosen frame is moved into the 64-bit shaper at one chunk of up to four
bytes per cycle, and a 64-bit word enters the transmit FIFO once eight bytes
have been gathered. With the choice in cycle c, a local frame's first word is
written into the FIFO in cycle c+3. The forward head buffer takes its first
word at the earliest in cycle c+1, and the first FIFO word is written two
cycles after the cycle in which the second word of the frame is taken, in
cycle c+5 when the forward stream offers the first word in cycle c+1 and the
next one two cycles later.

The transmitter needs the first word by its fifth preamble byte, which is met
while the first FIFO word is written by cycle c+9 (a write in cycle c+10 was
seen to fail the transmitter's assertion). The forward stream must therefore
offer the first word of a chosen frame at most two cycles after
``o_fwd_ready`` rises and the second word at most two cycles after the first
is taken, which writes the FIFO by cycle c+7.

At line rate a frame needs one word per 18 cycles, and the shaper takes one
chunk per cycle, so it keeps the FIFO full. When the forward stream has no
word ready, the FIFO can run dry. The transmitter then ends the frame with
TX_ER and drops the rest of it as it arrives (section 5).

Local frames
============

A local frame of L bytes (the descriptor's ``length``, 14 to 1,518, without
FCS and without tag) is sent as its destination and source MAC, an optional
VLAN tag, the HSR tag, the rest of the host frame, zero pad and the FCS. The
frame has a VLAN tag when bytes 12 and 13 are 0x81 and 0x00 and byte 15 is
part of the frame (L of 16 or more). The HSR tag is inserted at byte 16 of the
host frame when it has a VLAN tag and at byte 12 otherwise. The table gives
the tag bytes in the order sent.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Byte
     - Content
   * - 0, 1
     - EtherType 0x89, 0x2F
   * - 2
     - path in [7:4] (``i_net_id`` in [7:5], LanId in [4], 0 on port A and 1
       on port B), LSDU size [11:8] in [3:0]
   * - 3
     - LSDU size [7:0]
   * - 4, 5
     - sequence number [15:8], [7:0], the descriptor's ``seq``

The frame without FCS has W = max(L + 6, 60) bytes. When L + 6 is below 60,
the host frame is followed by 60 − (L + 6) zero bytes. The LSDU size is
W − 14 without VLAN tag and W − 18 with one, so it counts the pad. The FCS is
the CRC-32 of IEEE 802.3 over the W bytes. The NetId, LanId, length and
sequence number are taken at the choice. The stream's eof word ends the host
bytes; an assertion checks that it agrees with ``length``.

Forwarded frames
================

A forwarded frame is sent as the forward stream gives it, FCS included, and no
FCS is added. The last word of a frame (eof) carries ``nbytes`` from 1 to 4.
When it carries ``stomp``, the last byte of the frame is sent with TX_ER high.
A stomped eof word with ``nbytes`` 0 adds one byte of 0x00, sent with TX_ER
high, after the bytes of the earlier words.

If the transmit FIFO is empty when the next data byte is due, the transmitter
sends that byte slot with TX_EN and TX_ER high and data 0x00, lowers TX_EN in
the next cycle and drops the rest of the frame as it arrives, as in
``tbr_tx``. This stomps a forwarded frame whose ingress has fallen behind
(after a receive reset).

Every burst starts with seven bytes of 0x55 and the SFD 0xD5, and TX_EN is low
for at least 12 cycles between two bursts.

Stamps and events
=================

Egress stamps
-------------

The SFD of every frame is stamped as in ``tbr_tx`` (``doc/interface/tx.rst``,
section on egress time stamps): the transmitter toggles a flag on the edge
that launches the SFD, the core captures ``i_ptp_time`` when the synchronized
flag changes and corrects it by −2.1087 ns and ``i_phy_delay_ns``. The stamp
of a local frame whose descriptor has ``ts_req`` set is pushed, with the
descriptor's ``ts_tag``, into the port's stamp FIFO of 16 entries, at most 10
core cycles after the SFD launch. The stamp of a forwarded frame is never
pushed.

A pop in cycle p takes the oldest stamp out. From cycle p+1 until the next
pop, ``o_stamp_valid`` is high and ``o_stamp`` holds the stamp, or
``o_stamp_valid`` is low when the FIFO was empty. A stamp that finds the FIFO
full is lost, and ``o_stamp_lost`` is set with the next pop that returns a
stamp. The last-stamp outputs of ``tbr_tx_stamp`` are not used.

Counter events
--------------

``o_count`` holds one-cycle pulses for ``tbr_hsr_regs``, registered. The table
lists them.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Event
     - Raised once per
   * - ``sent_fwd``
     - forwarded frame whose SFD flag reached the core while the port was up
   * - ``sent_local``
     - local frame whose SFD flag reached the core while the port was up
   * - ``stomped``
     - frame that ended with TX_ER, by a stomped eof word or by an empty
       transmit FIFO

A frame cut by the port going down ends without TX_ER and is not counted as
stomped. A flag change that reaches the core while the port is down raises no
event and pushes no stamp. A transmit reset therefore raises no event of its
own (section 7).

Port state
==========

``o_up`` is high while all of the following hold:

* ``i_enable`` is high;
* the transmit clock is alive: the core has seen a change of the
  transmitter's divided clock within the last 576 core cycles (1.0 µs);
* ``i_tx_rst_n`` is high, as seen through a synchronizer of three stages;
* the transmit FIFO is not in a flush, which covers a transmit reset and the
  handshake after it.

When one of them fails, ``o_up`` falls in the next cycle, and in the cycle in
which it fails the choice state is cleared, the frame being read is
abandoned, the head buffers are emptied and the core side of the transmit FIFO
is reset for one cycle. The flush makes the transmitter end the burst on the
wire in the cycle after it sees it, without FCS and without TX_ER. A change of
the transmitter's SFD flag that reaches the core while the port is down is
ignored, so a burst cut with at most one byte after its SFD raises neither
``sent_fwd`` nor ``sent_local`` (SENT_FWD_x, SENT_LOCAL_x) and pushes no stamp,
one with two bytes after its SFD may or may not, and one with three or more
raises its event and, for a local frame with ``ts_req`` set, pushes its stamp;
a cut local frame pushes its stamp exactly when it raises its event. While the
port is down nothing is chosen, no ``o_*_ready`` is high and the frame-queued
level is low. ``tbr_hsr_host`` then counts its frames as sent on this port,
and ``tbr_hsr_fwd`` flushes its buffer. The port comes up again in the cycle
after all four conditions hold. A stopped transmit clock takes the port down
577 core cycles after the last change reached the core, without a handshake
with the stopped side; the waiting flush ends the burst after at most three
cycles once the clock restarts.

The transmitter's flags return to zero in the first cycle of its reset, so a
flag that was set changes in the core although no SFD was launched and no
frame ended with TX_ER. The transmit reset reaches the core through one
synchronizer stage more than the flags, and the port goes down in the cycle
after. The return of the flags to zero, launched one transmit cycle after
``i_tx_rst_n`` falls, then finds the port down and is ignored. The flag of an
SFD launched in the last transmit cycle before the reset still arrives while
the port is up and is counted. Both orders hold with one cycle of
synchronizer uncertainty on either signal as long as the transmit reset
(``i_gmii_tx_rst_n_a`` or ``i_gmii_tx_rst_n_b`` of the node) reaches the
core's synchronizer within a transmit period less three core periods (2.78 ns)
of the transmit clock edge that it follows.

Resets
======

The table gives the outcome of a reset of each domain alone. A reset may last
a single cycle of its own clock.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Reset
     - Outcome
   * - core
     - The choice state, head buffers, shaper, stamp FIFO and events return to
       their reset values, and the port is down until the reset has ended and
       the flush handshake of the transmit FIFO is done. The transmitter sees
       the flush and lowers TX_EN in the next transmit cycle, without FCS.
       Every ``o_*_ready`` is low during the reset.
   * - transmit
     - The transmitter returns to idle in the first cycle of the reset, so the
       frame on the wire is cut without TX_ER, and raises the flush of its
       FIFO. The core sees the reset through its synchronizer and takes the
       port down, with the outcome of section 7. A frame that was cut counts
       as sent once if its SFD was launched. The port comes up again when the
       reset and the flush handshake have ended, about 40 ns after the end of
       the reset.

Latency
=======

With an idle port whose gap has ended, the SFD of a forwarded frame is
launched at most 82 ns after ``i_fwd_queued`` rises: one core cycle to the
frame-queued level, at most three transmit cycles through the synchronizer to
the first preamble byte, and seven more to the SFD. This leaves more than
60 ns of the 150 ns that the node's budget gives the unit from the forward
verdict to the SFD. A local frame adds the time that its head buffer needs to
take two words once its queued level has risen.

Assertions
==========

Concurrent assertions check that every next-frame request is served in the
cycle after it passes the synchronizer, that no express frame is chosen ahead
of a waiting forwarded frame while ``ahead`` is set, that a normal frame
passes a waiting forwarded frame only on its turn, that a chosen local frame
starts at a sof word, that the port is down from the cycle after the transmit
reset is seen, that no source is read while the port is down, that the
head buffers never overflow or are read empty, that the first word of every
frame and no other carries sof, that a local frame is 14 bytes or more and its
stream ends where its length says, that a forwarded frame is abandoned only
before its first word and that the sequence bytes of the tag never end a
frame. The transmitter's own assertions check that the first word arrives two
preamble bytes before the SFD is due, that TX_ER only rides on TX_EN and that
the gap is kept.
