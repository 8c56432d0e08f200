# Goldfield-TOE

This repository holds two blocks for a trading NIC, each usable alone, in
SystemVerilog for ASAP7 at 390.625 MHz in one clock domain: the order-entry
TCP engine `gft_toe` and the market-data feed handler `gft_feed`. They share
`rtl/common` and the receive PCS and MAC.

Goldfield-TOE is a single-port order-entry TCP engine for 25GBASE-R and
10GBASE-R. It keeps 32 established sessions, holds every committed message in a
64 KiB retransmit pool, and transmits speculatively: the start block of an
order frame goes out while the strategy is still deciding, and an aborted frame
ends in a 64b/66b error block that no receiver accepts.

```
 strategy -arm/late/commit/abort-> tcp_tx -> tx_arb -> tx_frame -> mac_tx -> pcs_tx -> gearbox TX
                                     |                   ^   ^
                                     +----> tx_pool -----+   +-- templates, header images
 host <-AXIS- slowpath <---------------------------------------+ (host frames to send)
 gearbox RX -> pcs_rx -> mac_rx -> tcp_rx -> rx_buffer -AXIS-> strategy
 AXI4-Lite <-> regs <-> session_table
```

## Engine features

- Clause 49 64b/66b PCS in both directions: block lock by slip, the
  x^58+x^39+1 scrambler, the transmit and receive state machines (one block of
  look-ahead on receive), the BER monitor at both speeds, and Clause 46 fault
  detection and signaling for local and remote faults.
- MAC with CRC-32 at 8 bytes per cycle, start in lane 0 or 4, minimum gap, no
  block sequence that a Clause 49 receiver rejects (no start block directly
  after an error block, no error block directly after a terminate block), a
  length guard that ends any frame past the longest one with an error block,
  and dropping of runts, oversize frames and code errors.
- Order frames from 16 templates of 32 to 512 bytes with up to four late
  fields anywhere in the message, its last byte included, a compensation field
  that keeps the TCP checksum written at arm time valid, and two banks of late
  registers.
- Abort at any point before the commit point, by the strategy, a late miss, a
  missing commit, a link fault or a session teardown. Sequence space is
  consumed only at the commit point, and a committed order cut by a link fault
  goes out again as soon as the link is back, even behind unacknowledged
  messages.
- 512-cell retransmit pool with per-session lists and quotas and a write
  ownership tag per reservation, RTO with backoff, fast retransmit, recovery
  and window probes.
- TCP receive at line rate with tuple match, checksum checks, eight held
  out-of-order segments with one duplicate ACK each that keeps the window of
  the frame before (so the peer counts it), window updates judged on the
  scaled window the peer is told, and in-order delivery on an AXI4-Stream.
- Slow path for SYN, FIN, RST, ARP and ICMP, host frames to send, session
  activation, drain, freeze and remove (removes wait in the background), and
  an AXI4-Lite register map.

## Feed handler

The feed handler `gft_feed` receives one set of up to 8 MoldUDP64 feeds that
the exchange sends twice, on lines A and B, and gives the strategy every
message once and in order on a 128-bit AXI4-Stream, or a gap marker where a
message could not be recovered. Packets in order are cut through while they
arrive, and a packet that ends bad is cancelled on the stream. Packets above a
gap wait in a 64 KiB store, and messages that both lines lost are asked for
again from the exchange's retransmission server. Its top level, file list
(`rtl/gft_feed.f`), register header (`sw/gft_feed_regs.h`), documents
(`doc/feed`) and tests (`dv/feed`) are its own.

```
 gearbox RX A -> pcs_rx -> mac_rx -> feed_parse A --+---------- live A ---+
 gearbox RX B -> pcs_rx -> mac_rx -> feed_parse B --+---------- live B ---+
                                       |    |       +-> feed_store -------+
                                       |    +-- routes, verdicts -> feed_decide (feed state, gaps, timers)
                                       +-> feed_host -AXIS-> host          |
 strategy <-AXIS- feed_out (mux, 2 KiB FIFO, 128-bit message splitter) <---+
 feed_request -> feed_tx A/B -> gearbox TX A/B        AXI4-Lite <-> feed_regs
```

- Two 10GBASE-R or 25GBASE-R lines with the engine's receive PCS and MAC, and
  a transmitter per line for requests and host frames with Clause 46 fault
  signaling and a flush of frames queued for a faulted line.
- Feed match on each line's multicast group and port, or on the unicast
  response address by session, with IPv4 and UDP checksum checks and an
  optional 802.1Q tag.
- A decision per packet while its header arrives (duplicate, cut through,
  store, drop) in a three-stage pipeline with an interlock, and a standby copy
  of the range in flight from the other line, so a bad cut-through copy costs
  no request.
- Front and held chains of stored packets, joined in one step, and a
  splitter that skips what was already delivered, so overlapping copies and
  server answers with other boundaries come out once.
- Gap wait, requests with retries that alternate lines and avoid a faulted
  line, gap markers for what is lost, quotas per feed and a reserve for the
  packet that fills a gap.
- Heartbeats, session end (the messages missing below it recovered by the
  gap rules before its marker), session mismatch, and the host commands
  enable, disable, set expected and learn, applied between packets.

| Document | Contents |
| --- | --- |
| [doc/feed/interface.rst](doc/feed/interface.rst) | Ports, message stream, routes and recovery rules, registers, targets |
| [doc/feed/design.rst](doc/feed/design.rst) | Units, their contracts and their design notes |
| [doc/feed/design_review.rst](doc/feed/design_review.rst) | Plan review and model findings and the tests that cover them |
| [doc/feed/testplan.rst](doc/feed/testplan.rst) | Top-level testbench and tests |
| [doc/feed/known_issues.rst](doc/feed/known_issues.rst) | Failing tests, missed targets, weaknesses |
| [doc/feed/models.rst](doc/feed/models.rst) | Route and link model |
| [doc/feed/formal.rst](doc/feed/formal.rst) | Store cell checks |
| [doc/feed/mutants.rst](doc/feed/mutants.rst) | Mutation run |
| [sw/gft_feed_regs.h](sw/gft_feed_regs.h) | Register header for software |

Measured results of the feed handler (`make test` runs every test below on
the simulator; each figure is printed by its test):

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Latency, 25G, in-order packets, output idle, `tready` high | message's last transfer at most 16 cycles after the block with its last byte; packet's last message at most 16 cycles after the FCS block | 20 cycles for a message, 19 for a packet's last message (missed, see known issues) | `make test` (`test_inorder`, `test_targets.test_latency_25g`) |
| Throughput, 25G, both lines with the same back-to-back packets for 8 feeds, messages of 12, 17 and 25 bytes and a 12 to 512 mix, `tready` high | every message once and in order, nothing stored or requested beyond the skew | every message once, no refusal, no request, no gap; only standby copies of the other line stored | `make test` (`test_fd02`, `test_targets.test_throughput_25g`) |
| Skew, 25G, B 10 µs behind A at full load, 1% of packets lost on A alone | every lost packet filled from B, no request | 8 of 8 lost packets filled from B, 0 requests | `make test` (`test_targets.test_skew_25g`) |
| Random run, 25G, 8 feeds, random loss and FCS errors per line, skew, heartbeats, server answers with other boundaries and lost answers | at least 20,000 packets per line; stream equals the exchange's with gap markers exactly where nothing delivered; store empty at the end | 20,009 and 20,034 packets, 49,869 messages, 108 cancelled packets, 513 requests, 761 answers, no gap marker needed, store empty | `make test` (`test_random.test_random_25g`) |
| Worst setup slack, whole feed handler, ASAP7 slow corner, 2.56 ns | 0 ps | +780.9 ps, 0 failing endpoints, 216,801 cells, 8 one-port and 14 register-file macros | `make synth-feed` |
| Line and branch coverage of `rtl/feed`, checkers excluded | 90% each, and every cover point of the test plan | 98.8% of lines (2,647 of 2,679), 98.8% of branches (873 of 884), assertions on, every folder also from one random initial state, every run passed but the 4 runs of the two latency tests (known issues); 101 of 102 cover points hit (the full-store refusal missed, see known issues) | `make coverage` |
| Mutants killed | 30 rows, survivors tested or proved, at most 2 waived | 49 rows (30 drawn, 19 at the lines of the decision-unit, output and store mends), every row applied: 49 killed, none waived | `make mutants` |
| Store cells never lost or duplicated, 8 cells | proof | bounded at 15 to 16 cycles, the reader's properties at 18, 5 of 5 feed_store tasks pass (see known issues) | `make formal` |
| Route and link model, decision-pipeline model | pass | route model at one and two server answers, 381,340 and 908,843 states; pipeline model in three configurations, 662,506, 196,769 and 1,164,696 states, no error (the last one went past the target's limit of 600 s on a loaded machine and was run again alone, see the known issues) | `make model` |

`make test` runs 397 feed tests, 138 in the 8 unit folders and 259 in the 38
top-level modules. In the last run 395 passed, and the two latency tests
failed as known issues. The proof rows were measured on the merged design
with the line queues, the host-command flush and the session-end marker from
a timer event, before five later mends of the decision unit (the lost mark of
a store refusal, LEARN on packets still being stored, host commands merged
per feed, the gap below a session end left to the gap rules, and the drops
after a feed ended or was disabled), which the proofs do not reach. The
other rows come from this design.

## Engine documents

| Document | Contents |
| --- | --- |
| [doc/interface.rst](doc/interface.rst) | Ports, timing, strategy protocol, registers, ordering rules |
| [doc/design.rst](doc/design.rst) | Microarchitecture |
| [doc/design_review.rst](doc/design_review.rst) | Plan review findings and the tests that cover them |
| [doc/testplan.rst](doc/testplan.rst) | Top-level tests |
| [doc/known_issues.rst](doc/known_issues.rst) | Failing tests, missed targets, missing features, weaknesses |
| [doc/models.rst](doc/models.rst) | Protocol models |
| [doc/formal.rst](doc/formal.rst) | Formal proofs |
| [doc/mutants.rst](doc/mutants.rst) | Mutation run |
| [tools/README.rst](tools/README.rst) | Tools, versions and which one runs each step |
| [sw/gft_toe_regs.h](sw/gft_toe_regs.h) | Register header for software |

## Build and test

The test command is

```
make lint test elab coverage formal mutants
```

It covers both blocks. `.ci/run` installs what the build needs, with the
Python packages in a virtual environment in the build folder, and runs it.
`make synth` (the engine), `make synth-feed` (the feed handler), `make model`
and `make pnr` (layout of each engine unit, equivalence of the routed
netlists and a gate-level test) run outside CI. File lists are in `rtl/*.f`
(`gft_toe` and `gft_feed`), the engine's unit tests in `dv/unit` and top-level
tests in `dv/top`, the feed handler's in `dv/feed/unit` and `dv/feed/top`. The
tools behind each step and their versions are in
[tools/README.rst](tools/README.rst).

## Engine measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Arm to start block taken, idle line, 25G | 3 cycles | 2 cycles | `make test` (`test_latency`) |
| Arm to start block, 10G, after the first slot at or after the arm | 3 cycles | 3 cycles at most, all five phases | `make test` (`test_latency`) |
| Late word to its block on the interface | 2 cycles | 2 cycles, both speeds | `make test` (`test_latency`) |
| Line fill, 32 sessions of 128-byte orders, 10 µs round trip, 25G | 95% | 99.05%, no retransmission, orders on all 32 sessions | `make test` (`test_throughput`) |
| Random run of 5,000 arms, 30% aborts, 25G | no accepted aborted frame, no gap or duplicate | 5,000 accepted over 32 sessions, none refused, 1,500 given an abort, 3,608 committed, 1,024 arms in or up to two cycles after an abort cycle, no aborted frame accepted by the peer, no gap or duplicate, tshark clean, pool back to 512 cells | `make test` (`test_random`) |
| Random run of 1,000 arms, 30% aborts, 10G | as at 25G | 1,000 accepted, none refused, 721 committed, no aborted frame accepted, no gap or duplicate | `make test` (`test_random_10g`) |
| Random runs with link faults, slips, high BER, drains, freezes and removes | as above, every outcome | 25G: 1,500 accepted, 1,059 committed, every outcome seen; 10G: 400 accepted, 272 committed; cut committed frames reach the peer once, pool back to 512 cells | `make test` (`test_random_faults`, `test_random_faults_10g`) |
| Longest ACK wait while orders fill the line and the peer sends data on every session | `ACK_BOUND` plus one frame | 299 cycles at 25G and 340 at 10G with `ACK_BOUND` 256, none late | `make test` (`test_range_ack_bound`) |
| Worst setup slack, whole engine, ASAP7 slow corner, 2.56 ns, 50 ps setup uncertainty | 0 ps | +401.5 ps, 0 failing endpoints, 291,456 cells (built for speed) | `make synth` |
| Line and branch coverage, checkers and RAM models excluded | 90% each, and every cover point of the test plan | 98.6% of lines (4,824 of 4,891), 98.6% of branches (1,402 of 1,422), every run passed with assertions on, every unit folder also from one random initial state and the top level from three; 354 of 354 cover points hit | `make coverage` |
| Mutants killed | 30 rows, survivors tested or proved, at most 2 waived | 44 rows (30 drawn, 14 at the mended transmit lines), every row applied: 43 killed, 1 proved equivalent (M20), none waived | `make mutants` |
| Formal proofs | pass | 7 engine tasks: frame termination and block-sequence rules by induction for any frame builder input, pool free side by induction at 8 cells, whole pool by induction at 4 cells and bounded at 15 cycles at 8 cells; 6 passed in one run at a load of 25 to 30, where the bounded pool task hit its 30-minute limit, and it passed in 403 s run again alone | `make formal` |
| Elaboration of the whole engine | no unintended latch, combinational loop, undriven or multiply driven net | none found | `make elab` |
| Protocol models | pass | 5 of 5 runs | `make model` |
| Units laid out with every net routed, no DRC, no negative slack at either corner, routed netlist equal | every unit | 22 of 23 units meet every check and all 23 are equal to their RTL; the header unit misses setup by 53.2 ps and hold by 2.3 ps; the pool's two parts and the fetch were laid out against the current port budgets, the other units against earlier ones, see Layout | `make pnr` |
| Synthesized netlist from unknown state, one top-level test | pass | passed in 923 cycles on the 291,456-cell netlist of `make synth`, control outputs known from reset | `make gate` |

`make test` runs 320 engine tests, 195 in the 14 unit folders and 125 in the
71 top-level modules, and all 320 passed in the last run. `make coverage` runs
the same tests under Verilator with assertions on, every unit folder again
from one random initial state and the top level from three. The test and
coverage rows come from runs of `make test` and `make coverage` of both blocks
on this design. The rows of `make mutants`, `make formal` and `make elab` come
from runs of those targets for the engine alone, on the design with the
transmit mends and for the mutants also the arbiter's host age, described in
the mutation run and the formal proofs documents. The last `.ci/run` on a
clean clone of this design ran both blocks' lint, tests, elaboration,
coverage, proofs and mutants in 77 minutes on eight cores, past the 30
minutes that CI aims at.

## Status

The engine is at release 1.0, with later fixes, each with a test that failed
before it: the start lane of host frames, the retransmission of a cut
committed order, a frame-length guard in the transmit MAC, short host frames
at 10G, a line written into a valid template (the template is now invalid
until its next commit), arms right after an abort (the released cells count
as free from the cycle after the abort) and an order armed in the cycle a
waiting order is dropped. No known issue
of the engine is a data corruption or a hang.
[doc/known_issues.rst](doc/known_issues.rst) lists the checks that stay
bounded or outside CI and the known weaknesses.

The feed handler is built whole at its top level: every unit is in RTL, wired
into `gft_feed` and exercised by the top-level tests, and `make synth-feed`
meets the clock. It is not released. It misses its 25G latency target by 4
cycles, it has not been laid out, and its store proof is bounded.
[doc/feed/known_issues.rst](doc/feed/known_issues.rst) lists these and the
known weaknesses.

## Layout

`make pnr` takes each unit of the engine alone through synthesis, place and
route and an equivalence check, and then runs `make gate`. One layout run takes
at most 40,000 synthesized cells and the whole engine is far past that, so it
is laid out unit by unit. The frame builder, the transmit TCP unit, the
retransmit pool and the receive buffer are past it too, so their parts are laid out instead, and their
own modules only connect those parts. Every unit uses the one design config
`syn/pnr/config.mk` for the ASAP7 platform of OpenROAD-flow-scripts and the
one constraint file `syn/pnr/unit.sdc`. The few settings that differ per unit
(core utilization, aspect ratio, placement density, a bound on the skew of the
unit's clock tree and the hold repair margin) are columns of
`syn/pnr/units.txt`.

A path between two units is cut at the unit ports, and each unit is laid out
against its own share of it. `syn/pnr/budgets.tcl` gives every unit port, or
group of its bits, a boundary time after the clock edge. The unit that drives
the port must settle it by then, so its output delay is the rest of the
2,560 ps period, and every unit that reads it has the time from there to the
period less the setup uncertainty, which is its input delay. The driving and
the reading units carry the same figure, so the shares of a path add up to the
period however many units it crosses. The longest such chain is the transmit
last stage, which runs from the merge register of the late-field unit through
the frame control, the MAC and the PCS to the block register in one cycle.
Unit ports that are ports of the engine take the delays of `syn/gft_toe.sdc`,
which are 1,100 ps on the strategy arm, late word, commit and abort inputs and
512 ps on the other inputs and outputs, with 20 ps as the earliest change. A
port that no row names carries a constant or is read by nothing in the engine.

The figures come from the engine itself. `tools/budgets.sh` synthesizes it
with the 23 units kept as modules, times that netlist at the unit ports under
the block constraints and writes `budgets.tcl`. It is run by hand
(`bash tools/budgets.sh build/budgets`, 5 to 12 minutes on two cores) after
any change of the RTL, the unit list or the block constraints. That timing has
an ideal clock and no wire delay, but every net between units is given 100 ps
from its driver to its loads in other units. This stands for what a crossing
costs two separate layouts: a buffer at each port, the wire between them and
the spread of the two clock trees. The boundary lies in the middle of the
crossing, and the room that is left between the net's latest arrival and its
earliest requirement is split so that both sides keep about the same share of
their own delay in hand. For example, the MAC's frame-end signal to the frame
control leaves the MAC 694 ps after the edge in the synthesized engine and,
with the crossings on the paths behind it, is needed by 1,487 ps, so its
boundary is 1,059 ps. A path from an input straight to an output of a unit
gets at least its two half crossings, which it needs for its two port buffers.
Inverters and buffers that synthesis placed between units stand on one wire of
the RTL and do not split a net, while the gates of the engine's own between
units (the OR of the event lines into the registers) take their delay out of
the driving unit's share.

In the engine every register hangs on one balanced clock tree, so the register
at the far end of a port path sees the clock about as late as the unit's own
registers do. The tree of a large unit reaches its registers some hundreds of
picoseconds after the clock edge, so the ports are timed against the unit's own
tree once it is built. The hook `syn/pnr/port_clock.tcl` runs after clock tree
synthesis, finds the unit's earliest and latest flip-flop clock pins, and reads
the SDC again so that each port delay counts from the clock's arrival at one of
them (`-reference_pin`), at each corner. Input hold and output setup count from
the earliest leaf, input setup and output hold from the latest, so the far
register may sit anywhere on a tree as wide as the unit's. Before the tree the
clock is ideal and the delays count from its edge. The hook also runs the
timing repair that the flow would otherwise run straight after the clock tree,
because that repair would pad the inputs for hold against the ideal clock.
Every port path of a unit thus pays the spread of its own tree. The tree
builder spends skew on timing unless it is bounded, so the units whose first
layout missed at their ports (the pool, now both of its parts, the template
unit, the receive store and the header unit) have their tree held to 15 ps of skew (`CTS_MAX_SKEW`).

`rst_n` of a unit is the engine's synchronized reset, which clears every flop
asynchronously. Before the clock tree it has no buffers and is not timed. Once
the tree is built, the hook's second reading of the SDC makes it a synchronous
input against the clock. Half the period (1,280 ps after the latest leaf) goes
to the engine's distribution from the synchronizer to the unit, and the rest to
the unit's own reset tree and the recovery time of its flops, so recovery and
removal are timed at both corners and repaired with the other paths. At the
engine level `make synth` times the release from the synchronizer to every
flop as a recovery check (+2,155.2 ps at worst in the last run), but its
netlist has no buffer tree on the reset, so that checks the logic on the way
and not the tree. The distribution between the units is not laid out, because
the engine is not assembled from its routed units (see the known issues).

Both constraint files set a clock uncertainty of 50 ps for setup and 20 ps for
hold, with the reasons beside the values. The clock is divided down from the
SerDes and has about 20 ps of cycle jitter, and the skew between the unit trees
and the on-chip variation, which the corner libraries do not model, take
another 30 ps. A hold check sees the same edge at both ends, so it keeps only
the 20 ps of skew and variation. Hold is repaired to 10 ps past its uncertainty
(`HOLD_SLACK_MARGIN` in `syn/pnr/config.mk`, 25 ps in the register unit),
because the wires of detailed routing, which no repair follows, can take that
back. Every slack below is
after the uncertainty.

RAM macros are placed by `syn/pnr/macros.tcl` in columns from the left core
edge, mirrored so that their pins face the core, with a 30 um channel between
columns. Both macro kinds have their signal pins along one edge, just off their
own M4 power straps, and the router reaches them cleanly only where that edge
meets the routing tracks in the right way. A column along the right edge,
turned to face left, left about 900 spacing and short violations at those pins
in the slow path. In the pool, columns that the macro placer had moved onto its
own grid still had about 2,600 violations after five router passes, when that
run was stopped. So the pins of each column stand in one line, a whole
multiple of 0.576 um (the common pitch of the M3 to M7 tracks) away from the
pin line of the first slow-path column, which routed clean, and every macro is
placed there exactly.

`syn/pnr/check_layout.py` reads the flow's reports and fails a unit
whose synthesized netlist is over 40,000 cells, or that has an unrouted net, a
router DRC or antenna violation, a negative setup or hold slack at either
corner or an equivalence check that does not end equal. The slacks of each
corner come from `syn/pnr/corner_slacks.tcl`, which the layout script runs on
the final database with its extracted parasitics.

The last run of the layout script of `make pnr` over all units, then 22 with
the pool whole, ran three units at a time with `NUM_CORES=2` on a shared
machine. Twenty units met every check, and every routed netlist was proved
equal to its RTL. The pool was then split into its cell store
(`tx_pool_cells`) and its session lists (`tx_pool_lists`), the fetch
(`tx_fetch`) was changed to ask for pool reads from its registers alone, and
the port budgets were generated again. Those three units were laid out alone
against the new budgets, two at a time, and their rows are from those
layouts. The other rows are from layouts against the earlier budgets, and
those units were not laid out again. Two units were laid out a second time after a miss,
with changed layout settings, and their rows are from that second layout.
The arbiter (`tx_arb`) was laid out once more, alone, after a later change of
its RTL (a yielded host frame keeps its wait age), and its row is from that
layout. The register unit missed hold at the fast corner by 4.8 ps and then
met it with hold repaired 25 ps past the uncertainty (`HOLD_SLACK_MARGIN`).
The header unit missed setup at the slow corner by 141.3 ps and, with its tree
held to 15 ps of skew and a placement density of 0.70, still misses. Cells
are counted in the synthesized netlist and in the routed layout (buffers and
tie cells included, fill cells left out). Slacks are at 2,560 ps after the
clock uncertainty, and the wall time of a unit includes its synthesis and its
equivalence check.

| Unit | Cells, synthesized | Cells, routed | Macros | Router DRC | Setup slack, slow (ps) | Hold slack, slow (ps) | Setup slack, fast (ps) | Hold slack, fast (ps) | Equivalence | Wall time |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | ---: |
| pcs_tx | 897 | 1,194 | 0 | 0 | +82.1 | +49.7 | +521.1 | +16.2 | equal | 1 min |
| mac_tx | 3,343 | 3,979 | 0 | 0 | +63.7 | +39.1 | +117.8 | +14.1 | equal | 1 min |
| tx_template | 15,365 | 23,689 | 1 | 0 | +70.2 | +49.6 | +129.0 | +12.9 | equal | 7 min |
| tx_header | 9,004 | 31,643 | 1 | 0 | -53.2 | +10.3 | +238.2 | -2.3 | equal | 5 min |
| tx_late | 3,486 | 4,766 | 0 | 0 | +140.3 | +45.8 | +332.6 | +12.0 | equal | 3 min |
| tx_fetch | 4,469 | 6,666 | 0 | 0 | +63.3 | +51.5 | +131.0 | +11.0 | equal | 1 min |
| tx_block | 2,486 | 4,176 | 0 | 0 | +75.4 | +45.9 | +130.4 | +8.6 | equal | 2 min |
| tx_pool_copy | 4,006 | 5,487 | 0 | 0 | +226.2 | +43.1 | +372.0 | +11.1 | equal | 1 min |
| tx_frame_control | 5,146 | 10,822 | 0 | 0 | +25.1 | +30.2 | +99.3 | +10.1 | equal | 2 min |
| tcp_tx_arm | 8,349 | 20,582 | 0 | 0 | +58.5 | +32.9 | +144.9 | +10.4 | equal | 12 min |
| tcp_tx_status | 8,632 | 19,074 | 0 | 0 | +16.8 | +40.7 | +73.0 | +14.0 | equal | 8 min |
| tcp_tx_timer | 29,032 | 51,135 | 0 | 0 | +66.1 | +54.4 | +129.9 | +10.8 | equal | 5 min |
| tx_pool_cells | 19,610 | 38,409 | 12 | 0 | +32.3 | +56.4 | +88.1 | +12.0 | equal | 4 min |
| tx_pool_lists | 26,090 | 39,149 | 12 | 0 | +96.1 | +49.2 | +410.8 | +10.9 | equal | 4 min |
| tx_arb | 9,704 | 13,188 | 0 | 0 | +53.1 | +47.0 | +130.4 | +12.3 | equal | 2 min |
| pcs_rx | 1,857 | 2,391 | 0 | 0 | +244.7 | +27.5 | +338.9 | +10.3 | equal | 1 min |
| mac_rx | 1,676 | 2,209 | 0 | 0 | +616.1 | +43.8 | +684.4 | +10.6 | equal | 1 min |
| tcp_rx | 30,549 | 71,781 | 0 | 0 | +119.2 | +43.8 | +204.8 | +9.4 | equal | 20 min |
| rx_store | 24,166 | 35,637 | 3 | 0 | +64.2 | +46.4 | +131.8 | +12.7 | equal | 18 min |
| rx_window | 19,007 | 33,004 | 0 | 0 | +80.7 | +48.0 | +486.1 | +11.4 | equal | 24 min |
| slowpath | 13,355 | 17,288 | 6 | 0 | +47.3 | +56.0 | +241.8 | +12.8 | equal | 11 min |
| session_table | 20,670 | 42,491 | 0 | 0 | +33.2 | +55.4 | +228.3 | +12.3 | equal | 13 min |
| regs | 12,856 | 30,963 | 0 | 0 | +52.5 | +22.4 | +242.5 | +0.4 | equal | 4 min |

One unit misses, and the known issues list it. The header unit
(`tx_header`) misses setup at the slow corner by 53.2 ps on a path from
the frame control's build command straight to the first header word for the
block unit, which its budget gives 619 ps, and hold at the fast corner by
2.3 ps on a configuration input. Its core is used to 4% so that its edge holds
its pins, and the path crosses it in a chain of buffers.

The pool's read path runs from the fetch's read request across the cell store
to the address and enable pins of its eight RAM macros. The fetch drives the
request from its registers alone, so its boundary lies at 1,378 ps and the
cell store has the rest of the cycle for the path. The worst setup path of the
cell store is the session lists' busy flags, which pass straight through it
to the transmit status.

`make gate` runs one top-level test on the full synthesized netlist of
`make synth` with the ASAP7 cell models and our macro models, starting from
unknown register values: an order through the strategy port, the PCS, MAC and
peer model, with its acknowledgment. The control outputs are checked as
known while reset is held and in the four cycles after it ends. The last
run, on the 291,456-cell netlist of `make synth` of this design, passed in
923 cycles with no error and took 5 minutes.
[tools/README.rst](tools/README.rst) names the tools of these steps.
