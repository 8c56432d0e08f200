"""Packets of another session are dropped; a session end ends the feed until it is enabled again."""

import cocotb

from env import exchange as ex
from env import regs
from env.scenario import FAST_TICK, close_feeds, expect, finish, setup
from env.stream import KIND_END, KIND_GAP, KIND_MESSAGE


async def run_mismatch(dut, speed_25g):
    bench, board = await setup(dut, "session_mismatch", speed_25g)
    await bench.write(regs.IRQ_MASK, regs.IRQ_SESSION_MISMATCH)
    exchange = bench.exchange
    publish = bench.publisher.publish
    publish(exchange.packet(3, [80] * 3), fates=("good", "good"))
    stranger = ex.Exchange(exchange.rng, generation=9)
    wrong = stranger.packet(3, [80] * 3)
    wrong.seq = exchange.feeds[3].next_seq
    for line in (0, 1):
        bench.drivers[line].send(stranger.frame(wrong, line), due=bench.publisher.time + 100 * line,
                                 packet=None, source="other")
    bench.publisher.wait(400)
    publish(exchange.packet(3, [80] * 3), fates=("good", "good"))
    close_feeds(bench, feeds=[3])
    summary, counters = await finish(bench, board, feeds=[3])
    expect(bench, counters["DECIDE_SESSION_MISMATCH"] == 2,
           f"DECIDE_SESSION_MISMATCH {counters['DECIDE_SESSION_MISMATCH']}")
    mismatch = await bench.read(regs.SESSION_MISMATCH)
    expect(bench, mismatch == 1 << 3, f"SESSION_MISMATCH {mismatch:#x}")
    status = await bench.read(regs.IRQ_STATUS)
    expect(bench, status & regs.IRQ_SESSION_MISMATCH, f"IRQ_STATUS {status:#x}")
    expect(bench, bench.irq_level == 1, "interrupt output low")
    await bench.write(regs.SESSION_MISMATCH, 1 << 3)
    mismatch = await bench.read(regs.SESSION_MISMATCH)
    expect(bench, mismatch == 0, f"SESSION_MISMATCH {mismatch:#x} after its clear")
    bench.finish()


async def run_end(dut, speed_25g):
    bench, board = await setup(dut, "session_end", speed_25g, skew_us=1.0)
    exchange = bench.exchange
    publish = bench.publisher.publish
    for _ in range(4):
        publish(exchange.packet(7, [50] * 4))
    publish(exchange.end_session(7), fates=("good", "good"))
    end_seq = exchange.feeds[7].end_seq
    # The exchange starts the next session; the feed must drop it until the host enables it.
    late = exchange.feeds[7]
    late.end_seq = None
    stray = exchange.packet(7, [50] * 2)
    publish(stray, fates=("good", "good"))
    del late.messages[stray.seq]
    del late.messages[stray.seq + 1]
    late.next_seq = stray.seq
    late.end_seq = end_seq
    summary, counters = await finish(bench, board, feeds=[7])
    expect(bench, counters["DECIDE_SESSION_END"] == 1, f"DECIDE_SESSION_END {counters['DECIDE_SESSION_END']}")
    expect(bench, counters["DECIDE_DISABLED"] >= 2, f"DECIDE_DISABLED {counters['DECIDE_DISABLED']}")
    state, _ = await bench.feed_state(7)
    expect(bench, state & regs.STATE_ENDED, f"FEED_STATE {state:#x} without ENDED")
    await bench.command(7, regs.CMD_ENABLE)
    state, _ = await bench.feed_state(7)
    expect(bench, not state & regs.STATE_ENDED and state & regs.STATE_ENABLED, f"FEED_STATE {state:#x} after ENABLE")
    bench.finish()


async def run_end_over_gap(dut, speed_25g):
    """A session end arrives while a lost packet leaves a gap below a held packet.

    Every message below the session end must come out or be covered by a gap marker before the
    session-end marker, whether the feed recovers the lost packet or declares it lost.
    """
    bench, board = await setup(dut, "session_end_gap", speed_25g,
                               bring_up=dict(tick_period=FAST_TICK, gap_wait=20, request_wait=40, tries=2))
    exchange = bench.exchange
    publish = bench.publisher.publish
    publish(exchange.packet(0, [60] * 2), fates=("good", "good"))
    publish(exchange.packet(0, [60] * 2), fates=("lost", "lost"))
    held = exchange.packet(0, [60] * 2)
    publish(held, fates=("good", "good"))
    bench.publisher.wait(200)
    publish(exchange.end_session(0), fates=("good", "lost"))
    end_due = bench.publisher.time
    await bench.until(lambda: bench.cycle > end_due, 20000, "session end sent")
    state = await bench.read(regs.feed_register("STATE", 0))
    bench.record(state_at_end=hex(state))
    summary, counters = await finish(bench, board, feeds=[0])
    stream = [(item.kind, item.seq) for item in board.assembler.kept() if item.feed == 0]
    expect(bench, stream and stream[-1] == (2, exchange.feeds[0].end_seq), f"feed 0 stream {stream}")
    expect(bench, counters["DECIDE_SESSION_END"] == 1, f"DECIDE_SESSION_END {counters['DECIDE_SESSION_END']}")
    state, _ = await bench.feed_state(0)
    expect(bench, state & regs.STATE_ENDED, f"FEED_STATE {state:#x} without ENDED")
    bench.record(stream=stream)
    bench.finish()


async def run_end_after_losses(dut, speed_25g):
    """A session end that finds a gap below a held packet and a packet just below the end lost on
    both lines: both gaps are declared lost at the end, without a request, around the held messages."""
    bench, board = await setup(dut, "session_end_losses", speed_25g)
    exchange = bench.exchange
    publish = bench.publisher.publish
    first = exchange.feeds[5].next_seq
    for fates in (("good", "good"), ("lost", "lost"), ("good", "good"), ("lost", "lost")):
        publish(exchange.packet(5, [60] * 2), fates=fates)
    publish(exchange.end_session(5), fates=("good", "good"))
    summary, counters = await finish(bench, board, feeds=[5])
    stream = [(item.kind, item.seq) for item in board.assembler.kept() if item.feed == 5]
    wanted = [(KIND_MESSAGE, first), (KIND_MESSAGE, first + 1), (KIND_GAP, first + 2),
              (KIND_MESSAGE, first + 4), (KIND_MESSAGE, first + 5), (KIND_GAP, first + 6),
              (KIND_END, first + 8)]
    expect(bench, stream == wanted, f"feed 5 stream {stream}, {wanted} wanted")
    expect(bench, counters["DECIDE_GAP_LOST"] == 2, f"DECIDE_GAP_LOST {counters['DECIDE_GAP_LOST']}")
    expect(bench, not bench.requests, f"{len(bench.requests)} requests")
    state, _ = await bench.feed_state(5)
    expect(bench, state & regs.STATE_ENDED, f"FEED_STATE {state:#x} without ENDED")
    bench.finish()


@cocotb.test()
async def test_mismatch_25g(dut):
    await run_mismatch(dut, True)


@cocotb.test()
async def test_mismatch_10g(dut):
    await run_mismatch(dut, False)


@cocotb.test()
async def test_end_25g(dut):
    await run_end(dut, True)


@cocotb.test()
async def test_end_10g(dut):
    await run_end(dut, False)


@cocotb.test()
async def test_end_over_gap_25g(dut):
    await run_end_over_gap(dut, True)


@cocotb.test()
async def test_end_over_gap_10g(dut):
    await run_end_over_gap(dut, False)


@cocotb.test()
async def test_end_after_losses_25g(dut):
    await run_end_after_losses(dut, True)


@cocotb.test()
async def test_end_after_losses_10g(dut):
    await run_end_after_losses(dut, False)
