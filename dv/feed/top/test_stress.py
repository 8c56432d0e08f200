"""Random stress of the feed handler: mixed packets, skews, losses, damage, heartbeats, gaps, session ends, tready."""

import cocotb

from env.scenario import expect
from env.stress import Stress, finish_stress, scaled, stress_seed, stress_setup


async def run_stress(dut, speed_25g, seed, segments, ends):
    seed = stress_seed(seed)
    bench, board = await stress_setup(dut, "stress", speed_25g, seed, watchdog=200_000)
    stress = Stress(bench, board, seed)
    stress.plan(scaled(segments), ends=ends)
    stress.close()
    stress.start()
    await stress.run()
    summary, counters = await finish_stress(stress)

    # The seed must reach what the run is for
    expect(bench, counters["DECIDE_NO_CELLS"] == 0, f"DECIDE_NO_CELLS {counters['DECIDE_NO_CELLS']}")
    # A standby copy is used only when the earlier copy was stored and the later one cut through and
    # found bad, which needs the output to free up between the two headers. At 10G the skew of at most
    # 90 cycles is short against a packet, and the seed need not reach it.
    wanted = ["DECIDE_BAD_PACKET", "DECIDE_GAP_FILLED", "DECIDE_GAP_LOST", "DECIDE_REQUEST", "DECIDE_HEARTBEAT",
              "DECIDE_STORE", "DECIDE_SESSION_END"]
    if speed_25g:
        wanted.append("DECIDE_STANDBY_USED")
    for name in wanted:
        expect(bench, counters[name] > 0, f"{name} is 0, the run missed it")
    expect(bench, bench.stream.stalls > 0, "tready never held a transfer back")
    expect(bench, summary["copies_after_ends"] > 0, "no good copy below a session end came after it")
    bench.finish()


@cocotb.test()
async def test_stress_25g(dut):
    await run_stress(dut, True, 31, segments=16, ends=2)


@cocotb.test()
async def test_stress_10g(dut):
    await run_stress(dut, False, 32, segments=10, ends=2)
