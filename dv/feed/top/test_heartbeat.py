"""Heartbeats reveal a loss at the tail of a feed; it is requested, or declared lost."""

import cocotb

from env.scenario import FAST_TICK, expect, finish, setup

FEED = 6


async def run_tail(dut, speed_25g, server_mode):
    bench, board = await setup(dut, f"heartbeat_{server_mode}", speed_25g,
                               bring_up=dict(tick_period=FAST_TICK, gap_wait=5, request_wait=40, tries=2))
    bench.server.mode = server_mode
    exchange = bench.exchange
    publish = bench.publisher.publish
    publish(exchange.packet(FEED, [100] * 3), fates=("good", "good"))
    publish(exchange.heartbeat(FEED), fates=("good", "good"))
    lost = exchange.packet(FEED, [64] * 4)
    publish(lost, fates=("lost", "lost"))
    bench.publisher.wait(2000)
    publish(exchange.heartbeat(FEED), fates=("good", "lost"))
    publish(exchange.heartbeat(FEED), fates=("lost", "good"))
    summary, counters = await finish(bench, board, feeds=[FEED])
    expect(bench, counters["DECIDE_HEARTBEAT"] >= 3, f"DECIDE_HEARTBEAT {counters['DECIDE_HEARTBEAT']}")
    if server_mode == "silent":
        expect(bench, board.gaps[FEED] and board.gaps[FEED][0][:2] == (lost.seq, 4),
               f"gap markers {board.gaps[FEED]} for the lost [{lost.seq}, {lost.last})")
    else:
        expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
        expect(bench, bench.requests, "no request for a tail loss shown by a heartbeat")
    bench.finish()


@cocotb.test()
async def test_tail_answered_25g(dut):
    await run_tail(dut, True, "split")


@cocotb.test()
async def test_tail_answered_10g(dut):
    await run_tail(dut, False, "split")


@cocotb.test()
async def test_tail_lost_25g(dut):
    await run_tail(dut, True, "silent")


@cocotb.test()
async def test_tail_lost_10g(dut):
    await run_tail(dut, False, "silent")
