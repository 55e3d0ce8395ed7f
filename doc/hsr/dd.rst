==================================================
HSR duplicate discard (``tbr_hsr_dd``)
==================================================

.. sectnum::

``tbr_hsr_dd`` keeps one entry per source node of the ring and answers two
accesses for each tagged frame of each port: a header access that decides
whether the frame is forwarded to the other port, and a frame-end access that
decides whether it is delivered to the host and records the frame in the
table. The table holds 1,024 nodes in two banks of 256 sets of four ways,
indexed by independent hashes of the source MAC, and a 16-entry stash in
flops. An entry holds one window base (the highest sequence number seen in a
good frame) and three 64-frame windows: sent on A, sent on B and delivered to
the host.

All accesses pass through one read-modify-write pipeline on a fixed slot
schedule, and every access sees the table that all accesses taken before it
have left. The header access reads only. The frame-end access writes, and only
for a good frame. Every verdict comes a fixed number of cycles after its
request (``HSR_HDR_LAT`` and ``HSR_END_LAT``, 20 cycles each).

The unit is instance ``u_dd`` of ``tbr_hsr``. Port A is index 0 and port B is
index 1 of every array. In the rules below, p is the port of the access and q
the other port.

Ports
=====

The table lists the ports. All are in the core clock domain.

.. list-table::
   :header-rows: 1
   :widths: 20 8 30 42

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
     - configuration request, window 2 (0x20000)
   * - ``o_cfg``
     - out
     - ``cfg_rsp_t``
     - configuration response
   * - ``i_tick_ms``
     - in
     - 1
     - millisecond tick, one cycle high
   * - ``i_hdr``
     - in
     - ``hsr_hdr_t [PORT_N-1:0]``
     - header record of each port, one per frame (header access)
   * - ``i_admitted``
     - in
     - ``[PORT_N-1:0]``
     - the forward buffer admitted the frame, sampled with ``i_hdr.valid``
   * - ``o_fwd_verdict``
     - out
     - ``hsr_fwd_verdict_t [PORT_N-1:0]``
     - forwarding verdict, ``HSR_HDR_LAT`` cycles after each header record
   * - ``i_end_req``
     - in
     - ``hsr_end_req_t [PORT_N-1:0]``
     - frame-end request of each port, one per frame
   * - ``o_host_verdict``
     - out
     - ``hsr_host_verdict_t [PORT_N-1:0]``
     - host verdict, ``HSR_END_LAT`` cycles after each frame-end request
   * - ``o_count``
     - out
     - ``hsr_dd_count_t [PORT_N-1:0]``
     - ``fwd_dup`` and ``host_dup`` events, one-cycle pulses with the verdict

The four request inputs are the four sources of the unit. A request is valid
for one cycle. Two requests of one source must be at least 20 cycles apart;
at line rate they are about 386 cycles apart. Any sources may request in the
same cycle. The receive ports of the node keep this spacing also while they
empty a backlog of short frames. Their header extracts are at least 20 cycles
apart (start-word spacing ``HSR_SOF_SPACING`` of 19 cycles), and their
frame-end records at least 32 cycles apart.

Accesses and verdicts
=====================

Header access
-------------

A header record is a forward candidate when ``accept`` and ``has_tag`` are
set and ``own_src`` and ``own_dst`` are clear. Only a candidate reads the table.
The sequence s is marked when the source has a live node entry and either s
lies in its main window (``base - s`` modulo 2^16 at most 63) and the sent bit
of port q is set at s, or s lies behind the main window in the open trial
(rows C2 and C3 of section 4) and the trial seen bit of port p is set at s.
The trial is judged open at the table time of the header access. Only a copy
that was sent on q can come back on p, so a good copy that ended on p in the
trial counts as sent on q. Any other sequence is not marked, and neither is
any sequence of a node without a live entry. The verdict of a header record
made in cycle R is on ``o_fwd_verdict[p]`` in cycle R + 20, with the fields
below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``valid``
     - high for one cycle per header record, candidate or not
   * - ``forward``
     - candidate, admitted and not marked
   * - ``refused``
     - candidate, not admitted and not marked
   * - ``dup``
     - candidate and marked; ``o_count[p].fwd_dup`` pulses with it

The header access writes nothing, neither the windows nor the last-seen time,
because the frame's status is not known yet.

Frame-end access
----------------

A frame-end request reads and writes the table when ``access`` and ``good``
are both set. With keep = ``to_host`` and ``stored``, the verdict of a request
made in cycle R is on ``o_host_verdict[p]`` in cycle R + 20:

* ``deliver`` = ``good`` and keep, and, when ``access`` is set, the host
  window rule of section 4 allows it;
* ``dup`` = ``access`` and ``good`` and keep and not ``deliver``;
  ``o_count[p].host_dup`` pulses with it.

A request with ``good`` clear writes nothing and is never delivered. A request
with ``access`` clear (an untagged frame, the node's own frame, a disabled
port) does not read the table. A frame that is forwarded marks the sent window
of q; the ``forwarded`` flag is set by the forward path only for a good frame
that was not stomped, so a stomped frame is never counted as sent. A frame is
marked in the host window only when it is delivered, so the other port's copy
of a frame that the ring could not store (``stored`` clear) is still
delivered.

Node table
==========

Entries
-------

Each way and each stash entry holds the fields below, 498 bits in all. The
restart fields are those of ``tbr_dd`` (``doc/interface/dd.rst``), with ports
A and B in place of LANs A and B and the host window in place of the stored
bitmap. The main window of ``tbr_dd`` has a seen bitmap for supervision,
which the HSR node has no use for; its place is taken by the two sent
windows.

.. list-table::
   :header-rows: 1
   :widths: 16 8 76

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
     - last-seen time, table time in ms
   * - base
     - 16
     - highest sequence number of the main window
   * - sent_a, sent_b
     - 2 x 64
     - the frame with sequence base − 63 to base was forwarded to port A, B
   * - host
     - 64
     - the frame was delivered to the host
   * - trial
     - 1
     - the trial window is open
   * - tbase
     - 16
     - highest sequence number of the trial window
   * - tseen_a, tseen_b
     - 2 x 64
     - a good copy of tbase − 63 to tbase ended on port A, B
   * - thost
     - 64
     - delivered bit of each sequence number of the trial window
   * - tlast
     - 16
     - table time of the latest decision in rows C3 and C5

The bit of sequence number s sits at position s mod 64 of every bitmap, so a
window that moves clears the positions it passes instead of shifting.

Hashes and placement
--------------------

Bank 0 is indexed by H0(MAC) and bank 1 by H1(MAC), the CRC-8 hashes of
``tbr_dd``: the six MAC bytes from MAC[47:40] to MAC[7:0], most significant
bit first, initial value 0, no final XOR, with the polynomial 0x07 for H0 and
0x1D for H1. The MAC 00:00:00:00:00:01 has H0 = 0x07 and H1 = 0x1D. An access
reads set H0 of bank 0, set H1 of bank 1 and all 16 stash entries.

The table time T is a 16-bit count of ``i_tick_ms`` pulses since reset that
wraps. An entry is live when it is valid and (T − last) mod 2^16 ≤ FORGET, and
expired when it is valid and not live. An expired entry counts as free. The
node entry of an access is the live entry whose mac is the source MAC; there
is at most one valid entry per MAC.

A new node (row N1) takes the set with more free ways, bank 0 when both have
the same number, and the lowest free way in it. When both sets are full, the
lowest free stash entry is taken. When the node's own expired entry exists and
another entry is taken, the expired entry is invalidated in the same write.
When no entry is free the node is not entered (row N2).

Host window and restart rules
=============================

The rows below decide a frame-end access with ``access`` and ``good`` set.
With s the sequence number and all arithmetic modulo 2^16, a = s − base,
d = base − s, ta = s − tbase and td = tbase − s. The trial is open when trial
is set and T − tlast ≤ 20 (TRIAL_LIFE), and the node is quiet when T − last ≥
100 (QUIET); both constants are fixed, as in ``tbr_dd``. The first row that
applies decides. "Mark q" sets bit s of the sent window of q when
``forwarded`` is set. "Refresh" sets last to T and "stamp" sets tlast to T.

.. list-table::
   :header-rows: 1
   :widths: 6 26 18 50

   * - Row
     - Condition
     - deliver (with keep)
     - Update
   * - N1
     - no live node entry, a free entry exists
     - 1
     - allocate: base = s, sent windows and host clear, then mark q and set
       host(s) if delivered, trial clear, refresh
   * - N2
     - no live node entry, no free entry
     - 1
     - none
   * - C1
     - d ≤ 63 (main window)
     - not host(s)
     - mark q, set host(s) if delivered, trial clear, refresh
   * - C2
     - trial open, td ≤ 63, tseen of q set at s, node quiet (confirm)
     - not thost(s)
     - base = tbase, host = thost, sent_a = tseen_b, sent_b = tseen_a; then
       as C1
   * - C3
     - trial open, td ≤ 63
     - not thost(s)
     - set tseen of p at s, set thost(s) if delivered, stamp
   * - C4
     - 1 ≤ a ≤ 32,767 (ahead)
     - 1
     - clear positions base + 1 to s of sent_a, sent_b and host (all when
       a ≥ 64); base = s; then as C1
   * - C5
     - otherwise (behind the window)
     - 1
     - when the trial is open and 1 ≤ ta ≤ 32,767 clear the trial bits of
       tbase + 1 to s (all when ta ≥ 64), otherwise clear all trial bits and
       set trial; then tbase = s, set tseen of p at s, thost(s) = delivered,
       stamp

The host window behaves as the stored bitmap of ``tbr_dd`` with keep in place
of ``stored``: a restarted node is followed in the trial window and confirmed
by the other port's copy once it has been quiet, with the examples, bounds
and limits given in ``doc/interface/dd.rst``. A frame of a restarted node is
behind the main window until the confirm. Its first copy on each port is
forwarded, and a copy that comes back on a port where a good copy already
ended is marked by the trial seen bit of that port. The trial keeps no sent
bits, so the confirm takes the seen bits of each port as the sent window of
the other one. A frame of the trial that was seen on p but refused or not
forwarded is then marked as sent on q as well. This costs nothing, because
such a frame was never sent on q and no copy of it can come back on p. A bad
frame, whatever sequence number it carries, reaches no row.

The restart rules keep the limit of ``tbr_dd`` for a new stream. When the
copies of one port fall a window or more behind the newest trial frame of
the other port before the confirm, each of them opens the trial again and
clears its bits, so it is delivered a second time and counted in
OUT_OF_WINDOW. It is still forwarded once.

A request made while the RAMs are cleared after a reset (section Reset) is
answered as if no node entry existed and writes nothing: a candidate is not
marked, and a frame-end request is delivered when ``good`` and keep are set.

Aging
=====

A sweep is due in cycle 2,047 after a reset and every 2,048 cycles after
that, counting from 0 in the first cycle with ``i_rst_n`` high, and is taken
in the next sweep slot (section Slot schedule and pipeline). Sweep k visits set k mod 256 of both banks and stash entry k mod 16 and
invalidates the expired entries among them. AGED_OUT counts each. Every set is
visited every 0.91 ms, so an entry is gone about 1 ms after it expires, long
before its 16-bit last-seen time wraps at 65.5 s.

Slot schedule and pipeline
==========================

Slots
-----

A slot counter runs from 0 to 9 and restarts. It is 0 in the first cycle with
``i_rst_n`` high after a reset. The table RAMs are read only in even cycles of
the counter and written only in odd ones. Each even value is the read slot of
one source, as the table lists, so the table takes at most one access every
second cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Counter
     - Access taken
   * - 0
     - header access of port A
   * - 2
     - header access of port B
   * - 4
     - frame-end access of port A
   * - 6
     - frame-end access of port B
   * - 8
     - sweep, when one is due
   * - 1, 3, 5, 7, 9
     - none (write slots)

A request made in cycle R is registered in R + 1, where its hashes and its
kind are formed, and waits from R + 2 for the read slot of its source. It is
taken in cycle A, the first cycle from R + 2 on in which the counter holds the
source's slot, so A lies between R + 2 and R + 11. A request that needs no
table decision (not a candidate, a frame-end request without ``access`` and
``good``, or any request made during the clear) still takes its slot, reads
nothing and writes nothing. Accesses are decided in the order of their slots,
which is the order of A.

Stages
------

The stages of an access taken in cycle A are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Cycle
     - Stage
     - Work
   * - A
     - read
     - the eight way RAMs are read at set H0 (bank 0) and H1 (bank 1)
   * - A + 1
     - read bypass
     - the write presented in this cycle, by the access taken in A − 4, is
       laid over the read data
   * - A + 2
     - match
     - the stash is read; MACs are compared and the live rule applied at the
       table time of this cycle; the access taken in A − 2 is in its update
       stage
   * - A + 3
     - decide
     - the write presented in this cycle, by the access taken in A − 2, is
       laid over the ways and the stash; hit, node entry, window row and
       placement are registered
   * - A + 4
     - update
     - window update, table write, verdict and count events are formed from
       registers only; the window row of the written entry is formed for the
       access then in the match stage
   * - A + 5
     - write
     - the ways and the stash are written; the verdict is held for its
       source

The verdict waits in a register of its source until cycle R + 19 and leaves
the output register in R + 20. It is ready at A + 5, at most R + 16.

Bypasses
--------

An access taken in cycle A must see the writes of the accesses taken in A − 2,
A − 4, A − 6 and earlier. The table lists where each reaches it.

.. list-table::
   :header-rows: 1
   :widths: 24 18 58

   * - Access ahead
     - Its write
     - Seen by the access taken in A
   * - A − 6 and earlier
     - A − 1 or earlier
     - in the RAM read of cycle A and in the stash of cycle A + 2
   * - A − 4
     - A + 1
     - ways: read bypass in A + 1 (the read of cycle A missed it); stash: read
       in A + 2, after the write
   * - A − 2
     - A + 3
     - decide stage in A + 3, from the write register; its row for this
       access comes from a register formed in its update stage (A + 2), so
       the distances to base and tbase are not formed behind the choice of
       the entry

The row of the written entry is not formed from the written entry itself,
which waits for the window update. The update stage forms the entry's base,
tbase, trial, trial seen bits and times once for each outcome (new node and
rows C1 to C5) straight from the decide registers, forms the row of each for
the access in the match stage, and picks one at the end, which gives the row
of the entry as written. The pick is a
one-hot copy of the hit and the row, registered in the decide stage beside
them, because the registers of the hit and the row also steer every field of
the written entry, and their fan-out would otherwise lie on the path to the
row register.

A read never falls in a write cycle, since reads are even and writes odd. The
access two cycles ahead is still computing while an access is matched, and
its write reaches the decide stage as a register, so no state loops back
within one cycle and the update stage needs no bypass. The decide stage judges
an entry written by the access ahead with the live rule at its own table time.
A header access writes nothing, so the accesses behind it see the table as if
it had not been taken.

Where accesses meet
===================

Every access is decided as if it were alone, after all accesses taken before
it. The table gives the outcome where accesses meet on one entry.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Frame-end requests of both ports for one frame in the same cycle, or
       up to eight cycles apart
     - They are taken in slot order. The first decides as if alone; the
       second sees its write. Exactly one copy is delivered when both are
       kept. When the first was not stored, the second is delivered. Each
       marks the sent window of its own q when forwarded.
   * - A new node seen on both ports within one slot period
     - The first access allocates the entry; the second finds it through the
       bypass and takes no second entry.
   * - Two new nodes placed in the same set by consecutive accesses
     - The second sees the way taken by the first and takes another.
   * - Header access of p and frame-end access of q in adjacent slots
     - The header sees the frame-end write when the frame-end access was taken
       first (its base move and its marks), otherwise not. The header and the
       frame end of one frame on the same port are never reordered with a
       mark, because a frame has no mark until its own frame end.
   * - Frame end of p and the next header of p
     - The mark lands at least 38 byte times (about 175 cycles) before the
       next header is taken, so it is always seen.
   * - Sweep and an access of the same set
     - A sweep taken after an access that refreshed or entered a node sees
       that entry live and keeps it. An access taken after a sweep that
       removed an expired entry sees it free. An access never finds an entry
       that a sweep is about to remove in the same write, because both judge
       it at their own table time with the write ahead laid over.

Memories
========

Each bank way is one RAM of 256 entries of 498 bits behind
``tbr_ram_sp``, read in even cycles and written in odd ones. The wrapper
builds it from two 256 x 256 one-port SRAM macros (``fakeram7_256x256``,
14 bits unused), so the table takes 16 macros of one kind and no register
file. The stash (16 entries of 498 bits) is held in flops.

The unit meets the 1,739 ps core clock in synthesis alone
(``make synth-hsr_dd``) and within the node (``make synth-hsr``). Its slack,
cells and area are given in ``syn/summary.rst``.

Registers
=========

The registers of window 2 are listed below. Offsets are byte addresses from
0x0000 of the window. Any other offset is answered with ``err`` (read zero,
write ignored).

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x04
     - FORGET
     - RW
     - 400
     - [15:0] forget time in ms, 1 to 60,000; [31:16] read zero
   * - 0x08
     - STASH_USED
     - RO
     - 0
     - [4:0] number of valid stash entries
   * - 0x14
     - OUT_OF_WINDOW
     - RW
     - 0
     - frame-end decisions in rows C3 and C5
   * - 0x1C
     - TABLE_FULL
     - RW
     - 0
     - frame-end decisions in row N2
   * - 0x20
     - NODE_NEW
     - RW
     - 0
     - frame-end decisions in row N1
   * - 0x24
     - AGED_OUT
     - RW
     - 0
     - entries invalidated by the sweep

A write of FORGET whose 32-bit value lies outside 1 to 60,000 is answered
with ``err`` and changes nothing. A write to STASH_USED is answered with
``err``. The counters are 32
bits, saturate at 0xFFFFFFFF and are cleared by a write of any value; the
clear acts in the cycle of the acknowledge, and an event in that cycle is
counted after the clear. Every access is answered in the cycle after
``valid`` rises. A write of FORGET acts on accesses matched from the cycle
after the acknowledge. QUIET (100 ms) and TRIAL_LIFE (20 ms) are fixed, as in
``tbr_dd``. The forward and host duplicates are counted per port by
``tbr_hsr_regs`` from ``o_count``.

Reset
=====

A core reset clears the pipeline, the stash, the verdict registers, the
counters and FORGET, and sets the table time and the slot counter to 0. The
RAMs are then cleared by writing all 256 sets of every way in the first 256
cycles with ``i_rst_n`` high (cycles 0 to 255). A request made in those cycles
takes its slot and gets its verdict 20 cycles later, answered as in section 4
for the clear: a candidate is not marked, and a frame-end request is delivered
when ``good``, ``to_host`` and ``stored`` are set. The sweep starts after the
clear. A request made before a reset gets no verdict.

Verification
============

The unit testbench ``dv/units/hsr_dd`` drives both accesses of both ports
and checks every verdict, every count pulse and the counters against a
reference model written from this section. The model keeps each node in a
dictionary by MAC with its windows as shift registers, takes the accesses in
the order of the slot schedule at their own table time, and places new nodes
and runs the sweeps as stated above. The tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Scenario
   * - ``hsr_dd_first``
     - first copy forwarded and delivered; the partner copy a host duplicate;
       returning copies refused on each port; a refused admission leaves no
       mark; own unicast, other unicast, untagged, own and disabled-port
       frames; the edge of the window; behind the window, the first copy of
       each port forwarded and a copy seen on the same port in the trial
       marked
   * - ``hsr_dd_bad``
     - a bad frame whose sequence was moved ahead (also by bit 14) writes
       nothing, and the good frames after it are forwarded on both ports and
       delivered once; a bad frame of an unknown node enters no node
   * - ``hsr_dd_wrap``
     - 140 frames across the sequence wrap at skews of −3 to 3 cycles, and a
       late copy across the wrap
   * - ``hsr_dd_restart``
     - a node that restarts beyond the forget time, after being quiet within
       it (confirm, C2), and before being quiet (trial, C3, then C2)
   * - ``hsr_dd_aging``
     - nodes in the ways and the stash aging out; an expired entry not yet
       swept; AGED_OUT and STASH_USED after full sweep passes
   * - ``hsr_dd_collide``
     - five MACs in one set of bank 0 placed in bank 1; 24 MACs in the same
       set of both banks filling the ways and the stash, the 25th finding the
       table full; windows kept for all
   * - ``hsr_dd_skew``
     - frame ends of both ports at skews of −8 to 8 cycles and every slot
       phase, for known and new nodes and with one copy not stored; headers
       of one port around the frame end of the other, including the read
       bypass of an access four cycles ahead
   * - ``hsr_dd_sweep_meet``
     - an expired node re-entered by a frame-end access 2, 4, 12 or 14 cycles
       before the sweep of its set, and kept
   * - ``hsr_dd_stored``
     - a copy that the ring could not store, then the other port's copy
       delivered; neither stored, then a third copy delivered
   * - ``hsr_dd_stomp``
     - a stomped or not-forwarded frame and a frame ending before its verdict
       mark nothing, so the next copy is forwarded
   * - ``hsr_dd_random_1``, ``_2``
     - 1,024 nodes, 12,000 frames on both ports with random delays, losses,
       refusals, unstored, stomped, bad (some with a corrupted sequence),
       returning, untagged and unicast copies, and restarts; seeds 11 and 12
   * - ``hsr_dd_random_aging``
     - the same with a forget time of 3,000 ms and fast ticks, so nodes age
       out and restart after being quiet
   * - ``hsr_dd_reset``
     - reset in mid-traffic three times; requests right after the reset,
       during the clear and just after it; a header in the first cycle with
       the reset released
   * - ``hsr_dd_regs``
     - register reset values, FORGET range, ``err`` on every unmapped offset
       and on writes to STASH_USED, counters cleared by a write
   * - ``hsr_dd_model_m1``
     - a restarted node leaves the ring before the confirm; its copy
       forwarded from A comes back on A three times, each a forward and a
       host duplicate
   * - ``hsr_dd_model_m2``
     - a quiet node restarts, B's copy opens the trial and A's confirms it;
       the confirm delivers nothing new and B's copy coming back on B is a
       forward duplicate
   * - ``hsr_dd_model_m3``
     - the limit of the restart rules: B's copies 5 to 70 fall behind A's
       during the trial and are delivered a second time, forwarded once and
       counted out of window
   * - ``hsr_dd_model_m4``
     - bad frames of a known node carrying 1,003 and 1,003 with bit 14
       flipped, then good frames 1,001 to 1,003 forwarded on both ports and
       delivered once
   * - ``hsr_dd_model_m5``
     - an unstored copy and the other port's copy delivered; a refused copy
       and the next copy on the same port forwarded

The directed tests also check their own expectation on the model's verdicts,
so a rule that the model and the design share wrongly shows up there.
