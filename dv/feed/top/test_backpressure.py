"""Backpressure on the message stream: random and fixed tready patterns, with losses on one line."""

import cocotb

from env.scenario import close_feeds, expect, finish, publish_mix, setup


async def run_ready(dut, speed_25g, ready, name):
    bench, board = await setup(dut, f"backpressure_{name}", speed_25g, skew_us=3.0)
    bench.stream_ready.set(ready)
    bench.publisher.load = 0.4
    bench.publisher.loss[0] = 0.05
    bench.publisher.fcs_errors[0] = 0.03
    publish_mix(bench, 120, 20, 400)
    close_feeds(bench)
    summary, counters = await finish(bench, board)
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    expect(bench, bench.stream.stalls > 0, "tready never held a transfer back")
    bench.record(stalls=bench.stream.stalls, stored=counters["DECIDE_STORE"])
    bench.finish()


@cocotb.test()
async def test_random_ready_25g(dut):
    await run_ready(dut, True, 0.5, "random")


@cocotb.test()
async def test_random_ready_10g(dut):
    await run_ready(dut, False, 0.3, "random")


@cocotb.test()
async def test_fixed_ready_25g(dut):
    await run_ready(dut, True, (1, 0, 0, 1, 1, 0, 0, 0), "fixed")


@cocotb.test()
async def test_fixed_ready_10g(dut):
    await run_ready(dut, False, (0, 1, 0), "fixed")
