"""Every host command in mid-traffic: disable and enable, set expected forward and back, learn."""

import cocotb

from env import regs
from env.scenario import FAST_TICK, close_feeds, expect, finish, publish_mix, setup

FEED = 2


async def traffic_until(bench, fraction):
    await bench.until(lambda: bench.cycle >= bench.publisher_start + fraction * (bench.publisher.time -
                                                                                    bench.publisher_start),
                      10**6, "traffic")


async def run_command(dut, speed_25g, kind):
    bench, board = await setup(dut, f"commands_{kind}", speed_25g, skew_us=1.0,
                               bring_up=dict(tick_period=FAST_TICK, gap_wait=5, request_wait=60))
    bench.server.mode = "split"
    bench.publisher.load = 0.5
    bench.publisher_start = bench.publisher.time
    publish_mix(bench, 100, 20, 300, feeds=(FEED, 3))
    close_feeds(bench, feeds=(FEED, 3))
    await traffic_until(bench, 0.3)
    exchange = bench.exchange
    if kind == "disable":
        await bench.command(FEED, regs.CMD_DISABLE)
        # BUSY clears when the command is taken; it is applied once the feed's packet in flight ends.
        state = await bench.poll(regs.feed_register("STATE", FEED), regs.STATE_COMMAND_PENDING, 0)
        expect(bench, not state & regs.STATE_ENABLED, f"FEED_STATE {state:#x} after DISABLE")
        await traffic_until(bench, 0.6)
        await bench.command(FEED, regs.CMD_ENABLE)
    elif kind == "forward":
        _, expected = await bench.feed_state(FEED)
        target = expected + 40
        board.jump(FEED, target)
        await bench.command(FEED, regs.CMD_SET_EXPECTED, target)
    elif kind == "back":
        _, expected = await bench.feed_state(FEED)
        target = max(1, expected - 15)
        board.jump(FEED, target)
        await bench.command(FEED, regs.CMD_SET_EXPECTED, target)
    elif kind == "learn":
        board.jump(FEED, None)
        await bench.command(FEED, regs.CMD_LEARN)
    # After DISABLE or a move back, the messages the feed now wants came good earlier and only the server
    # sends them again, so the arrival check of gap markers does not apply.
    summary, counters = await finish(bench, board, feeds=(FEED, 3), strict_requests=kind == "forward",
                                     gap_slack=2000 if kind in ("forward", "learn") else 10**9)
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    if kind in ("forward", "back"):
        expect(bench, not board.jumps_left[FEED], f"feed {FEED} never moved to the commanded sequence number")
    state, _ = await bench.feed_state(FEED)
    expect(bench, state & (regs.STATE_COMMAND_PENDING | regs.STATE_LEARNING) == 0,
           f"FEED_STATE {state:#x} at the end")
    _, expected = await bench.feed_state(FEED)
    expect(bench, expected == exchange.feeds[FEED].next_seq,
           f"FEED_EXPECTED {expected}, exchange at {exchange.feeds[FEED].next_seq}")
    bench.finish()


@cocotb.test()
async def test_disable_enable_25g(dut):
    await run_command(dut, True, "disable")


@cocotb.test()
async def test_disable_enable_10g(dut):
    await run_command(dut, False, "disable")


@cocotb.test()
async def test_set_forward_25g(dut):
    await run_command(dut, True, "forward")


@cocotb.test()
async def test_set_forward_10g(dut):
    await run_command(dut, False, "forward")


@cocotb.test()
async def test_set_back_25g(dut):
    await run_command(dut, True, "back")


@cocotb.test()
async def test_set_back_10g(dut):
    await run_command(dut, False, "back")


@cocotb.test()
async def test_learn_25g(dut):
    await run_command(dut, True, "learn")


@cocotb.test()
async def test_learn_10g(dut):
    await run_command(dut, False, "learn")
