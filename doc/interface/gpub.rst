Publication scheduler (tbr_gpub)
--------------------------------

``tbr_gpub`` schedules the copies of 64 GOOSE publications and hands each copy
to ``tbr_tx`` as one dispatch. A new state of a publication (an event) is
started by a rising edge on a trip input bound to it or by firmware. Each
event increments stNum, restarts sqNum and the copy index k at zero, captures
the event time E from monotonic time and the T field from PTP time, and
schedules copy 0. Later copies follow at doubling intervals from t_min up to
t_max. All due times are exact integers in nanoseconds of monotonic time.

Configuration and state of each publication sit in RAM. The due time and a
valid bit of each publication sit in flops and feed a pipelined tournament
tree, which finds the earliest due time with ties to the lower index. One
state pipeline serves events, dispatches and register operations at one
operation per cycle. The time-allowed-to-live (TAL) of the next copy is
computed when a copy is scheduled, so a dispatch only reads its fields.

Ports
~~~~~

The table lists the ports. All ports are in the core domain but ``i_trip``.

.. list-table::
   :header-rows: 1
   :widths: 22 6 16 56

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - core clock and reset
   * - ``i_cfg``, ``o_cfg``
     - in, out
     - ``cfg_req_t``, ``cfg_rsp_t``
     - configuration bus, window 5 (0x50000)
   * - ``i_trip``
     - in
     - 8
     - trip inputs, asynchronous; a rising edge starts an event
   * - ``i_ptp_time``
     - in
     - ``ptp_time_t``
     - PTP time, for the T field
   * - ``i_mono_time``
     - in
     - ``mono_time_t``
     - monotonic time, for every due time
   * - ``o_dispatch_valid``, ``i_dispatch_ready``, ``o_dispatch``
     - out, in, out
     - 1, 1, ``dispatch_t``
     - one copy to send, valid/ready
   * - ``o_cancel``
     - out
     - ``cancel_t``
     - one-cycle cancel of the state of a publication

Schedule of a state
~~~~~~~~~~~~~~~~~~~

Copy j of a state (j = 0, 1, 2 and so on) is due at D(j), in nanoseconds of
monotonic time modulo 2^48:

* D(0) = E + Λ, with E the monotonic time of the event and Λ = 58 ns;
* D(j+1) = D(j) + I(j), with the interval I(j) = min(t_min·2^j, t_max).

While t_min·2^(j−1) < t_max this gives D(j) = E + Λ + t_min·(2^j − 1)
exactly, and from then on every interval is t_max. No step is rounded, so no
error accumulates. The interval is formed by shifting t_min by k = min(j, 36)
and comparing with t_max. Since t_min is at least 1 and t_max below 2^36, the
interval is t_max from j = 36 on, so k saturates there, and a shift that would
pass 37 bits counts as capped, so no sum overflows for any configuration.
t_min and t_max are 36 bits wide, up to 68.7 s. I(j) is computed when copy
j−1 is dispatched, or at the event for j = 0, with the configuration in force
at that time.

The lead Λ is at least the time from an event to the output of the tree at
the fastest monotonic rate, so copy 0 is ready before it is due and leaves by
the same path as every later copy. Every copy, copy 0 included, is therefore
offered the same number of cycles after its due time when nothing else
competes.

The state of a publication keeps the values for the next copy not yet
dispatched, listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Value
     - Meaning
   * - stNum
     - state number of the current state
   * - sqNum
     - sqNum of the next copy
   * - k, cap
     - k = min(j, 36), with j the index of the next copy, and cap set when
       t_min·2^j ≥ t_max, so that the step is t_max
   * - due
     - D(j) of the next copy
   * - step
     - I(j), the interval from the next copy to the copy after it
   * - TAL
     - TAL of the next copy
   * - E
     - monotonic time of the event, or of the last resume
   * - T
     - T field of the state

The copy dispatched as copy j carries the TAL value
ceil(tal_mult·I(j) / 10^6), the interval to the following copy in
milliseconds, rounded up. It is formed by a reciprocal multiply with no
divider. With x = tal_mult·I(j) < 2^44 and n = x + 999999, the unit forms
n' = floor(n / 64) < 2^38 and TAL = floor(n'·M / 2^49) with
M = 0x8637BD05B = ceil(2^49 / 15625). Since M·15625 − 2^49 = e = 563 and
n'·e < 2^49 for every n' < 2^38, the error term stays below 1/15625 and the
result equals ceil(x / 10^6) over the full range of t_max and tal_mult.

The T field is the 8-byte UtcTime of IEC 61850-8-1. ``t_field`` [63:32] holds
UTC seconds, [31:8] the fraction of the second and [7:0] the quality. UTC
seconds are PTP seconds [31:0] plus UTC_OFFSET, modulo 2^32. The fraction is
floor(ns·2^24 / 10^9) of the PTP nanoseconds, formed as floor(ns·M_T / 2^50)
with M_T = 18889465931479, which is exact for every ns below 10^9. The quality
is the QUALITY register. All three are taken in the cycle the event enters
the pipeline.

stNum and sqNum follow the StNum and SqNum parameters of the GOOSE message in
IEC 61850-7-2 (generic substation event class model), as carried by the
GOOSE PDU of IEC 61850-8-1. stNum is 0 after reset and only the first event
makes it 1. An event increments stNum, and after 0xFFFFFFFF the next value is
1, because 0 is never sent as a state number. Copy 0 of a state has sqNum 0
and each further copy one more, and after 0xFFFFFFFF the next value is 1, so
0 only ever marks the first copy of a state.

Events, resume and disable
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each trip input passes a two-flop synchronizer and an edge detector. A
rising edge sets the pending bit of every enabled publication bound to that
input. A write to EVENT sets the pending bit of an enabled publication. A
request for a disabled publication is ignored. A request for a publication
whose pending bit is already set merges with it. The pending bits are served
lowest index first, one event per cycle.

Each operation below enters the state pipeline in one cycle, called its issue
cycle, and is complete 12 cycles later. The table defines the operations.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Operation
     - Effect
   * - event
     - stNum increments, sqNum, k and cap restart, E is the monotonic time of
       the issue cycle, the T field is taken from PTP time, due = E + Λ and
       the publication becomes active. ``o_cancel`` carries the publication in
       the cycle after the issue cycle.
   * - resume
     - Restarts the schedule of the current state without a new state. E is
       the monotonic time of the issue cycle, due = E + Λ, k and cap restart,
       and the publication becomes active. stNum and the T field are kept, and
       sqNum continues from the next copy not yet dispatched, so no sqNum is
       sent twice. No cancel is raised. A resume of a disabled publication, or
       of one whose stNum is 0, does nothing.
   * - disable
     - Stops the publication. Its enable bit and pending bit clear in the
       issue cycle, ``o_cancel`` carries it in the next cycle, and it stops
       being active. stNum, sqNum, the T field and the configuration are kept.
   * - enable
     - Sets the enable bit. Nothing is sent until an event or a resume.
   * - preset
     - Writes stNum and sqNum from the staging registers into a disabled
       publication.
   * - dispatch
     - Takes the earliest due publication, offers its next copy to
       ``tbr_tx`` and schedules the copy after it.
   * - snapshot
     - Copies the state and configuration of one publication into the
       snapshot registers.

An event has priority over every other operation. A dispatch has priority
over register operations (resume, disable, preset and snapshot). Each
operation also waits for the operations of the same publication listed below:
it issues no earlier than 13 cycles after their issue cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Operation
     - Waits for
   * - event, disable
     - an event, resume, disable or preset of the same publication
   * - resume, preset, snapshot
     - any operation of the same publication but a snapshot
   * - dispatch
     - an event, resume, disable or preset of the same publication, and any
       earlier dispatch (see the dispatch rules)

An event may therefore enter while a dispatch of the same publication is
still in the pipeline. It supersedes that dispatch, because it writes every
field of the state after it.

Dispatch
~~~~~~~~

A dispatch takes the output of the tree when all of the following hold in
its issue cycle:

* the publication at the output is active and due, that is, monotonic time of
  two cycles before is at or past its due time (modulo 2^48, by the sign of
  the 48-bit difference);
* no event, resume, disable or preset of that publication was issued in the
  last 14 cycles or is still in the pipeline, so the output is not stale;
* the last dispatch was issued at least 21 cycles before, so its next due
  time has passed the tree;
* the output register is empty and no event issues in this cycle.

The dispatch reads the next copy of the publication and loads the output
register in the cycle after its issue cycle, so ``o_dispatch_valid`` rises
two cycles after the issue cycle. The fields of ``o_dispatch`` are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``pub``
     - publication index
   * - ``lans``
     - LAN mask of the configuration
   * - ``stnum``, ``sqnum``
     - stNum of the state and sqNum of this copy
   * - ``tal``
     - TAL of this copy in milliseconds
   * - ``t_field``
     - T field of the state
   * - ``off_stnum``, ``off_sqnum``, ``off_tal``, ``off_t``
     - byte offsets of the configuration, each the first value byte of its
       field, behind the reserved leading zero byte of a counter or TAL field
   * - ``length``
     - template length of the configuration

``o_dispatch_valid`` and ``o_dispatch`` stay stable until ``i_dispatch_ready``
is high, with one exception. When an event or a disable of the publication in
the output register issues in cycle c, ``o_cancel`` names it in cycle c+1,
``o_dispatch_valid`` is low in cycle c+1 and the dispatch is withdrawn. This
is the only case in which ``o_dispatch_valid`` falls without
``i_dispatch_ready``; ``tbr_tx`` takes it as allowed, because its
``o_dispatch_ready`` never depends on ``o_dispatch_valid``. A dispatch
accepted in cycle c, the issue cycle of the event, carries the old state and
is reached by the cancel in ``tbr_tx``. From cycle c+1 on no dispatch of the
old state is offered.

Timing
~~~~~~

The latencies below hold with 64 publications. They assume that monotonic
time advances by at most 2 ns per cycle, which holds for any rate up to
2.0 ns. Cycle n starts with rising edge n of ``i_clk``.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Path
     - Latency
   * - trip input sampled high at edge n, to the event's issue cycle
     - cycle n+2, when no lower pending bit or wait applies
   * - EVENT write, to the event's issue cycle
     - the cycle after the one in which ``ack`` is high, at the earliest
   * - issue cycle of an event or disable, to ``o_cancel``
     - 1 cycle
   * - issue cycle of a resume, disable or preset, to ``ack``
     - 1 cycle
   * - issue cycle of a snapshot, to ``ack``
     - 2 cycles
   * - first cycle with monotonic time at or past the due time, to
       ``o_dispatch_valid``
     - 4 cycles when nothing competes
   * - issue of a dispatch, to ``o_dispatch_valid``
     - 2 cycles
   * - trip input at a pin, to ``o_dispatch_valid`` of copy 0
     - 67 to 72 ns at 575 MHz (measured 68.0 to 70.8 ns by the unit test
       gpub_basic, ``make test``)
   * - minimum spacing of two dispatches
     - 21 cycles

The bound on dispatch is stated as a count. Count the cycles in which an
active publication is due, the output register is empty and no event,
resume, disable or preset issues, and restart the count at every dispatch and
at every event, resume, disable or preset. A dispatch issues before the count
exceeds 22. Since ``tbr_tx`` holds ``o_dispatch_ready`` low for at most one
frame in flight (F cycles), the earliest due publication is offered within
F + 25 cycles of the later of its due time and the last such operation.
Copies due at one time leave in index order, one every 21 cycles or as fast
as ``tbr_tx`` takes them.

The tree finds the earliest due time modulo 2^48 by the sign of the
difference. The order is correct while all active due times lie within
2^47 ns (39 hours) of each other, which holds unless a copy stays undispatched
for that long.

Registers
~~~~~~~~~

The register map of window 5 is given in the tables. Offsets are byte
addresses inside the window. A command write takes effect at the end of the
cycle in which its ``ack`` is high, unless its row says otherwise. A write to
UTC_OFFSET or QUALITY applies to events issued from that cycle on. A read or
write of any other offset is answered with ``err``; a read then returns zero
and a write changes nothing. A write to a read-only register is answered with
``err`` and changes nothing. Bits not listed read as zero and are ignored on a
write. A publication index is taken from bits [5:0] of the written value; bits
[31:6] are ignored.

The global registers are listed below. The 64-bit masks are read atomically:
reading the low word takes a snapshot of both halves, and the high word
returns the snapshot.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 10 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - LEAD
     - R
     - 58
     - Λ in nanoseconds
   * - 0x008
     - UTC_OFFSET
     - RW
     - 0
     - [31:0] signed seconds added to PTP seconds for the T field
   * - 0x00C
     - QUALITY
     - RW
     - 0
     - [7:0] quality byte of the T field
   * - 0x010
     - EVENTS
     - R
     - 0
     - events issued, from trip inputs and EVENT writes, wrapping
   * - 0x014
     - DISPATCHES
     - R
     - 0
     - dispatches accepted by ``tbr_tx``, wrapping
   * - 0x018
     - WITHDRAWALS
     - R
     - 0
     - dispatches withdrawn by a cancel, wrapping
   * - 0x020
     - ENABLED_LO
     - R
     - 0
     - enable bits of publications 31 to 0; takes the snapshot
   * - 0x024
     - ENABLED_HI
     - R
     - 0
     - enable bits of publications 63 to 32, from the snapshot
   * - 0x028
     - ACTIVE_LO
     - R
     - 0
     - active bits of publications 31 to 0; takes the snapshot
   * - 0x02C
     - ACTIVE_HI
     - R
     - 0
     - active bits of publications 63 to 32, from the snapshot

The staging registers hold a configuration until a COMMIT write copies it
into one publication in a single cycle, so the scheduler never sees half of a
configuration. They keep their values after a commit.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 10 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x100
     - STG_LANS
     - RW
     - 0
     - [1:0] LAN mask: bit 0 LAN A, bit 1 LAN B
   * - 0x104
     - STG_T_MIN_LO
     - RW
     - 0
     - t_min [31:0] in ns
   * - 0x108
     - STG_T_MIN_HI
     - RW
     - 0
     - [3:0] t_min [35:32]
   * - 0x10C
     - STG_T_MAX_LO
     - RW
     - 0
     - t_max [31:0] in ns
   * - 0x110
     - STG_T_MAX_HI
     - RW
     - 0
     - [3:0] t_max [35:32]
   * - 0x114
     - STG_TAL_MULT
     - RW
     - 0
     - [7:0] TAL multiplier
   * - 0x118
     - STG_OFF_A
     - RW
     - 0
     - [8:0] ``off_stnum``, [24:16] ``off_sqnum``
   * - 0x11C
     - STG_OFF_B
     - RW
     - 0
     - [8:0] ``off_tal``, [24:16] ``off_t``
   * - 0x120
     - STG_LENGTH
     - RW
     - 0
     - [9:0] template length in bytes
   * - 0x124
     - STG_TRIP
     - RW
     - 0
     - [2:0] trip input, [8] bound: the publication follows that input
   * - 0x128
     - STG_ST_NUM
     - RW
     - 0
     - stNum for PRESET
   * - 0x12C
     - STG_SQ_NUM
     - RW
     - 0
     - sqNum for PRESET

The command registers act on the publication named by the written value.

.. list-table::
   :header-rows: 1
   :widths: 10 14 8 68

   * - Offset
     - Name
     - Access
     - Effect of a write
   * - 0x200
     - COMMIT
     - W
     - Copies the staging registers 0x100 to 0x124 into the configuration. It
       is answered with ``err`` and changes nothing when t_min is 0 or t_max is
       below t_min.
   * - 0x204
     - ENABLE
     - W
     - enable
   * - 0x208
     - DISABLE
     - W
     - disable
   * - 0x20C
     - EVENT
     - W
     - sets the pending bit if the publication is enabled
   * - 0x210
     - RESUME
     - W
     - resume
   * - 0x214
     - PRESET
     - W
     - Writes STG_ST_NUM and STG_SQ_NUM into stNum and sqNum. It is answered
       with ``err`` and changes nothing when the publication is enabled.

Each publication p has a block of 32 words at 0x1000 + 0x80·p, listed below.
Reading ST_NUM takes a snapshot of the whole block through the state pipeline.
Every other word returns the snapshot when it belongs to p, and otherwise
takes a snapshot of p first. A snapshot waits for operations of p in the
pipeline, so it never shows half of an update. Words 0x40 to 0x64 read back
the configuration in the layout of the staging registers 0x100 to 0x124. All
words are read-only.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Offset
     - Name
     - Fields
   * - +0x00
     - ST_NUM
     - stNum
   * - +0x04
     - SQ_NUM
     - sqNum of the next copy
   * - +0x08
     - SCHED
     - [5:0] k, [8] cap, [16] active, [17] enabled, [18] pending
   * - +0x0C
     - DUE_LO
     - due time of the next copy [31:0]
   * - +0x10
     - DUE_HI
     - [15:0] due time of the next copy [47:32]
   * - +0x14
     - TAL
     - TAL of the next copy in ms
   * - +0x18
     - STEP_LO
     - interval after the next copy [31:0]
   * - +0x1C
     - STEP_HI
     - [3:0] interval after the next copy [35:32]
   * - +0x20
     - T_SEC
     - T field [63:32], UTC seconds
   * - +0x24
     - T_FRAC
     - T field [31:0]: [31:8] fraction, [7:0] quality
   * - +0x28
     - EVENT_TIME_LO
     - E [31:0]
   * - +0x2C
     - EVENT_TIME_HI
     - [15:0] E [47:32]
   * - +0x40 to +0x64
     - configuration
     - as the staging registers 0x100 to 0x124

Register accesses that meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The outcome is fixed wherever two requests meet on one publication, as
listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - two trip edges or EVENT writes before the event issues
     - one event
   * - a request in the issue cycle of the pending bit
     - the bit stays set and a second event follows 13 cycles later
   * - an event and a dispatch of one publication ready in one cycle
     - the event issues; the dispatch is not taken, because its output is
       then stale
   * - an event while the dispatch of the old state waits in the output
       register
     - the dispatch is withdrawn in the cycle after the event's issue cycle
       and counts in WITHDRAWALS
   * - an event while a dispatch of the old state is in the pipeline
     - the dispatch is withdrawn before it is offered, or offered and
       withdrawn, as above; the event's state replaces the state that the
       dispatch wrote
   * - a resume while a dispatch is in the pipeline
     - the resume waits for it, so its copy 0 has the sqNum after that copy
   * - a trip edge or EVENT request in the issue cycle of a disable
     - it is dropped, and no event follows
   * - a disable while a dispatch of the publication is in the pipeline
     - the dispatch is withdrawn as above; its sqNum is used, so a later
       resume continues with the sqNum after it
   * - COMMIT while the publication runs
     - operations issued after the ``ack`` cycle use the new configuration;
       the copy already scheduled keeps its due time, interval and TAL
   * - a trip edge in the ``ack`` cycle of a COMMIT that changes the binding
     - the edge is judged by the old binding
   * - ENABLE of an enabled publication, DISABLE of a disabled one
     - no change but the cancel of the disable

Reset
~~~~~

A core reset clears the pending bits, the enable and active bits, the
binding, the output register, the counters, the staging registers,
UTC_OFFSET and QUALITY. After the reset the unit writes zero into the
configuration and state of all 64 publications, one per cycle, so stNum and
sqNum of every publication start at 0 and a configuration must be committed
again. Register accesses during these 64 cycles are answered when they end.
``o_dispatch_valid`` and ``o_cancel`` are low during the reset and until the
first event has passed the pipeline.

Proven properties
~~~~~~~~~~~~~~~~~

The proofs in dv/formal/gpub (``make formal``) take four publications, with the
register block replaced by free requests under its rules and ``tbr_tx`` by an
environment that holds ``i_dispatch_ready`` low for at most one frame (three
cycles) while a dispatch waits. Monotonic time advances by 1 or 2 ns per
cycle. The table lists what each proof shows and its depth. The cover task
gpub_core_reach, which runs in ``make formal-long``, shows what the bounded
proofs reach: the first dispatch of a state, its acceptance and its
withdrawal by a second event at cycle 33 after reset, and the first dispatch
of a second state at cycle 44.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Proof
     - Property
     - Depth
   * - gpub_interval
     - The interval generator returns min(t_min·2^k, t_max) and its cap flag
       exactly, for every t_min, t_max and k, so no bit is lost.
     - unbounded
   * - gpub_tree
     - The tree output is the earliest valid input of 2·log2(N) cycles before,
       ties to the lower index, modulo 2^48.
     - unbounded
   * - gpub_core_due
     - The candidate is due exactly when monotonic time of two cycles before
       is at or past its due time.
     - unbounded
   * - gpub_core_earliest
     - At every dispatch the candidate's tree input is unchanged since it was
       sampled, and every input that changed since comes from an event or
       resume issued at most 18 cycles before.
     - 46 cycles
   * - gpub_core_bound
     - A valid and due candidate is dispatched within 13 counted cycles while
       the output register is free, and within 18 behind one frame in flight.
     - 46 cycles
   * - gpub_core_stale
     - Every offered dispatch carries the stNum of the latest event of its
       publication, and nothing of a publication is offered in the cycle of
       its cancel. The cancel follows the issue cycle of every event or
       disable by one cycle, and an offer holds until it is taken or is
       withdrawn by a cancel of its publication. The transmit proof
       (tx_stale) takes these rules of the publisher.
     - 46 cycles
   * - gpub_core_schedule
     - Every state write keeps k at most 36 and equal to the k its interval was
       computed for, sets E to the time of the issue cycle and due to E + Λ on
       an event or resume, and adds the stored interval on a dispatch. The
       saturation of k at 36 lies beyond this depth and is covered by the unit
       test gpub_long_tmax.
     - 40 cycles

Earliest due wins follows from the tree, due and earliest proofs. The
candidate is the earliest of the inputs it was chosen from, and it is due. An
input that changed since is a restart issued at most STAGE_TAL + CAND_LAT
cycles before, so its due time is E + Λ with E at most 2 ns per cycle times
that count before now, which is later than the candidate's because Λ exceeds
it (42 ns against 34 ns at four publications, 58 ns against 50 ns at 64).

Each property also stands as a concurrent assertion in the RTL and is checked
in every simulation at 64 publications: the earliest publication is taken
(``a_earliest_wins``), the count of the timing section stays within 22
(``a_dispatch_bound``), an offered dispatch carries the stNum of the latest
event (``a_no_stale_dispatch``), the interval is exact
(``a_interval_exact``), k stays within 36 (``a_k_bound``) and the tree output
is the earliest leaf (``a_root_earliest``). The properties that the RTL's own
assertion sections lack are bound to the core and the state pipeline from
dv/sva/tbr_proof_sva.sv: the due check (``a_due_check``), the cancel one cycle
after each event or disable (``a_cancel_after_issue``, ``a_cancel_pub``) and
the schedule of every state write (``a_step_for_k``, ``a_restart_due``,
``a_next_due``, ``a_next_k``).
