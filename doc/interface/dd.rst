Duplicate discard (``tbr_dd``)
------------------------------

``tbr_dd`` decides for every received frame whether it goes to the host ring
and to supervision. It checks the PRP redundancy control trailer (RCT) of the
frame and, for a PRP frame, looks up the source node in a table of 2,048
ways and a 16-entry stash. Each node entry keeps a window of the 64 most
recent sequence numbers with two bits per number: seen (a copy went to
supervision) and stored (a copy was kept by a host ring). Supervision gets the
first copy of each sequence number and the host gets the first stored copy,
so a copy dropped by a full ring on one LAN is replaced by the other LAN's
copy. A node that restarts its sequence is followed through a trial window,
as wide as the main window, that the other LAN must confirm.

All table accesses pass through one decision pipeline that takes an access at
most every second cycle. The verdict of every request comes a fixed number of
cycles after the request.

Ports
~~~~~

The table lists the ports of ``tbr_dd``.

.. list-table::
   :header-rows: 1
   :widths: 18 8 26 48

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
     - configuration request, window 3 (0x30000)
   * - ``o_cfg``
     - out
     - ``cfg_rsp_t``
     - configuration response
   * - ``i_tick_ms``
     - in
     - 1
     - millisecond tick, one cycle high
   * - ``i_req``
     - in
     - ``dd_req_t [PORT_N-1:0]``
     - request of each port, one per frame end
   * - ``o_verdict``
     - out
     - ``dd_verdict_t [PORT_N-1:0]``
     - verdict of each port, one per request

Requests and verdicts
~~~~~~~~~~~~~~~~~~~~~

A request is valid for one cycle. Its fields are the source MAC, the length L
in bytes from the destination MAC through the FCS, ``vlan`` (the frame carries
a VLAN tag), ``good`` (no status bit set), the six bytes before the FCS
(``trailer``, first byte in [47:40]) and ``stored`` (the host ring kept the
frame, or the frame is not for the host). Requests on one port are at least
``DD_LAT_MAX`` + 8 cycles apart. Both ports may request in the same cycle.

In ``tbr_prp`` the host rings make the request and ``tbr_dd_tag`` sets
``vlan`` from ``key.vlan`` of the port's last header extract. The header
extract of a frame comes at the latest with its frame-end record, one cycle
before the request, and the next frame's header extract comes later than the
request, so the flag always belongs to the requesting frame. A frame cut by a
core reset before its header extract is taken as untagged.

The verdict of a request made in cycle R is valid on the same port in cycle
R + 9, for every request and both ports, including two requests in the same
cycle. The verdicts of a port are therefore in request order. Its fields are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Value
   * - ``valid``
     - high for one cycle per request
   * - ``host_accept``
     - commit the frame to the host ring
   * - ``sub_accept``
     - pass the frame to supervision
   * - ``prp``
     - the trailer is a valid RCT (section PRP test)
   * - ``wrong_lan``
     - ``prp`` is set and the LanId is not the one of the port
   * - ``lan_id``
     - LanId nibble of the RCT, 0 when ``prp`` is clear
   * - ``seq``
     - RCT sequence number, 0 when ``prp`` is clear

``prp``, ``wrong_lan``, ``lan_id`` and ``seq`` describe the trailer of every
request, whatever ``good`` and the enable are. The accept bits follow the
rules below, in this order:

#. ``good`` clear: both accepts clear. The request touches no table entry and
   no counter.
#. Unit disabled (CTRL.ENABLE clear), or the request was made while the table
   is being cleared after a reset: both accepts set, table untouched.
#. ``prp`` clear: both accepts set, table untouched.
#. Otherwise the table decides (section Decision rules).

PRP test
~~~~~~~~

The trailer holds the RCT fields below. A frame is a PRP frame when the suffix
is 0x88FB and LSDUsize equals L − 22 when ``vlan`` is set, or L − 18 when it is
clear.

.. list-table::
   :header-rows: 1

   * - Trailer bits
     - Field
   * - [47:32]
     - sequence number
   * - [31:28]
     - LanId
   * - [27:16]
     - LSDUsize
   * - [15:0]
     - suffix

LSDUsize counts the octets after the Ethertype (after the VLAN tag and its
Ethertype in a tagged frame) up to and including the RCT, so it includes pad
and excludes the FCS (IEC 62439-3, clause 4, redundancy control trailer). An
untagged frame of L bytes with FCS has LSDUsize L − 18, and a tagged frame
L − 22. A minimum untagged frame (L = 64) carries LSDUsize 46 (0x02E), and a
tagged frame of 68 bytes also 46. A tagged frame of 68 bytes with LSDUsize 50
(the untagged rule) and an untagged frame of 68 bytes with LSDUsize 46 (the
tagged rule) are no PRP frames. L − 18 and L − 22 are computed without
wrapping, so a frame shorter than 18 bytes is never a PRP frame.

The expected LanId is 0xA on port A (index 0) and 0xB on port B (index 1).
A PRP frame with any other LanId is counted as wrong LAN and is still decided
as a frame of the port it arrived on.

Node table
~~~~~~~~~~

The table holds two banks of 256 sets of four ways. Bank 0 is indexed by
H0(MAC) and bank 1 by H1(MAC). Both are CRC-8 of the six MAC bytes, sent
first byte (MAC [47:40]) first, most significant bit first, initial value 0,
no final XOR:

.. code-block:: text

   c = 0
   for each byte b of the MAC, from MAC[47:40] to MAC[7:0]:
       c = c xor b
       repeat 8 times:
           if c[7]: c = ((c << 1) xor P) and 0xFF
           else:    c = (c << 1) and 0xFF
   H = c

H0 uses P = 0x07 (x^8 + x^2 + x + 1) and H1 uses P = 0x1D
(x^8 + x^4 + x^3 + x^2 + 1). For example the MAC 00:00:00:00:00:01 has
H0 = 0x07 and H1 = 0x1D. Both hashes are linear, so MACs that collide in one
set of a bank can be found by solving eight linear equations.

A lookup reads set H0 of bank 0, set H1 of bank 1 and all 16 stash entries in
one access. Each way and stash entry holds the fields below.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - valid
     - 1
     - the entry holds a node
   * - mac
     - 48
     - source MAC
   * - last
     - 16
     - last-seen time, table time in milliseconds
   * - base
     - 16
     - highest sequence number of the main window
   * - seen
     - 64
     - seen bit of each sequence number base − 63 to base
   * - stored
     - 64
     - stored bit of each sequence number base − 63 to base
   * - trial
     - 1
     - the trial window is open
   * - tbase
     - 16
     - highest sequence number of the trial window
   * - tseen A, B
     - 2 x 64
     - seen bit per LAN of each sequence number tbase − 63 to tbase
   * - tstored
     - 64
     - stored bit of each sequence number tbase − 63 to tbase
   * - tlast
     - 16
     - table time of the latest decision in rows C3 and C5

The bit of sequence number s sits at position s mod 64 of every bitmap, so
moving a window clears the positions that it passes instead of shifting. An
entry holds 434 bits.

The table time T is a 16-bit count of ``i_tick_ms`` pulses since reset that
wraps. An entry is live when it is valid and (T − last) mod 2^16 ≤ FORGET,
and expired when it is valid and not live. An expired entry counts as free.
A request that the table takes in cycle A (R + 2 to R + 4, section Pipeline)
is judged with the table time of cycle A + 2. The table time of a cycle counts
the ticks of all earlier cycles.

Decision rules
~~~~~~~~~~~~~~

The node entry of a request is the valid entry whose mac is the source MAC;
there is at most one. When the node entry is missing or expired, the node is
new (rows N1 and N2). Otherwise, with s the sequence number, l the request's
port and all arithmetic modulo 2^16:

* a = s − base and d = base − s
* ta = s − tbase and td = tbase − s, used only when the trial is open

The trial is open when trial is set and T − tlast ≤ 20 (TRIAL_LIFE). A trial
that has had no decision for longer counts as closed. The node is quiet when
T − last ≥ 100 (QUIET), that is when its main window has had no refresh for
100 ms. Both constants are in table time and fixed.

The first row that applies decides. "Refresh" sets last to T, and "stamp"
sets tlast to T. An open trial is always between 64 and 32,768 behind base,
because only C5 sets tbase and every row that moves base clears the trial.

.. list-table::
   :header-rows: 1
   :widths: 6 24 12 12 46

   * - Row
     - Condition
     - sub_accept
     - host_accept
     - Update
   * - N1
     - new node, a free entry exists
     - 1
     - 1
     - allocate (below): base = s, seen = {s}, stored = {s} if ``stored``
       else {}, trial clear, refresh; NODE_NEW counts
   * - N2
     - new node, no free entry
     - 1
     - 1
     - none; TABLE_FULL counts
   * - C1
     - d ≤ 63 (main window)
     - not seen(s)
     - not stored(s)
     - set seen(s), set stored(s) if ``stored``, trial clear, refresh
   * - C2
     - trial open, td ≤ 63, tseen of the other LAN set at s and the node
       quiet (confirm)
     - 0
     - not tstored(s)
     - base = tbase, seen = tseen A or tseen B, stored = tstored; then as C1;
       trial clear, refresh
   * - C3
     - trial open and td ≤ 63
     - not (tseen A or tseen B)(s)
     - not tstored(s)
     - set tseen l (s), set tstored(s) if ``stored``; stamp, no refresh;
       OUT_OF_WINDOW counts
   * - C4
     - 1 ≤ a ≤ 32,767 (ahead)
     - 1
     - 1
     - clear seen and stored for base + 1 to s (all when a ≥ 64); set
       seen(s), stored(s) = ``stored``; base = s; trial clear; refresh
   * - C5
     - otherwise (64 ≤ d ≤ 32,768, behind the window)
     - 1
     - 1
     - when the trial is open and 1 ≤ ta ≤ 32,767: clear the trial bits of
       tbase + 1 to s (all when ta ≥ 64); otherwise clear all trial bits and
       set trial; then tbase = s, set tseen l (s), tstored(s) = ``stored``;
       stamp, no refresh; OUT_OF_WINDOW counts

DUPLICATE counts every table decision with ``sub_accept`` clear (C1, C2,
C3). Supervision therefore sees each (node, sequence number) once, and the
host gets the first copy that a ring kept. When ring A drops its copy of
state 8 (``stored`` clear), LAN B's later copy gets ``sub_accept`` 0 and
``host_accept`` 1.

A node that restarts its sequence sends numbers far behind base. The first
copy opens the trial window (C5) and is delivered, and further copies of one
LAN extend it (C5) or repeat in it (C3). A rebooting node is silent for longer
than QUIET, so the first copy from the other LAN of a number in the trial
window confirms it (C2): it is discarded as a duplicate and the trial becomes
the main window. For example, with base 5,000 and the node restarted at 0
after 150 ms of silence, LAN B 12 µs behind LAN A: A0, A1 and A2 are accepted
(C5), B0 confirms (C2, base becomes 2) and is discarded, and every later pair
is delivered once. A node that restarts sooner is followed in the trial, where
the other LAN's copies are duplicates (C3), until it has been quiet for QUIET
after its last main-window frame, and the next copy of the other LAN in the
trial then confirms it. The trial window covers 64 numbers, as the main window
does, so a restart is followed for every LAN skew that the main window
follows: the copy of frame n on the later LAN may come after the copy of
frame n + 63 on the earlier LAN. With a skew of 64 frames or more the later
copy falls behind the trial, opens it again and is delivered a second time,
as an out-of-window frame is in normal operation. A one-LAN backlog older than
the window never confirms: it is delivered, counted out of window, never
refreshes, and never moves base backwards. A live main window clears the
trial (C1, C4).

The quiet condition keeps copies that are late on both LANs from moving the
window back. With base 1,100, a pair of frame 1,000 that both LANs delay
opens a trial with its first copy (C5, delivered again as any frame behind the
window is) and its second copy is a duplicate (C3), so the main window stays
and frames 1,001 to 1,100 are not delivered again. The trial life keeps a
trial left by a one-LAN backlog from confirming a later restart. When LAN B
returns with frames 4,990 to 4,999 after the node has gone silent at 5,099 and
the node restarts at 4,995 after 150 ms, the trial has had no decision for
more than TRIAL_LIFE, so A4995 opens a new trial and is delivered, and B4995
confirms it.

The rules rest on bounds of the network and of the node. The two copies of a
frame, and successive copies of one trial, must arrive within TRIAL_LIFE of
each other. Every copy, a backlog included, must arrive within
QUIET − TRIAL_LIFE of the node's newest frame. A node must restart at least
TRIAL_LIFE after the last copy of its old stream that fell behind the window,
and a node that restarts before it has been quiet for QUIET must be confirmed
before its new numbers reach the main window. Outside these bounds, a pair delayed on both LANs by more than
QUIET is taken for a restart and delivered again, and a backlog that returns
later than QUIET − TRIAL_LIFE after the node stopped can leave a trial that a
restart within TRIAL_LIFE of it confirms.

Allocation (N1) picks the set with more free ways, bank 0 when both have the
same number, and the lowest free way in it. When both sets have no free way,
the lowest free stash entry is taken. When the node's own expired entry
exists and another entry is picked, the expired entry is invalidated in the
same update.

With 1,024 random MACs and no expiry, 5 of 15,000 populations needed one
stash entry and none needed two (``make test ONLY=dd_overflow_mc``, which runs
the placement of these rules on the testbench's model). Taking the number of
stash entries a population needs as Poisson with mean 1/3,000, the probability
that it needs more than 16, so that a node finds the table full, is about
10^-74.

Aging
~~~~~

A sweep access is due every 2,048 cycles and is taken in the first access slot
in which no port request is waiting or registered. Sweep k visits set k mod
256 of both banks and stash entry k mod 16, and invalidates the expired
entries among them. AGED_OUT counts each. Every set is visited about every 0.9
ms, so an entry is gone at most about 1 ms after it expires, well before its
16-bit last-seen time wraps at 65.5 s. The sweep also runs while the unit is
disabled.

Pipeline
~~~~~~~~

A request is registered in cycle R + 1, where its hashes and PRP test are
formed, and waits for the table from cycle R + 2. The table takes an access at
most every second cycle. In a cycle in which it took none in the cycle before,
the arbiter takes port A, else port B, else a due sweep, and reads both banks.
A sweep is taken only when no request is waiting or registered, so it never
delays a request. A request therefore waits at most two cycles (port B when
both ports request in one cycle) and is taken in cycle A, one of R + 2, R + 3
and R + 4. Requests are taken in the order in which they were made, port A
first within a cycle.

The stages of an access taken in cycle A are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Cycle
     - Stage
     - Work
   * - A
     - read
     - both banks are read at sets H0 and H1
   * - A + 1
     - read bypass
     - the write presented in cycle A (which the read missed) and the write
       in flight are laid over the read data
   * - A + 2
     - match
     - the write in flight is laid over the ways and the stash, MACs are
       compared and the live rule is applied at the table time of this cycle
   * - A + 3
     - decide
     - the write in flight, that of the access taken in A − 2, is laid over
       the candidates, and an entry it writes is judged by the live rule at
       the table time of the match stage; the node entry is judged quiet and
       its trial open at that table time; the hit, its entry, the window row
       and the placement of a new node are registered
   * - A + 4
     - update
     - the window update, the table write, the verdict and the counter events
       are formed from registers only, and the window row of the written
       entry is formed for the access then in the match stage
   * - A + 5
     - write
     - the ways and the stash are written

Every access sees the result of every access taken before it, so the same
frame ending on both ports in one cycle (the usual case) is decided as if the
two requests came far apart, port A first. Because accesses are at least two
cycles apart, the write of the access ahead reaches the decide stage from a
register and the update stage needs no bypass, so no state feeds back within
one cycle. The decide stage takes the window row of an entry written by the
access ahead from a register formed in that access's update stage, because
the distances to base and tbase would otherwise start behind the choice
between the written and the stored entry. The verdict formed in the update
stage is held for 2, 1 or 0 cycles, for a wait of 0, 1 or 2 cycles, so every
verdict is on ``o_verdict`` in R + 9. Frame ends of one port are at least
``DD_LAT_MAX`` + 8 cycles apart and about 390 cycles apart at line rate, so the
table has ample throughput.

Each bank is four one-read one-write RAMs of 256 entries of 434 bits, one per
way, each built from fourteen 128 x 64 register-file macros (112 macros in
all). The stash is held in flops.

Registers
~~~~~~~~~

The registers of window 3 are listed below. Offsets are byte addresses inside
the window. Any other address is answered with ``err`` (read zero, write
ignored).

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - CTRL
     - RW
     - 0x1
     - [0] ENABLE; [31:1] read zero, ignored on write
   * - 0x04
     - FORGET
     - RW
     - 400
     - [15:0] forget time in milliseconds, 1 to 60,000; [31:16] read zero
   * - 0x08
     - STASH_USED
     - RO
     - 0
     - [4:0] number of valid stash entries
   * - 0x10
     - DUPLICATE
     - RW
     - 0
     - table decisions with ``sub_accept`` clear
   * - 0x14
     - OUT_OF_WINDOW
     - RW
     - 0
     - decisions in rows C3 and C5
   * - 0x18
     - WRONG_LAN
     - RW
     - 0
     - good PRP frames with ``wrong_lan`` set
   * - 0x1C
     - TABLE_FULL
     - RW
     - 0
     - decisions in row N2
   * - 0x20
     - NODE_NEW
     - RW
     - 0
     - decisions in row N1
   * - 0x24
     - AGED_OUT
     - RW
     - 0
     - entries invalidated by the sweep

A write of FORGET whose 32-bit value lies outside 1 to 60,000 is answered
with ``err`` and changes nothing. A write to STASH_USED is answered with
``err``. The counters are 32
bits, saturate at 0xFFFFFFFF, and are cleared by a write of any value. The
clear acts in the cycle of the acknowledge.
A counter includes a request from the cycle after its verdict.
Every access is answered in the cycle after ``valid`` rises. A write of CTRL
or FORGET acts on requests made from the cycle after the acknowledge;
requests in flight at that time may see either value. A larger FORGET makes
an expired entry live again only if the sweep has not yet removed it, so which
of those nodes are kept is not defined.

Reset
~~~~~

A core reset clears the pipeline, the stash, the counters and the settings
to the values above, and sets the table time to 0. The RAMs are then cleared
by writing all 256 sets of every way in the first 256 cycles with
``i_rst_n`` high. Requests made in those cycles get both accepts and leave
the table untouched, as when disabled. The receive path cannot end a frame so
soon after a reset.

Model checking
~~~~~~~~~~~~~~

Two Murphi models in ``dv/murphi`` check the decision rules and the decision
pipeline. ``make model`` runs both through ``dv/murphi/run.sh``. The table
lists what each model holds, what it checks and what it leaves out, with the
size and time of a run (``dd_pipe`` on two threads, ``dd_msg`` on eight
threads of a shared, loaded machine).

.. list-table::
   :header-rows: 1
   :widths: 12 30 30 28

   * - Model
     - Holds
     - Checks
     - Leaves out
   * - ``dd_msg``
     - One node on two LANs, decided by the rows N1 and C1 to C5 with the bit
       positions of the RTL. Sequence numbers modulo 32, a window of 4 and a
       trial window of 4. Each LAN holds up to four live copies, and a copy
       may pass the one ahead of it once. While a new stream is not yet
       confirmed, the sender keeps every copy in flight less than a window
       behind the newest frame, so the LAN skew reaches the whole window and
       no more. One LAN may go out, keep a backlog of up to two frames, drop
       the rest and return. In runs without an outage, both copies of one
       frame may be held back while later copies pass them. In runs without
       a held pair the node may restart once, before or after it has been
       quiet, and one copy may be lost before any outage or held pair. No
       copy falls more than seven frames behind the next frame. Time is two flags of the entry, quiet and a fresh
       trial, which rules of their own set and clear within the bounds of
       section Decision rules: the node turns quiet only with no copy in
       flight, and restarts only once the trial of its old stream has aged.
       4,951,355 states in 233 s (354 s in ``make model`` while the test
       suite ran alongside).
     - A frame among the last four sent reaches the host (``host_accept``
       with ``stored``) and supervision at most once. The first stored copy
       of every frame reaches the host and the first copy supervision. The
       window never moves to an older stream, no trial of an older stream or
       of older numbers of the running stream is confirmed, and an open trial
       stays a window to half the number space behind base. A message that
       its state does not expect is an error. No deadlock.
     - Time beyond the two flags: expiry appears only as a reboot longer
       than the forget time, which forgets the entry. A second restart, cut
       to keep the run under five minutes (with two restarts the run passed
       2,400,000 states in seven minutes without an error and was stopped).
       The node turning quiet with copies in flight (``dd_quick_restart``
       tests it), a loss once an outage or a held pair has begun, a restart
       in a run with a held pair, an outage or a held pair after the restart,
       and a backlog of more than two frames; these were cut to keep
       the run under five minutes (with a backlog of six frames, losses and
       restarts in every run and one copy held on each LAN at any time, the
       run passed 4,400,000 states in seven minutes and was stopped). Other
       nodes and the table.
   * - ``dd_pipe``
     - The pipeline cycle by cycle from the request register to the write:
       RAMs that return old data in their write cycle, the write log, the
       bypasses of the read, match and decide stages, the update stage without
       a bypass, one access every second cycle with port A first, the sweep
       only when no request waits or is registered, and free ticks. One set of
       one way in each bank and one stash entry for four nodes.
       294,668 states in 225 s.
     - Each verdict equals that of a golden table that takes the accesses one
       at a time, in decision order, at their own table time. The table
       equals the golden table whenever the pipeline is empty. At most one
       valid entry per node. No two accesses are in neighbouring stages.
       Every verdict comes exactly 9 cycles after its request, after a wait
       of at most two cycles.
     - The window rules: the record is a one-bit update counter, and whether
       a hit refreshes last-seen follows the counter. More than one way per
       set, one access per port and one sweep in flight, counters and
       registers. Time is cut to one tick, with stamps modulo 3 and an entry
       live while its age is 0. With two ticks and an age of 1 the run passed
       1,630,000 states in 15 minutes without an error and was stopped.

While the rules were settled, the message model found the cases below. A
case whose row names no test is tested in ``dd_model_cases``, except the
outage during a restart and the restart within TRIAL_LIFE of a late copy,
which have no test. The review cases have theirs in ``dd_directed`` (S2, S5).

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case found
     - Decision
   * - A new stream across half the number space with a copy lost or passed:
       one copy opened the trial, the other moved the window ahead, and a
       frame reached the host twice.
     - The trial rows (C2, C3) come before the ahead row (C4).
   * - A trial left by a one-LAN backlog was confirmed by a later restart, and
       the window jumped back to the backlog.
     - Every main-window decision (C1, C4) closes the trial.
   * - A trial window narrower than the spread of the two LANs (skew and a
       passed copy) lost the other LAN's bit, and frames were delivered
       twice. With a trial of 2 in a window of 4, the run gives this
       counterexample after 33,812 states: LAN A delivers the first and the
       third frame of the new stream, and LAN B's first frame falls behind
       the trial, opens it again and reaches supervision a second time.
     - The trial window is as wide as the main window, so a restart is
       followed at every skew that the main window follows (``dd_restart_skew``
       at skews of 15, 16, 40 and 63 frames on both LAN orders).
   * - With the trial as wide as the window but the skew not bounded, LAN B
       delivered frame 4 of the new stream while LAN A's frame 0 was still in
       flight (one copy lost and two passed). LAN A's frame 0 fell behind the
       trial, opened it again and cleared LAN B's bits, so frame 2 reached
       supervision twice.
     - A skew of a window or more is out of window, as in normal operation:
       the late copy is delivered again (limit, tested with a skew of 64 in
       ``dd_model_cases``). The model bounds the skew at the window while a
       new stream is unconfirmed.
   * - A restart whose new numbers reach the old window before the other LAN
       confirms them: the new frames meet the old seen and stored bits and are
       discarded, or are delivered again after the confirmation.
     - Not handled: the new frames cannot be told from old ones. The new
       stream must start more than a window and the skew away from base, or
       the entry must expire first (the node reboot interval of IEC 62439-3
       is longer than the forget time). The model restarts only so (limit,
       tested).
   * - A copy of the old stream lost on one LAN and late on the other after a
       restart moved the window ahead, closed the trial, and a frame of the
       new stream was delivered twice.
     - A reboot lasts far longer than the LAN delay, so the model restarts
       only with no copy in flight (limit, tested).
   * - An outage of one LAN during a restart makes the skew unbounded.
     - As a skew larger than the window. The model starts no outage before
       the new stream is confirmed.
   * - With the confirm taken at any time, both copies of a frame held back
       while later copies passed (a pair late on both LANs) confirmed a trial
       of older numbers of the running stream, and the window moved back.
     - A trial confirms only once the node has been quiet for QUIET
       (``dd_late_pair``).
   * - With the trial taken as open at any age, a backlog that returned
       after the node went silent left a trial, and a restart inside it was
       confirmed from the backlog's bits, so new frames were discarded.
     - A trial without a decision for TRIAL_LIFE is closed
       (``dd_stale_trial``).
   * - A node restarting within TRIAL_LIFE of a late copy of its old stream
       met the late copy's trial and confirmed it.
     - A limit of the rules. The model restarts only once the trial of the
       old stream has had no decision for TRIAL_LIFE.

The pipeline model found one case when the decision was split over two
stages. The decide stage judged the entry written by the access ahead with
the rule of the earlier pipeline, in which that write was one cycle ahead and
at most one tick older. Two cycles ahead, two ticks can pass, and the entry
was taken as live after it had expired. The decide stage now judges the
written entry with the live rule at its own table time.

Both models were also run against single faults of the design, each of which
gave a counterexample in seconds. In the message model, in its earlier form
with two live copies per LAN and two restarts (these runs were not repeated):
a copy that a ring dropped sets no seen bit (supervision gets a frame twice),
C1 leaves the trial open (an old trial is confirmed), and the ahead row before
the trial rows (a frame is delivered twice). In the pipeline model, on the
earlier one-stage decision (not repeated): no bypass of the access one ahead,
no write log in the read bypass, no bypass in the match stage, and no
invalidation of the node's own expired entry (two valid entries hold one
node). On the two-stage decision, two faults were run again: without the
bypass of the decide stage the run fails after 2,806 states (a verdict
differs from the golden table), and with a sweep taken while a request is
registered it fails after 7,759 states (the verdict latency is not fixed). On
the message model with the quiet rule and the trial life, a confirm that does
not wait for the node to be quiet fails after 47,376 states (a held pair
confirms a trial of older numbers), and a trial taken as open at any age fails
after 1,422,714 states (a restart confirms the trial of a backlog).

Proofs
~~~~~~

The SymbiYosys proofs in ``dv/formal/dd`` run at the proof size chosen by the
define ``TBR_DD_PROOF_SIZE``: two sets of one way in each bank and two stash
entries, which hold any four nodes, an 8-frame main and trial window, 5-bit
sequence numbers and a sweep due every 8 cycles. ``make formal`` runs them.

Two proofs take the window rules alone, through both decision stages of one
live node entry (``tbr_dd_frame.sv``), and hold without bound. In
``dd_window`` the node sends one stream, one frame per cycle on either LAN:
each frame carries a number at most a window behind the highest number
received, or less than half the number space ahead of it, so the window moves
by any step and wraps without end. In ``dd_restart`` the entry starts in the
steady state of the old stream, the last old copies arrive, and the new
stream then comes in order on each LAN, with any losses and any skew up to
the window. A reboot lasts far longer than the LAN delay, so every old copy
arrives before the first new one. Whether the node is quiet is free in every
cycle, so a copy of the other LAN may confirm the trial or be a duplicate in
it, and the trial is always within its life. Until the other LAN confirms the trial,
the new numbers lie a window to half the number space behind the old base,
which at full size holds for far longer than any skew.

Two proofs take the whole unit from any state with no access in flight whose
table holds the invariants below, so the window of every node may start
wherever a history of moves and wraps could have left it. Every valid entry
holds one of four nodes with arbitrary distinct MACs, in a set its MAC
hashes to or in the stash, no node has two valid entries, an open trial lies
a window to half the number space behind base, and no entry is older than
FORGET + 1,000 ticks. The watched node's live entry is in the state that
``dd_window`` proves inductive: base at the highest number received, no
trial, and the seen and stored bits of the watched number are its history.
Both ports may then request in the same cycle, for any node and with free
trailers, status and stored flags, and a sweep may be due. ``dd_table``
proves without bound, from reset, that every candidate a port access decides
on is valid, owned and live exactly when the entry that the RAMs and the
stash hold, with the write of the access ahead applied, is. So every access
sees the table that all earlier accesses left.

The table lists the proofs.

.. list-table::
   :header-rows: 1
   :widths: 14 44 24 18

   * - Proof
     - Property
     - Depth and engine
     - Environment
   * - ``dd_window``
     - A pair in its window reaches the host and supervision at most once,
       its first stored copy reaches the host and its first copy supervision,
       and no frame of the stream is taken for a restart (rows C1 and C4
       only).
     - Unbounded, k-induction at depth 2, smtbmc yices
     - One stream
   * - ``dd_restart``
     - The same for every pair of the new stream.
     - Unbounded, k-induction at depth 3, smtbmc yices
     - Restart, skew up to 7 frames
   * - ``dd_table``
     - Each candidate of a port access is valid, owned and live exactly when
       the table entry is, and the read and match stages hold the table
       entries, the node entry included when the node has one.
     - Unbounded, k-induction at depth 4, smtbmc bitwuzla
     - Any requests and ticks
   * - ``dd_first``
     - The first stored copy of the watched pair reaches the host and its
       first copy supervision. Every verdict comes exactly 9 cycles after its
       request.
     - Bounded, depth 10 from the start state (one request on each port in
       the same cycle), abc bmc3
     - Free ticks
   * - ``dd_once``
     - While in its window the watched pair reaches the host (``host_accept``
       with ``stored``) and supervision at most once, counting the copies
       that the start state records.
     - Bounded, depth 10 from the start state (one request on each port in
       the same cycle), smtbmc bitwuzla
     - No tick

The same properties are concurrent assertions in every top-level test.
``tbr_dd`` checks them for the pair of the first good PRP frame after reset
(``a_first_stored_to_host``, ``a_first_copy_to_sub``, ``a_host_once``,
``a_sub_once``), with at-most-once armed while the node's later PRP frames
stay within the window from the pair's number. ``dv/tb/tbr_dd_stream_sva.sv``,
bound into ``tbr_dd``, checks at-most-once under the stream of the proofs
(``a_host_once_stream``, ``a_sub_once_stream``): every later frame of the
node at most a window behind the highest number received from it, and the
pair still in its window. Both are disarmed while the unit is disabled or
clearing, after a node found the table full, and when a tick could have aged
the node out. ``dv/tb/tbr_dd_table_sva.sv``, also bound into ``tbr_dd``,
keeps a copy of the table and checks that every candidate of a port access
is that copy's entry, valid, owned and live as it is, and the node entry
itself (``a_view_valid``, ``a_view_own``, ``a_view_live``,
``a_view_entry``). No simulation assertion follows a restart.
