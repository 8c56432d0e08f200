"""Requests, answers, retries on alternate lines, the request size limit and lost gaps."""

import cocotb

from env import regs
from env.scenario import FAST_TICK, close_feeds, expect, finish, setup

FEED = 5


def lose_range(bench, lost_packets=2, sizes=(50, 70, 90, 33)):
    """Feed 5 loses lost_packets packets on both lines between good ones."""
    exchange = bench.exchange
    publish = bench.publisher.publish
    publish(exchange.packet(FEED, list(sizes)), fates=("good", "good"))
    lost = []
    for _ in range(lost_packets):
        packet = exchange.packet(FEED, list(sizes))
        lost.append(packet)
        publish(packet, fates=("lost", "lost"))
    publish(exchange.packet(FEED, list(sizes)), fates=("good", "good"))
    return lost


def requests_by_gap(bench):
    runs = {}
    for request in bench.requests:
        runs.setdefault(request["seq"], []).append(request)
    return runs


async def run_retry(dut, speed_25g, request_line):
    bench, board = await setup(dut, f"requests_retry_{'b' if request_line else 'a'}", speed_25g,
                               bring_up=dict(tick_period=FAST_TICK, gap_wait=5, request_wait=40,
                                             request_line=request_line, tries=3))
    bench.server.drop_first = 1
    bench.server.mode = "same"
    lose_range(bench)
    close_feeds(bench, feeds=[FEED])
    summary, counters = await finish(bench, board, feeds=[FEED])
    lines = [request["line"] for request in bench.requests]
    expect(bench, lines == [request_line, 1 - request_line], f"request lines {lines}")
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    expect(bench, counters["DECIDE_REQUEST"] == 2, f"DECIDE_REQUEST {counters['DECIDE_REQUEST']}")
    bench.finish()


async def run_lost(dut, speed_25g):
    bench, board = await setup(dut, "requests_lost", speed_25g,
                               bring_up=dict(tick_period=FAST_TICK, gap_wait=5, request_wait=30, tries=3))
    await bench.write(regs.IRQ_MASK, regs.IRQ_GAP_LOST)
    bench.server.mode = "silent"
    lost = lose_range(bench)
    close_feeds(bench, feeds=[FEED])
    summary, counters = await finish(bench, board, feeds=[FEED])
    first = lost[0].seq
    count = lost[-1].last - first
    expect(bench, board.gaps[FEED] and board.gaps[FEED][0][:2] == (first, count),
           f"gap markers {board.gaps[FEED]}, lost [{first}, {first + count})")
    lines = [request["line"] for request in bench.requests]
    expect(bench, lines == [0, 1, 0], f"request lines {lines} for three tries")
    expect(bench, counters["DECIDE_GAP_LOST"] == 1, f"DECIDE_GAP_LOST {counters['DECIDE_GAP_LOST']}")
    status = await bench.read(regs.IRQ_STATUS)
    expect(bench, status & regs.IRQ_GAP_LOST, f"IRQ_STATUS {status:#x} without GAP_LOST")
    expect(bench, bench.irq_level == 1, "interrupt output low with GAP_LOST set and enabled")
    await bench.write(regs.IRQ_STATUS, regs.IRQ_GAP_LOST)
    await bench.cycles(4)
    expect(bench, bench.irq_level == 0, "interrupt output high after GAP_LOST was cleared")
    bench.finish()


async def run_limit(dut, speed_25g):
    bench, board = await setup(dut, "requests_limit", speed_25g,
                               bring_up=dict(tick_period=FAST_TICK, gap_wait=5, request_wait=40, request_max=3))
    bench.server.mode = "split"
    lose_range(bench, lost_packets=3)
    close_feeds(bench, feeds=[FEED])
    summary, counters = await finish(bench, board, feeds=[FEED])
    counts = [request["count"] for request in bench.requests]
    expect(bench, counts and max(counts) <= 3, f"request counts {counts} with REQUEST_MAX 3")
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    bench.finish()


async def run_late(dut, speed_25g):
    bench, board = await setup(dut, "requests_late", speed_25g,
                               bring_up=dict(tick_period=FAST_TICK, gap_wait=5, request_wait=20, tries=2))
    bench.server.mode = "late"
    bench.server.late_cycles = bench.timer_cycles(5 + 2 * 20) + 3000
    lose_range(bench)
    close_feeds(bench, feeds=[FEED])
    summary, counters = await finish(bench, board, feeds=[FEED], quiet=bench.server.late_cycles + 2000)
    expect(bench, summary["gap_markers"] == 1, f"{summary['gap_markers']} gap markers for answers after the last try")
    bench.finish()


@cocotb.test()
async def test_retry_25g(dut):
    await run_retry(dut, True, 0)


@cocotb.test()
async def test_retry_10g(dut):
    await run_retry(dut, False, 1)


@cocotb.test()
async def test_lost_gap_25g(dut):
    await run_lost(dut, True)


@cocotb.test()
async def test_lost_gap_10g(dut):
    await run_lost(dut, False)


@cocotb.test()
async def test_request_max_25g(dut):
    await run_limit(dut, True)


@cocotb.test()
async def test_request_max_10g(dut):
    await run_limit(dut, False)


@cocotb.test()
async def test_late_answer_25g(dut):
    await run_late(dut, True)


@cocotb.test()
async def test_late_answer_10g(dut):
    await run_late(dut, False)
