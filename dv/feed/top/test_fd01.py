"""Both lines a few cycles apart and the cut-through copy ends bad: the standby copy delivers."""

import cocotb

from env.scenario import close_feeds, expect, finish, setup


async def run_standby(dut, speed_25g, fate, offset):
    bench, board = await setup(dut, f"fd01_{fate}_{offset}", speed_25g)
    bench.publisher.offsets = [0, offset]
    bench.publisher.load = 0.5
    exchange = bench.exchange
    bad = 0
    for index in range(60):
        feed = index % 8
        packet = exchange.packet(feed, exchange.fit(16, 200))
        hit = index % 3 == 1
        bad += hit
        bench.publisher.publish(packet, fates=(fate if hit else "good", "good"))
    close_feeds(bench)
    summary, counters = await finish(bench, board)
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    expect(bench, not bench.requests, f"{len(bench.requests)} requests sent")
    expect(bench, summary["cancelled_packets"] + summary["cancel_transfers"] >= 1,
           "no cancelled packet on the stream")
    expect(bench, counters["DECIDE_BAD_PACKET"] >= 1, "DECIDE_BAD_PACKET stays 0")
    bench.record(bad_copies=bad, standby_used=counters["DECIDE_STANDBY_USED"])
    bench.finish()


@cocotb.test()
async def test_fcs_error_25g(dut):
    await run_standby(dut, True, "fcs", 3)


@cocotb.test()
async def test_fcs_error_10g(dut):
    await run_standby(dut, False, "fcs", 5)


@cocotb.test()
async def test_truncated_25g(dut):
    await run_standby(dut, True, "truncate", 2)


@cocotb.test()
async def test_truncated_10g(dut):
    await run_standby(dut, False, "truncate", 4)
