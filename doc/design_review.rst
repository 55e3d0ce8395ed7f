=====================
Design review record
=====================

.. sectnum::

The architecture was reviewed before design work by reviewers who had no part
in it. They worked concrete cases through the plan and reported the faults
they could show. A second reading of the plan against the requirements added
cases S1 to S5. This record keeps each failing case, its severity, the fix and
the test or run that covers it.

Findings of the first review
============================

The table lists the findings and where each is covered.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - 1,024 random MACs in 256 four-way sets leave about 200 nodes without a
       way, and five MACs hashing to one set break the table at any load.
     - high
     - Two banks of 256 x 4 ways with independent hashes read in one access,
       placement in the emptier set, and a 16-entry stash.
     - ``dd_collide``, ``dd_population``, ``dd_overflow_mc``; top level ``rx_dd_collide``, ``rx_dd_population``
   * - R2
     - Copy 0 was due at the event time and reached the tree root late, so
       copies 1 to 20 left 13 to 31 ns early against copy 0's SFD.
     - high
     - Every copy is due at E + Λ + t_min·(2^k − 1) and takes the same path.
     - ``tx_copy_timing`` (top level, ±100 ppm and random phase)
   * - R3
     - With one-port LAN buffers, a second maximum build held the express
       buffer while the first frame was sent, and the transmit FIFO ran dry.
     - high
     - 64-bit buffers with fixed slots, writes on even cycles and reads on odd
       cycles.
     - ``tx_unit_maxtpl`` with the assertion that the transmit FIFO never runs dry
   * - R4
     - Choosing the next frame at gap start committed it 96 ns before the wire,
       so a copy due in the gap waited a whole host frame.
     - high
     - The choice is made at preamble start from a frame-queued level; a burst
       whose frames all went stale ends as a counted fragment.
     - ``tx_unit_gap``, ``tx_unit_cancel``
   * - R5
     - A cancel waited behind the dispatch it should stop, so an old-state copy
       left after the event.
     - high
     - Cancels bypass the dispatch handshake, stop an unstarted build, mark
       queued descriptors stale and withdraw an unaccepted dispatch.
     - ``tx_unit_cancel`` (an event at every cycle offset across a build), ``gpub_event_offsets``
   * - R6
     - A copy accepted on LAN A but dropped by a ring above headroom was still
       recorded, so LAN B's copy was discarded and the frame lost.
     - high
     - A stored flag travels with each frame end; an unstored copy is not
       recorded as stored.
     - ``regs_rx_headroom``, ``dd_directed``; top level ``rx_headroom``
   * - R7
     - A one-domain reset moved a Gray pointer and the reset state through
       separate synchronizers, so stale words were popped; a short core reset
       was missed.
     - high
     - A flush request held until acknowledged; pointers cleared only under the
       handshake.
     - ``gmii_rx_resets``, ``tx_unit_txreset``, ``regs_rx_reset``; top level ``rx_resets`` (each domain alone, short resets, first-cycle access)
   * - R8
     - The same PRP frame ending on both ports in one cycle: port B read the set
       before port A wrote it, so both copies were accepted.
     - high
     - Bypass from every access between read and write, including the one a
       cycle ahead.
     - ``dd_skew`` (skews 0 to 8 cycles); top level ``rx_prp_skew``
   * - R9
     - A node restarting its sequence within the forget time was delivered
       twice until the entry expired.
     - medium
     - A restart window confirmed by the other LAN moves the main window.
     - ``dd_reboot``; top level ``rx_reboot``
   * - R10
     - BER lengths of three or four octets were rejected.
     - medium
     - Long-form lengths of one to four octets are accepted.
     - ``gsub_walker``, ``gsub_walk`` (one- to four-octet long forms)
   * - R11
     - Four-byte counter fields encode 2^31 and above as negative INTEGERs.
     - medium
     - The template reserves a leading zero byte before each counter and TAL
       field.
     - ``gpub_wrap``; top level ``tx_wrap``, decoded by tshark

Cases of the second reading
===========================

The table lists the cases that held for the plan and what was done.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - The 64 classification entries each return one subscription, so at most
       64 of the 128 subscriptions can ever be selected.
     - high
     - A 128-entry masked match on the same header, one key and mask per
       subscription, returns the subscription index.
     - ``classify_directed`` (all 128 subscriptions selected by distinct APPIDs)
   * - S2
     - With the host ring full, unstored LAN A copies left the window unmarked,
       so the late LAN B copy of an older state reached supervision after a
       newer state.
     - high
     - Seen and stored are kept apart for each sequence in the window.
       Supervision gets the first seen copy, the host the first stored one.
     - ``dd_directed`` (the states 8 and 9 case with LAN B behind and ring A full)
   * - S3
     - A stopped transmit clock on one LAN filled its buffers and blocked every
       publication and host frame on the other LAN.
     - high
     - The core watches a toggle from each transmit clock; a LAN whose clock
       stops for about 1 µs is down and its core-side queues are flushed.
     - ``tx_unit_clkstop`` (LAN A clock stopped, LAN B keeps sending)
   * - S4
     - A trip during a template rewrite either sent a frame of old and new bytes
       or waited for firmware.
     - high
     - Templates are written into a staging buffer and copied into place
       between builds, so the old template stays live.
     - ``tx_unit_commit`` (template commit during builds)
   * - S5
     - After a restart with LAN skew above one frame, the single restart
       candidate never matched and every frame was delivered twice.
     - high
     - A trial window for the out-of-window stream, confirmed by the other
       LAN, replaces the single candidate.
     - ``dd_reboot``, ``dd_directed`` (restart with LAN B several frames behind)

Findings of a read of the landed design
=======================================

A read of the RTL, the testbench, the synthesis summary and the README, once
all eight units ran at the top level, found the faults below. Each was fixed
at its cause.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - No VLAN flag reached duplicate discard, so a frame was taken as PRP
       when its LSDUsize fitted either the untagged or the tagged rule.
     - medium
     - The request carries the tag flag of the header extract
       (``tbr_dd_tag``) and only the rule that fits is applied.
     - ``dd_vlan``; top level ``rx_vlan_rule``
   * - D2
     - A restart was followed only while the LAN skew was under 16 of the
       node's frames. Past that, every frame of the node reached the host and
       supervision twice until its entry aged out.
     - high
     - The trial window is as wide as the main window and a confirm copies it
       whole. The message model checks restarts at any skew up to the window.
     - ``dd_restart_skew``; top level ``rx_reboot_skew`` (skews 15, 16, 40
       and 63, both LAN orders); ``make model``
   * - D3
     - Synthesis counted a run as passing on its layout estimate while 263
       endpoints were negative at ideal clocks, worst −248.8 ps in a
       one-cycle loop of the duplicate-discard decision.
     - high
     - A run passes only with no negative endpoint. The decision takes one
       table access every second cycle in two registered stages, verdict at
       R + 9. The transmit, scheduler, register and supervision paths were
       cut by precomputation and registered selects.
     - ``make synth``, ``make synth-<unit>``; ``make model`` (pipeline model)
   * - D4
     - The general scoreboard accepted ingress stamps within ±10 ns and did
       not compare the stamps of expiry and configuration events.
     - medium
     - Every top-level test holds ingress stamps to ±4 ns, with the model
       following steps and rate changes. Event-queue stamps are compared.
     - every top-level receive test; ``rx_time_steps``
   * - D5
     - The express target under normal traffic was measured only in the
       transmit unit's testbench.
     - medium
     - A top-level test saturates both LANs with host frames and measures
       each copy's added delay.
     - ``tx_express_load``
   * - D6
     - A stopped transmit clock, a trip during a template rewrite and a LAN
       disabled with copies queued were tested only in the unit testbench.
     - medium
     - Top-level tests of each.
     - ``tx_outage``, ``tx_tpl_rewrite``, ``tx_lan_disable``
   * - D7
     - No top-level test ran all 64 publications, all 128 subscriptions or
       1,024 nodes at once.
     - medium
     - Full-size top-level tests.
     - ``tx_full_size``, ``sub_full``, ``rx_dd_population``
   * - D8
     - Change-event queue overflow, reconfiguration under traffic and a core
       reset in a subscribed frame were not tested at the top level. A frame
       whose start found the walker's input buffer full was not counted.
     - medium
     - Top-level tests, and the CNT_START_LOST counter.
     - ``sub_evq_overflow``, ``sub_reconfig``, ``sub_core_reset``,
       ``gsub_burst``, ``sub_start_lost``
   * - D9
     - No random test ran every path at once.
     - medium
     - A random top-level test on three seeds from random initial state.
     - ``rx_mix_s1`` to ``rx_mix_s3``
   * - D10
     - ``tbr_prp`` had no assertions of its own.
     - low
     - Assertions on the configuration bus, dispatch and cancel, and the
       duplicate-discard request and verdict pairing.
     - every top-level test

Review of the duplicate-discard change
======================================

The changes of D1 to D3 alter the duplicate-discard architecture, so they were
reviewed by a reviewer who had no part in them and read only the requirements
and the duplicate-discard specification. The table keeps the findings.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - V1
     - A one-LAN backlog tail leaves a trial open. A reboot within the forget
       time restarts at a number inside that stale trial, so rule C2 confirms
       it from the stale bits and the first copies of up to a trial of new
       frames reach neither host nor supervision.
     - medium
     - Each entry stamps its trial with the table time of every trial
       decision, and a trial without a decision for more than 20 ms
       (TRIAL_LIFE) counts as closed, so the restart opens a new trial. A
       backlog that returns later than QUIET − TRIAL_LIFE after the node
       stopped is outside the rules and stays a limit.
     - ``dd_stale_trial``; ``make model`` (``dd_msg``, a one-LAN outage with a
       backlog, then a restart)
   * - V2
     - A pair of copies older than the window, late on both LANs, confirms a
       trial and moves the window base backwards, so newer frames already
       delivered are delivered again.
     - medium
     - A trial confirms only once the main window has had no refresh for
       100 ms (QUIET); before that the other LAN's copies in the trial are
       duplicates, so a late pair never moves base. A pair delayed on both
       LANs by more than QUIET is taken for a restart and delivered again.
     - ``dd_late_pair``, ``dd_quick_restart``, ``dd_restart_skew`` (quiet and
       not quiet); top level ``rx_dd_late_pair``; ``make model`` (``dd_msg``,
       a pair held back on both LANs)
   * - V3
     - The duplicate-discard proofs bounded at 20 cycles reach no second
       decision on a port and never the confirm rule.
     - medium
     - The window and restart rules, confirm included, are proved without
       bound on the decision stages (``dd_window``, ``dd_restart``), and the
       table view of every decision on the whole unit (``dd_table``).
       First-copy and at-most-once delivery on the whole unit start from any
       table state that holds the invariants and reach one request per port
       (depth 10); a second request per port did not finish in time.
     - ``make formal`` (``dv/formal/dd``)
   * - V4
     - The aging section let a sweep take a slot while a request was
       registered, which would delay a verdict past R + 9.
     - low
     - The specification now states the pipeline's rule (no request waiting
       or registered), which the RTL and the pipeline model already follow.
     - pipeline model, ``dd_skew``
   * - V5
     - A LAN returning with a backlog during a restart reopens the trial and
       the whole backlog is delivered again, where normal operation delivers
       only the part behind the window.
     - low
     - Open. The message model still starts no outage during a restart, and
       the trial life does not tell a backlog from a new stream.
     - none yet
   * - V6
     - The phase of the first sweep after reset is not stated, so AGED_OUT
       and STASH_USED cannot be predicted exactly.
     - low
     - Open. The tests compare these counters only where no sweep can act.
     - none
   * - V7
     - Which forget time an access in flight uses in each stage is not stated.
     - low
     - Open. The specification allows either value for an access in flight.
     - none
   * - V8
     - The ``vlan`` field had no producer in the common interface section.
     - low
     - The interface and host-buffer sections now state it.
     - documentation
   * - V9
     - The supervision latency statement counted from the end word, not from
       the last CRC byte on the wire.
     - low
     - Open. The top-level measure ``sub_supervision`` counts from the last
       CRC byte and reports 49.0 ns against 150 ns.
     - ``sub_supervision``
   * - V10
     - The placement bypass with several free ways per set is exercised by
       neither the pipeline model nor the proofs, which have one way per set.
     - low
     - Open. No directed test aims at this case yet.
     - none

Review of the HSR node
======================

The architecture of the HSR node (``tbr_hsr``) was reviewed before design work
by a reviewer who had no part in it and read the requirements, the node's plan
and the parts of the PRP plan that it reuses. The plan that the node was built
from carries every fix below.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - Base 1000 at node R. Copy 1001 arrives with a bit error that makes its
       sequence read 1003 and its CRC bad. A header access that wrote the
       table moved base to 1003 and marked 1003 as sent, so the good 1003 was
       never forwarded; a flip of bit 14 moved base 16,384 ahead.
     - high
     - The header access only reads. The frame-end access writes, and only
       for a good frame; a stomped frame does not count as sent.
     - ``hsr_dd_bad`` (unit, both ports, bit-14 flip); top level
       ``hsr_bad_seq``
   * - H2
     - Port A alternates forwarded and local frames at line rate, port B is
       idle, and the host stores 150 short frames: A's copies fall 64 or more
       sequence numbers behind B's, and a receiver delivers them again.
     - high
     - The host stream is held off while 32 or more stored frames have not
       left on every up port (see N1 for the rule as built).
     - ``hsr_host_tx_holdoff`` (unit); top level ``hsr_host_burst``, checked
       at a receiving node model
   * - H3
     - 1,600 bytes free pass the admission, and a 2,000-byte frame overwrote
       the oldest queued frame.
     - high
     - The writer stops at 1,536 bytes and ends the frame as oversize,
       stomped if started and dropped otherwise.
     - ``hsr_fwd_oversize_1``, ``hsr_fwd_oversize_2`` (unit); top level
       ``hsr_oversize_full``
   * - H4
     - Strict priority for local express frames let a host that always keeps
       an express frame queued stop forwarding.
     - medium
     - At most one express frame goes ahead of a waiting forwarded frame;
       forwarded and normal frames then alternate.
     - ``hsr_tx_order`` (unit); top level ``hsr_express_burst``
   * - H5
     - With the ingress 100 ppm fast and the egress 100 ppm slow, 64-byte
       frames at the minimum gap fill the 8 KiB buffer after about 520,000
       frames.
     - medium
     - The budget is stated for bursts of up to 500,000 frames, and the
       specification gives the loss rate of a longer burst.
     - top level ``hsr_line_rate`` (3,000 frames each way with the clocks
       200 ppm apart; the 500,000-frame figure is not simulated)

Findings of the node's verification
-----------------------------------

The top-level tests, written from the specification, found the cases below
in the plan itself.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - N1
     - Port A forwards ring frames while the host sends 4 normal and then
       100 express frames. The express frames leave both ports and are freed,
       so fewer than 32 frames are ever unsent, but the normal frames wait on
       A behind them and leave over 200 sequence numbers after their B
       copies, so a receiver delivers them twice.
     - high
     - The host stream is held off while the sequence distance from the
       oldest frame not yet sent on every up port to the next sequence number
       is 32 or more, which also bounds the count of unsent frames.
     - ``hsr_host_tx_express`` (unit); top level ``hsr_host_burst_express``
   * - N2
     - A frame whose source MAC is no node of the ring arrives with a bad CRC
       (a bit error in the source address). Every node starts it by
       cut-through and stomps it again, no node takes it as its own, and a
       bad frame marks no window, so it goes round without end.
     - high
     - Open. Marking a bad frame at its end would bring back H1; a fix needs
       a rule that recognizes a stomped frame on its next pass.
     - top level ``hsr_ring3_stomp_alien`` (a listed known issue)

Faults found at the top level of the landed design
==================================================

Top-level runs of the landed design of both blocks showed the faults below.
Each was mended at its cause, and the top-level tests were written from the
specification before the mend.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - Port A of the node releases a backlog of one-byte frames followed by a
       tagged frame. Start words leave the receive port 8 cycles apart, so
       two header requests of one port reach duplicate discard within its
       20-cycle spacing, a verdict is never given, and the forward path pairs
       every later verdict with the wrong frame until a reset.
     - high
     - The start-word spacing of the receive port is a parameter, and the
       node's ports keep header records 20 cycles apart (``HSR_SOF_SPACING``).
       The end records, the parse pairing, the owed verdicts and the host
       verdict were checked against that spacing.
     - ``gmii_rx_hsr_rounds`` (unit); top level ``hsr_rx_backlog_a``,
       ``hsr_rx_backlog_b`` and ``hsr_rx_backlog_short_*``
   * - F2
     - A transmit reset of 1 to 3 cycles while a host frame with ``ts_req``
       is on the wire. The MAC returns its SFD and underrun flags to zero, the
       change reaches the lane while it is still up, and TX_FRAMES, UNDERRUNS
       and the stamp FIFO each take one entry that belongs to no SFD.
     - medium
     - The transmit reset takes the LAN down through one synchronizer stage
       more than the flags, in ``tbr_tx_port_state``, which the PRP lanes and
       the node's transmit ports now share.
     - ``tx_unit_reset_events`` (unit); top level ``tx_reset_sfd``
   * - F3
     - A receive clock that has not ticked since power-up, with its reset
       held low, and a write-side acknowledge flop that powered up at 1. The
       core side ends its flush on that level and pops up to 15 unwritten
       words into classification, the host rings, duplicate discard and the
       walker.
     - high
     - A side's flush ends only on a far acknowledge seen high after one seen
       low since its reset, a far request counts only once it is asked, and
       nothing is learned from a far side that is seen in reset. The
       power-up order of the resets is no longer needed.
     - ``async_fifo_*`` (unit, every power-up state of the stopped side); top
       level ``rx_clock_late_*`` and ``hsr_powerup_rx_*``; ``make gate-xreset``
       with ``+free_order``
   * - F4
     - allData element 0 is ``A2 01 83``, a one-byte structure holding only a
       tag. The walker reads the length octet beyond its parent before it
       marks the element malformed, and ``a_inside_parent`` fires. A tag as
       the last byte of the PDU, with the length read from the FCS, was
       counted cut off.
     - medium
     - The length states stop at the parent's end before they read an octet,
       and the element is malformed (inside). The late cut-off outcome is
       gone from the outcome table.
     - ``gsub_header`` (unit); top level ``sub_nested_header``
   * - F5
     - A PRP pair of sequence s, then s + 64 on LAN A and s on LAN B ending in
       the same cycle. The outputs follow rows C4 and C5, but the at-most-once
       watcher of LAN B is disarmed only at the next edge and fires.
     - low
     - Port A's far frame of the same cycle disarms port B's check, and a far
       frame in the cycle that picks the watched pair disarms its check.
     - ``dd_far_same_cycle`` (unit); top level ``rx_dd_same_cycle``
