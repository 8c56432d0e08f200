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
| Worst setup slack, whole feed handler, ASAP7 slow corner, 2.56 ns, 50 ps setup uncertainty | 0 ps | +745.0 ps, 0 failing endpoints, 214,939 cells, 8 one-port and 14 register-file macros | `make synth` (`make synth-feed`) |
| Units laid out with every net routed, no DRC, no negative slack at either corner, routed netlist equal | every unit | 25 of 25 units meet every check, all 25 equal to their RTL | `make pnr` |
| Synthesized netlist from unknown state, one top-level test | pass | passed in 1,020 cycles on the 214,939-cell netlist of `make synth`, control outputs known from reset | `make gate-feed` (run by `make pnr`) |
| Line and branch coverage of `rtl/feed`, checkers excluded | 90% each, and every cover point of the test plan | 98.8% of lines (2,666 of 2,698), 98.8% of branches (873 of 884), assertions on, every folder also from one random initial state, every run passed but the 4 runs of the two latency tests (known issues); 101 of 102 cover points hit (the full-store refusal missed, see known issues) | `make coverage` |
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
`make synth` (both blocks; `make synth-engine` and `make synth-feed` for one),
`make model` and `make pnr` (layout of each unit of both blocks, equivalence of
the routed netlists and a gate-level test of each block) run outside CI. File lists are in `rtl/*.f`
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
| Worst setup slack, whole engine, ASAP7 slow corner, 2.56 ns, 50 ps setup uncertainty | 0 ps | +339.4 ps, 0 failing endpoints, 291,224 cells (built for speed) | `make synth` |
| Line and branch coverage, checkers and RAM models excluded | 90% each, and every cover point of the test plan | 98.6% of lines (4,832 of 4,899), 98.6% of branches (1,404 of 1,424), every run passed with assertions on, every unit folder also from one random initial state and the top level from three; 354 of 354 cover points hit | `make coverage` |
| Mutants killed | 30 rows, survivors tested or proved, at most 2 waived | 44 rows (30 drawn, 14 at the mended transmit lines), every row applied: 43 killed, 1 proved equivalent (M20), none waived | `make mutants` |
| Formal proofs | pass | 7 engine tasks: frame termination and block-sequence rules by induction for any frame builder input, pool free side by induction at 8 cells, whole pool by induction at 4 cells and bounded at 15 cycles at 8 cells; 6 passed in one run at a load of 25 to 30, where the bounded pool task hit its 30-minute limit, and it passed in 403 s run again alone | `make formal` |
| Elaboration of the whole engine | no unintended latch, combinational loop, undriven or multiply driven net | none found | `make elab` |
| Protocol models | pass | 5 of 5 runs | `make model` |
| Units laid out with every net routed, no DRC, no negative slack at either corner, routed netlist equal | every unit | 20 of 23 units meet every check and all 23 are equal to their RTL; under the port budgets generated from this design the receive TCP unit misses setup by 107.8 ps at the slow corner, and the transmit timer and the pool's session lists miss hold at the fast corner by 3.6 ps and 2.5 ps, see Layout | `make pnr` |
| Synthesized netlist from unknown state, one top-level test | pass | passed in 923 cycles on the 291,224-cell netlist of `make synth`, control outputs known from reset | `make gate` |

`make test` runs 320 engine tests, 195 in the 14 unit folders and 125 in the
71 top-level modules, and all 320 passed in the last run. `make coverage` runs
the same tests under Verilator with assertions on, every unit folder again
from one random initial state and the top level from three. The test and
coverage rows of both blocks come from one `.ci/run` on a clean clone of this
design, whose time and commit are given in the known issues (CI time). The rows of
`make mutants`, `make formal` and `make elab` come from runs of those targets
for the engine alone, on the design with the transmit mends and for the
mutants also the arbiter's host age, described in the mutation run and the
formal proofs documents.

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
meets the clock, and `make pnr` lays out each of its units. It is not
released. It misses its 25G latency target by 4 cycles, and its store proof is
bounded.
[doc/feed/known_issues.rst](doc/feed/known_issues.rst) lists these and the
known weaknesses.

## Layout

`make pnr` takes each unit of both blocks alone through synthesis, place and
route and an equivalence check, and then runs `make gate` and `make gate-feed`.
It runs every unit and both gate-level tests to the end, and fails if any of
them fails. One layout run takes at most 40,000 synthesized cells and both
blocks are far past that, so they are laid out unit by unit, at full size. In
the engine the frame builder, the transmit TCP unit, the retransmit pool (its
cell store `tx_pool_cells` and its session lists `tx_pool_lists`) and the
receive buffer are past it too, so their parts are laid out instead, and their
own modules only connect those parts. In the feed handler the same holds for
the decision unit (its events, route and queues `feed_decide_events`, its
pipeline and its timers) and the packet store (its RAM part, the two writers,
the reader, the cell counts, the list control and the four banks of cell
links). The receive PCS, MAC and parser and the transmitter of each line are
units of their own, named by line (`_a`, `_b`). Every unit uses the one design
config `syn/pnr/config.mk` for the ASAP7 platform of OpenROAD-flow-scripts and
the one constraint file `syn/pnr/unit.sdc`. Each block has its unit list
(`syn/pnr/gft_toe.units`, `syn/pnr/gft_feed.units`), whose rows name the
unit, its module and, for a module used more than once, its instance and
parameters, and the few settings that differ per unit (core utilization,
aspect ratio, placement density, a bound on the skew of the unit's clock tree,
the hold repair margin and grouped ports).

A path between two units is cut at the unit ports, and each unit is laid out
against its own share of it. `syn/pnr/gft_toe_budgets.tcl` and
`syn/pnr/gft_feed_budgets.tcl` give every unit port, or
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
512 ps on the other inputs and outputs, with 20 ps as the earliest change; those
of the feed handler take the 512 ps and 20 ps of `syn/gft_feed.sdc`. A port
that no row names carries a constant or is read by nothing in its block.

The figures come from each block itself. `tools/budgets.sh` synthesizes the
block with its units kept as modules, times that netlist at the unit ports
under the block constraints and writes the block's budgets. It is run by hand
(`bash tools/budgets.sh gft_toe build/budgets` or `gft_feed`, 5 to 12 minutes
on two cores) after any change of the block's RTL, its unit list or its
constraints. That timing has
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

In a block every register hangs on one balanced clock tree, so the register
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
layout missed at their ports (the pool's two parts, the template unit, the
receive store and the header unit) have their tree held to 15 ps of skew
(`CTS_MAX_SKEW`).

A unit with thousands of ports has a die sized for its pins, not its cells,
and the pin placer may put the two ends of a path from an input straight to an
output far apart on that edge. The header unit's build command reached the
first header word for the block unit that way, across its die, and missed
setup. The frame builder now takes that word from the header register
(Goldfield-TOE design), and the hook `syn/pnr/port_groups.tcl`, which a unit
asks for with `GROUP_THROUGH_PORTS=1`, keeps the ports of every remaining
input-to-output path of the header unit together on its edge.

`rst_n` of a unit is its block's synchronized reset, which clears every flop
asynchronously. Before the clock tree it has no buffers and is not timed. Once
the tree is built, the hook's second reading of the SDC makes it a synchronous
input against the clock. Half the period (1,280 ps after the latest leaf) goes
to the block's distribution from the synchronizer to the unit, and the rest to
the unit's own reset tree and the recovery time of its flops, so recovery and
removal are timed at both corners and repaired with the other paths. At the
engine level `make synth` times the release from the synchronizer to every
flop as a recovery check (+2,155.2 ps at worst in the last run), but its
netlist has no buffer tree on the reset, so that checks the logic on the way
and not the tree. The distribution between the units is not laid out, because
neither block is assembled from its routed units (see the known issues). The
store's four banks of cell links have flops without reset and no `rst_n`.

Both constraint files set a clock uncertainty of 50 ps for setup and 20 ps for
hold, with the reasons beside the values. The clock is divided down from the
SerDes and has about 20 ps of cycle jitter, and the skew between the unit trees
and the on-chip variation, which the corner libraries do not model, take
another 30 ps. A hold check sees the same edge at both ends, so it keeps only
the 20 ps of skew and variation. Hold is repaired to 10 ps past its uncertainty
(`HOLD_SLACK_MARGIN` in `syn/pnr/config.mk`, 25 ps in the register unit and
the header unit),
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

The last run of the layout script of `make pnr` (`tools/pnr.sh`) covered
every unit of both blocks on this design and these budgets, in several
streams of one or two units at a time with `NUM_CORES` of 2 or 3, on a
machine that was running other jobs as well; `make synth`, `make gate` and
`make gate-feed` ran on the same design. All 25 units of the feed handler met every check. Of the 23 engine units 20 did; three miss, and the known issues list them: the receive TCP unit (`tcp_rx`) misses setup at the slow corner by 107.8 ps, and the transmit timer (`tcp_tx_timer`) and the pool's session lists (`tx_pool_lists`) miss hold at the fast corner by 3.6 ps and 2.5 ps. All three met every check in a layout against the budgets generated before the header change, and no layout was run after these results. A first pass of that run stopped some units when the disk filled; their rows are from the streams that finished them. Cells are counted in the
synthesized netlist and in the routed layout (buffers and tie cells included,
fill cells left out). Slacks are at 2,560 ps after the clock uncertainty, and
the wall time of a unit includes its synthesis and its equivalence check.

Engine:

| Unit | Cells, synthesized | Cells, routed | Macros | Router DRC | Setup slack, slow (ps) | Hold slack, slow (ps) | Setup slack, fast (ps) | Hold slack, fast (ps) | Equivalence | Wall time |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | ---: |
| pcs_tx | 896 | 1,191 | 0 | 0 | +124.2 | +56.6 | +547.3 | +15.4 | equal | 3 min |
| mac_tx | 3,396 | 4,044 | 0 | 0 | +49.8 | +35.5 | +105.4 | +14.2 | equal | 5 min |
| tx_template | 15,383 | 23,718 | 1 | 0 | +64.3 | +61.6 | +126.0 | +16.2 | equal | 8 min |
| tx_header | 8,835 | 29,348 | 1 | 0 | +87.7 | +64.4 | +352.9 | +20.4 | equal | 3 min |
| tx_late | 3,439 | 4,734 | 0 | 0 | +146.0 | +45.6 | +325.9 | +13.6 | equal | 1 min |
| tx_fetch | 4,467 | 6,635 | 0 | 0 | +105.7 | +44.0 | +138.3 | +9.8 | equal | 4 min |
| tx_block | 2,452 | 4,019 | 0 | 0 | +126.5 | +42.4 | +191.9 | +7.8 | equal | 5 min |
| tx_pool_copy | 4,007 | 5,503 | 0 | 0 | +155.2 | +51.7 | +342.9 | +10.2 | equal | 3 min |
| tx_frame_control | 5,223 | 11,108 | 0 | 0 | +25.9 | +34.7 | +107.0 | +2.9 | equal | 2 min |
| tcp_tx_arm | 8,321 | 20,349 | 0 | 0 | +47.0 | +36.3 | +128.1 | +12.5 | equal | 2 min |
| tcp_tx_status | 8,365 | 19,147 | 0 | 0 | +30.1 | +46.0 | +89.8 | +11.6 | equal | 2 min |
| tcp_tx_timer | 29,126 | 49,624 | 0 | 0 | +57.6 | +17.4 | +131.6 | -3.6 | equal | 3 min |
| tx_pool_cells | 19,418 | 38,623 | 12 | 0 | +7.7 | +36.0 | +64.1 | +9.4 | equal | 4 min |
| tx_pool_lists | 25,543 | 38,610 | 12 | 0 | +106.2 | +64.3 | +408.3 | -2.5 | equal | 3 min |
| tx_arb | 9,724 | 13,215 | 0 | 0 | +88.0 | +48.3 | +141.5 | +12.3 | equal | 1 min |
| pcs_rx | 1,857 | 2,371 | 0 | 0 | +256.3 | +29.0 | +350.9 | +10.8 | equal | 1 min |
| mac_rx | 1,668 | 2,197 | 0 | 0 | +625.1 | +42.3 | +693.0 | +10.3 | equal | 1 min |
| tcp_rx | 30,668 | 72,731 | 0 | 0 | -107.8 | +42.9 | +24.5 | +9.6 | equal | 5 min |
| rx_store | 23,912 | 35,221 | 3 | 0 | +58.5 | +38.8 | +114.4 | +13.6 | equal | 3 min |
| rx_window | 19,241 | 33,137 | 0 | 0 | +103.2 | +26.2 | +480.4 | +0.9 | equal | 3 min |
| slowpath | 13,331 | 17,328 | 6 | 0 | +71.6 | +39.2 | +272.7 | +14.7 | equal | 2 min |
| session_table | 20,704 | 42,277 | 0 | 0 | +39.2 | +32.9 | +189.1 | +9.8 | equal | 3 min |
| regs | 12,876 | 31,046 | 0 | 0 | +113.9 | +45.0 | +280.6 | +4.1 | equal | 8 min |

Feed handler:

| Unit | Cells, synthesized | Cells, routed | Macros | Router DRC | Setup slack, slow (ps) | Hold slack, slow (ps) | Setup slack, fast (ps) | Hold slack, fast (ps) | Equivalence | Wall time |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | ---: |
| pcs_rx_a | 1,863 | 2,374 | 0 | 0 | +494.4 | +23.3 | +592.4 | +8.6 | equal | 3 min |
| pcs_rx_b | 1,860 | 2,398 | 0 | 0 | +477.6 | +29.8 | +555.5 | +11.0 | equal | 3 min |
| mac_rx_a | 1,672 | 2,212 | 0 | 0 | +426.6 | +47.8 | +496.3 | +10.9 | equal | 3 min |
| mac_rx_b | 1,681 | 2,212 | 0 | 0 | +415.0 | +49.2 | +484.1 | +10.4 | equal | 2 min |
| feed_parse_a | 8,925 | 11,489 | 0 | 0 | +243.3 | +57.1 | +438.3 | +12.5 | equal | 4 min |
| feed_parse_b | 8,915 | 11,616 | 0 | 0 | +264.3 | +53.9 | +413.0 | +10.4 | equal | 5 min |
| feed_tx_a | 4,367 | 5,319 | 0 | 0 | +306.6 | +43.7 | +647.6 | +9.4 | equal | 5 min |
| feed_tx_b | 4,491 | 5,402 | 0 | 0 | +390.4 | +50.1 | +642.2 | +12.1 | equal | 4 min |
| feed_decide_events | 16,778 | 27,022 | 0 | 0 | +71.1 | +27.1 | +172.7 | +10.2 | equal | 2 min |
| feed_decide_pipe | 29,102 | 36,667 | 0 | 0 | +210.4 | +41.3 | +302.4 | +8.7 | equal | 4 min |
| feed_decide_timers | 767 | 1,021 | 0 | 0 | +353.4 | +44.5 | +553.5 | +9.6 | equal | 2 min |
| feed_store_ram | 1,962 | 16,423 | 12 | 0 | +68.7 | +36.2 | +205.6 | +16.5 | equal | 7 min |
| feed_store_writer_a | 5,718 | 7,100 | 0 | 0 | +69.0 | +47.6 | +113.7 | +11.1 | equal | 1 min |
| feed_store_writer_b | 5,717 | 7,080 | 0 | 0 | +59.5 | +49.0 | +115.2 | +13.8 | equal | 1 min |
| feed_store_reader | 3,383 | 4,917 | 0 | 0 | +49.0 | +48.0 | +112.9 | +9.4 | equal | 1 min |
| feed_store_count | 1,507 | 2,166 | 0 | 0 | +162.4 | +41.4 | +600.4 | +9.2 | equal | 1 min |
| feed_store_list_control | 390 | 794 | 0 | 0 | +77.6 | +38.5 | +142.6 | +10.5 | equal | 1 min |
| feed_store_list_bank_0 | 11,660 | 13,214 | 0 | 0 | +149.1 | +67.1 | +407.3 | +16.5 | equal | 2 min |
| feed_store_list_bank_1 | 11,618 | 13,262 | 0 | 0 | +135.0 | +72.1 | +400.6 | +17.9 | equal | 2 min |
| feed_store_list_bank_2 | 11,716 | 13,416 | 0 | 0 | +141.0 | +66.7 | +410.3 | +16.2 | equal | 2 min |
| feed_store_list_bank_3 | 11,610 | 13,245 | 0 | 0 | +134.7 | +62.2 | +401.9 | +15.2 | equal | 2 min |
| feed_out | 27,123 | 31,348 | 2 | 0 | +34.2 | +40.2 | +164.6 | +13.1 | equal | 2 min |
| feed_request | 3,208 | 5,742 | 0 | 0 | +764.3 | +53.8 | +881.5 | +8.8 | equal | 1 min |
| feed_host | 16,623 | 22,071 | 8 | 0 | +739.4 | +51.3 | +855.5 | +11.6 | equal | 1 min |
| feed_regs | 16,523 | 24,623 | 0 | 0 | +395.7 | +42.7 | +506.6 | +11.4 | equal | 2 min |

The pool's read path runs from the fetch's read request across the cell store
to the address and enable pins of its eight RAM macros. The fetch drives the
request from its registers alone, so its boundaries lie between 1,093 and
1,461 ps and the cell store has the rest of the cycle for the path.

`make gate` runs one top-level test on the full synthesized netlist of
`make synth` with the ASAP7 cell models and our macro models, starting from
unknown register values: an order through the strategy port, the PCS, MAC and
peer model, with its acknowledgment. The control outputs are checked as
known while reset is held and in the four cycles after it ends. The last
run, on the 291,224-cell netlist of `make synth` of this design, passed in
923 cycles with no error and took 4 minutes. `make gate-feed` does the same
for the feed handler on its 214,939-cell netlist: the one-bit control outputs
are checked as known at every edge from the first one in reset, then both
lines lock, two feeds are enabled, four packets of nine messages come on line
A and again on B, and every message must leave once and in order with the
counters read back over AXI4-Lite. Its last run passed in 1,020 cycles and
took 5 minutes.
[tools/README.rst](tools/README.rst) names the tools of these steps.
