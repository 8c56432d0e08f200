"""Feed quotas, a full store and the reserve for packets that fill a gap."""

import cocotb

from env import regs
from env.scenario import FAST_TICK, close_feeds, expect, finish, setup


async def run_quota(dut, speed_25g):
    """Packets of 9 cells against a quota of 8: refused, and a gap open at the refusal is declared lost.

    Packet 1 is lost on both lines and a heartbeat opens the gap before packet 2 arrives, so packet 2's
    refusal declares [packet 1] lost. Later refusals find no gap and only drop their packets, which the
    closing heartbeat's gap then recovers from the server.
    """
    bench, board = await setup(dut, "store_quota", speed_25g,
                               bring_up=dict(tick_period=FAST_TICK, gap_wait=100, request_wait=100, quota=8))
    await bench.write(regs.IRQ_MASK, regs.IRQ_STORE_FULL)
    bench.server.mode = "same"
    exchange = bench.exchange
    publish = bench.publisher.publish
    publish(exchange.packet(0, [200] * 5), fates=("good", "good"))
    lost = exchange.packet(0, [200] * 5)
    publish(lost, fates=("lost", "lost"))
    publish(exchange.heartbeat(0), fates=("good", "good"))
    bench.publisher.wait(200)
    for _ in range(8):
        publish(exchange.packet(0, [200] * 5), fates=("good", "good"))
    close_feeds(bench, feeds=[0])
    summary, counters = await finish(bench, board, feeds=[0], allow_refused_gaps=True)
    expect(bench, counters["DECIDE_NO_CELLS"] >= 1, "the quota of 8 cells refused nothing")
    expect(bench, [marker[:2] for marker in board.gaps.get(0, [])] == [(lost.seq, 5)],
           f"gap markers {board.gaps.get(0)}, only [{lost.seq}, {lost.last}) declared lost at the refusal")
    status = await bench.read(regs.IRQ_STATUS)
    expect(bench, status & regs.IRQ_STORE_FULL, f"IRQ_STATUS {status:#x} without STORE_FULL")
    if counters["DECIDE_NO_CELLS"]:
        bench.cover("store refusal at the quota")
    bench.finish()


async def run_full(dut, speed_25g):
    bench, board = await setup(dut, "store_full", speed_25g,
                               bring_up=dict(tick_period=FAST_TICK, gap_wait=5, request_wait=250, tries=3))
    exchange = bench.exchange
    publish = bench.publisher.publish
    bench.server.mode = "same"
    for feed in range(4):
        bench.server.feed_delay[feed] = 20000
    # Feeds 0 to 3 each lose one packet on both lines and then hold what follows.
    for feed in range(4):
        publish(exchange.packet(feed, [300] * 4), fates=("good", "good"))
        publish(exchange.packet(feed, [300] * 4), fates=("lost", "lost"))
    for _ in range(12):
        for feed in range(4):
            publish(exchange.packet(feed, [340] * 4), fates=("good", "good"))
    # Feed 4 loses its tail while the store is full, and the answer must still get in.
    publish(exchange.packet(4, [100] * 3), fates=("good", "good"))
    publish(exchange.packet(4, [100] * 3), fates=("lost", "lost"))
    publish(exchange.heartbeat(4), fates=("good", "good"))
    close_feeds(bench, feeds=range(5))
    await bench.until(lambda: bench.cycle > bench.publisher.time + 500, 10**6, "traffic sent")
    free = await bench.read(regs.STORE_FREE)
    bench.record(free_cells_when_full=free)
    summary, counters = await finish(bench, board, feeds=range(5), allow_refused_gaps=True, quiet=30000)
    expect(bench, not board.gaps.get(4), f"feed 4 gap markers {board.gaps.get(4)} with the reserve free")
    bench.record(no_cells=counters["DECIDE_NO_CELLS"], gaps=summary["gap_markers"])
    # Fewer free cells than the reserve and one more packet of 12 cells
    if counters["DECIDE_NO_CELLS"] and free < 24:
        bench.cover("store refusal with the store full")
    bench.finish()


@cocotb.test()
async def test_quota_25g(dut):
    await run_quota(dut, True)


@cocotb.test()
async def test_quota_10g(dut):
    await run_quota(dut, False)


@cocotb.test()
async def test_full_25g(dut):
    await run_full(dut, True)


@cocotb.test()
async def test_full_10g(dut):
    await run_full(dut, False)
