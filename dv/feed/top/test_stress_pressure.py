"""The random stress with a small feed quota and long tready stalls, so that the store refuses packets."""

import cocotb

from env.scenario import expect
from env.stress import Stress, finish_stress, scaled, stress_seed, stress_setup

QUOTA = 24
STALL_MOST = 4000


async def run_pressure(dut, speed_25g, seed, segments):
    seed = stress_seed(seed)
    bench, board = await stress_setup(dut, "stress_pressure", speed_25g, seed, watchdog=200_000, quota=QUOTA,
                                      request_line=1)
    stress = Stress(bench, board, seed, stall_most=STALL_MOST)
    stress.plan(scaled(segments), ends=1)
    stress.close()
    stress.start(commands=True)
    await stress.run()
    summary, counters = await finish_stress(stress)
    expect(bench, counters["DECIDE_NO_CELLS"] > 0, "the store never refused a packet")
    expect(bench, counters["DECIDE_GAP_LOST"] > 0, "no gap declared lost")
    bench.finish()


@cocotb.test()
async def test_stress_pressure_25g(dut):
    await run_pressure(dut, True, 61, segments=12)


@cocotb.test()
async def test_stress_pressure_10g(dut):
    await run_pressure(dut, False, 62, segments=8)
