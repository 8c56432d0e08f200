"""FEED_STATE across a session end: an ended feed takes no packets, so ENABLED is clear until ENABLE."""

import cocotb

from env import regs
from env.scenario import expect, finish, setup

FEED = 7


async def run_end_state(dut, speed_25g):
    bench, board = await setup(dut, "end_state", speed_25g, bring_up=dict(feeds=(FEED,)))
    exchange = bench.exchange
    publish = bench.publisher.publish
    for _ in range(3):
        publish(exchange.packet(FEED, [60] * 3), fates=("good", "good"))
    publish(exchange.end_session(FEED), fates=("good", "good"))
    await finish(bench, board, feeds=[FEED])
    state, expected = await bench.feed_state(FEED)
    bench.record(state_after_end=hex(state), expected_after_end=expected)
    expect(bench, state & regs.STATE_ENDED, f"FEED_STATE {state:#x} without ENDED after the session end")
    expect(bench, not state & regs.STATE_ENABLED,
           f"FEED_STATE {state:#x}: ENABLED set while the ended feed takes no packets")
    await bench.command(FEED, regs.CMD_ENABLE)
    state = await bench.poll(regs.feed_register("STATE", FEED), regs.STATE_COMMAND_PENDING, 0)
    expect(bench, state & 0xFF == regs.STATE_ENABLED, f"FEED_STATE {state:#x} after ENABLE")
    bench.finish()


@cocotb.test()
async def test_end_state_25g(dut):
    await run_end_state(dut, True)


@cocotb.test()
async def test_end_state_10g(dut):
    await run_end_state(dut, False)
