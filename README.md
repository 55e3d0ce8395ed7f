# Tabora-PRP

Tabora-PRP (`tbr_prp`) is a dual-port PRP network engine for a protection IED,
written in SystemVerilog. Two 1 Gb/s GMII ports receive through CRC check,
classification and duplicate discard into a host receive buffer and a GOOSE
subscription supervisor. Trip inputs start GOOSE publications in hardware that
leave on both LANs with no software in the path. Firmware configures the block
through AXI4-Lite; host frames travel on AXI4-Stream.

```
 GMII RX A --> tbr_gmii_rx --+--> tbr_classify --+--> tbr_gsub -----> o_sub_data, o_sub_quality
 GMII RX B --> tbr_gmii_rx --+                   |
                             +--> tbr_regs host rings --request--> tbr_dd_tag --> tbr_dd
                                      |        ^                                    |
                                      |        +--------------verdict---------------+
                                      +--> AXI4-Stream RX
 i_trip[7:0] --> tbr_gpub --dispatch, cancel--> tbr_tx --> GMII TX A, GMII TX B
 AXI4-Stream TX ------------------------------> tbr_tx
 tbr_clk: PTP and monotonic time          AXI4-Lite --> tbr_regs --cfg bus--> every unit
```

## Features

All eight units are built at full size, joined in `tbr_prp` and tested there:

- GMII receive on both ports with any preamble length, CRC-32, runt,
  oversize, RX_ER, overflow and abort status, and SFD time stamps with the
  synchronizer latency and a PHY delay register removed.
- Classification by 64 masked entries with a look-ahead resolver (lowest
  entry wins), and a 128-entry masked match that selects the subscription,
  one search per cycle.
- PRP duplicate discard for 1,024 nodes in two four-way banks with
  independent hashes and a 16-entry stash, a 64-frame window with separate
  seen and stored bits, a restart trial window as wide as the main window and
  confirmed by the other LAN, the PRP trailer rule chosen by the frame's VLAN
  tag, aging with a background sweep, and a decision in two registered stages
  with one table access every second cycle and the verdict a fixed 9 cycles
  after the request.
- Two 16 KiB host receive rings with reserved header slots, commit order
  across both ports, the headroom rule for normal frames, and AXI4-Stream RX
  with backpressure.
- PTP time and monotonic time with rate, step, set and snapshot reads.
- 64 GOOSE publications started by eight trip inputs or firmware, with the
  exact doubling interval, a pipelined tournament tree, TAL by reciprocal
  multiply and cancel of superseded states.
- Transmit with template staging and commit, field patching, one RCT
  sequence for both LANs, express and normal buffers per LAN with the choice
  at preamble start, host frames from AXI4-Stream, egress time stamps, and a
  LAN treated as down when disabled, in reset or when its transmit clock
  stops.
- Supervision of 128 subscriptions with two BER walkers, stNum and sqNum
  rules, TAL expiry on one timer wheel, dataset and quality outputs, a
  32-entry change-event queue, and a counter of frames whose start found a
  walker's input buffer full (CNT_START_LOST).
- The whole AXI4-Lite register map in `doc/interface.rst`, with defined
  responses for reserved and unimplemented addresses and atomic multi-word
  reads. One register list (`rtl/regs/tbr_regs_map.csv`) generates the C
  header `include/tbr_prp_regs.h`, the testbench offsets, the window 0
  constants and the map tables; `make lint` fails when they are stale.

## Use

The specification is `doc/interface.rst`; the review record is
`doc/design_review.rst`. The test command is

```
make ci
```

which runs `lint` (register-map check, Verilator `-Wall` and slang), `test`
(every unit and top-level test in the simulator, then tshark on the
captures), `coverage` (line, branch and cover-point coverage in Verilator),
`elab` (synthesis elaboration check for latches, loops and drivers),
`mutants` (the mutant table) and `formal` (the proofs of the CI set).
Outside CI, `make formal-long` runs the long proofs, `make model` the Murphi
models of duplicate discard, and `make synth` synthesizes and times the
design in ASAP7. The tools behind these targets and their versions are
described in `tools/README.rst`.

Layout: `rtl/` (one folder per unit with its `.f` file list, `rtl/tbr_prp.f`
for the whole block, `rtl/macros/` simulation models of the SRAM macros),
`include/` (the C register header), `dv/` (unit testbenches in `dv/units/`,
the top-level testbench in `dv/tb/`, assertions bound from outside in
`dv/sva/`, cover points in `dv/coverage/`, frame generators in
`dv/scripts/`, generated frames in `dv/tests/cases/`, proofs in
`dv/formal/`, Murphi models in `dv/murphi/`, the mutant table in
`dv/mutants/`), `doc/`, `syn/` (constraints and synthesis summary) and
`tools/`.

## Measured results

The targets are the requirements' figures. Each result below is printed by
`make test` (the test named in the last column; all are collected in
`build/test/measures.txt`).

| Target | Requirement | Measured | Test |
| --- | --- | --- | --- |
| trip input to first SFD on both LANs, idle LANs | 400 ns | 156.2 ns | `tx_trip_latency`, `tx_trip_latency_ri` |
| trip to first SFD on LAN B while LAN A's transmit clock is stopped | 400 ns | 151.4 ns | `tx_outage` |
| trip to SFD during a template rewrite | 400 ns | 373.4 ns | `tx_tpl_rewrite` |
| copies 1 to 20 against copy 0's SFD plus t_min(2^k - 1), t_min 4 µs, t_max 256 µs, ±100 ppm | 16 ns | 6.64 ns | `tx_copy_timing` |
| express copy's added delay under saturating host traffic | frame in flight plus gap | within the bound for all 126 copies, least margin 7.0 ns | `tx_express_load` |
| ingress time stamp against the exact SFD time | ±4 ns | 1.340 ns | `rx_stamp`; every top-level test holds ±4 ns, with steps and rate changes in `rx_time_steps` (1.316 ns) |
| egress time stamp against the exact SFD time | ±4 ns | 1.230 ns | `tx_stamp` |
| last CRC byte to updated dataset bits | 150 ns | 49.0 ns | `sub_supervision` |

All 64 publications leave earliest due first with ties to the lower index,
none lost and none early (`tx_full_size`), all 128 subscriptions are
supervised in one test (`sub_full`), and 1,024 nodes are placed with 4,096
duplicates discarded (`rx_dd_population`). The all-paths random test
(`rx_mix_s1` to `rx_mix_s3`, from random initial state) loads both receive
ports to 85 to 91 % with both AXI4-Stream ports under backpressure.

Every frame that the top-level tests transmit is written to a pcap and
decoded by tshark's GOOSE and PRP dissectors in `make test`, which fails on a
malformed packet or an expert item of warning severity or above. The last
run decoded 4,260 frames, 2,098 of them GOOSE with the PRP trailer, with no
fault.

The table gives the checks of `make ci` as last run in a clean clone.

| Check | Result |
| --- | --- |
| `make test` | 141 passed, 0 failed, 1 known-issue test (below) |
| `make coverage` | block 98.1 % of lines and 97.0 % of branches; every unit at 90 % or above except `tbr_gpub` branches (83.4 %, listed); 19 of 20 cover points hit, the ring-full one listed (`dv/coverage/known_misses.txt`) |
| `make mutants` | 30 rows: 27 killed, 2 proved equivalent by `dv/mutants/equiv.py` (eqy), 1 waived by reading |
| `make formal` | 18 proofs: the 16 of the CI set pass in 7.5 min on 8 jobs (loaded machine); `make formal-long` runs the other 2 |
| `make lint`, `make elab` | clean |
| `.ci/run` | lint, test and coverage took 43 min on 8 cores (the top-level testbench's coverage build 10 min, `tx_express_load` 18 min in it); elab, mutants and formal add about 10 min |

The proofs are at 4 publications, 4 nodes and an 8-frame window. The table
gives each with its depth; the process times were measured by `make formal`
on a loaded machine.

| Proof | Property | Depth | Time | Run by |
| --- | --- | --- | --- | --- |
| `dd_window` | window rules of one node: at most once, first copy delivered, wrap | unbounded (k-induction 2) | 1 s | `make formal` |
| `dd_restart` | restart followed at any skew up to the window | unbounded (k-induction 3) | 3 s | `make formal` |
| `dd_table` | every decision sees the table that earlier accesses left | unbounded (k-induction 4) | 179 s | `make formal` |
| `dd_first` | first stored copy reaches the host, first copy reaches supervision | bounded, 10 cycles from any table state that holds the invariants | 138 s | `make formal` |
| `dd_once` | each (node, sequence) pair reaches host and supervision at most once | bounded, 10 cycles from any such state | 118 s | `make formal` |
| `gpub_interval` | t_min·2^k capped at t_max, no overflow | unbounded (k-induction 5) | 1 s | `make formal` |
| `gpub_tree` | tournament tree picks the earliest, ties to the lower index | unbounded (k-induction 6) | 33 s | `make formal` |
| `gpub_core_due` | due check | unbounded (k-induction 4) | 5 s | `make formal` |
| `gpub_core_earliest` | earliest due publication wins | bounded, 46 | 71 s | `make formal` |
| `gpub_core_bound` | a due publication starts within the stated bound | bounded, 46 | 45 s | `make formal` |
| `gpub_core_stale`, `gpub_core_schedule` | no dispatch of a superseded state; schedule writes | bounded, 46 and 40 | 200 s, 263 s | `make formal` |
| `tx_stale` | no copy of an old state starts on a LAN after the new event is accepted, through the transmit unit's cancel, queues and choice | bounded, 20 | 27 s | `make formal` |
| `regs_rxbuf_prove` | host rings neither lose nor duplicate frames | unbounded (k-induction 2) | 521 s | `make formal` |
| `tx_stale_deep`, `gpub_core_reach` | `tx_stale` to 34 cycles; cover of what the scheduler proofs reach | bounded, 34; cover, 45 | 923 s, 822 s | `make formal-long` only |

Every proved property is also a concurrent assertion that runs in the
top-level tests (in the RTL, or bound from `dv/sva/` and `dv/tb/`).

Synthesis figures are in `syn/summary.rst`, written by `make synth-summary`.
`make synth` of the whole top at 2d01bf2 fails the pass rule with 38 endpoints
negative at ideal clocks, worst −129.4 ps; the best whole-top run of this
release had 32, worst −87.6 ps (143506c). Alone, seven units pass and
`make synth-regs` fails (11 endpoints, worst −93.7 ps).

## Known issues

One test fails and is listed in `dv/known_issues.txt`; it does not fail CI.
The other lines below are targets not met, checks not run and weaknesses
found by the designers, the verifiers, the review or by reading.

| Area | Issue |
| --- | --- |
| supervision | `sub_start_lost` fails: bursts of runts of one to eight bytes with no preamble and a one-byte gap overrun a walker's input buffer, and 6 of 40 subscribed frames that follow reach no supervision state. Such traffic breaks the standard's minimum gap and preamble. |
| synthesis | The whole top does not meet 575 MHz at the slow corner at ideal clocks: `make synth` gives 38 negative endpoints, worst −129.4 ps (best of the release 32, worst −87.6 ps). After two rounds of RTL fixes the remaining paths are the duplicate-discard judge adder, the PTP seconds adjust in `tbr_clk`, the header extract load in `tbr_gmii_rx`, and near-zero paths that move between builds. `make synth-regs` fails alone (11 endpoints, worst −93.7 ps, receive word into the ring's write base after the last change to the ring's release); the other seven units pass alone (`syn/summary.rst`). |
| layout | `make pnr` does not exist yet; no layout, equivalence check of a routed netlist or gate-level run has been made. |
| coverage | `tbr_gpub` reaches 83.4 % of branches: the read-back cases of its staging and per-publication registers are not hit in the coverage run although `cov_pub_readback` reads those registers; the cause is not found yet. No test makes a host ring full in the cycle of a commit (cover point `c_ring_full_meets_commit`). Both are listed in `dv/coverage/known_misses.txt` and do not fail `make coverage`. The coverage run makes CI take about 55 min against the half-hour aim, because the Verilator model is built without optimization. |
| duplicate discard | A one-LAN backlog tail leaves a trial open, and a reboot within the forget time whose numbers fall into it is confirmed from the stale bits, so up to a trial of the new stream's first frames is lost (review V1, open). |
| duplicate discard | A pair of copies older than the window, late on both LANs, confirms a trial and moves the window base back, so newer frames are delivered again (review V2, open). A LAN returning with a backlog during a restart delivers the whole backlog again (V5). |
| duplicate discard | A restart with a LAN skew of 64 frames or more delivers the late LAN's copies again (out of window, `dd_model_cases`). Raising the forget time can bring back an entry that had expired under the old value until the sweep removes it. The node table grew to 418-bit entries and 112 register-file macros with the wider trial window. |
| proofs | `dd_first` and `dd_once` reach one request per port from their start state; a second request did not finish in time. One valid entry per node is assumed in the unit proofs and checked only by a simulation assertion. `tx_stale` holds two queued descriptors per LAN only in the long run, and presets are outside it. |
| transmit | Two copies of one publication can both wait behind a full-size host frame when t_min is short, so the second waits for the host frame and the first copy; `tx_express_load` allows for it and counts such copies. The worst trip-to-SFD by the units' stated bounds is 390.4 ns of 400 ns. |
| registers | Time stamps are whole nanoseconds, so `ts_read` returns no fraction. Window 5 answers reads of write-only registers with SLVERR where the other windows answer OKAY with zero, and supervision counters lose an increment that meets a clearing write; both are specified. There is no global enable or soft reset register. |
| testbench | The transmit model counts TX_FRAMES at frame end while the block counts at SFD, so a test must quiet the wires before it reads those counters. A reference model check of RCT numbers of host frames in the all-paths test compares the two LANs only. Which sweep visits which set after reset is not specified, so AGED_OUT and STASH_USED are compared only where no sweep can act. |
