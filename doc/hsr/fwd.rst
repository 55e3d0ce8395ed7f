Forward path (tbr_hsr_fwd)
--------------------------

``tbr_hsr_fwd`` carries the ring frames of one direction from the receive
stream of ingress port P to the transmit port of egress port Q. Each frame is
admitted or refused at its first word. An admitted frame is written into a
buffer of 2,048 words from its first word on, but stays hidden from port Q
until its forwarding verdict arrives. A forward verdict releases the words
already written and every later word as soon as it is written, so port Q can
start the frame before its end has arrived (cut-through). Any other verdict
discards the frame. A frame that ends with a bad status is stomped if port Q
has started it, and dropped from the buffer otherwise.

The node has two instances, ``g_fwd[0].u_fwd`` (A to B) and
``g_fwd[1].u_fwd`` (B to A). Every port is in the core clock domain.

Ports
~~~~~

The table lists the ports. The parameters ``DEPTH`` (words, default
``FWD_WORDS``) and ``FRAME_BYTES`` (bytes, default ``HSR_FRAME_MAX``) exist for
reduced proofs; ``DEPTH`` must be a power of two and at least twice the
largest frame. The node uses the defaults, and the numbers below are given
for them.

.. list-table::
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - core clock and core reset, active low, synchronous
   * - ``i_enable``
     - in
     - 1
     - forwarding enable and port P enable, sampled at each sof word
   * - ``i_egress_up``
     - in
     - 1
     - port Q is up; low flushes the buffer
   * - ``i_word``
     - in
     - ``rx_word_t``
     - receive stream of port P, no backpressure
   * - ``i_end``
     - in
     - ``rx_end_t``
     - frame-end record of port P, in the cycle of the eof word
   * - ``o_admitted``
     - out
     - 1
     - admission of the current frame, to duplicate discard
   * - ``i_verdict``
     - in
     - ``hsr_fwd_verdict_t``
     - forwarding verdict, one per frame
   * - ``o_end_valid``, ``o_end_forwarded``
     - out
     - 1, 1
     - frame end, and whether the frame counts as sent on port Q
   * - ``o_queued``
     - out
     - 1
     - the head frame has a forward verdict
   * - ``o_valid``, ``o_word``, ``i_ready``
     - out, out, in
     - 1, ``hsr_word_t``, 1
     - word stream to ``tbr_hsr_tx`` of port Q
   * - ``o_fill``
     - out
     - 12
     - words held
   * - ``o_count``
     - out
     - ``hsr_fwd_count_t``
     - counter events, one-cycle pulses

Buffer
~~~~~~

The buffer is one ``tbr_ram_sp`` of 2,048 words of 38 bits, which the wrapper
maps onto one 2,048 x 39 macro. Each entry holds one ``hsr_word_t`` as it
will be offered: ``data`` (32), ``nbytes`` (3), ``sof``, ``eof`` and
``stomp``. Frames are held back to back in arrival order and wrap at the end
of the RAM. A frame takes one entry per received word, and a frame cut as
oversize takes one more (section on frame ends), so a frame never takes more
than 385 entries.

Four pointers of 12 bits (11 address bits and a wrap bit) describe the
contents, as the table gives. Every pointer moves forward by one entry at a
time, except when the write pointer is rewound and when a flush sets them all
equal.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Pointer
     - Entry it addresses
   * - head
     - oldest entry not yet taken by port Q
   * - read
     - next entry to be read from the RAM for port Q
   * - base
     - sof entry of the frame being written; equal to write between frames
   * - write
     - next entry to be written
   * - visible end
     - write while the frame being written has a forward verdict, base
       otherwise (not a register)

Entries from head to base hold whole frames, each with a forward verdict,
in the order port Q takes them. Entries from base to write hold the frame
being written. Port Q reads entries up to the visible end only, so a frame
without a forward verdict is never read. ``o_fill`` is write minus head.

The RAM has a single port. A word that arrives in cycle t is written in cycle
t+1, and the RAM is read only in a cycle in which no received word is being
placed. Writes take precedence rather than alternating with reads, because
the receive port delivers words in consecutive cycles while it empties a
backlog of its FIFO, and a write then never waits. At line rate a word
arrives every 18 cycles or so, which leaves 17 of 18 cycles for reads against
one read per 18 cycles that port Q needs.

Input timing
~~~~~~~~~~~~

``i_word``, ``i_end``, ``i_verdict``, ``i_egress_up`` and ``i_enable`` are
registered, and every decision on them is made in the next cycle, called the
action cycle below. Events on the input ports that fall in one cycle
therefore meet in one action cycle, and their order within it is fixed by the
rules that follow. ``o_end_valid`` and ``o_end_forwarded`` are valid in the
action cycle of the eof word (E+1), and ``o_admitted`` changes in the action
cycle of the sof word.

Admission
~~~~~~~~~

A frame is admitted in the action cycle of its sof word when all of these
hold:

* ``o_fill`` is at most 1,663 words, which leaves the 385 entries of the
  largest frame free;
* ``i_egress_up`` and ``i_enable`` were high in the cycle of the sof word.

``o_admitted`` shows the decision from that action cycle until the action
cycle of the next sof word, and is low after a core reset. Words of a frame
that is not admitted are ignored up to its eof word. Words outside a frame
are ignored. Because only one frame is written at a time and the check leaves
room for the largest one, an admitted frame never finds the buffer full.

Forwarding verdict
~~~~~~~~~~~~~~~~~~

Duplicate discard gives one verdict for every frame, in frame order,
``HSR_PARSE_LAT`` + ``HSR_HDR_LAT`` = 21 cycles after the header record of
the frame. It can do so because the receive port keeps the header records of
one port at least ``HSR_HDR_LAT`` cycles apart (``doc/hsr/dd.rst``). The unit
counts the verdicts still owed to frames whose sof word it has seen. At each
sof word it notes how many verdicts are owed to earlier frames, skips that
many, and takes the next one as the verdict of the frame.
A verdict owed to an earlier frame arrives late only when the earlier frame
ended before its verdict (next paragraph); with the receive port's spacing of
frame ends at most one verdict is owed to earlier frames.

When the verdict of a frame that is held without a verdict (staged) arrives,
the frame is either released or discarded. With ``forward`` set, every word
already written becomes visible, and so does each later word of the frame in
the cycle after it is written. Otherwise the write pointer is rewound to
base and the rest of the frame is ignored. A staged frame whose eof word
arrives before its verdict is discarded at its end and counted as dropped,
because ``o_end_forwarded`` must be given at that time. With the header
complete at byte 17 or 21 and a good frame at least 64 bytes long, this
happens only when the receive port delivers words less than three cycles
apart, which it does only while it empties a backlog of its FIFO. The verdict
of a dropped frame is taken by no frame when it arrives, so the frames after
it get their own verdicts and are forwarded as usual.

Reader side
~~~~~~~~~~~

``o_queued`` is registered and high while the head frame has a forward
verdict. The head frame is the oldest frame whose eof word port Q has not
taken. It is either a whole frame between head and base or the frame being
written, so ``o_queued`` rises two cycles after the verdict of a frame that
finds the buffer empty, stays high while the frame is read, and falls in the
cycle after its eof word is taken unless the next frame has a forward
verdict too.

``o_valid``, ``o_word`` and ``i_ready`` form a valid-ready stream. A word
moves in each cycle in which ``o_valid`` and ``i_ready`` are both high.
``o_word`` comes from one output register, and the RAM read behind it is made
only while the register and the read are both idle, so a word is offered at
most every third cycle. The first word of a released frame is offered four
cycles after the verdict arrives at the earliest. When port Q has taken every
visible word of a frame that is still arriving, ``o_valid`` stays low until
the next word is written; that word is offered four cycles after it arrives
on ``i_word`` at the earliest. The words offered carry ``sof`` on the
first word, ``eof`` on the last and ``stomp`` on a stomped eof word, as held
in the buffer.

``o_valid`` falls without a transfer only when the head frame is dropped
before its sof word was taken, or in a flush. A frame counts as started once
its sof word has been taken; a transfer in an action cycle counts as made
before every other event of that cycle.

Frame ends
~~~~~~~~~~

A held frame (staged or released) ends in one of the ways the table gives.
The status is the ``status`` field of ``i_end``; it is bad when any bit is
set. The frame is cut as oversize when a 385th word arrives, whatever that
word holds: the frame ends at 1,536 bytes and the rest of it is ignored up to
its eof word.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - released, good eof word
     - eof word written as received; the frame is whole and stays until port
       Q takes it; ``o_end_forwarded`` high
   * - released and started, bad eof word
     - eof word written with ``stomp`` set, with its bytes and ``nbytes``
       (0 for an abort end word)
   * - released and started, cut as oversize
     - an extra eof word is written after the 384th word with ``stomp`` set,
       ``nbytes`` 0 and zero data
   * - released and not started, bad eof word or cut
     - dropped: write pointer rewound to base; a sof word already read for
       port Q is withdrawn
   * - staged, eof word or cut
     - dropped as above
   * - staged, verdict without ``forward``
     - discarded as above, not counted as dropped

``o_end_valid`` is high in the action cycle of every eof word on ``i_word``,
admitted or not. ``o_end_forwarded`` is high with it when the frame is
released by then, its status is good, and it was neither cut nor flushed. It
does not foresee a flush that drops the frame later.

Egress down
~~~~~~~~~~~

In every action cycle in which ``i_egress_up`` was low, the buffer is
flushed: every frame in it is dropped, the output register and a read in
flight are emptied, and all pointers are set to base. A frame that is being
written is discarded, and the rest of it is ignored up to its eof word even
if the port comes up again. No frame is admitted while the port is down.
A frame that port Q had started is cut with no further word, and no eof word
follows for it. Port Q has gone down, so ``tbr_hsr_tx`` ends it on its own,
and the next word offered after the flush is the sof word of a frame
admitted after it.

Meetings
~~~~~~~~

The table gives the outcome when two events meet in one action cycle.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Events in one action cycle
     - Outcome
   * - verdict and eof word of the frame
     - the verdict is taken first: with ``forward`` and a good status the
       frame is released and whole at once and ``o_end_forwarded`` is high;
       with a bad status it is dropped, since port Q cannot have started it
   * - verdict and 385th word
     - the verdict is taken first, then the cut; a released frame is not
       started yet, so it is dropped
   * - port Q takes the sof word, and a bad eof word or the cut arrives
     - the transfer comes first, the frame is started and its eof word is
       stomped
   * - port Q takes the last visible word, and the next word of the frame
       is written
     - no conflict: the new word becomes visible in the next cycle and is
       read from the RAM after that
   * - flush and a transfer
     - the transfer completes (counted as forwarded if it takes an eof word
       without ``stomp``), then everything else is dropped
   * - flush and verdict, eof word or sof word
     - the flush wins: the frame is discarded or not admitted, and
       ``o_end_forwarded`` is low
   * - sof word and a verdict owed to an earlier frame
     - the verdict goes to the earlier frame and is counted as owed before
       the new frame

Counters
~~~~~~~~

The table lists the events of ``o_count``. Each is a registered one-cycle
pulse. A frame admitted to the buffer is counted once as forwarded, once as
dropped, or not at all when its verdict discards it or it is sent stomped.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Event
     - Rule
   * - ``forwarded``
     - port Q took an eof word without ``stomp``, one cycle after the
       transfer
   * - ``not_admitted``
     - a verdict with ``refused`` set arrived, two cycles after it
   * - ``dropped``
     - an admitted frame left the buffer without its eof word taken, other
       than by its verdict: a bad end or cut before it started, an end
       before its verdict, or a flush. The drops of an action cycle join a
       count of pending pulses in the next cycle, and the pulses leave it one
       per cycle from the cycle after that, so a flush of many frames gives
       one pulse for each of them.
   * - ``oversize_cut``
     - a held frame was cut at 1,536 bytes by the writer, or its eof word
       has the ``oversize`` status, one cycle after the action cycle
     
Resets
~~~~~~

A core reset empties the buffer, clears every pointer, the owed verdicts,
``o_admitted``, ``o_queued``, ``o_valid`` and the pending counter events.
Words that arrive after the reset are ignored until a sof word. A sof word in
the first cycle after the reset is admitted under the usual rules. A GMII
receive reset reaches the unit only as an abort end word, a bad status like
any other.

Assertions
~~~~~~~~~~

The RTL checks that the buffer never holds more than 2,048 entries and never
writes over an entry that port Q has not taken, that ``o_fill`` equals write
minus head, that no frame takes more than
385 entries, that port Q reads only visible entries, that a sof word is taken
only between frames and every other word only inside a started frame, that an
offered word of a started frame stays offered until it is taken unless the
port goes down, and that ``o_valid`` implies ``o_queued``. The receive stream
and the verdicts are checked for the rules above (a sof word only between
frames, no verdict that is not owed, at most two owed verdicts).
