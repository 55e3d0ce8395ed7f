Receive port (tbr_gmii_rx)
--------------------------

``tbr_gmii_rx`` receives one GMII port. The part in the receive clock domain
registers the GMII inputs, finds the SFD, checks the CRC-32 byte by byte,
packs the frame into 32-bit words with their framing and status, and writes
them into a 16-word asynchronous FIFO. It also toggles a flag for every SFD it
accepts. The part in the core domain reads the FIFO and drives the receive
stream, the header extract and the frame-end record, and turns the SFD toggle
into the ingress time stamp. The block has two instances, one per LAN.

Ports
~~~~~

The table lists the ports. The parameter ``LAN_ID`` (``LAN_ID_A`` or
``LAN_ID_B``) names the port in assertion messages and has no other effect.
The parameter ``SOF_SPACING`` (default ``CLS_LAT_MAX``) sets the start-word
spacing of section "Frame-end record".

.. list-table::
   :header-rows: 1
   :widths: 20 8 16 56

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_rx_clk``
     - in
     - 1
     - GMII receive clock, 125 MHz ±100 ppm
   * - ``i_rx_rst_n``
     - in
     - 1
     - receive reset, synchronous to ``i_rx_clk``
   * - ``i_rxd``, ``i_rx_dv``, ``i_rx_er``
     - in
     - 8, 1, 1
     - GMII receive data, data valid and error, sampled on the rising edge of
       ``i_rx_clk``
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - core clock and reset
   * - ``i_ptp_time``
     - in
     - ``ptp_time_t``
     - PTP time from ``tbr_clk``
   * - ``i_phy_delay_ns``
     - in
     - 16
     - receive delay of the PHY in nanoseconds, subtracted from every stamp
   * - ``o_word``
     - out
     - ``rx_word_t``
     - receive stream
   * - ``o_hdr``
     - out
     - ``rx_hdr_t``
     - header extract
   * - ``o_end``
     - out
     - ``rx_end_t``
     - frame-end record

Frame reception
~~~~~~~~~~~~~~~

Each GMII input is registered on the rising edge of ``i_rx_clk`` before any
decision is made. While the port is hunting for a frame, a byte with
``rx_dv`` high is handled as below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Byte while hunting
     - Outcome
   * - 0x55
     - preamble, hunting continues; any number of preamble bytes is accepted
   * - 0xD5
     - SFD, the frame starts with the next byte; no preamble byte is needed
       before it
   * - any other value, or ``rx_er`` high
     - the burst is ignored until ``rx_dv`` falls

An SFD starts a frame only when the port FIFO is neither in a flush nor holding
back an overflow end word (see below). Otherwise the burst is ignored until
``rx_dv`` falls. A burst in which ``rx_dv`` falls before an SFD delivers
nothing.

Every byte with ``rx_dv`` high after the SFD belongs to the frame, and the frame
ends in the first cycle in which ``rx_dv`` is low. The frame carries every byte
from the destination MAC through the FCS. A frame that ends right after its SFD
has no bytes and delivers nothing. ``rx_er`` with ``rx_dv`` low is ignored.

The bytes are packed little-endian into 32-bit words, the first byte of the
frame in ``data[7:0]`` of the ``sof`` word. Each word but the last carries four
bytes. The last carries one to four bytes, its unused byte lanes are zero, and
``eof`` is set on it. A frame of one to four bytes is a single word with both
``sof`` and ``eof``.

Status
~~~~~~

The status of a frame is carried by its end word and reported in the
frame-end record. The receive side evaluates ``crc_err``, ``runt`` and
``rx_er`` over the bytes that the stream carries for the frame, so the rules
below hold for cut frames too.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Status
     - Rule
   * - ``crc_err``
     - The CRC-32 of IEEE 802.3 run over all bytes carried, FCS included, does
       not end at the residue 0xDEBB20E3 (LSB-first register, initial value
       0xFFFFFFFF, no final inversion).
   * - ``rx_er``
     - ``rx_er`` was high together with ``rx_dv`` on a byte that the stream
       carries.
   * - ``runt``
     - The stream carries fewer than 64 bytes for the frame.
   * - ``oversize``
     - The frame has more than 1,536 bytes. The stream carries the first 1,536
       bytes, the word that holds bytes 1,533 to 1,536 is the end word, and the
       rest of the burst is ignored until ``rx_dv`` falls.
   * - ``overflow``
     - A word found the port FIFO full. That word becomes the end word and is
       held back until the FIFO has room. The rest of the burst is ignored, and
       no new frame starts until the end word has been written.
   * - ``abort``
     - The frame was ended by a receive reset or by a flush of the port FIFO.
       The end word carries no bytes (``nbytes`` 0).

The port FIFO can fill only when the core side stops reading for more than
about 16 words, which normal operation never does (section on latencies).

Header extract
~~~~~~~~~~~~~~

``o_hdr`` is valid for one cycle per frame, in the cycle of the ``o_word`` that
completes it. This is the word that holds byte 17 (numbered from 0, the first
byte of the destination MAC) of an untagged frame, the word that holds byte 21
of a frame whose bytes 12 and 13 are 0x81 0x00, or the end word of a shorter
frame, including an abort end word. Bytes that the frame does not carry read as
zero. The fields are taken from the frame bytes as the table gives them; a
field of several bytes holds its first byte in its most significant bits.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Field
     - Untagged frame
     - Tagged frame
   * - ``key.dst``
     - bytes 0 to 5
     - bytes 0 to 5
   * - ``src``
     - bytes 6 to 11
     - bytes 6 to 11
   * - ``key.vlan``
     - 0
     - 1
   * - ``key.pcp``, ``key.vid``
     - 0, 0
     - byte 14 [7:5], {byte 14 [3:0], byte 15}
   * - ``key.ethertype``
     - bytes 12 and 13
     - bytes 16 and 17
   * - ``key.payload``
     - bytes 14 to 17
     - bytes 18 to 21

Frame-end record
~~~~~~~~~~~~~~~~

``o_end`` is valid exactly in the cycle of each ``eof`` word on ``o_word``. Its
fields are listed below.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Field
     - Value
   * - ``length``
     - number of bytes the stream carried for the frame. It never exceeds 1,536
       because longer frames are cut, so the saturation at 2,047 is never
       reached.
   * - ``status``
     - the status of the frame (previous section)
   * - ``trailer``
     - the six bytes before the last four bytes the stream carried, which are
       the six bytes before the FCS of a complete frame, the first of them in
       [47:40]; positions before the first byte of the frame read as zero
   * - ``src``
     - source MAC, as in the header extract
   * - ``ts``
     - ingress time stamp of the frame (next section); it carries no
       information when ``abort`` is set

Two frame-end records of one port are always at least ``DD_LAT_MAX`` + 8
core cycles apart, which is 32 cycles with the ``DD_LAT_MAX`` of 24 in
``tbr_pkg``. The spacing covers the one-cycle delay of the duplicate-discard
request, the verdict latency and seven cycles in which the units behind take
the verdict. The core side holds back an end word to keep this spacing, so at
most one frame-end record per port is outstanding in the units behind it. With
frames of 64 bytes or more the spacing never delays a word.

The start word of a frame reaches ``o_word`` more than ``SOF_SPACING`` cycles
after the header extract of the previous frame. With the default of
``CLS_LAT_MAX``, the classification result of a frame is always out before the
next frame starts. Two header extracts of one port are at least
``SOF_SPACING`` + 1 cycles apart, because a frame's header extract never comes
before its start word. The core side holds back a start word to keep this
spacing. This delays a word only when words have queued in the FIFO, and
never with frames of 64 bytes or more.

Ingress time stamp
~~~~~~~~~~~~~~~~~~

The ingress stamp of a frame is the PTP time of the rising edge of ``i_rx_clk``
that samples its SFD byte, minus ``i_phy_delay_ns``, in whole nanoseconds. PTP
time between two core clock edges is the linear interpolation of the values
``tbr_clk`` publishes for them, and the value published after a core edge is
the PTP time of that edge. The stamp is within ±4 ns of this definition. The
expected spread is one core period (1.74 ns) wide and centred, plus the
rounding to whole nanoseconds.

The receive side toggles its SFD flag on the receive edge after the one that
samples the SFD, because the inputs are registered first. The core side passes
the flag through a two-stage synchronizer, detects the change and captures
``i_ptp_time`` in the next cycle. The captured value is the PTP time of the
core edge that loaded the synchronizer's second stage, which lies between one
and two core periods after the flag changed. The fixed latency removed is
therefore one receive period (8 ns) plus 1.5 core periods (2.6087 ns), in
total 10.6087 ns as a 32-bit binary fraction of a nanosecond. The result is
rounded to the nearest nanosecond, then ``i_phy_delay_ns`` is subtracted. A
result below zero nanoseconds borrows from the seconds, so ``ts.ns`` is always
below 10^9. The frequency offset of the receive clock (±100 ppm of 8 ns)
changes the latency by less than 2 ps and is ignored. The latency is removed
in nanoseconds of PTP time, so a rate r of ``tbr_clk`` adds an error of
10.6087 ns × (r / ``RATE_NOMINAL`` − 1), and the ±4 ns bound holds for rates
within 10 % of ``RATE_NOMINAL``. ``i_phy_delay_ns`` is sampled one cycle
after the capture, so a new value applies to frames whose SFD arrives after
it is written.

Every stamp is stored with the value its toggle reached, and every word of a
frame carries the value the toggle took at its SFD. The end word reads the
stamp stored for its own value. The core side holds back an end word while a
toggle change is on its way through the stamp pipeline, so the stamp of a frame
is always stored before its end word is read. While the core clock runs this
never delays a word, because the toggle changes at least two receive cycles
before the end word is written and both cross synchronizers of the same depth.
A toggle change caused by a reset, or an SFD whose frame is later dropped, only
stores a stamp that no frame reads, so a dropped frame never shifts the stamps
of later frames. Two stamps of the same toggle value are always at least two
SFDs apart, so a stored stamp is read before it is replaced while end words
are not held back.

In a burst of frames whose gaps are below the IEEE 802.3 minimum, end words
queue behind the end-record spacing. An end word that waits longer than the
next two SFDs take to arrive reads the stamp of a later frame. Only a frame
of fewer than 64 bytes can wait that long without the FIFO overflowing, so
this affects runts alone, whose stamps no unit uses because their status is
not good.

The core clock is expected to run without a break. If it stops while frames
arrive, the FIFO can overflow, and SFD toggles that meet the stopped
synchronizer can cancel each other, so the stamps of frames whose SFD arrives
while it is stopped carry no information.

Latencies
~~~~~~~~~

The receive stream has no backpressure and carries at most one word per core
cycle. A word reaches ``o_word`` about 4 to 6 core cycles after the receive
edge that writes it into the FIFO, the second receive edge after the one that
samples its last byte. The ingress stamp is ready about 8 core cycles after
the SFD. While the core clock runs, the core side holds a word back only to
keep the end-record spacing or the start-word spacing (section "Frame-end
record"), which never happens with frames of 64 bytes or more. Bursts of
frames shorter than about eight bytes with gaps below the minimum
can build up a backlog in the FIFO, and a long enough burst of them overflows
it.

Resets
~~~~~~

The table gives the outcome of each reset. A reset may last a single cycle of
its own clock.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Reset
     - Outcome
   * - receive
     - The receive side stops at once and drops the frame in progress. It
       raises the FIFO flush, which clears every word still in the FIFO. If the
       core side has delivered the ``sof`` of a frame but not its ``eof``, it
       ends the frame with an abort end word (``nbytes`` 0, ``abort`` set) and
       its frame-end record. The flush, not the FIFO pointers, triggers this
       end word. After the reset the receive side waits for ``rx_dv`` to be
       low, and the next SFD after the flush has ended starts a frame.
   * - core
     - Every core-side register returns to its reset value and the outputs are
       idle. A frame that was partly delivered is not closed, because its
       consumers are in reset too. The FIFO flush makes the receive side drop
       the frame in progress and ignore every burst whose SFD arrives before
       the flush has ended. The first frame delivered after the reset is the
       first whose SFD arrives after the end of the flush.

A frame never reaches the core half written or merged with another. Every
stream that starts with ``sof`` ends with exactly one ``eof`` word, except when
a core reset cuts it.
