Subscription supervision (``tbr_gsub``)
---------------------------------------

``tbr_gsub`` supervises 128 GOOSE subscriptions. Each receive port has its own
BER walker, because frames of both LANs overlap in time and only the
duplicate-discard verdict decides which copy counts. A walker takes the
port's receive stream through a 32-word input buffer, one byte per cycle,
follows the tag path of the subscription that classification reported, and
extracts timeAllowedtoLive, stNum, sqNum and up to 32 boolean members. Its
result waits for the frame's verdict. A frame whose verdict has
``sub_accept`` set, whose status is good and whose PDU is good is committed:
the supervision rules of section "Supervision" decide the new quality, the
dataset bits and the new time-allowed-to-live deadline. The dataset bits and
the quality word are held in flops and drive ``o_sub_data`` and
``o_sub_quality``. Time allowed to live runs on one timer wheel of 256 slots
of one microsecond. Every change of a subscription's dataset or quality
pushes an entry into a 32-entry change-event queue that firmware reads.

All state changes of a subscription pass through one commit pipeline of
three stages, in the order in which they enter it: frame commits of port A
and port B, configuration commits, and the wheel's deadline checks, in this
order of priority. One operation enters per cycle.

The memories are chosen by their readers. The member positions (128 x 32 x
16 bits) are read one word of four members at a time by both walkers and are
held in RAM (``tbr_ram_1r1w``, 1,024 x 64). The last stNum and sqNum (128 x
64 bits) are read once per commit and are held in RAM (128 x 64). The timer
wheel (256 x 128 bits) is a RAM. The deadlines (128 x 32 bits), the event
queue (32 x 106 bits) and the input buffer of each walker (32 x 38 bits) are
``tbr_ram_1r1w`` arrays small enough to stay in flops. The scalar
configuration of every subscription (enable, tags, member count), the dataset
bits, the quality and two flags per subscription (state known, deadline
scheduled) are reset flops, because both walkers and the pipeline read them in
the same cycle and the outputs need them in flops.

Ports
~~~~~

The table lists the ports of ``tbr_gsub``.

.. list-table::
   :header-rows: 1
   :widths: 18 8 30 44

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
   * - ``i_cfg``
     - in
     - ``cfg_req_t``
     - configuration request, window 4 (0x40000)
   * - ``o_cfg``
     - out
     - ``cfg_rsp_t``
     - configuration response
   * - ``i_rx_word``
     - in
     - ``rx_word_t [PORT_N-1:0]``
     - receive stream of each port
   * - ``i_rx_end``
     - in
     - ``rx_end_t [PORT_N-1:0]``
     - frame-end record of each port; ``status`` and ``ts`` are used
   * - ``i_cls``
     - in
     - ``cls_result_t [PORT_N-1:0]``
     - classification result of each port; ``sub_valid`` and ``sub`` are used
   * - ``i_verdict``
     - in
     - ``dd_verdict_t [PORT_N-1:0]``
     - duplicate-discard verdict of each port; ``sub_accept`` is used
   * - ``i_ptp_time``
     - in
     - ``ptp_time_t``
     - PTP time, for the time stamp of expiry and configuration events
   * - ``i_mono_time``
     - in
     - ``mono_time_t``
     - monotonic time, not used
   * - ``i_tick_us``
     - in
     - 1
     - one-cycle tick every microsecond of monotonic time
   * - ``o_sub_data``
     - out
     - ``[SUB_N-1:0][MEMBER_N-1:0]``
     - dataset bits; bit j of a subscription is member j
   * - ``o_sub_quality``
     - out
     - ``[SUB_N-1:0][QUALITY_W-1:0]``
     - quality: [0] valid, [1] expired, [2] out of sequence
   * - ``o_irq``
     - out
     - 1
     - interrupt, high while the event queue is not empty or its overflow
       flag is set

Registers
~~~~~~~~~

The window holds global registers, the staging registers of one
subscription configuration, and a status block of four words for each
subscription. The map is listed below. Offsets are byte addresses inside the
window. Every address not listed is answered SLVERR, and so is a write to a
read-only register (the write changes nothing).

.. list-table::
   :header-rows: 1
   :widths: 16 22 10 14 38

   * - Offset
     - Name
     - Access
     - Reset
     - Function
   * - 0x0000
     - ``GSUB_INFO``
     - RO
     - 0x00202080
     - sizes: [7:0] subscriptions, [15:8] members, [23:16] event queue depth
   * - 0x0004
     - ``GSUB_NOW_US``
     - RO
     - 0
     - microsecond counter that the deadlines use
   * - 0x0010
     - ``EVQ_STATUS``
     - RW
     - 0
     - [5:0] entries in the queue (read only), [8] overflow (write 1 to clear)
   * - 0x0014
     - ``EVQ_ENTRY0``
     - RO
     - 0
     - head entry, word 0; the read removes the entry
   * - 0x0018
     - ``EVQ_ENTRY1``
     - RO
     - 0
     - word 1 of the entry last read through ``EVQ_ENTRY0``
   * - 0x001C
     - ``EVQ_ENTRY2``
     - RO
     - 0
     - word 2 of that entry
   * - 0x0020
     - ``EVQ_ENTRY3``
     - RO
     - 0
     - word 3 of that entry
   * - 0x0040
     - ``CNT_MALFORMED``
     - RW
     - 0
     - frames counted as malformed; a write clears it
   * - 0x0044
     - ``CNT_CUTOFF``
     - RW
     - 0
     - frames counted as cut off; a write clears it
   * - 0x0048
     - ``CNT_OUT_OF_SEQ``
     - RW
     - 0
     - frames committed out of sequence; a write clears it
   * - 0x004C
     - ``CNT_EXPIRED``
     - RW
     - 0
     - expiries; a write clears it
   * - 0x0050
     - ``CNT_OVERRUN``
     - RW
     - 0
     - frames lost to an input buffer overrun; a write clears it
   * - 0x0054
     - ``CNT_START_LOST``
     - RW
     - 0
     - frames of either port whose start word found the input buffer full;
       a write clears it
   * - 0x0100
     - ``STG_CONFIG``
     - RW
     - 0
     - staging: [0] enable, [13:8] member count, 0 to 32
   * - 0x0104
     - ``STG_TAGS``
     - RW
     - 0x0000AB61
     - staging: [7:0] PDU tag, [15:8] dataset tag
   * - 0x0140 + 4k
     - ``STG_MEMBERk``
     - RW
     - 0
     - staging, k = 0 to 15: [15:0] position of member 2k, [31:16] position of
       member 2k + 1
   * - 0x0180
     - ``SUB_COMMAND``
     - WO
     - 0
     - [6:0] subscription, [9:8] command: 0 commit, 1 load; reads return 0
   * - 0x1000 + 16s
     - ``SUB_STATUS``
     - RO
     - 0
     - status of subscription s, s = 0 to 127 (fields below)
   * - 0x1004 + 16s
     - ``SUB_DATASET``
     - RO
     - 0
     - dataset bits of subscription s
   * - 0x1008 + 16s
     - ``SUB_STNUM``
     - RO
     - 0
     - last committed stNum of subscription s
   * - 0x100C + 16s
     - ``SUB_SQNUM``
     - RO
     - 0
     - last committed sqNum of subscription s

The six counters from 0x0040 to 0x0054 are 32 bits wide and saturate at
2^32 − 1 rather than wrap.

Each member position is 16 bits wide. Its fields are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Bits
     - Field
   * - [7:0]
     - element index in the dataset element (allData), from 0
   * - [14:8]
     - index inside the structure at that element, from 0; used when [15] is set
   * - [15]
     - nested: the member is an element of the structure at index [7:0]

The fields of ``SUB_STATUS`` are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Bits
     - Field
   * - [0]
     - valid, as ``o_sub_quality[0]``
   * - [1]
     - expired, as ``o_sub_quality[1]``
   * - [2]
     - out of sequence, as ``o_sub_quality[2]``
   * - [4]
     - state known: a frame has been committed since the last reset or commit
       of the configuration, so the next frame is compared with ``SUB_STNUM``
       and ``SUB_SQNUM``
   * - [5]
     - deadline running: the subscription will expire unless a frame is
       committed before its deadline
   * - [8]
     - enabled, from the committed configuration

The four status words of a subscription read atomically. A read of
``SUB_STATUS`` takes a snapshot of all four words of that subscription. A read
of ``SUB_DATASET``, ``SUB_STNUM`` or ``SUB_SQNUM`` returns the snapshot when
the last ``SUB_STATUS`` read was of the same subscription, and the present
value otherwise. ``SUB_STNUM`` and ``SUB_SQNUM`` read 0 while no state is
known (``SUB_STATUS[4]`` clear).

The fields of the event entry are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Word
     - Bits
     - Field
   * - 0
     - [6:0]
     - subscription
   * - 0
     - [17:16]
     - cause: 0 frame, 1 expiry, 2 configuration commit
   * - 0
     - [26:24]
     - quality after the change
   * - 0
     - [31]
     - entry valid; 0 when the queue was empty, and then every word reads 0
   * - 1
     - [31:0]
     - dataset bits after the change
   * - 2
     - [29:0]
     - time stamp, nanoseconds
   * - 3
     - [31:0]
     - time stamp, seconds [31:0]

The time stamp of a frame event is the SFD time stamp of the frame
(``i_rx_end.ts``). The time stamp of an expiry or configuration event is the
PTP time of the cycle in which the change is applied.

Configuration
~~~~~~~~~~~~~

A subscription's configuration is written into the staging registers and
committed by a write of ``SUB_COMMAND`` with command 0, so neither walker ever
sees half a configuration. The write is acknowledged once the new
configuration is in place and the subscription's state has been reset, 12
cycles after the write is taken plus one cycle for every frame commit that
enters the pipeline meanwhile. A write of ``SUB_COMMAND`` with
command 1 copies the committed configuration of the subscription into the
staging registers. The member positions of a subscription that has not been
committed since reset are undefined. A write of ``STG_CONFIG`` with a member
count over 32, or of ``SUB_COMMAND`` with command 2 or 3, is answered SLVERR
and changes nothing.

The configuration of a subscription is listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - enable
     - frames classified to the subscription are walked; when clear they are
       ignored and the quality stays 0
   * - PDU tag
     - identifier octet of the PDU that follows the GOOSE header (goosePdu,
       0x61)
   * - dataset tag
     - identifier octet, inside the PDU, of the element whose elements are the
       dataset (allData, 0xAB); it must differ from 0x81, 0x85 and 0x86
   * - member count
     - number of members, 0 to 32; member j drives bit j of the dataset and
       bits from the count up read 0
   * - member positions
     - one position per member, in strictly ascending order of (element
       index, nested, index inside the structure)

The order of the member positions is not checked at the commit. A
configuration whose positions are not in that order makes every frame of the
subscription malformed, because the walk compares with one expected member at
a time and never returns to a member it has passed.

A commit resets the subscription's state, also while frames flow. Quality
and dataset bits become 0, the state-known and deadline flags are cleared, and
the next committed frame is treated as the first. A commit pushes a
configuration event when the quality or the dataset bits were not 0.

The walk of a frame starts when its walker has reached the PDU and holds the
frame's classification, and that is when it reads the configuration. A commit
whose write is taken in cycle t is in progress from cycle t + 1 up to and
including its entry into the commit pipeline, which is cycle t + 9 when no
frame commit takes the pipeline first. A frame of the subscription whose walk
has started by the end of that time and which has not entered the pipeline
when it begins changes nothing and is not counted (outcome aborted). A frame
that entered the pipeline before is applied before the commit. A frame whose
walk starts after the commit has entered the pipeline is walked with the new
configuration.

Frame parsing
~~~~~~~~~~~~~

A walker receives every frame of its port. A classification result belongs to
the frame in progress on the port, and the start of the next frame discards
it. The GOOSE PDU starts after the Ethertype 0x88B8 and the
8-byte header of APPID, length and two reserved words, at byte 22 of an
untagged frame and at byte 26 of a frame with one VLAN tag (TPID 0x8100). The
length field of the GOOSE header is not checked. When the walker reaches the
PDU it waits for the classification result. A frame without a subscription or
whose subscription is disabled is not walked further and has no effect.

From the PDU on, the walker reads identifier, length and contents (TLV)
triplets on four levels.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Level
     - Contents
     - Handling
   * - 0
     - the PDU
     - its identifier must equal the PDU tag
   * - 1
     - elements of the PDU
     - 0x81 timeAllowedtoLive, 0x85 stNum and 0x86 sqNum are decoded, the
       first element with the dataset tag is entered, every other element is
       skipped
   * - 2
     - elements of the dataset
     - counted from 0; an element that holds a member is checked, a structure
       that holds nested members is entered, every other element is skipped
   * - 3
     - elements of a structure
     - counted from 0; an element that holds a member is checked, every
       other element is skipped

The contents of a skipped element are not parsed. An identifier octet with
tag number 31 (high-tag-number form) is not supported and makes the PDU
malformed. A length is accepted in short form (0x00 to 0x7F) and in long form
with one to four length octets (0x81 to 0x84, then the octets, most significant
first, with leading zeros allowed). An element ends at the byte after its
header plus its length, and its parent closes when that end is reached.

The three integers are BER encodings of an INTEGER, whose contents octets
are a two's complement number (ITU-T X.690, clause 8.3), and IEC 61850-8-1
gives each of them the range of a 32-bit unsigned value in the GOOSE PDU. A
value of 2^31 or more therefore needs five contents octets with a leading
0x00 (stNum 0x80000000 is 0x85 0x05 0x00 0x80 0x00 0x00 0x00). The walker
accepts 1 to 5 contents octets. With 5 octets the first octet must be 0x00,
so values up to 2^32 − 1 fit. With 1 to 4 octets the first octet must be
below 0x80, because a first octet of 0x80 or more makes the value negative,
which lies outside the range. Four octets 0x80 0x00 0x00 0x00 are therefore
malformed and never read as 2^31. Leading zero octets beyond the fewest that
X.690 asks for are accepted, so a field of fixed width that a publisher
patches in place (five octets behind a reserved 0x00, as ``tbr_tx`` sends
them) is read at every value. Each of the three must appear exactly once in
the PDU. A member that is not nested must be the element at
its index in the dataset, with identifier 0x83 (boolean) and length 1. A
nested member must be the element at its index inside the structure, with
identifier 0x83 and length 1, and the element that holds the structure must be
constructed (bit 5 of its identifier set). A member value octet of 0 is false
and every other value is true.

The walker ends each frame with one of the outcomes listed below, tried in the
order of the table.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Outcome
     - Condition
   * - aborted
     - a commit of the subscription's configuration met the frame (section
       "Configuration")
   * - overrun
     - a word of the frame found the input buffer full
   * - malformed
     - the Ethertype after the optional VLAN tag is not 0x88B8, or the PDU
       identifier differs from the PDU tag, or the PDU length uses an
       indefinite form (0x80) or a form with more than four length octets
   * - cut off
     - the frame ends before the PDU's length has been read, or the PDU ends
       after the first FCS byte (PDU end above frame length − 4)
   * - malformed (inside)
     - inside the PDU: a length in indefinite form or with more than four
       length octets, an element whose header or end lies beyond the end of
       its parent, an identifier in high-tag-number form, an integer of length
       0 or over 5, a negative integer, a 5-octet integer whose first octet is
       not 0, a second timeAllowedtoLive, stNum or sqNum, a missing one of the
       three, a configured member that is not a one-byte boolean, a configured
       member that is not present when the element that should hold it closes
   * - good
     - none of the above

A frame that is cut off is counted as cut off whatever its contents, because
the bytes after the cut are the FCS. The walker reads no byte past the end of
the element it is in, so the bytes after the PDU (padding, PRP trailer, FCS)
are not parsed.

The input buffer holds 32 words. The walker takes one byte per cycle while it
parses and one whole word per cycle once it has left the PDU or the frame is
not walked, so it keeps up with the port's average of one word per 18 cycles.
A word of a frame that finds 31 words in the buffer is dropped, the frame's
outcome is overrun, and every further word of the frame but its end word is
dropped. The end word always has room. The walker reads the head word from
the read register of the buffer's store, and a word that arrives at an empty
buffer is at the head two cycles later.

A port delivers words back to back only when its receive FIFO releases a
backlog, which builds up behind the end-record and start-word spacing of
``tbr_gmii_rx`` when frames or gaps are shorter than the standard allows. Such
a burst holds at most 18 words, the 16 of the receive FIFO and those that
arrive while it drains. The input buffer takes 31 back-to-back words even when
the walker takes none of them. Between bursts the walker spends one cycle per
byte it parses, one per element it closes and a few per frame, which is far
less than the frame's time on the wire (4.6 cycles per byte). The walker
therefore keeps up with every stream that the port delivers, down to frames of
one byte with no preamble and a gap of one byte (a frame every 24 ns, about
41.7 million frames per second). With such traffic the receive FIFO of
``tbr_gmii_rx`` is the limit, as its section "Latencies" describes. Test
``sub_start_lost`` of ``make test`` sends, on both ports, bursts of 30 frames
of one to eight bytes with no preamble and a gap of one byte, each burst
followed at once by a subscribed frame. No frame start is lost, and the
supervision state, events and counters match the reference model.

A frame whose start word is dropped never reaches the walker as a frame. It
gets no subscription and no outcome, so neither ``CNT_OVERRUN`` nor any other
supervision counter sees it, whatever its verdict. Such a frame is counted in
``CNT_START_LOST`` instead, one count per frame and port, two in a cycle in
which both ports lose a start. The count is taken at the port, before
classification and duplicate discard, so a lost copy of a frame whose other
copy was committed is counted too.

Supervision
~~~~~~~~~~~

The walk result of a frame waits for the frame's verdict. A frame is taken
into the commit pipeline when its verdict has ``sub_accept`` set and its
frame-end status is good. A frame without ``sub_accept``, with a bad status,
without a subscription or with the outcome aborted has no effect and is not
counted. A taken frame with outcome malformed, cut off or overrun changes no
state and increments its counter.

The walk of a frame can end after the end words of later frames of its port,
when its words came back to back. The frame-end records and verdicts of up to
three later frames wait in order behind the pending frame, and the walker
holds its next result until the pending frame has entered the commit pipeline
or been dropped. The walk of a frame must therefore end before the fourth
frame end of its port after its own, which at the port's spacing of frame ends
is at least 128 cycles after its end word. An assertion checks this. A burst
of the port (at most 18 words) leaves the walker at most 18 words behind at an
end word, and a GOOSE PDU takes it about 4 to 5 cycles per word, so its walk
ends about 90 cycles after the end word. This estimate was not proved for
every PDU. A PDU full of empty nested elements takes longer, because every
element close costs a cycle of its own. Test ``gsub_lag`` of ``make test``
sends frames with up to 25 words in the input buffer at their end word, whose
walks end up to 102 cycles after it, behind the ends and verdicts of two
later frames, and the supervision state, events and counters match the
reference model.

A taken frame with outcome good is compared with the last committed stNum
(S) and sqNum (Q) of the subscription. The rules follow the definitions of
stNum and sqNum for the GOOSE message in IEC 61850-8-1 (Specific
communication service mapping, mappings to MMS and to ISO/IEC 8802-3, clause
18, generic substation event model mapping): the publisher increments stNum
at each change of state and sends sqNum 0 with the first message of the new
state, then increments sqNum with each retransmission of the same state.
Both counters are 32-bit unsigned. Past 2^32 − 1 the standard rolls each
counter over to 1 and earlier publishers roll it over to 0, so both are taken
as the next value. Here next(x) is x + 1 modulo 2^32, and additionally 1 when
x is 2^32 − 1.

.. list-table::
   :header-rows: 1
   :widths: 30 26 44

   * - Case (frame stNum s, sqNum q)
     - Name
     - Result
   * - no state known
     - first frame
     - committed, out of sequence clear
   * - s = S and q = Q
     - exact repeat
     - ignored: nothing changes, the deadline is not renewed, no event
   * - s = S and q is next(Q)
     - next copy
     - committed, out of sequence clear
   * - s is next(S) and q = 0
     - new state
     - committed, out of sequence clear
   * - any other pair
     - out of sequence
     - committed, out of sequence set, ``CNT_OUT_OF_SEQ`` incremented

A committed frame loads the dataset bits, sets the quality to valid with
expired clear and out of sequence as listed, stores s and q as the new S and
Q, and sets the deadline to the present microsecond counter plus the frame's
time allowed to live. A frame is never rejected for its numbers, so a
publisher that restarts its counters is followed at once and flagged out of
sequence once. Exact repeats are ignored because duplicate discard passes a
second copy when the host ring could not store the first.

Time allowed to live
~~~~~~~~~~~~~~~~~~~~

``GSUB_NOW_US`` counts ``i_tick_us`` from 0 after reset and wraps at 2^32.
timeAllowedtoLive is in milliseconds. It is limited to the range 1 to
2,097,151 ms (a value of 0 is taken as 1, a larger value as 2,097,151), and
the deadline is ``GSUB_NOW_US`` in the commit's second pipeline stage plus
1,000 times that value. The deadline is compared modulo 2^32 by the sign of
the difference.

The timer wheel has 256 slots, one per microsecond, each a bitmap of the 128
subscriptions. A commit sets the subscription's bit in slot deadline mod 256,
and the full deadline is kept beside it. After each tick the wheel visits the
slot of the new counter value. For every bit set in the slot it checks the
subscription in the commit pipeline: when the deadline is running, lies in this
slot and has been reached, the subscription expires; when it lies in this slot
but later (a long deadline takes several rounds of 256 us), the bit stays
set; otherwise the bit is stale and is cleared. A frame committed again moves
its subscription to the new slot and leaves a stale bit behind. No RAM is
searched: the slot is read once, its set bits are taken lowest first, one per
cycle, and the slot is written back once.

An expiry sets expired, clears valid, keeps out of sequence and the dataset
bits, stops the deadline, increments ``CNT_EXPIRED`` and pushes an expiry
event. The next good frame commits as listed in section "Supervision" and
sets valid again.

A visit of a slot with n set bits takes at most 8 + n cycles plus one cycle
for every frame or configuration commit that enters the pipeline meanwhile,
so a slot with all 128 subscriptions is done in 136 cycles with idle ports,
well inside the 575 cycles of a microsecond. The quality of an expiring
subscription changes at most 8 + n + f cycles after the tick that brings
``GSUB_NOW_US`` to its deadline, where f is the number of such commits. Test
``gsub_tal`` of ``make test`` measured 135 cycles from the tick to the last of
128 expiries in one slot. The wheel visits slots in order. At rates of at
most 64 ns per cycle the wheel can fall behind the ticks and catches up, and
every slot is still visited with its own microsecond value.

Change events and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every operation that changes a subscription's dataset bits or quality pushes
one entry into the event queue, in the order of the pipeline. A frame commit
that changes neither (the next copy of an unchanged state) pushes nothing. A
push into a full queue (32 entries before this cycle's removal) is dropped
and sets the overflow flag. The flag stays set until firmware writes 1 to
``EVQ_STATUS[8]``; a push dropped in the cycle of that write sets it again.
``o_irq`` is high while the queue holds an entry or the overflow flag is set.

Counters
~~~~~~~~

The six counters count for the whole block. Each is 32 bits wide and stops
at 0xFFFFFFFF. A write of any value to a counter clears it in the cycle in
which the request is taken, one cycle before its ``ack``.

Latency
~~~~~~~

Let E be the cycle of a frame's end word on ``i_rx_word`` and V the cycle of
its verdict. When the walk has closed the PDU before the end word arrives,
which it does whenever the port delivers words at its average rate, the
dataset bits and the quality hold their new values from cycle
max(V, E + 4) + 4 on, and port B one cycle later when both ports enter the
pipeline in the same cycle. With the verdict at its latest (the request one
cycle after E and ``DD_LAT_MAX`` cycles to the verdict), they change 29 cycles
after the end word, which is 50.4 ns of the 150 ns budget from the last CRC
byte on the wire. The test ``gsub_latency`` of
``make test`` measures this span.

Requests that meet
~~~~~~~~~~~~~~~~~~

Operations on one subscription take effect in the order in which they enter
the commit pipeline. In one cycle port A enters before port B, both before a
configuration commit, and all three before a deadline check. A deadline
check that meets a frame commit of the same subscription in the pipeline
leaves the subscription valid and keeps its wheel bit. A register read of the
status block sees either all or none of a pipeline operation. A read of
``EVQ_ENTRY0`` and a push in the same cycle are both served.

Reset
~~~~~

A core reset returns every register, flag, counter and queue to its reset
value, clears every configuration (disabled, tags 0x61 and 0xAB, no members),
drops the frames in progress and sets every quality and dataset bit to 0.
After reset the wheel clears its 256 slots in 256 cycles. Frames are walked
from the first cycle after reset. Frame commits that are ready before the
wheel is clear wait for it, and configuration commits do not. The cfg bus is
answered from the first cycle after reset.
