==============================================================
HSR duplicate-discard models (``hsr_dd_msg``, ``hsr_dd_pipe``)
==============================================================

.. sectnum::

Two Murphi models in ``dv/murphi`` check the rules of ``tbr_hsr_dd``
(``doc/hsr/dd.rst``) at their smallest sizes. ``hsr_dd_msg`` follows the
frames of one source node to both ring ports of this node, with the header
access and the frame-end access of every copy. ``hsr_dd_pipe`` follows the
table pipeline cycle by cycle, with the slot schedule, the stages and the
bypasses of the specification. ``make model`` runs both after the models of
``tbr_dd`` through ``dv/murphi/run.sh``, which translates each model with
rumur and compiles the verifier with ``-O2 -mcx16``. A model passes when the
verifier reports no error. Every run also checks for deadlock (rumur's
stuttering check: a state whose every rule leaves it unchanged).

The message model found two cases in which a frame of a restarted source
left a port twice, which section 4 turns into two rules of the header access
and the confirm. The pipeline model found none. With these rules both models
pass. Section 5 lists the cases
for the tests.

Message model
=============

The model holds the messages below. The source numbers its frames modulo
32 and the windows hold 4 frames, so the sequence wraps within every run.
Sequence numbers are kept relative to the next one to send, so states that
differ only by a rotation of the number space are one state.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Held as
   * - Source
     - One node that sends each frame in both directions, one copy towards
       port A and one towards port B. It may restart once: after a long
       reboot the entry has expired, and after a short one the new stream
       starts 8 or 16 numbers behind base, or 1 or 15 ahead of it, before or
       after the node has been quiet.
   * - Ring
     - A FIFO of up to two copies towards each port, besides the frame a
       port is taking and a copy coming back. A copy falls at most four
       frames behind the newest one, and stays within its window while a new
       stream is not yet confirmed.
   * - Ports
     - Each port takes one frame at a time, header access first and
       frame-end access later, while the other port's accesses fall anywhere
       in between.
   * - Node entry
     - base, sent A, sent B and host windows, and the trial with tbase, seen
       A, seen B and host bits, decided by rows N1 and C1 to C5 with the bit
       positions of the RTL. Quiet and trial life are two flags that rules of
       their own set within the bounds of ``doc/interface/dd.rst``.
   * - Faults
     - One per run, any of: a copy lost, a bad frame whose header carries
       any sequence number, a copy not admitted to the forward buffer, a copy
       the host ring could not store, a forwarded copy that comes back on its
       own port later (its source has left the ring), or a frame of another
       address class (a candidate not for the host, or a frame to the node's
       own unicast MAC, which is no candidate).

The model checks the properties below with ghost flags per source epoch,
sequence number and port.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Error when
   * - Sent once
     - a frame among the last four sent leaves a port a second time
   * - Host once
     - a frame among the last four sent is delivered a second time
   * - First admitted copy
     - a good, admitted candidate whose frame has not yet left the other port
       is not forwarded
   * - First stored copy
     - a good copy that the ring kept for the host is not delivered while no
       copy of its frame was delivered
   * - Bad frame
     - the frame-end access of a bad frame, with the sequence number of its
       header, changes any field of the entry or delivers the frame
   * - Streams
     - the window moves to an older stream, a trial of an older stream is
       confirmed, or a copy comes from a stream not yet started
   * - Invariants
     - a live copy is half the number space or more behind the newest frame,
       or an open trial is not between a window and half the space behind
       base
   * - Deadlock
     - a state has no rule that leaves it

The model leaves out what is listed below.

* Two faults in one run. With two, the run passed 5,360,000 states in 554 s
  without an error and was stopped, and with one fault and a separate loss
  it passed 3,340,000 states in 504 s and was stopped. An unstored copy
  decided in row C1 before any copy of its frame was kept therefore is not
  reached, because the other port's copy must be lost or unstored as well.
* A second restart, a one-port outage with a backlog, copies that pass each
  other on one path, more than two copies in flight towards a port, and
  copies falling five or more frames behind. These were left out to keep the
  run under five minutes and were not run at this size. The ring forwards
  one direction in order, so copies pass each other only behind nodes that
  reorder.
* Other nodes, the table size (N2) and the sweep, untagged frames, frames of
  the node's own source and disabled ports (which make no access), and time
  beyond the two flags.

The run holds 624,064 states. It took 72 s alone and 43 s in ``make model``,
on eight threads of a shared machine with a load average of 20 to 35. The
times vary with that load by a factor of three or more. The whole of
``make model``, with the two models of ``tbr_dd`` (229 s) and the
translation and compilation of all four, took 5 min 42 s.

Pipeline model
==============

One rule is one clock cycle. The model holds the slot counter from 0 to 9,
the RAMs read in even cycles and written in odd ones, and the stages of an
access taken in cycle A: read (A), read bypass with the write of the access
taken in A − 4 (A + 1), match with the stash read after that write (A + 2),
decide with the write of the access taken in A − 2 and the row register that
access formed in its update stage (A + 3), update from registers only
(A + 4) and write (A + 5). Header accesses read only, and a request that
needs no table decision is an empty slot. The table is one set
of one way in each bank and one stash entry for four source MACs, so every
request collides and the table can be full. A node entry holds a counter
instead of its windows, so a lost or doubled update shows in the next
verdict, and its window row is a function of the counter and of a bit of the
access, so a row taken from the wrong entry shows too. A hit of a frame-end
access refreshes last-seen or not as the row gives.

A request waits from R + 2 for the slot of its source, which no other source
takes, and the table sees nothing of it before that slot, so the model makes
each access in its own slot. Each port has one access in flight at a time,
since a port's header and frame end are at least about 170 cycles apart, and
a sweep may be due in any sweep slot. The table time takes up to two ticks
in a run, with stamps modulo 4 and an entry live while its age is at most 1.

The model checks the properties below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Error when
   * - Data
     - the verdict, the record or the row of an access differs from that of
       a golden table that takes every access in slot order at its own table
       time
   * - Idle table
     - with no access in flight, the live entries differ from the golden
       table
   * - Ownership
     - two valid entries hold one node, or two live entries of one node meet
       in an update
   * - Order
     - an access is taken outside the slot of its source, the RAMs are read
       in an odd cycle or written in an even one, or two accesses are in
       neighbouring stages
   * - Deadlock
     - a state has no rule that leaves it

The model leaves out the window rules themselves (the message model holds
them), the placement between banks of more than one way, the clear after a
reset, the counters and the registers. Because each access is made in its
own slot, the wait from R + 2 to the slot and the verdict registers up to
R + 20 are not modelled, and the fixed latency is left to the unit's
assertions and tests.

The run holds 336,518 states and took 18 s alone and 19 s in ``make model``
on the same machine.

Findings
========

The message model was first run on the rules of ``doc/hsr/dd.rst`` in which
the header access reads the main window only and the confirm (row C2) clears
both sent windows. Both rules let a recent frame of a restarted source leave
a port twice.

* After a restart, a copy forwarded from port A opens the trial (C5). When
  the source leaves the ring again, the copy comes back on port A behind the
  main window, is not marked and is forwarded to port B again. Every node of
  the ring does the same, so the frame circulates until the entry expires.
* After a restart of a quiet source, the copy from port B opens the trial and
  the copy from port A confirms it. The confirm clears the sent windows, so
  port B's copy, when it comes back, is forwarded to port A again. This case
  remains with rule 1 of section 4 in place.

Each run stopped on its error within ten seconds, after 20,000 to 90,000
states (the count varies with the threads' order).

While the bounds of the ring were being set, the model also found the limit
of ``tbr_dd`` for a new stream. A copy of an unconfirmed stream that arrives
a window or more behind the newest trial frame, here a copy that came back
late while the other port ran ahead, falls behind the trial, opens it again
and clears its bits, so a recent frame is delivered a second time. The model
keeps the copies of an unconfirmed stream within a window of each other, as
the message model of ``tbr_dd`` does.

The pipeline model found no case against the slot schedule, the stages and
the bypasses of ``doc/hsr/dd.rst``.

Rules
=====

The rules below were decided or confirmed with the models, and the RTL must
follow them. Rules 1 and 2 replace the first statements of
``doc/hsr/dd.rst``, in which the header access used the main window only and
the confirm cleared both sent windows. ``doc/hsr/dd.rst`` now states all five.
With them the message model passes.

.. list-table::
   :header-rows: 1
   :widths: 6 54 40

   * - No.
     - Rule
     - Reason
   * - 1
     - The header access of port p marks s when s is in the main window and
       sent of q is set at s, or when s is behind the main window, the trial
       is open, td ≤ 63 and tseen of p is set at s. The trial is judged open
       at the table time of the header access, as for a frame-end access.
     - Only a copy that was sent on q can come back on p, so a good copy
       seen on p in the trial counts as sent on q. A returning copy of a
       restarted source is then a forward duplicate.
   * - 2
     - The confirm (C2) sets sent_b to tseen_a and sent_a to tseen_b over the
       trial range, host to thost, and then marks and delivers as C1.
     - The frames of the trial that were sent stay marked after the confirm,
       so their returning copies are not forwarded again.
   * - 3
     - tseen of p is set by every good frame-end access of p decided in C3
       or C5, forwarded or not.
     - A copy that was refused or not forwarded cannot come back on p, so
       its bit marks nothing that can arrive, and the confirm keeps needing
       only a good copy of the other port.
   * - 4
     - The header access writes nothing, and a frame-end access without
       ``good`` writes nothing whatever sequence number it carries.
     - A bad frame with a corrupted sequence number must not move base or
       mark a window (finding H1).
   * - 5
     - The row register that the update stage forms for the access in the
       match stage is formed from the entry as written, after the update.
     - A row formed from the entry before the update is one frame late, and
       the next access of the same node is decided on it.

Rules 1 to 3 add no bits to the entry. The header access needs the trial
distances that the frame-end access already forms. The access two slots
ahead of a header access is a sweep or the other port's header, neither of
which fills an entry, so a header access never takes its row from the row
register.

The rules rely on the bounds of ``tbr_dd``, with these two added by the
ring. A copy that comes back does so within QUIET − TRIAL_LIFE of the
source's newest frame, which holds because a lap of the ring takes
microseconds. The copies of a new stream stay within a window of each other
until it is confirmed, a copy that comes back included.

Cases for the tests
===================

Each case below is a scenario for the unit testbench (``dv/units/hsr_dd``)
and, through the ring model, for the node's tests. Sequence numbers are those
of a full-size node with a 64-frame window.

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - Case
     - Stimulus
     - Expected
   * - M1
     - Source at base 5,000. It restarts at 0 within 100 ms of its last
       frame. Frame 0 ends good on port A, admitted and forwarded, and
       opens the trial. The same frame 0 then comes back on port A.
     - The returning copy gets ``dup`` on its header verdict, is not
       forwarded, and is not delivered (host duplicate).
   * - M2
     - Source at base 5,000, silent for 150 ms, restarts at 0. Frame 0 ends
       good on port B (forwarded, trial opened), then on port A (forwarded,
       confirm). The copy of port B then comes back on port B.
     - The confirm delivers nothing new. The returning copy gets ``dup``,
       is not forwarded to port A and is not delivered.
   * - M3
     - Source at base 5,000 restarts at 0 within 100 ms of its last frame.
       Port A ends frames 0 to 70 while port B's copies from frame 5 on are
       held, then port B ends frames 5 to 70.
     - The limit of ``tbr_dd``. Port B's frame 5 is more than a window
       behind the trial and opens it again, so port B's frames 5 to 70 are
       delivered a second time and counted out of window. Each is forwarded
       to port A once.
   * - M4
     - Base 1,000. A frame of port A with a bad CRC whose header carries
       1,003 (and one with bit 14 flipped) is followed by the good frames
       1,001 to 1,003 on both ports.
     - The bad frame writes nothing. Every good frame is forwarded once on
       each port and delivered once.
   * - M5
     - Base 9. Frame 10 ends good on port A but not stored by the host ring,
       then on port B stored. Then frame 11 of port A is refused by the
       forward buffer and another copy of frame 11 arrives on port A.
     - Port B's copy of frame 10 is delivered. The refused frame 11 leaves
       no mark in sent B, so the second copy on port A is forwarded to port
       B.
