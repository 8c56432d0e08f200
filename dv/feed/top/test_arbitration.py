"""A/B arbitration: the leading line is cut through and its losses are filled from the other line."""

import cocotb

from env.scenario import close_feeds, expect, finish, publish_mix, setup


async def run_lead(dut, speed_25g, lead):
    skew = 4.0 if lead == 0 else -4.0
    bench, board = await setup(dut, f"arbitration_{'a' if lead == 0 else 'b'}_ahead", speed_25g, skew_us=skew)
    bench.publisher.load = 0.6
    bench.publisher.loss[lead] = 0.08
    bench.publisher.fcs_errors[lead] = 0.04
    publish_mix(bench, 150, 1, 400)
    close_feeds(bench)
    summary, counters = await finish(bench, board)
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers with a clean second line")
    expect(bench, not bench.requests, f"{len(bench.requests)} requests with a clean second line")
    bench.finish()


@cocotb.test()
async def test_a_ahead_25g(dut):
    await run_lead(dut, True, 0)


@cocotb.test()
async def test_a_ahead_10g(dut):
    await run_lead(dut, False, 0)


@cocotb.test()
async def test_b_ahead_25g(dut):
    await run_lead(dut, True, 1)


@cocotb.test()
async def test_b_ahead_10g(dut):
    await run_lead(dut, False, 1)
