"""Reset in mid-traffic, an access in the first cycle after it, and a clean restart."""

import cocotb

from env import regs
from env.scenario import close_feeds, expect, finish, publish_mix, setup
from env.scoreboard import Scoreboard


async def run_reset(dut, speed_25g):
    bench, board = await setup(dut, "reset", speed_25g, skew_us=1.0)
    bench.publisher.load = 0.8
    publish_mix(bench, 80, 20, 300)
    bench.host_tx.send(bytes(range(100)), 0)
    await bench.until(lambda: len(bench.stream.transfers) > 100, 10**6, "traffic")

    async def first_cycle_read():
        return await bench.read(regs.ID)

    identifier = await bench.reset(cycles=20, access=first_cycle_read)
    expect(bench, identifier == regs.ID_VALUE, f"ID {identifier:#x} read in the first cycle after reset")
    # A write in the first cycles after reset takes effect too.
    await bench.write(regs.TICK_PERIOD, 1234)
    value = await bench.read(regs.TICK_PERIOD)
    expect(bench, value == 1234, f"TICK_PERIOD reads {value} after a write right after reset")
    state, expected = await bench.feed_state(0)
    expect(bench, state == 0 and expected == 1, f"feed 0 state {state:#x}, expected {expected} after reset")
    init_seen_busy = (await bench.read(regs.STATUS)) & regs.STATUS_INIT_DONE == 0
    free = await bench.read(regs.STORE_FREE)

    # The stream restarts with the feeds where the exchange is now.
    bench.stream.transfers.clear()
    board = Scoreboard(bench)
    bench.stream.on_transfer[:] = [board.assembler.push]
    for driver in bench.drivers:
        driver.sent.clear()
    await bench.poll(regs.STATUS, regs.STATUS_INIT_DONE, regs.STATUS_INIT_DONE, limit=5000)
    await bench.configure()
    for feed in range(8):
        await bench.start_feed(feed)
    bench.publisher.start_at(bench.cycle + 20)
    publish_mix(bench, 80, 20, 300)
    close_feeds(bench)
    summary, counters = await finish(bench, board)
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers after the restart")
    bench.record(init_busy_after_reset=init_seen_busy, store_free_early=free)
    bench.finish()


@cocotb.test()
async def test_reset_25g(dut):
    await run_reset(dut, True)


@cocotb.test()
async def test_reset_10g(dut):
    await run_reset(dut, False)
