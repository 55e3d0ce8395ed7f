Host receive rings (tbr_hsr_host_rx)
------------------------------------

``tbr_hsr_host_rx`` delivers the frames for this node to the host. Each ring
port has its own ring of 4,096 words of 32 bits (16 KiB, HOST_RING_WORDS) in a
one-port RAM. A frame is written into its port's ring as it arrives, with its
HSR tag taken out, behind a header slot of four words. The host verdict of
duplicate discard then either commits it, which writes the header and makes
the frame visible to the host, or rewinds the ring over it. A commit-order
FIFO of port tags hands committed frames to AXI4-Stream RX in the order of
their verdicts across both rings.

The unit is instance ``u_rx`` of ``tbr_hsr_host``. The rings and the reader
are those of ``tbr_prp`` (``tbr_regs_ring`` with ``HDR_INFO`` set, and
``tbr_regs_reader``), so the ring rules of ``doc/interface/regs.rst``
(section "Host receive buffer") hold unless this section states otherwise.
In front of each ring sits a tag remover (``tbr_hsr_host_rx_strip``).

Ports
~~~~~

The table lists the ports. All are in the core clock domain. Arrays indexed
by port hold port A at index 0 and port B at index 1.

.. list-table::
   :header-rows: 1
   :widths: 26 8 22 44

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - core clock and reset
   * - ``i_rx_word``
     - in
     - ``rx_word_t [2]``
     - receive stream of each port, from ``tbr_gmii_rx``
   * - ``i_hdr``
     - in
     - ``hsr_hdr_t [2]``
     - parse header record, at H+1
   * - ``i_end``
     - in
     - ``hsr_end_t [2]``
     - parse frame-end record, at E+1
   * - ``i_fwd_forwarded``
     - in
     - ``[2]``
     - the forward path sent the frame, valid with ``i_end``
   * - ``o_end_req``
     - out
     - ``hsr_end_req_t [2]``
     - frame-end request to duplicate discard, at E+2
   * - ``i_host_verdict``
     - in
     - ``hsr_host_verdict_t [2]``
     - host verdict, HSR_END_LAT (20) cycles after the request
   * - ``i_headroom``
     - in
     - 13
     - fill limit of a ring for keeping a frame, in words
   * - ``o_axis_tvalid``, ``i_axis_tready``, ``o_axis_tdata``,
       ``o_axis_tkeep``, ``o_axis_tlast``
     -
     - 1, 1, 32, 4, 1
     - host receive frames (``o_axis_rx_*`` of the node)
   * - ``o_ring_fill``
     - out
     - 13 ``[2]``
     - words held by each ring
   * - ``o_ring_frames``
     - out
     - 9 ``[2]``
     - committed frames of each ring not yet transferred in full
   * - ``o_count``
     - out
     - ``hsr_rx_count_t [2]``
     - one-cycle events ``ring_drop`` and ``delivered``

E is the cycle of a port's ``tbr_gmii_rx`` end record, which is also the
cycle of the end word on ``i_rx_word``. H is the cycle of its header record.
``i_hdr`` gives the frame's host class (section "Delivered frames") a cycle
after it arrives, and ``i_end.hdr`` gives every field of the header and the
request.

Receive frames
~~~~~~~~~~~~~~

Each delivered frame is one AXI4-Stream packet: four header beats followed
by the frame bytes from the destination MAC to the end of the payload. The
HSR tag and the FCS are removed, and every other byte is kept, the VLAN tag
included. Bytes are packed little-endian, so the first byte of the frame is
``tdata[7:0]`` of the first data beat. ``tkeep`` is 0xF on every beat but the
last data beat, where it is 0x1, 0x3, 0x7 or 0xF for ``length`` modulo 4
equal to 1, 2, 3 or 0. The bytes of the last beat outside ``tkeep`` are
undefined. ``tlast`` is set on the last beat only. The header words are listed
below.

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
     - port: 0 port A, 1 port B
   * - 0
     - [17]
     - untagged: the frame has no HSR tag
   * - 0
     - [18]
     - VLAN: a VLAN tag (0x8100) follows the source MAC
   * - 0
     - [19]
     - LSDU mismatch: the LSDU size of the tag differs from the length
   * - 0
     - [23:20]
     - path of the HSR tag, NetId in [23:21] and LanId in [20], 0 if untagged
   * - 0
     - [31:24]
     - zero
   * - 1
     - [15:0]
     - sequence number of the HSR tag, 0 if untagged
   * - 1
     - [31:16]
     - zero
   * - 2
     - [29:0]
     - ingress time stamp, nanoseconds
   * - 2
     - [31:30]
     - zero
   * - 3
     - [31:0]
     - ingress time stamp, seconds, bits [31:0]

``length`` is the frame-end record's length minus 4 (FCS), minus a further 6
for a tagged frame. The time stamp is ``i_end.ts``, the SFD time of the
frame. The flags, the path and the sequence number are those of the frame's
parse record ``i_end.hdr`` and ``i_end.lsdu_err``.

``tvalid`` may fall between the beats of a packet while the ring's RAM port
is taken by writes. ``i_axis_tready`` may be held low for any time. While it
is low the rings keep filling, because the receive stream cannot be stopped,
and the rules below drop frames.

Delivered frames
~~~~~~~~~~~~~~~~

A frame is for the host when its parse record has ``to_host`` and ``accept``
set and it is not a tagged frame with the node's own source MAC. The ring
takes this class from ``i_hdr`` of the frame. Only such frames are kept by
the ring, and a kept frame is delivered when its host verdict has
``deliver`` set. The table gives the outcome for each kind of
frame with a good status.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Frame
     - Outcome
   * - tagged, for the host
     - kept if it fits, delivered on the first copy of (source, sequence)
       that the ring stores, with the tag removed
   * - untagged, for the host
     - kept if it fits, delivered with no duplicate discard (the verdict
       delivers every stored frame without access) and flagged untagged
   * - tagged, own source MAC
     - not kept
   * - received on a disabled port (``accept`` clear)
     - not kept
   * - ``to_host`` clear
     - not kept

A frame with a bad status (CRC error, RX_ER, runt, oversize, overflow or
abort) is never kept. A verdict with ``deliver`` set for a frame that the ring
did not keep changes nothing.

The tag remover finds the HSR tag in the bytes as they arrive. A frame is
tagged when bytes 12 and 13 are 0x89 0x2F, or when bytes 12 and 13 are 0x81
0x00 and bytes 16 and 17 are 0x89 0x2F, which is the rule of the parser. The
six bytes from that EtherType on are removed, and the bytes behind them move
up by six. An assertion checks that the tag remover and the parse record
agree on every frame with a good status.

Writing and ring fill
~~~~~~~~~~~~~~~~~~~~~

Ring positions are counted in words, modulo 4,096. A committed frame occupies
its four-word header slot and the ``ceil(length / 4)`` words of its bytes,
contiguous in its ring. The next frame's header slot follows the last of
these words.

Every frame is written as it arrives, without its tag, at the position after
the header slot, as long as it is still a candidate. The FCS is written too,
except for the bytes that would need one more word. A frame of ``L`` bytes
(the frame-end record's length) therefore takes ``ceil(L / 4)`` words while
it is written when it is untagged, and ``ceil(L / 4) - 2`` words when it is
tagged. This is at least the ``ceil(length / 4)`` words of its host bytes,
and the words past them are freed at the commit. A
frame stops being a candidate, and none of its remaining words is written,
when its start word arrives while the port's previous kept frame is still
undecided (the ring is busy), or when one of its words does not fit, that is,
the ring fill would exceed 4,096 words. A word of the receive stream outside a
frame (after a core reset, before a start word) is ignored.

The fill of a ring is the number of words from the oldest word not yet
transferred on AXI4-Stream (the release position) to the last word written.
It counts the header slot of a frame once one of its words has been written,
and of a kept frame waiting for its verdict. A word is released in the cycle
in which its beat is transferred.

Keeping a frame and the headroom
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the cycle E+1 of the parse frame-end record the ring decides whether it
keeps the frame. The frame is kept when all of the following hold, and
otherwise the ring is rewound over it at once:

* its status is good (``i_end.good``);
* it is for the host (section "Delivered frames");
* it is still a candidate, at least one of its words was written, and the
  ring holds fewer than 256 committed frames not yet transferred in full;
* the ring fill including its end word is at most ``i_headroom``.

Every HSR frame is a normal frame in the sense of ``tbr_prp``, so the
headroom applies to all of them. The fill is taken with the words released
up to and including cycle E. A frame for the host with a good status that is
not kept raises ``ring_drop`` in cycle E+2. A ring can never hold 256 frames,
because a tagged frame of 64 bytes takes 18 words.

Frame-end request
~~~~~~~~~~~~~~~~~

``o_end_req[p]`` is valid for exactly one cycle, E+2, after every
``i_end[p].valid``, kept or not and including frames with a bad status. Its
fields are given in the table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``access``
     - ``accept && tagged && !own_src`` of ``i_end.hdr``
   * - ``good``
     - ``i_end.good``
   * - ``forwarded``
     - ``i_fwd_forwarded[p]`` in cycle E+1
   * - ``to_host``
     - ``i_end.hdr.to_host``
   * - ``stored``
     - the ring kept the frame, or the frame is not for the host
   * - ``src``, ``seq``
     - ``i_end.hdr.src`` and ``i_end.hdr.seq``

Verdict and commit
~~~~~~~~~~~~~~~~~~

``i_host_verdict`` is registered and acts in the cycle after it arrives.
Verdicts are matched to requests in request order. For a kept frame, a
verdict with ``deliver`` set commits it: its port tag enters the commit-order
FIFO, ``delivered`` is raised for one cycle one cycle later, and the ring
position after its bytes becomes the next header slot, which frees its FCS
words at once. A verdict with ``deliver`` clear rewinds the ring to the
frame's header slot.

The header writer writes the four header words of a committed frame into its
slot in cycles in which the RAM port has no data word to write, so neither is
lost when the next frame's words arrive during a commit. With no data word in
the way, the header is written in the four cycles after the commit starts and
the frame becomes readable in the cycle after the fourth. Reads for
AXI4-Stream use the cycles in which the ring's RAM port has no write.

Meetings on one ring
~~~~~~~~~~~~~~~~~~~~

The ring is busy from cycle E+2 of a kept frame until its verdict acts. The
table gives the outcome of each meeting, with V the cycle in which the
frame's host verdict is valid on ``i_host_verdict`` (V = E+22).

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Meeting
     - Outcome
   * - next start word on ``i_rx_word`` in cycle V or earlier
     - the whole next frame is dropped (not a candidate); if it is a good
       frame for the host, ``ring_drop`` counts it
   * - next start word in cycle V+1 or later
     - the next frame is written
   * - verdict while the previous header is still being written
     - the frame waits, still busy, and its commit starts in the cycle after
       the previous header is complete
   * - data word and header word in one cycle
     - the data word is written, the header word waits
   * - data word and read in one cycle
     - the data word is written, the read waits
   * - commits on both rings in one cycle
     - the port A frame is ahead in the commit order

A start word reaches the unit at least 20 byte times (about 92 cycles) after
the previous end word when the sender keeps the minimum gap, so the busy time
drops a frame only behind a gap shorter than the IEEE 802.3 minimum. While a
receive port empties a backlog, a start word can follow the previous end word
by one cycle. The port's end records stay at least 32 cycles apart, so each
request gets its verdict before the next request of the port, and the frames
after a dropped one are written and committed as usual.

Order
~~~~~

The receive stream delivers frames in the order of their commits. Within a
ring this is the order of reception. Across the rings a frame whose verdict
acts first is delivered first, and the rings of the two ports never delay
each other's writes.

Status and events
~~~~~~~~~~~~~~~~~

``o_ring_fill`` gives the fill of each ring as defined above, one cycle
behind. ``o_ring_frames`` gives the committed frames of each ring whose last
beat has not been transferred. ``ring_drop`` and ``delivered`` are one-cycle
events for ``tbr_hsr_regs``. Every good frame for the host raises exactly one
of ``ring_drop`` (not kept), ``delivered`` (committed), or neither (kept and
discarded by its verdict).

Reset
~~~~~

A core reset empties both rings and the commit-order FIFO and drops every
open request. ``o_axis_tvalid`` is low in every cycle that follows a clock
edge at which ``i_rst_n`` is low, which includes the first cycle after the
reset, so no beat is transferred in that cycle whatever ``i_axis_tready`` is. A packet cut by the reset ends without ``tlast``, and
the first beat after the reset is header word 0 of a frame received after
it. Each port ignores its receive stream until the next start word, and a
start word in the first cycle after the reset is written. Words in the RAMs
are not cleared and are never read before they are written again.

A GMII receive reset ends the frame in progress with an abort end word. The
frame has a bad status, so the ring is rewound over it at its end record and
the request carries ``good`` clear, and the next frame is written from its
start word as usual.

Assertions
~~~~~~~~~~

The ring and reader assertions of ``tbr_prp`` apply: the ring pointer order,
the one-cycle request timing, the FIFO counts and the AXI4-Stream hold rule.
The tag remover asserts that it offers at most one word per cycle, that its
end word comes exactly one cycle after the input end word, and that its tag
decision matches the parse record of every good frame.
