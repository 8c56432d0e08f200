"""LEARN while the output is full, so that the first good data packet after it is stored."""

import cocotb

from env import regs
from env.scenario import expect, finish, setup

FEED = 0
FILLER = 1
# Line B's delay behind A in cycles, and last a round in which B sends the second packet first, 10 cycles
# after A starts the first
SKEWS = (0, 45, 90, None)
SWAP_DELAY = 10


async def learn_round(bench, board, skew):
    """Feed 1 fills the output with tready low, feed 0 learns, and its next two packets arrive."""
    exchange = bench.exchange
    publisher = bench.publisher
    bench.stream_ready.set(0.0)
    publisher.start_at(bench.cycle + 20)
    publisher.offsets = [0, 0]
    for _ in range(3):
        publisher.publish(exchange.packet(FILLER, [130] * 5), fates=("good", "good"))
    await bench.until(lambda: not bench.lines_busy(), 20000, "feed 1 packets sent")
    await bench.cycles(200)

    await bench.command(FEED, regs.CMD_LEARN)
    state = await bench.poll(regs.feed_register("STATE", FEED), regs.STATE_COMMAND_PENDING, 0)
    expect(bench, state & 0xFF == regs.STATE_ENABLED | regs.STATE_LEARNING,
           f"FEED_STATE {state:#x} after LEARN on an idle feed")
    board.learn(FEED, bench.cycle)

    # The exchange moves on while the feed is not listening, so the learned packet starts above expected.
    exchange.packet(FEED, [60] * 2)
    learned = exchange.packet(FEED, [60] * 2)
    second = exchange.packet(FEED, [60] * 3)
    start = bench.cycle + 20
    if skew is None:
        for line, packets, due in ((0, (learned, second), start), (1, (second, learned), start + SWAP_DELAY)):
            for packet in packets:
                bench.drivers[line].send(exchange.frame(packet, line), due=due, packet=packet)
    else:
        publisher.start_at(start)
        publisher.offsets = [0, skew]
        publisher.publish(learned, fates=("good", "good"))
        publisher.publish(second, fates=("good", "good"))
    await bench.until(lambda: not bench.lines_busy(), 20000, "feed 0 packets sent")
    await bench.cycles(200)
    stored = await bench.counter("DECIDE_STORE")
    bench.stream_ready.set(1.0)
    return learned, stored


async def run_learn(dut, speed_25g):
    bench, board = await setup(dut, "learn_stored", speed_25g, bring_up=dict(feeds=(FEED, FILLER)))
    stored_before = 0
    for skew in SKEWS:
        learned, stored = await learn_round(bench, board, skew)
        expect(bench, stored - stored_before >= 2,
               f"round {skew}: {stored - stored_before} copies stored, the output was meant to be full")
        stored_before = stored
        await bench.cycles(3000)
        _, expected = await bench.feed_state(FEED)
        wanted = bench.exchange.feeds[FEED].next_seq
        expect(bench, expected == wanted,
               f"round {skew}: FEED_EXPECTED {expected} after learning at {learned.seq}, "
               f"{wanted} wanted")
    summary, counters = await finish(bench, board, feeds=(FEED, FILLER))
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    expect(bench, not bench.requests, f"{len(bench.requests)} requests")
    state, _ = await bench.feed_state(FEED)
    expect(bench, state & 0xFF == regs.STATE_ENABLED, f"FEED_STATE {state:#x} at the end")
    bench.finish()


@cocotb.test()
async def test_learn_stored_25g(dut):
    await run_learn(dut, True)


@cocotb.test()
async def test_learn_stored_10g(dut):
    await run_learn(dut, False)
