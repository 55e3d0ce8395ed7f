=================================
Proofs of the HSR node's buffers
=================================

.. sectnum::

Three units of the HSR node are proved with SymbiYosys at reduced sizes: the
forward buffer ``tbr_hsr_fwd``, the host transmit buffers
``tbr_hsr_host_tx`` and the frame choice of ``tbr_hsr_tx``. The proofs and
their harnesses are in ``dv/formal/hsr``. Each harness chooses one frame
freely and follows it by the rules of the unit's specification, so a proof
about the chosen frame holds for every frame. ``make formal`` runs them with
the other proofs of ``dv/formal/proofs.tsv``.

Proof set
=========

The table lists the proofs. An unbounded proof holds from reset for any
number of cycles. A reachability run shows, within its depth, that the
harness reaches the cases named in its file. The times are process times
measured on the project machine. Under a heavy load of other jobs the host
transmit proof took up to 279 s.

.. list-table::
   :header-rows: 1
   :widths: 22 48 16 14

   * - Proof
     - Property
     - Depth
     - Time
   * - ``hsr_fwd_order``
     - the forward buffer offers only released frames and loses,
       duplicates, reorders and cuts none; a stomped eof only ends a bad or
       cut frame
     - unbounded, k-induction at 2
     - 14 s
   * - ``hsr_fwd_reach``
     - reachability of cut, stomped, dropped, flushed and whole frames
     - 20 cycles
     - 16 s
   * - ``hsr_host_tx_once``
     - every stored host frame is offered once on each port that needs it,
       with its own sequence number; fewer than ``UNSENT_MAX`` later frames
       are stored while it waits
     - unbounded, k-induction at 1
     - 161 s
   * - ``hsr_host_tx_reach``
     - reachability of a frame sent on both ports, the distance limit, a
       dropped frame and a port going down
     - 24 cycles
     - 32 s
   * - ``hsr_tx_choice``
     - at most one express and one normal frame go ahead of a waiting
       forwarded frame; forwarded and normal frames take turns
     - unbounded, k-induction at 2
     - below 1 s
   * - ``hsr_tx_choice_reach``
     - reachability of the forwarded frame chosen third and of each turn
     - 16 cycles
     - 1 s

Forward buffer
==============

``tbr_hsr_fwd`` runs with ``DEPTH`` = 8 and ``FRAME_BYTES`` = 12, so a frame
of four words or more is cut. The receive stream, the frame-end status, every
field of the verdicts, the enable, the egress up level and ``i_ready`` are
free within the input rules that the unit's assertions check: a sof word only
between frames, ``nbytes`` 4 on every word before the eof word and 0 only with
an abort status, verdicts only while owed and at most two owed. Frames have
any length.

Bits [31:30] of every word mark the frames before the chosen one, the chosen
one and the frames after it. Two further data bits are free and the rest are
zero. The harness takes the chosen frame's admission from ``o_admitted`` and
decides its release, end, cut, drop and flush by the rules of the
specification. It then checks that:

* a word of the chosen frame is offered only while the frame is released and
  held;
* from its sof word to its eof word, port Q is offered its words in order as
  received, with ``sof`` and ``eof`` in place, ``stomp`` only on the eof word
  of a bad or cut frame, and the closing word after the last whole word of a
  cut frame;
* no word of an earlier frame follows its sof word, no word of a later frame
  is offered while it is held, and none of its words follows its eof word;
* ``o_queued`` is high while it is held, and ``o_end_forwarded`` agrees with
  the specification at its end.

The invariants that close the induction tie the pointers, the writer state,
the entries from head to write and the output register to the harness.

Host transmit buffers
=====================

``tbr_hsr_host_tx`` runs with buffers of 8 words, host frames of 2 to 8 bytes
and ``UNSENT_MAX`` = 4, through the parameters ``EXP_WORDS``, ``NRM_WORDS``,
``BYTES_MIN``, ``BYTES_MAX``, ``UNSENT_MAX`` and ``MACRO_WORDS``. Their
defaults are the node's sizes. The host stream keeps the AXI4-Stream hold
rule and is otherwise free, as are both up levels and all four ready inputs.

The harness counts the frames that the size rules keep and checks the store
and drop events and every stored sequence number against that count. The
chosen frame is taken when it is stored and is known on the egress streams by
the sequence number of the descriptor offered with it. For each port that was
up when it was stored and has stayed up, the harness checks that the frame is
offered on its own buffer's stream with its descriptor and the words its
length gives, that no later frame of that buffer comes before its eof word
and no earlier one after its sof word, and that the queued level is high
while it waits. While the frame waits for a port, fewer than ``UNSENT_MAX``
later frames are stored, so the two copies of a frame leave within
``UNSENT_MAX`` frames of each other.

Transmit choice
===============

``tbr_hsr_tx`` runs as in the node with its shaper, transmit FIFO,
transmitter and stamp unit replaced by free outputs
(``hsr_tx_stubs.sv``). Choices therefore fall in any cycle, and frames wait
in any pattern. The proof covers the rule of section Choice rule of
``tx.rst``: at most one express frame and one normal frame are chosen while a
forwarded frame waits, so it is chosen at the third choice at the latest;
forwarded and normal frames alternate while both wait and no express frame
does; a waiting express frame lets at most one forwarded frame go first. The
bounds in time then follow from the frame lengths stated there.

Assertions in simulation
========================

Every proved property is also a concurrent assertion in the RTL, at full
size, for every frame. The table lists them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Assertions
   * - ``tbr_hsr_fwd``
     - ``a_spec_offered``, ``a_spec_queued``, ``a_spec_end_forwarded``, with
       ``a_sof_between_frames`` and ``a_word_inside_frame``
   * - ``tbr_hsr_host_tx``
     - ``a_spec_store``, ``a_spec_stream``, ``a_spec_queued``,
       ``a_spec_distance``
   * - ``tbr_hsr_tx``
     - ``a_fwd_wait_express``, ``a_fwd_wait_normal``, ``a_fwd_wait_chosen``,
       ``a_turn_forward``, ``a_turn_normal``, ``a_exp_wait``

Limits
======

The proofs hold at the reduced sizes above. The forward proof checks two data
bits of each word, and the host transmit proof checks the descriptors and the
word flags but no payload bytes. The forward proof takes admission as given
by ``o_admitted``. The choice proof observes the choice inside
``tbr_hsr_tx`` and does not cover the shaper or the transmitter.
