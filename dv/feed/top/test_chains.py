"""Front and held chains: held packets above a loss, filling from the other line, joins and strays."""

import cocotb

from env.scenario import FAST_TICK, close_feeds, expect, finish, publish_mix, setup

FEED = 1


async def run_join(dut, speed_25g):
    bench, board = await setup(dut, "chains_join", speed_25g, skew_us=6.0)
    bench.publisher.load = 0.7
    exchange = bench.exchange
    publish = bench.publisher.publish
    # Feed 1: lose 2 and 4 on A, so 3 is held, 5 does not fit the held chain, and B fills the rest.
    fates = ["good", "lost", "good", "lost", "good", "good", "lost", "lost", "good", "good"]
    for index, fate in enumerate(fates):
        publish(exchange.packet(FEED, exchange.fit(30, 200)), fates=(fate, "good"))
        publish(exchange.packet((index % 7 + 2) % 8, exchange.fit(30, 300)), fates=("good", "good"))
    publish_mix(bench, 60, 20, 300)
    close_feeds(bench)
    summary, counters = await finish(bench, board)
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    expect(bench, not bench.requests, f"{len(bench.requests)} requests although B delivered everything")
    # Whether B's fill is stored (and joins) or cut through depends on the output being busy as it
    # arrives, so the joins are recorded and not required.
    bench.record(joins=counters["DECIDE_CHAIN_JOIN"], not_adjacent=counters["DECIDE_NOT_ADJACENT"])
    bench.finish()


async def run_prepend(dut, speed_25g):
    """B ahead loses a run of packets, A behind refills them out of order with its own losses."""
    bench, board = await setup(dut, "chains_prepend", speed_25g, skew_us=-5.0,
                               bring_up=dict(tick_period=FAST_TICK, gap_wait=5, request_wait=60))
    bench.publisher.load = 0.8
    bench.publisher.loss = [0.1, 0.25]
    publish_mix(bench, 120, 10, 250, feeds=range(4))
    close_feeds(bench, feeds=range(4))
    summary, counters = await finish(bench, board, feeds=range(4))
    bench.record(joins=counters["DECIDE_CHAIN_JOIN"], gaps=summary["gap_markers"], requests=len(bench.requests))
    bench.finish()


@cocotb.test()
async def test_join_25g(dut):
    await run_join(dut, True)


@cocotb.test()
async def test_join_10g(dut):
    await run_join(dut, False)


@cocotb.test()
async def test_mixed_losses_25g(dut):
    await run_prepend(dut, True)


@cocotb.test()
async def test_mixed_losses_10g(dut):
    await run_prepend(dut, False)
