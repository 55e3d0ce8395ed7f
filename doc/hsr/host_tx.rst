Host transmit buffers (tbr_hsr_host_tx)
---------------------------------------

``tbr_hsr_host_tx`` takes the host's transmit frames from AXI4-Stream and
keeps each one, whole, until both ring ports have sent it. A frame goes into
one of two buffers that both ports share, the express buffer (1,024 words of
32 bits, 4 KiB) or the normal buffer (3,072 words, 12 KiB). Each buffer is a
frame FIFO in a one-port RAM with a descriptor FIFO of 32 entries in flops. A
frame takes its HSR sequence number from one 16-bit counter when it is
stored, so both ports send it with the same number. Each port reads its own
copy of every frame through one express and one normal word stream, and a
frame's space is freed when every port that was up has sent it.

The unit is instance ``u_tx`` of ``tbr_hsr_host``. The HSR tag, pad and FCS
are added by ``tbr_hsr_tx``; the buffers hold the frame as the host gave it.

Ports
~~~~~

The table lists the ports. All are in the core clock domain. Arrays indexed
by port hold port A at index 0 and port B at index 1.

.. list-table::
   :header-rows: 1
   :widths: 30 8 18 44

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - core clock and reset
   * - ``i_axis_tvalid``, ``o_axis_tready``, ``i_axis_tdata``,
       ``i_axis_tkeep``, ``i_axis_tlast``, ``i_axis_tuser``
     - 
     - 1, 1, 32, 4, 1, 12
     - host transmit frames (``i_axis_tx_*`` of the node); ``tuser`` is
       ``hsr_tx_user_t``
   * - ``i_up``
     - in
     - ``[2]``
     - port up, from ``o_up`` of each ``tbr_hsr_tx``
   * - ``o_exp_queued``, ``o_nrm_queued``
     - out
     - ``[2]``
     - a stored frame waits for the port (level)
   * - ``o_exp_valid``, ``i_exp_ready``, ``o_exp_word``
     - out, in, out
     - ``[2]``, ``hsr_word_t``
     - express word stream of each port
   * - ``o_exp_desc``
     - out
     - ``hsr_local_desc_t [2]``
     - descriptor of the frame whose word is offered
   * - ``o_nrm_valid``, ``i_nrm_ready``, ``o_nrm_word``, ``o_nrm_desc``
     - 
     - 
     - the same for the normal buffer
   * - ``o_exp_fill``, ``o_nrm_fill``
     - out
     - 11, 13
     - words held by stored frames
   * - ``o_unsent``
     - out
     - 7
     - frames stored and not yet freed
   * - ``o_count``
     - out
     - ``hsr_htx_count_t``
     - one-cycle events ``tx_stored`` and ``tx_drop_size``

Host frames
~~~~~~~~~~~

A host frame is one AXI4-Stream packet from the destination MAC to the end of
the payload, without FCS and without HSR tag. The first byte of a beat is in
``tdata[7:0]``. Every beat but the last carries four bytes and its ``tkeep``
is ignored. The last beat carries one to four bytes, with ``tkeep`` 0x1, 0x3,
0x7 or 0xF. The user bits are given in the table. The host must hold
``tdata``, ``tkeep``, ``tlast`` and ``tuser`` stable while ``tvalid`` is high
and ``tready`` is low, as AXI4-Stream requires. The unit takes the user bits
in the cycle in which it admits the frame, which shows the first beat.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Function
   * - [7:0]
     - ``ts_tag``
     - time-stamp tag, passed to the ports in the descriptor
   * - [8]
     - ``ts_req``
     - time-stamp request, passed to the ports in the descriptor
   * - [9]
     - ``express``
     - 1 stores the frame in the express buffer, 0 in the normal buffer
   * - [11:10]
     - reserved
     - ignored

A frame of 14 to 1,518 bytes is stored. The table lists the frames that are
dropped. A dropped frame is taken in full, with ``tready`` high in its slots up
to and including its last beat, and nothing of it reaches a port. It takes no
sequence number, holds no buffer space after its last beat, and raises
``tx_drop_size`` for one cycle in the cycle after its last beat.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Frame
     - Notes
   * - more than 1,518 bytes
     - Beats past the 380th word are taken at the same rate and not written.
   * - fewer than 14 bytes
     - 
   * - last beat with ``tkeep`` other than 0x1, 0x3, 0x7 or 0xF
     - The length is undefined, so the frame is treated as a size error.

Admission and hold-off
~~~~~~~~~~~~~~~~~~~~~~

``o_axis_tready`` is registered and low while no frame is in progress. In
each cycle in which the intake is idle and ``tvalid`` is high, the frame is
admitted when both of these hold in that cycle:

* the buffer chosen by ``express`` has at least 380 free words, the room for a
  frame of 1,518 bytes (a fill of at most 644 words in the express buffer and
  at most 2,692 in the normal buffer);
* the sequence distance (section on the sequence distance) is below 32
  (HOST_UNSENT_MAX).

Otherwise the check is repeated in the next cycle. The second rule holds the
host off whichever buffer the frame goes to.

The buffer is written in every second cycle (section on buffer slots), so an
admitted frame is taken at one beat per two cycles at most. ``tready`` is high
in every cycle before a write slot (slots 1 and 3), from the first such cycle
after the admission up to and including the cycle of the last beat, and low in
all other cycles. It is low in the
cycle after the last beat, in which the last word is written and the frame is
stored or dropped, and the intake is idle again from the cycle after that.
The buffer space of a stored frame and its sequence number are seen by the
check from that cycle on.

Sequence distance
~~~~~~~~~~~~~~~~~

The sequence distance D is the number of sequence numbers from the oldest
held frame to the sequence counter, taken modulo 65,536:

    D = (S − O) mod 65,536

S is the counter's value, which is the sequence number that the next stored
frame takes. O is the sequence number of the oldest held frame in either
buffer, a held frame being one that is stored and not yet freed. D is zero
while both buffers are empty. A frame is freed once every port that was up
when it was stored has sent it or gone down, so the oldest held frame is the
oldest frame not yet sent on every up port.

A stored frame enters D in the cycle after its store, when the counter has
moved on. A freed frame leaves D in the same cycle as it leaves ``o_unsent``
and the fill (section on freeing and status).

The rule has the outcomes below.

* A frame is admitted only while D is 31 or less, and the frame is stored
  before the next admission, so D never passes 32. Any two held frames are
  therefore at most 31 sequence numbers apart. A port never sends a frame 32
  or more sequence numbers behind a frame that the other port has already
  sent, or behind an express frame that overtook it on the same port, which
  keeps every such pair within half of a receiver's 64-frame window.
* A port that is down counts every frame as sent, so D covers only the frames
  that an up port still needs. A port that stops sending while it is up holds
  the host off after 31 further frames. While both ports are down, every
  frame is freed after its store, so D falls to zero and the rule never holds
  the host off.
* D is taken modulo 65,536, so the wrap of the counter from 65,535 to 0 leaves
  it unchanged. With O = 65,530 and S = 4, D is 10.
* Every held frame has its own sequence number from O to S − 1, so
  ``o_unsent`` is never above D. The rule therefore also keeps ``o_unsent`` at
  32 or less.

Each buffer registers the low six bits of the sequence number of its oldest
held frame, or of the counter while it is empty, with the latency of the
fill. The check subtracts each of them from the low six bits of the counter
and compares the differences with 32. Because D never passes 32, six bits
hold it exactly, and the 16-bit subtraction stays out of the path to
``tready``.

Sequence numbers
~~~~~~~~~~~~~~~~

The sequence counter is zero after a core reset. A frame is stored in the
cycle after its last beat. It takes the counter's value as its ``seq`` and the
counter increments by one, wrapping from 65,535 to 0, so the first frame
stored after a reset has sequence 0. Express and normal frames share the
counter, and a dropped frame leaves it unchanged.

Buffers and descriptors
~~~~~~~~~~~~~~~~~~~~~~~

Each buffer holds the words of its stored frames back to back in store order,
wrapping at its end. A frame takes ``ceil(length / 4)`` words, and the unused
bytes of its last word are undefined. The descriptor of a stored frame holds
its length in bytes, ``ts_req``, ``ts_tag`` and ``seq``. The descriptor FIFO
of each buffer has 32 entries, enough for every frame that ``o_unsent`` can
count, so it never holds the host off.

The buffers are ``tbr_ram_sp`` instances of 32-bit words. At depths of 1,024
and 3,072 words the wrapper would tile them from 16 macros of 256 x 64, so the
depths are rounded up to whole 2,048-word macros and the addresses above each
buffer's size are never used. The table gives the shapes and the macros that
the wrapper picks.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Buffer
     - Words used
     - RAM shape
     - Macros
   * - express
     - 1,024
     - 2,048 x 32
     - one ``fakeram7_2048x39``
   * - normal
     - 3,072
     - 4,096 x 32
     - two ``fakeram7_2048x39``

Buffer slots
~~~~~~~~~~~~

Each buffer is accessed in a fixed cycle of four slots, counted by one slot
counter for both buffers that is zero in the first cycle after a core reset.
The table gives the slots.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Slot
     - Access
   * - 0, 2
     - write of the intake's word, if it has one for this buffer
   * - 1
     - read for port A, if its stream has room
   * - 3
     - read for port B, if its stream has room

The intake gets one word every two cycles and each port one word every four
cycles from each buffer, against one word per 18 cycles that a port needs at
line rate. The intake and a read never meet on a buffer, because each cycle
belongs to one of them. They never meet on a word either: the intake writes
only into free space, and a port reads only words of stored frames.

Port streams
~~~~~~~~~~~~

Each port reads the frames of each buffer in store order through its own
stream. ``o_*_queued[q]`` is high while ``i_up[q]`` is high and the buffer
holds a stored frame whose eof word port q has not yet taken. It therefore
stays high while a frame is being read, up to the cycle after its eof
handshake.

``o_*_valid[q]``, ``o_*_word[q]`` and ``i_*_ready[q]`` form a valid-ready
word stream with a two-word output FIFO. A word moves in each cycle in which
valid and ready are both high, and an offered word stays unchanged until it
moves. The words of a frame carry ``sof`` on the first, ``eof`` on the last,
``nbytes`` 4 on every word but the last, whose ``nbytes`` is the frame's
length modulo 4 (4 when it is zero), and ``stomp`` 0. ``o_*_desc[q]`` gives
the descriptor of the frame whose word is offered, from its sof word to its
eof word, and has no meaning while valid is low. Valid is low while
``i_up[q]`` is low.

A stored frame's sof word is offered to a port that is up, whose stream of
that buffer holds no other frame and whose ready has stayed high since the
store, at most 7 cycles after the cycle in which the frame is stored. The
frame is therefore offered on both ports within 8 cycles of its last beat.
While ready stays high, the words of a frame follow each other at most 4
cycles apart. The first gap after a cycle with ready low can be 5 cycles.

Freeing and status
~~~~~~~~~~~~~~~~~~

A frame is freed once each port that still needs it has taken its eof word
or gone down. If the last of these events is in cycle e, the frame leaves
``o_unsent``, and its words leave the buffer's fill, in cycle e+3. Each buffer
frees at most one frame per cycle, oldest first, so a port that goes down
with several frames waiting releases them in successive cycles.

``o_exp_fill`` and ``o_nrm_fill`` give the words held by stored frames that
are not yet freed. ``o_unsent`` gives the number of such frames in both
buffers. It is never above the sequence distance, so it is at most 32. The
distance itself is not an output. ``tx_stored`` is high for one cycle in the
cycle in which a frame is stored.

Port down and up
~~~~~~~~~~~~~~~~

A frame is queued for port q when ``i_up[q]`` is high in the cycle in which
the frame is stored, and a port that is down counts every frame as sent. In
each cycle in which ``i_up[q]`` is low, port q's streams are emptied, a read
in flight for it is discarded, and its read position in each buffer moves
past every frame stored up to and including that cycle. Frames held only for
port q are then freed. A frame that port q was reading when it went down is
cut, and no eof word follows for it. When ``i_up[q]`` rises again, port q
starts with the first frame stored in that cycle or later.

Reset
~~~~~

A core reset empties both buffers and their descriptor FIFOs, sets the
sequence counter, the fill counts, ``o_unsent`` and the slot counter to zero,
and drops a frame in progress on the intake without an event.
``o_axis_tready`` is low during the reset and in the first cycle after it.
The host must start a new frame after the reset; the first beat it offers is
taken as the first beat of a frame. A beat offered in the first cycle after
the reset is checked for admission in that cycle. Words in the RAMs are not
cleared and are never read before they are written again.

Assertions
~~~~~~~~~~

Concurrent assertions in the RTL check the AXI4-Stream hold rule on the
intake, that a beat is taken only in a cycle before a write slot, that the
intake writes only inside the room it reserved, that no descriptor FIFO
overflows, that ``o_unsent`` never passes 32, that the sequence distance of
each buffer never passes 32 and that one of them is at least ``o_unsent``,
that each stream's valid and word stay stable until ready, and that a port
never reads a frame that is not stored.
