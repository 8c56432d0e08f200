"""Route requests for one feed from both lines a few cycles apart: each message once."""

import cocotb

from env.scenario import close_feeds, expect, finish, setup


async def run_offsets(dut, speed_25g):
    bench, board = await setup(dut, "fd04", speed_25g)
    exchange = bench.exchange
    bench.publisher.load = 0.4
    for offset in range(5):
        for order in ((0, offset), (offset, 0)):
            bench.publisher.offsets = list(order)
            for _ in range(4):
                bench.publisher.publish(exchange.packet(0, exchange.fit(8, 120)), fates=("good", "good"))
            bench.publisher.wait(200)
    close_feeds(bench, feeds=[0])
    summary, counters = await finish(bench, board, feeds=[0])
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    expect(bench, not bench.requests, f"{len(bench.requests)} requests")
    expect(bench, summary["cancelled_packets"] == 0, "a good packet was cancelled")
    bench.finish()


@cocotb.test()
async def test_offsets_25g(dut):
    await run_offsets(dut, True)


@cocotb.test()
async def test_offsets_10g(dut):
    await run_offsets(dut, False)
