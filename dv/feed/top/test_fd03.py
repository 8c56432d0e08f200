"""Losses of adjacent packets on A with a held chain, filled from a late B or from the server."""

import cocotb

from env.scenario import FAST_TICK, close_feeds, expect, finish, setup

FEED = 2


def reviewer_case(bench, fates_for):
    """Feed 2 sends [1,10), then [10,15), [15,20), [20,25) and more of five each, among other feeds."""
    exchange = bench.exchange
    publish = bench.publisher.publish
    publish(exchange.packet(FEED, [40] * 9), fates=("good", "good"))
    for index in range(12):
        other = exchange.packet(index % 8 if index % 8 != FEED else 0, exchange.fit(100, 400))
        publish(other, fates=("good", "good"))
        if index < 8:
            packet = exchange.packet(FEED, [30, 60, 90, 120, 64])
            publish(packet, fates=fates_for(packet))


async def run_late_b(dut, speed_25g):
    bench, board = await setup(dut, "fd03_late_b", speed_25g, skew_us=10.0)
    bench.publisher.load = 0.9

    def fates_for(packet):
        return ("lost", "good") if packet.seq in (10, 15) else ("good", "good")

    reviewer_case(bench, fates_for)
    close_feeds(bench)
    summary, counters = await finish(bench, board)
    expect(bench, not bench.requests, f"{len(bench.requests)} requests although B delivered everything")
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    # B's copies are cut through when the output is free as they arrive, and the held chain then becomes
    # the front chain without a join, so the join is recorded and not required.
    bench.record(joins=counters["DECIDE_CHAIN_JOIN"])
    bench.finish()


async def run_server(dut, speed_25g):
    bench, board = await setup(dut, "fd03_server", speed_25g, skew_us=1.0,
                               bring_up=dict(tick_period=FAST_TICK, gap_wait=5, request_wait=100))
    bench.server.mode = "split"
    bench.server.delay = 300

    def fates_for(packet):
        return ("lost", "lost") if packet.seq in (10, 15) else ("good", "good")

    reviewer_case(bench, fates_for)
    close_feeds(bench)
    summary, counters = await finish(bench, board)
    expect(bench, bench.requests, "no request for a range lost on both lines")
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers with a server that answers")
    bench.record(requests=len(bench.requests), answers=len(bench.server.answers))
    bench.finish()


@cocotb.test()
async def test_late_b_25g(dut):
    await run_late_b(dut, True)


@cocotb.test()
async def test_late_b_10g(dut):
    await run_late_b(dut, False)


@cocotb.test()
async def test_server_boundaries_25g(dut):
    await run_server(dut, True)


@cocotb.test()
async def test_server_boundaries_10g(dut):
    await run_server(dut, False)
