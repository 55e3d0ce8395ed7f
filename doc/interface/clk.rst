Time base (tbr_clk)
-------------------

``tbr_clk`` keeps two clocks in the core domain. PTP time has 48-bit seconds,
30-bit nanoseconds and a 32-bit binary fraction of a nanosecond, and firmware
can steer it with the rate, step it and set it. Monotonic time has 48-bit
nanoseconds and the same 32-bit fraction, advances by the same rate and is
never stepped or set. The microsecond and millisecond ticks come from monotonic
time. Both clocks advance by the rate word once per core cycle. The additions
are split at the carries over several pipeline stages, each with at most one
32-bit addition, and the outputs are aligned at the end so that every published
value describes a single instant.

Ports
~~~~~

The table lists the ports.

.. list-table::
   :header-rows: 1
   :widths: 20 8 16 56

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
     - configuration bus, window 1 (0x10000)
   * - ``o_ptp_time``
     - out
     - ``ptp_time_t``
     - PTP time, new in every cycle
   * - ``o_mono_time``
     - out
     - ``mono_time_t``
     - monotonic time, new in every cycle
   * - ``o_tick_us``, ``o_tick_ms``
     - out
     - 1
     - one-cycle ticks every microsecond and every millisecond of monotonic
       time

Time counters
~~~~~~~~~~~~~

Let P(n) be the value of ``o_ptp_time`` in core cycle n, read as one number of
2^-32 ns units, and R(n) the rate in force in that cycle, also in 2^-32 ns
units. In every cycle without a step or a set, P(n) = P(n−1) + R(n). The
nanoseconds carry into the seconds at 10^9, so ``ns`` is always below 10^9, and
the seconds wrap modulo 2^48. Monotonic time follows M(n) = M(n−1) + R(n) in
every cycle, with its 48-bit nanoseconds wrapping modulo 2^48. The fraction of
both clocks is one and the same value, since neither a step nor a set changes
the fraction.

While ``i_rst_n`` is low both clocks are zero and the rate is the reset value
``RATE_NOMINAL`` (1 ns and 0xBD37A6F5, 1.739130435 ns). Counting the first
rising edge of ``i_clk`` with ``i_rst_n`` high as edge 1, both outputs stay zero
after edges 1 to 3 and show k−3 rate steps after edge k.

``o_tick_us`` is high for one cycle in each cycle n in which the integer part
of M(n)/1000 differs from that of M(n−1), where M counts nanoseconds since reset
without the 48-bit wrap. ``o_tick_ms`` is the same with 10^6. A rate of at most
255 ns per cycle crosses at most one multiple in a cycle, so every crossing
gives exactly one tick, and a millisecond tick always coincides with a
microsecond tick. At the reset rate the ticks are 574 or 575 cycles apart.

Registers
~~~~~~~~~

The register map of window 1 is given in the table. Offsets are byte addresses
inside the window. A read or write of any other offset is answered with
``err`` (SLVERR); a read then returns zero and a write changes nothing. A write
to a read-only register is answered with ``err`` and changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 9 16 8 14 53

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``RATE_FRAC``
     - RW
     - 0xBD37A6F5
     - [31:0] fraction of the rate. A write goes to a staging register; a read
       returns the fraction in force.
   * - 0x04
     - ``RATE_NS``
     - RW
     - 0x00000001
     - [7:0] nanoseconds of the rate, [31:8] ignored on a write and zero on a
       read. A write puts the new rate, these nanoseconds and the staged
       fraction, in force. The ingress and egress time stamps hold their
       bounds for rates within 10 % of ``RATE_NOMINAL``. Supervision of time
       allowed to live in ``tbr_gsub`` is specified for rates of at most 64 ns
       per cycle.
   * - 0x08
     - ``STEP_NS``
     - W
     - 
     - [31:0] signed step in nanoseconds, two's complement, magnitude at most
       999,999,999. A write outside this range is answered with ``err`` and
       changes nothing.
   * - 0x10
     - ``SET_SEC_LO``
     - RW
     - 0
     - [31:0] staged seconds, bits [31:0]
   * - 0x14
     - ``SET_SEC_HI``
     - RW
     - 0
     - [15:0] staged seconds, bits [47:32]; [31:16] ignored on a write and zero
       on a read
   * - 0x18
     - ``SET_NS``
     - W
     - 
     - [29:0] nanoseconds. A write sets PTP time to the staged seconds and these
       nanoseconds. A value of 10^9 or more, or with bit 30 or 31 set, is
       answered with ``err`` and changes nothing.
   * - 0x20
     - ``PTP_FRAC``
     - R
     - 0
     - [31:0] fraction of PTP time. The read captures PTP time and monotonic
       time into the snapshot and returns the captured fraction.
   * - 0x24
     - ``PTP_NS``
     - R
     - 0
     - [29:0] snapshot nanoseconds of PTP time
   * - 0x28
     - ``PTP_SEC_LO``
     - R
     - 0
     - [31:0] snapshot seconds of PTP time, bits [31:0]
   * - 0x2C
     - ``PTP_SEC_HI``
     - R
     - 0
     - [15:0] snapshot seconds of PTP time, bits [47:32]
   * - 0x30
     - ``MONO_FRAC``
     - R
     - 0
     - [31:0] fraction of monotonic time. The read captures PTP time and
       monotonic time into the snapshot and returns the captured fraction.
   * - 0x34
     - ``MONO_NS_LO``
     - R
     - 0
     - [31:0] snapshot nanoseconds of monotonic time, bits [31:0]
   * - 0x38
     - ``MONO_NS_HI``
     - R
     - 0
     - [15:0] snapshot nanoseconds of monotonic time, bits [47:32]

Rate, step and set
~~~~~~~~~~~~~~~~~~

Each change takes effect in a defined cycle relative to the cycle A in which
``o_cfg.ack`` answers its write. The rules are listed in the table, with P and R
as defined above.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Write
     - Effect
   * - ``RATE_NS``
     - R(n) is the old rate for n < A and the new rate for n ≥ A, for both
       clocks. The staged fraction is kept, so a later ``RATE_NS`` write without
       a new ``RATE_FRAC`` write uses it again.
   * - ``STEP_NS`` with value s
     - P(A) = P(A−1) + R(A) + s·2^32. A step that carries the nanoseconds past
       10^9 or below zero moves the seconds by one, or by two when the step and
       the rate together pass a second boundary twice. Monotonic time is not
       changed.
   * - ``SET_NS`` with value v
     - In cycle A the seconds of PTP time are the staged seconds, the
       nanoseconds are v, and the fraction is that of P(A−1) + R(A). From cycle
       A+1 on, PTP time advances normally. Monotonic time is not changed.

A step or a set is complete when its write is acknowledged, and the
configuration bus carries one request at a time, so a step or a set can never
meet another one, a rate change or a snapshot in the pipeline. A step or set is
applied exactly once, in cycle A, and the PTP time published in every other
cycle follows the counting rule.

Snapshots
~~~~~~~~~

A read of ``PTP_FRAC`` or ``MONO_FRAC`` captures both clocks as published in
cycle A−1, where A is the cycle of its acknowledge, and returns the captured
fraction. A read of any other snapshot register returns the captured value and
captures nothing, so the words of one capture are always consistent. Before the
first capture after reset the snapshot is zero.

Reset
~~~~~

A core reset returns both clocks, the rate, the staging registers and the
snapshot to their reset values. The reset is synchronous, so ``o_cfg.ack`` is
low from the first rising edge of ``i_clk`` that samples ``i_rst_n`` low until
the reset ends. An acknowledge that falls in the cycle before that edge still
appears, and the reset then undoes whatever its write changed. A request can
be taken from the first cycle after the reset.
