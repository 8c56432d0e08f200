"""Short packets at the line rate on both lines, one copy cut through and the other stored as its standby."""

import random

import cocotb

from env.scenario import close_feeds, expect, finish, setup

FEED = 0
SEGMENT_PACKETS = 60
GROUPS = 100
GROUP_SHORT_PACKETS = 6
GROUP_PAUSE = 150
MOST_SKEW = 60
BACK_TO_BACK = 1.3

# Line B's lead over A in cycles, one value a segment. A copy that trails by less than the packet's time
# on the line is routed while the first is cut through and is stored as its standby copy.
SKEWS_25G = (0, 2, -3, 5, -6, 8, -9, 11, -12, 14, 30, -45, 60, -60)
SKEWS_10G = (0, 5, -10, 15, -20, 25, -30, 40, -50, 60)


async def run_short(dut, speed_25g, kind, seed):
    """Both lines back to back with line B 0 to 60 cycles behind or ahead of A, no loss.

    The publisher runs ahead of the lines, so each line sends its frames with the minimum gap and keeps
    the segment's skew.
    """
    bench, board = await setup(dut, f"short_{kind}", speed_25g, seed=seed)
    rng = random.Random(seed)
    exchange = bench.exchange
    publisher = bench.publisher
    publisher.load = BACK_TO_BACK
    for skew in SKEWS_25G if speed_25g else SKEWS_10G:
        publisher.offsets = [max(0, skew), max(0, -skew)]
        for _ in range(SEGMENT_PACKETS):
            sizes = [rng.randint(0, 40)] if kind == "single" else [40] * rng.randint(1, 7)
            publisher.publish(exchange.packet(FEED, sizes), fates=("good", "good"))
        publisher.wait(5 * MOST_SKEW)
    close_feeds(bench, feeds=[FEED])
    summary, counters = await finish(bench, board, feeds=[FEED])
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    expect(bench, summary["cancelled_packets"] + summary["cancel_transfers"] == 0,
           f"{summary['cancelled_packets']} packets cancelled with no bad copy sent")
    expect(bench, not bench.requests, f"{len(bench.requests)} requests")
    expect(bench, counters["DECIDE_NO_CELLS"] == 0, f"DECIDE_NO_CELLS {counters['DECIDE_NO_CELLS']}")
    bench.record(stored=counters["DECIDE_STORE"], cut=counters["DECIDE_CUT"])
    bench.finish()


async def run_damaged(dut, speed_25g, seed):
    """A's copy of the first packet of every group has a bad UDP checksum, B's good copy one block behind.

    The bad copy is followed on both lines by a packet of 4 and a packet of 1 message of 40 bytes and then
    by 6 packets of one message of 0 to 40 bytes. Groups are apart by a pause in which the feed goes idle,
    so that every bad copy is cut through. At 10G B trails by 3 cycles, so that its blocks come one
    strobe after A's.
    """
    bench, board = await setup(dut, "short_damaged", speed_25g, seed=seed)
    rng = random.Random(seed)
    exchange = bench.exchange
    publisher = bench.publisher
    publisher.load = BACK_TO_BACK
    publisher.offsets = [0, 1 if speed_25g else 3]
    for _ in range(GROUPS):
        publisher.publish(exchange.packet(FEED, [40] * 2), fates=("udp", "good"))
        publisher.publish(exchange.packet(FEED, [40] * 4), fates=("good", "good"))
        publisher.publish(exchange.packet(FEED, [40] * 1), fates=("good", "good"))
        for _ in range(GROUP_SHORT_PACKETS):
            publisher.publish(exchange.packet(FEED, [rng.randint(0, 40)]), fates=("good", "good"))
        publisher.wait(GROUP_PAUSE if speed_25g else 2 * GROUP_PAUSE)
    close_feeds(bench, feeds=[FEED])
    summary, counters = await finish(bench, board, feeds=[FEED])
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    expect(bench, not bench.requests, f"{len(bench.requests)} requests")
    expect(bench, counters["DECIDE_BAD_PACKET"] == GROUPS,
           f"DECIDE_BAD_PACKET {counters['DECIDE_BAD_PACKET']}, {GROUPS} bad copies meant to be cut through")
    expect(bench, counters["DECIDE_NO_CELLS"] == 0, f"DECIDE_NO_CELLS {counters['DECIDE_NO_CELLS']}")
    bench.record(standby_used=counters["DECIDE_STANDBY_USED"])
    bench.finish()


@cocotb.test()
async def test_single_message_25g(dut):
    await run_short(dut, True, "single", 3)


@cocotb.test()
async def test_single_message_10g(dut):
    await run_short(dut, False, "single", 4)


@cocotb.test()
async def test_forty_byte_messages_25g(dut):
    await run_short(dut, True, "forty", 5)


@cocotb.test()
async def test_forty_byte_messages_10g(dut):
    await run_short(dut, False, "forty", 6)


@cocotb.test()
async def test_damaged_copy_25g(dut):
    await run_damaged(dut, True, 7)


@cocotb.test()
async def test_damaged_copy_10g(dut):
    await run_damaged(dut, False, 8)
