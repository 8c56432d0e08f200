"""A session end while front chains of other feeds wait for a slowly read output, then more packets on both lines."""

import cocotb

from env.scenario import close_feeds, expect, finish, setup

CHAIN_FEEDS = (0, 1, 2, 3)
END_FEED = 6
LATE_FEED = 4
CHAIN_PACKETS = 4
SKEW = 83


async def run_end(dut, speed_25g, late_packets):
    """Four feeds store 4 packets each of 6 messages of 150 to 230 bytes behind a full output, which is
    then read at one transfer in four. Feed 6 sends two short packets and its session end on both
    lines, B 83 cycles behind A, then feed 4 sends late_packets packets of 6 messages of 40 bytes, and
    feeds 0 to 4 a heartbeat each on both lines.

    Every message must come out once with the session-end marker after feed 6's messages, and the
    decision unit's checker must stay quiet while the session end waits for its marker.
    """
    bench, board = await setup(dut, f"end_behind_chains_{late_packets}", speed_25g)
    exchange = bench.exchange
    publisher = bench.publisher
    bench.stream_ready.set(0.0)
    for _ in range(CHAIN_PACKETS):
        for feed in CHAIN_FEEDS:
            publisher.publish(exchange.packet(feed, exchange.sizes(6, 150, 230)), fates=("good", "good"))
    await bench.until(lambda: not bench.lines_busy(), 100000, "the chain packets")
    await bench.cycles(200)
    bench.stream_ready.set((1, 0, 0, 0))
    publisher.start_at(bench.cycle + 20)
    publisher.offsets = [0, SKEW]
    publisher.publish(exchange.packet(END_FEED, [11]), fates=("good", "good"))
    publisher.publish(exchange.packet(END_FEED, [39]), fates=("good", "good"))
    publisher.publish(exchange.end_session(END_FEED), fates=("good", "good"))
    publisher.wait(100)
    for _ in range(late_packets):
        publisher.publish(exchange.packet(LATE_FEED, [40] * 6), fates=("good", "good"))
    close_feeds(bench, feeds=CHAIN_FEEDS + (LATE_FEED,))
    summary, counters = await finish(bench, board, feeds=CHAIN_FEEDS + (LATE_FEED, END_FEED))
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    expect(bench, counters["DECIDE_NO_CELLS"] == 0, f"DECIDE_NO_CELLS {counters['DECIDE_NO_CELLS']}")
    bench.record(stored=counters["DECIDE_STORE"], cut=counters["DECIDE_CUT"])
    bench.finish()


@cocotb.test()
async def test_end_heartbeats_25g(dut):
    await run_end(dut, True, 0)


@cocotb.test()
async def test_end_heartbeats_10g(dut):
    await run_end(dut, False, 0)


@cocotb.test()
async def test_end_packets_25g(dut):
    await run_end(dut, True, 6)
