"""Market data on both lines through the synthesized netlist, from unknown register values."""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

from env import regs  # noqa: E402
from env.scenario import expect, publish_sizes  # noqa: E402
from env.scoreboard import Scoreboard  # noqa: E402
from env.tb import LINES, FeedBench  # noqa: E402

PROGRESS_CYCLES = 250
WATCHDOG_CYCLES = 6000
CONTROL_OUTPUTS = ("feed_gbx_tx_block", "feed_gbx_rx_slip", "feed_stg_tvalid", "feed_host_rx_tvalid",
                   "feed_host_tx_tready", "feed_host_awready", "feed_host_wready", "feed_host_bvalid",
                   "feed_host_arready", "feed_host_rvalid", "feed_host_irq")
FEEDS = (0, 1)
PACKETS = ((0, (12, 40, 100)), (1, (64,)), (0, (200, 8)), (1, (30, 31, 32)))
SKEW_CYCLES = 24

# Both receive lines start one bit off the block boundary, so each finds lock after one slip
RX_OFFSETS = (65, 65)


async def report_progress(dut):
    # A netlist runs slowly, so the log shows how far it got
    cycles = 0
    while True:
        await RisingEdge(dut.clk)
        cycles += 1
        if cycles % PROGRESS_CYCLES == 0:
            dut._log.info(f"clock {cycles}")


async def watch_controls(bench):
    # Every edge from the first one in reset to the end of the test; each output is named once
    # in reset and once after it
    handles = [(name, getattr(bench.dut, name)) for name in CONTROL_OUTPUTS]
    reported = set()
    released = None
    while True:
        await RisingEdge(bench.dut.clk)
        if bench.in_reset:
            when = "in reset"
        else:
            released = bench.cycle if released is None else released
            when = f"{bench.cycle - released} cycles after reset"
        for name, handle in handles:
            value = handle.value
            if not value.is_resolvable and (name, bench.in_reset) not in reported:
                reported.add((name, bench.in_reset))
                bench.error(f"{name} is {value} {when}")


async def note_start_state(bench):
    # Half way to the reset edge, to show what the register values were before it
    await Timer(500, "ps")
    unknown = [name for name in CONTROL_OUTPUTS if not getattr(bench.dut, name).value.is_resolvable]
    bench.record(unknown_before_reset=", ".join(unknown) or "none")


@cocotb.test()
async def test_gate_feed(dut):
    cocotb.start_soon(report_progress(dut))
    bench = FeedBench(dut, "gate_feed", rx_offsets=RX_OFFSETS, watchdog=WATCHDOG_CYCLES)
    board = Scoreboard(bench)
    cocotb.start_soon(watch_controls(bench))
    cocotb.start_soon(note_start_state(bench))

    # Reset, then the feed table while the store initializes
    await bench.start()
    await bench.configure()
    await bench.poll(regs.STATUS, regs.STATUS_INIT_DONE, regs.STATUS_INIT_DONE, limit=2000)
    lock = sum(regs.STATUS_BLOCK_LOCK << regs.status_line_shift(line) for line in range(LINES))
    await bench.poll(regs.STATUS, lock, lock, limit=2000)
    for feed in FEEDS:
        await bench.start_feed(feed)

    # The same packets on A and on B, B behind
    bench.publisher.offsets = [0, SKEW_CYCLES]
    bench.publisher.start_at(bench.cycle + 10)
    for feed, sizes in PACKETS:
        publish_sizes(bench, feed, sizes, fates=("good", "good"))
    await bench.drain(quiet=200, limit=4000)
    await bench.cycles(64)

    # Each message once and in order
    messages = sum(len(sizes) for _, sizes in PACKETS)
    summary = board.check(feeds=FEEDS)
    expect(bench, summary["messages"] == messages, f"{summary['messages']} messages delivered, {messages} sent")
    expect(bench, summary["cancelled_packets"] == 0, f"{summary['cancelled_packets']} packets cancelled")
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    expect(bench, not bench.requests, f"{len(bench.requests)} requests sent")

    # Counters and feed state against what was sent
    names = regs.line_counter_names()
    for line in range(LINES):
        for name in ("MAC_RX_GOOD", "PARSE_FEED_PACKET"):
            value = await bench.read(regs.line_count(line, names[name]))
            expect(bench, value == len(PACKETS), f"line {line} {name} reads {value}, {len(PACKETS)} sent")
    value = await bench.counter("OUT_MESSAGE")
    expect(bench, value == messages, f"OUT_MESSAGE reads {value}, {messages} sent")
    for feed in FEEDS:
        value = await bench.read(regs.feed_register("EXPECTED_LO", feed))
        wanted = bench.exchange.feeds[feed].next_seq
        expect(bench, value == wanted, f"feed {feed} FEED_EXPECTED_LO reads {value}, {wanted} due")
    value = await bench.read(regs.STORE_FREE)
    expect(bench, value == 512, f"STORE_FREE reads {value} at the end")

    slips = [driver.slips for driver in bench.drivers]
    expect(bench, slips == [1] * LINES, f"slips per line {slips}, one needed")

    bench.record(messages=summary["messages"], slips=slips, cycles=bench.cycle)
    bench.finish()
