"""The random stress with DISABLE, ENABLE, SET_EXPECTED and LEARN given at random points on random feeds."""

import cocotb

from env.scenario import expect
from env.stress import Stress, finish_stress, scaled, stress_seed, stress_setup


async def run_commands(dut, speed_25g, seed, segments, ends, vlan=None):
    seed = stress_seed(seed)
    bench, board = await stress_setup(dut, "stress_commands", speed_25g, seed, watchdog=200_000, vlan=vlan)
    stress = Stress(bench, board, seed)
    stress.plan(scaled(segments), ends=ends)
    stress.close()
    stress.start(commands=True)
    await stress.run()
    summary, counters = await finish_stress(stress)
    kinds = summary["commands"]
    for kind in ("forward", "back", "learn", "disable"):
        expect(bench, kinds[kind] > 0, f"no {kind} command in the run")
    learned = [command for command in stress.commands if command.kind == "learn" and command.jump.taken is not None]
    bench.record(learned_jumps=len(learned))
    expect(bench, counters["DECIDE_NO_CELLS"] == 0, f"DECIDE_NO_CELLS {counters['DECIDE_NO_CELLS']}")
    expect(bench, counters["DECIDE_DISABLED"] > 0, "no packet dropped while a feed was disabled")
    bench.finish()


@cocotb.test()
async def test_stress_commands_25g(dut):
    await run_commands(dut, True, 41, segments=14, ends=1)


@cocotb.test()
async def test_stress_commands_10g(dut):
    await run_commands(dut, False, 42, segments=9, ends=1, vlan=0x123)
