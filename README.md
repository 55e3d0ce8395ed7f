# Tabora-PRP

Tabora-PRP (`tbr_prp`) is a dual-port PRP network engine for a protection IED,
written in SystemVerilog. Two 1 Gb/s GMII ports receive through CRC check,
classification and duplicate discard into a host receive buffer and a GOOSE
subscription supervisor. Trip inputs start GOOSE publications in hardware that
leave on both LANs with no software in the path. Firmware configures the block
through AXI4-Lite; host frames travel on AXI4-Stream.

This is release 1.0. Every feature of the requirements is built and tested at
the top level. The results below name the make target that measured each
figure, and what is not met stands under Known issues.

The repository also holds the first companion block, the HSR ring node
`tbr_hsr`, usable without `tbr_prp` and built from the same receive port,
clock, wrappers, host ring and transmit MAC (section HSR ring node).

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
  seen and stored bits, a restart trial window as wide as the main window,
  confirmed by the other LAN once the node has been quiet for 100 ms and
  closed after 20 ms without a decision, the PRP trailer rule chosen by the
  frame's VLAN tag, aging with a background sweep, and a decision in two registered stages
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
  walker's input buffer full (CNT_START_LOST). Each walker's 32-word input
  buffer takes any backlog that a receive port releases, and the ends of up
  to three later frames wait behind a frame whose walk is still running.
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
design in ASAP7. `make pnr` lays out each unit (`make pnr-<unit>` one of
them) from `pnr/config.mk` and `syn/tbr_unit.sdc`, `make equiv` proves each
PRP unit's netlist equal to its RTL (`NETLIST=FILE` for a routed one),
`make gate-sim` runs the test `gate_smoke` on the synthesized top, and
`make gate-xreset` starts that netlist from unknown values and checks every
control output after reset. The tools behind these targets and their
versions are described in `tools/README.rst`.

Layout: `rtl/` (one folder per unit with its `.f` file list, `rtl/tbr_prp.f`
for the whole block, `rtl/macros/` simulation models of the SRAM macros),
`include/` (the C register header), `dv/` (unit testbenches in `dv/units/`,
the top-level testbench in `dv/tb/`, assertions bound from outside in
`dv/sva/`, cover points in `dv/coverage/`, frame generators in
`dv/scripts/`, generated frames in `dv/tests/cases/`, proofs in
`dv/formal/`, Murphi models in `dv/murphi/`, the mutant table in
`dv/mutants/`, the gate-level testbench in `dv/gate/`), `doc/`, `syn/`
(constraints and synthesis summary), `pnr/` (layout settings and summary)
and `tools/`.

## Measured results

The targets are the requirements' figures. Each result below is printed by
`make test` (the test named in the last column; all are collected in
`build/test/measures.txt`).

| Target | Requirement | Measured | Test |
| --- | --- | --- | --- |
| trip input to first SFD on both LANs, idle LANs | 400 ns | 156.0 ns | `tx_trip_latency`, `tx_trip_latency_ri` |
| trip to first SFD on LAN B while LAN A's transmit clock is stopped | 400 ns | 147.3 ns | `tx_outage` |
| trip to SFD during a template rewrite | 400 ns | 294.4 ns | `tx_tpl_rewrite` |
| copies 1 to 20 against copy 0's SFD plus t_min(2^k - 1), t_min 4 µs, t_max 256 µs, ±100 ppm | 16 ns | 6.53 ns | `tx_copy_timing` |
| express copy's added delay under saturating host traffic | frame in flight plus gap | within the bound for all 126 copies, least margin 10.1 ns | `tx_express_load` |
| ingress time stamp against the exact SFD time | ±4 ns | 1.315 ns | `rx_stamp`; every top-level test holds ±4 ns, with steps and rate changes in `rx_time_steps` (1.341 ns) |
| egress time stamp against the exact SFD time | ±4 ns | 1.301 ns | `tx_stamp` |
| last CRC byte to updated dataset bits | 150 ns | 48.9 ns | `sub_supervision` |

All 64 publications leave earliest due first with ties to the lower index,
none lost and none early (`tx_full_size`), all 128 subscriptions are
supervised in one test (`sub_full`), and 1,024 nodes are placed with 4,096
duplicates discarded (`rx_dd_population`). The all-paths random test
(`rx_mix_s1` to `rx_mix_s3`, from random initial state) loads both receive
ports to 85 to 91 % with both AXI4-Stream ports under backpressure.

Every frame that the top-level tests transmit is written to a pcap and
decoded by tshark's GOOSE, PRP and HSR dissectors in `make test`, which
fails on a malformed packet or an expert item of warning severity or above.
The last run decoded 16,952 frames of both blocks, 2,100 of them GOOSE with
the PRP trailer, with no fault.

The table gives the checks of `make ci` as run by `.ci/run` in a clean clone
on 8 cores at a63e73c (the RTL of 8208ee5), for both blocks, with an empty
HOME.

| Check | Result |
| --- | --- |
| `make test` | 324 passed, 0 failed, 1 known-issue test (`hsr_ring3_stomp_alien`); tshark decoded 16,952 frames of 270 captures with no fault |
| `make coverage` | all RTL units of both blocks, reported together: 99.5 % of lines and 99.2 % of branches; coverage PASSED; 6 points excluded with their reasons in `dv/coverage/exclusions.txt` |
| `make mutants` | 60 rows (30 per block): 55 killed, 3 proved equivalent by eqy (M20, M28, M54), 2 waived by reading (M08, M42) |
| `make formal` | the 22 proofs of the CI set pass in 3.6 min on 8 jobs (the 6 of the HSR node among them); `make formal-long` runs the other 2 |
| `make lint`, `make elab` | clean for both tops |
| `.ci/run` | passed in 36 min |

The proofs are at 4 publications, 4 nodes and an 8-frame window. The table
gives each with its depth and its process time in an earlier `.ci/run` of
the same RTL, on a loaded machine.

| Proof | Property | Depth | Time | Run by |
| --- | --- | --- | --- | --- |
| `dd_window` | window rules of one node: at most once, first copy delivered, wrap | unbounded (k-induction 2) | 1 s | `make formal` |
| `dd_restart` | restart followed at any skew up to the window, with the quiet condition free in every cycle | unbounded (k-induction 3) | 3 s | `make formal` |
| `dd_table` | every decision sees the table that earlier accesses left | unbounded (k-induction 4) | 182 s | `make formal` |
| `dd_first` | first stored copy reaches the host, first copy reaches supervision | bounded, 10 cycles from any table state that holds the invariants | 126 s | `make formal` |
| `dd_once` | each (node, sequence) pair reaches host and supervision at most once | bounded, 10 cycles from any such state | 67 s | `make formal` |
| `gpub_interval` | t_min·2^k capped at t_max, no overflow | unbounded (k-induction 5) | 1 s | `make formal` |
| `gpub_tree` | tournament tree picks the earliest, ties to the lower index | unbounded (k-induction 6) | 28 s | `make formal` |
| `gpub_core_due` | due check | unbounded (k-induction 4) | 3 s | `make formal` |
| `gpub_core_earliest` | earliest due publication wins | bounded, 46 | 54 s | `make formal` |
| `gpub_core_bound` | a due publication starts within the stated bound | bounded, 46 | 36 s | `make formal` |
| `gpub_core_stale`, `gpub_core_schedule` | no dispatch of a superseded state; schedule writes | bounded, 46 and 40 | 250 s, 305 s | `make formal` |
| `tx_stale`, `tx_reach` | no copy of an old state starts on a LAN after the new event is accepted, through the transmit unit's cancel, queues and choice; its reach cover | bounded, 20 | 19 s, 5 s | `make formal` |
| `regs_rxbuf_prove`, `regs_rxbuf_cover` | host rings neither lose nor duplicate frames; its cover | unbounded (k-induction 2) | 344 s, 26 s | `make formal` |
| `tx_stale_deep`, `gpub_core_reach` | `tx_stale` to 34 cycles; cover of what the scheduler proofs reach | bounded, 34; cover, 45 | 923 s, 822 s (earlier run) | `make formal-long` only |

Every proved property is also a concurrent assertion that runs in the
top-level tests (in the RTL, or bound from `dv/sva/` and `dv/tb/`).

### Synthesis, layout and gate level

Synthesis figures are in `syn/summary.rst` (`make synth-summary`) and layout
figures in `pnr/summary.rst` (`make pnr-summary`). Both use the ASAP7
libraries at 1,739 ps core (575 MHz) and 8,000 ps GMII (125 MHz). A run
passes only with no negative endpoint at the stated clocks.

All figures below come from runs of the RTL of 8208ee5 (unchanged since)
with the synthesis script and layout settings of 0bc9e43. Synthesis aims at
96 % of each period, because its own layout estimate proved up to 45 ps
kinder than the ideal-clock timing that decides a run, and limits fan-out to
16 and slew to 100 ps on the whole design, so that wide nets get their buffer
trees in the netlist (`tools/synth.tcl`). Each synthesis target builds from
four seeds and keeps the best build by that estimate (`SYNTH_TRIES`,
`tools/README.rst`).

`make synth` synthesizes both blocks whole and passes: `make synth-prp`
meets the core clock with 67.0 ps to spare (518,289 cells, 141,217 µm², 8
fakeram7_2048x39, 6 fakeram_256x64 and 132 fakeregfile_128x64 macros) and
`make synth-hsr` with 47.3 ps (145,721 cells, 94,935 µm²). Every unit passes
alone (`make synth-<unit>`), with 51.1 ps (`tbr_hsr_dd`) to 285.2 ps
(`tbr_hsr_fwd`) to spare.

Each block is laid out unit by unit, and `make pnr` lays out all fourteen
units of both blocks (the shared clock and receive units once). The glue of
the two tops themselves (53 and 19 cells) is not laid out. The table gives
each layout's size, its worst setup and hold slack at the slow (WC) and fast
(BC) corners, and the router's DRC count (`make pnr-<unit>`, in one
`make pnr` run).

| Unit | Size | Setup WC / BC ps | Hold WC / BC ps | DRC | Verdict |
| --- | --- | --- | --- | --- | --- |
| `tbr_clk` | full | 263.4 / 961.5 | 54.4 / 20.2 | 0 | pass |
| `tbr_gmii_rx` | full | 446.8 / 1025.8 | 59.2 / 16.8 | 0 | pass |
| `tbr_regs` | full | 285.6 / 782.5 | 63.2 / 17.9 | 0 | pass |
| `tbr_dd` | 4 nodes, 8-frame window | 209.8 / 737.3 | 45.1 / 16.1 | 0 | pass |
| `tbr_gpub` | 16 publications | 180.3 / 744.5 | 42.6 / 14.2 | 0 | pass |
| `tbr_tx` | 4 descriptors per queue | 112.0 / 252.8 | 33.5 / 7.0 | 0 | pass |
| `tbr_gsub` | full | 217.6 / 760.4 | 45.7 / 15.5 | 0 | pass |
| `tbr_classify` | full | 139.0 / 733.6 | 53.7 / 17.6 | 0 | pass |
| `tbr_hsr_parse` | full | 161.7 / 716.2 | 41.1 / 11.1 | 0 | pass |
| `tbr_hsr_dd` | 4 nodes, 8-frame window | 92.8 / 682.0 | 50.4 / 12.8 | 0 | pass |
| `tbr_hsr_fwd` | full | 273.7 / 491.6 | 88.3 / 17.2 | 0 | pass |
| `tbr_hsr_tx` | full | 239.6 / 315.7 | 32.0 / 7.5 | 0 | pass |
| `tbr_hsr_host` | full | 39.6 / 442.9 | 64.0 / 22.1 | 0 | pass |
| `tbr_hsr_regs` | full | 243.6 / 575.2 | 62.1 / 14.0 | 0 | pass |

Cells, area and utilization of each layout are in `pnr/summary.rst`. Units
past 40,000 cells with a size switch (`tbr_dd`, `tbr_hsr_dd`, `tbr_tx`,
`tbr_gpub`) are laid out at the reduced sizes of `pnr/sizes.mk`. The register
file macros are entered by their pins only: `pnr/macro_pin_strips.tcl` blocks
vias in the open strip beside their pins. Timing repair keeps 50 ps of setup
slack in hand (`SETUP_SLACK_MARGIN` in `pnr/config.mk`), so that hold padding
on the inputs leaves room for what detailed routing adds.

The equivalence checker proves the synthesized netlist of each of the eight
PRP units and its routed netlist equal to the RTL (`make equiv-<unit>`, with
`NETLIST=…` for a routed one, exit 0 for each, 3 to 90 s of proof as
`make equiv-summary` lists them). The routed netlists of `tbr_dd`,
`tbr_gpub` and `tbr_tx` are proved at their layout sizes. The synthesized PRP top passes `gate_smoke` in the simulator
(`make gate-sim`: a trip reaches both LANs in 150.1 ns as a GOOSE frame with
PRP trailer, and a PRP pair reaches the host once, 379 checks) and leaves
reset with every control output known after 1 and 16 reset edges
(`make gate-xreset`), also with the GMII clocks starting 200 ns after the
core clock (`GATE_XRESET_ARGS=+gmii_start_ns=200`).

## HSR ring node

`tbr_hsr` is a doubly attached HSR node in mode H for the same IED SoC. Two
1 Gb/s GMII ring ports forward each other's frames by cut-through once the HSR
tag has arrived and duplicate discard has answered, frames for the node
reach the host once per source and sequence number with the tag and FCS
removed, and host frames leave on both ports with one tag and sequence
number. The specification is `doc/hsr.rst` with the unit sections in
`doc/hsr/`; the register header is `include/tbr_hsr_regs.h`, generated from
`rtl/hsr_regs/tbr_hsr_regs_map.csv` by `dv/scripts/gen_regs.py`.

```
 GMII RX A --> tbr_gmii_rx --> tbr_hsr_parse --+--header, end--> tbr_hsr_dd --verdicts--+
 GMII RX B --> tbr_gmii_rx --> tbr_hsr_parse --+                                         |
   port A words --> tbr_hsr_fwd (A to B) --> tbr_hsr_tx (B) --> GMII TX B                 |
   port B words --> tbr_hsr_fwd (B to A) --> tbr_hsr_tx (A) --> GMII TX A                 |
   both ports   --> tbr_hsr_host receive rings (tag and FCS removed) <--------------------+
                    --> AXI4-Stream RX
 AXI4-Stream TX --> tbr_hsr_host transmit buffers (one sequence) --> tbr_hsr_tx (A), (B)
 tbr_clk: PTP time and ticks        AXI4-Lite --> tbr_hsr_regs --> settings, windows 1 and 2
```

### Features

Every unit is at full size, wired into `tbr_hsr` and tested there:

- Frame rules of mode H with and without a VLAN tag: own unicast, other
  unicast, broadcast, multicast through a 64-bit hash filter, the node's own
  frames removed, untagged frames delivered unfiltered and flagged, LSDU size
  check, port and forwarding enables.
- Duplicate discard for 1,024 nodes in two four-way banks with independent
  hashes and a 16-entry stash, 498-bit entries with one base and windows sent
  on A, sent on B and delivered to the host, the restart rules of `tbr_dd` for
  the host window, aging with a sweep, a read-only header access and a
  frame-end access that writes only for a good frame, both verdicts a fixed
  20 cycles after the request, the table in sixteen one-port
  fakeram7_256x256 macros.
- One forward path per direction with an 8 KiB one-port buffer, admission
  with room for a maximum frame, cut-through from the verdict, the writer
  stopping at 1,536 bytes, stomp with TX_ER of a bad or cut frame that has
  started, drop of one that has not, flush when the egress goes down.
- Transmit per port with the choice at preamble start (an express frame
  first but at most one ahead of a waiting forwarded frame, then forwarded
  and normal in turn), tag insertion with LanId and LSDU size, padding, FCS,
  FCS pass-through of forwarded frames, egress stamps into a 16-entry FIFO,
  and a port down when disabled, in transmit reset or with its clock
  stopped. The transmit MAC is `tbr_tx_mac` with raw and stomped frames as
  parameters.
- Host transmit into an express (4 KiB) and a normal (12 KiB) buffer shared
  by both ports, one 16-bit sequence per frame, size drops, and the stream
  held off while the buffer lacks room for a maximum frame or the oldest
  frame not yet sent on every up port is 32 or more sequence numbers behind.
- Host receive on the two 16 KiB rings of `tbr_regs_ring`, with the tag
  removed on the fly, a header with port, stamp, sequence, path and flags,
  commit order across both rings and AXI4-Stream RX with backpressure.
- AXI4-Lite registers in three windows (node, `tbr_clk`, duplicate discard),
  one response rule for the whole map, 32-bit counters per port that keep an
  event meeting their clear, and an interrupt.

### Use

`make ci` covers the node too: `lint` and `elab` run on `rtl/tbr_hsr.f` with
top `tbr_hsr`, `test` runs the unit tests of `dv/units/hsr_*`, the node tests
of `dv/tb/hsr/` and the three-node ring tests of `dv/tb/hsr_ring/`, and
`check_pcaps.py` decodes every transmitted frame with tshark's HSR dissector.
`make model` runs the node's Murphi models (`dv/murphi/hsr_dd_msg.m`,
`hsr_dd_pipe.m`, described in `doc/hsr/dd_model.rst`). `make synth-hsr`
synthesizes the node with `syn/tbr_hsr.sdc`, and `make synth-hsr_<unit>` one
unit.

### Measured results

The targets are those of the node's plan in `doc/hsr.rst`. Each result is
printed by `make test` in the test named.

| Target | Bound | Measured | Test |
| --- | --- | --- | --- |
| SFD in to SFD out of a forwarded frame, idle egress, untagged | 500 ns | 304.2 ns | `hsr_fwd_latency` (303.1 ns at ±100 ppm in `hsr_fwd_latency_ppm`) |
| the same, VLAN-tagged | 500 ns | 335.8 ns | `hsr_fwd_latency` |
| 64-byte frames at the minimum gap, both directions, clocks 200 ppm apart | no loss within the stated burst | 3,000 frames each way, none lost, forwarded at 0.99980 of the ingress rate | `hsr_line_rate` |
| last host beat to SFD on both ports | 500 ns | 102.1 ns (A), 101.9 ns (B) | `hsr_host_latency` |
| ingress stamp against the exact SFD time | ±4 ns | 1.084 ns | `hsr_stamps` |
| egress stamp against the exact SFD time | ±4 ns | 1.335 ns | `hsr_host_tx` (1.035 ns in `hsr_stamps`) |
| forwarded frame's wait behind express frames | frame on the wire, one express and one normal frame | within the bound, least margin 24.0 ns | `hsr_express_burst` |
| copies of a local frame apart at a receiver | under 32 sequence numbers | 31 | `hsr_host_burst`, `hsr_host_burst_express` |

The 500,000-frame burst of the plan is not simulated. The random mixed test
(`hsr_mix_s1` to `hsr_mix_s3`, from random initial state) loads both ports to
84 to 97 % with host traffic both ways and both AXI4-Stream ports under
backpressure, and `hsr_ring3_closed` and `hsr_ring3_break` run three nodes in
a ring.

The checks of the node, as run by `make ci` in the clean CI run of the table
under Measured results above, and by `make model`, `make synth-hsr` and
`make pnr` in the runs given there:

| Check | Result |
| --- | --- |
| `make lint`, `make elab` | clean for `tbr_hsr` (Verilator `-Wall`, slang, the elaboration check) |
| `make test` | every unit, node and ring test of the node passes except `hsr_ring3_stomp_alien`, a listed known issue; 12,608 transmitted HSR frames decoded by tshark with no fault |
| `make mutants` | 30 rows of the node (M33 to M62): 28 killed, M54 proved equivalent by eqy through a copy of `dv/mutants/equiv.py` that reads the node's file list, M42 waived as equivalent by reading (the second waiver of the table, with M08) |
| `make formal` | `hsr_fwd_order` (k-induction 2), `hsr_host_tx_once` (k-induction 1), `hsr_tx_choice` (k-induction 2) and their reach covers (20, 24 and 16 cycles) pass in the CI set; `doc/hsr/formal.rst` gives sizes and times |
| `make coverage` | the node's units reach 98.7 to 100 % of lines and 98.4 to 100 % of branches (`hsr_regs` lowest in lines, `hsr_tx` in branches), reported with the PRP units as one block; the node's own cover points and a report per block are not yet in the script |
| `make model` | the four Murphi models pass (`hsr_dd_msg` 43 s, `hsr_dd_pipe` 19 s in the run; `doc/hsr/dd_model.rst`) |
| `make synth-hsr` | passes with 47.3 ps to spare (figures above); every node unit passes alone |
| `make pnr` | each node unit passes layout (table above) |

Equivalence of the node's netlists and the gate-level runs have not been run
for the node; the proof of duplicate discard at 4 nodes and an 8-frame window
is not yet written.

## Known issues

One test of `make test`, `hsr_ring3_stomp_alien`, fails and is listed in
`dv/known_issues.txt` (row HSR ring). The lines below are targets not met,
checks not run and weaknesses found by the designers, the verifiers, the
review or by reading. By the tests and the reading done, none of them changes the content
of a frame or hangs the block. The duplicate-discard limits deliver a frame
twice or drop it outside the network and node bounds stated in
`doc/interface/dd.rst`.

| Area | Issue |
| --- | --- |
| synthesis | Synthesis keeps the best of four builds by its own layout estimate, which differs from the ideal-clock timing that decides a run by tens of ps, so a change of text or setting can move a target's slack that much. The limits of fan-out 16 and slew 100 ps steer buffering and sizing and are not bounds: `make synth-prp` keeps 1,342 nets over the fan-out limit (the widest of 64 loads) and 14,387 over the slew limit (the worst at 273 ps), all inside the standard cells' own limit of 320 ps. The worst of these nets in `make synth-prp`, `make synth-hsr` and `make synth-hsr_host` (273, 257 and 242 ps) drive write pins of memory macros, whose library sets a default limit of 227 ps. How many nets pass that limit is not reported, and it was not checked whether the timer applies it to macro pins. `make synth-hsr` meets the core clock with the least margin of the synthesis targets, 47.3 ps. In `tbr_dd` and `tbr_hsr_dd`, synthesis may share the two subtractions of the oldest live time and let `i_tick_ms` into their carry chain (seen in `make synth-dd` and in trial builds of `tbr_hsr_dd` with the slew limit alone), where the comment in `tbr_hsr_dd` says the tick only selects between results. That path meets the clock in every run above (160.6 ps in `make synth-dd`, outside the five worst paths of `make synth-hsr_dd`). `tbr_hsr_host` passes layout with the least setup margin, 39.6 ps at WC, on paths from its inputs that carry hold buffers (30 on the worst, from `i_rx_word`) against a clock tree of some 390 ps at WC. |
| reset | By reading, the write-side reset of each transmit FIFO is formed from the core reset and the lane's flush request and enters the transmit domain's synchronizer of the far reset as a combinational signal, which a clock-crossing check may flag; a glitch there only delays the handshake by a cycle. The ready and valid of a FIFO side are not gated by that side's own reset, so a word can still move at the first edge of a reset; the scoreboard of `async_fifo_*` allows for it. |
| receive | Bursts of one-byte frames with no preamble and a one-byte gap (a frame every 24 ns, far outside the standard) overflow the receive FIFO of `tbr_gmii_rx`, and the subscribed frames behind them are lost (seen in a probe, not in the suite). Runts of two to eight bytes are absorbed (`sub_start_lost`). |
| supervision | The ends of up to three later frames can wait behind a frame whose walk is still running. That holds while a walk ends within 128 cycles of its end word; `gsub_lag` measured up to 102 cycles, and a PDU full of empty nested elements may be slower, which is not proved. The walker's last cut-off arm of the outcome decode can no longer be reached, since no header is read past its parent's end. |
| duplicate discard | A LAN returning with a backlog during a restart delivers the whole backlog again (review V5). A restart is confirmed only once the node has been quiet for 100 ms, so a node that restarts its numbers without that silence has the frames that fall into its old window discarded until then. A pair delayed on both LANs by more than 100 ms is taken for a restart and delivered again, a backlog that returns more than 80 ms after the node stopped can leave a trial that a later restart confirms, and a restart within 20 ms of the old stream's last out-of-window copy can meet that copy's trial; no test covers these limits. A restart with a LAN skew of 64 frames or more delivers the late LAN's copies again. Raising the forget time can bring back an entry that had expired until the sweep removes it. |
| proofs | `dd_first` and `dd_once` reach one request per port from their start state. One valid entry per node is assumed in the unit proofs and checked only by a simulation assertion. `tx_stale` holds two queued descriptors per LAN only in the long run, and presets are outside it. The Murphi message model `dd_msg` took 354 s in `make model` under load, over the five-minute aim (233 s alone). |
| transmit | The worst trip-to-SFD by the units' stated bounds is 390.4 ns of 400 ns. |
| registers | Time stamps are whole nanoseconds, so `ts_read` returns no fraction. There is no global enable or soft reset register. |
| coverage | Functions in packages (`tbr_regs_pkg.sv`, `tbr_tx_pkg.sv`) get no line or branch points in Verilator, so their arms are not measured. A case arm that ends in `return` inside a function is not counted either, which is why the publisher's read-back functions assign a result and return once. |
| HSR ring | A frame whose source MAC is no node of the ring and that arrives with a bad CRC (a bit error in its source address, or a frame of a source that has left the ring or stands behind a RedBox) is started by cut-through and stomped again at every node, and no node takes it as its own, so it goes round without end (`hsr_ring3_stomp_alien`, listed in `dv/known_issues.txt`; review record N2). Marking a bad frame at its end would bring back review finding H1; the fix needs a rule that recognizes a stomped frame on its next pass. |
| HSR forwarding | A frame whose end arrives before its forwarding verdict (words less than three cycles apart, only while a receive FIFO empties a backlog) is dropped and counted. A frame forwarded and then flushed before it is sent still marks the other port's window. A flush cuts a started frame with no end word, and the transmit port closes it. The 500,000-frame line-rate burst of the plan is not simulated (`hsr_line_rate` runs 3,000 frames each way). |
| HSR host receive | A frame whose start word arrives before the previous frame's host verdict (22 cycles after its end, only with gaps under the standard minimum) is dropped whole. |
| HSR duplicate discard | The restart limits of `tbr_dd` hold for the host window: a copy more than a window behind a new stream that is not yet confirmed is delivered a second time (`hsr_dd_restart_m3`). QUIET and TRIAL_LIFE are fixed constants. The message model allows one fault per run; two cases that need two faults in one run (a host mark for an unstored copy decided as a second copy, and a main-window decision that leaves the trial open) were not reached (`doc/hsr/dd_model.rst`). |
| HSR testbench | The node model checks the transmit choice through the specification's two waiting bounds, not the exact choice order, and the relative timing of a header and a frame end within about 25 byte times. It runs no aging sweep. Host frames of 14 or 15 bytes with 0x8100 at bytes 12 and 13 are not sent, because tshark takes the tagged frame as malformed. |
| HSR checks | The duplicate-discard proof of the node (each source and sequence at most once per port and to the host, the first admitted copy forwarded, at 4 nodes and an 8-frame window), equivalence of the node's netlists and the node's gate-level runs are not done. `dv/mutants/equiv.py` cannot elaborate an HSR unit, so the proof of M54 ran through a copy that reads the node's file list. The coverage script reports the node's units in one block with the PRP units and has no cover points of the node yet. |
| testbench | A reference model check of RCT numbers of host frames in the all-paths test compares the two LANs only. Which sweep visits which set after reset is not specified, so AGED_OUT and STASH_USED are compared only where no sweep can act. The transmit unit tests write their captures under `build/test/` whatever build folder is given, and `dv/mutants/run.py` runs only through make. `tx_frames_sfd` reads TX_FRAMES with the handshake on the second core edge after the SFD, while `doc/interface/tx.rst` promises the count from the first. The model of the PRP testbench decides duplicate discard in the order in which the two receive drivers report frame ends, so frames of both LANs ending on one edge need the care that `rx_dd_same_cycle` takes. In `hsr_reset_rx_a` and `hsr_reset_rx_b`, a frame that starts in the first receive cycle after the reset is still taken with one cycle to spare; were it ignored, the model would report the next frame as unexpected. The at-most-once assertions of `tbr_dd` are off in the cycle that picks the watched pair; the bound stream assertions of the top-level testbench cover that cycle. |
