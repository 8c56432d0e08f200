"""Stored packets whose header came before a session end and that end after it, reaching past it or not."""

import cocotb

from env import mold, regs
from env.scenario import FAST_TICK, expect, finish, setup
from test_end_corners import (Lines, check_balance, check_counts, check_request_time, feed_view,
                              requests_of, stream_of, tick, wanted_stream)

FEED = 0
A = 0
B = 1
SMALL = [60, 60]
END_SEQ = 5
# GAP_WAIT of 30 ticks of 40 cycles leaves room to read the waiting gap after the stored packet's end
TIMERS = dict(tick_period=FAST_TICK, gap_wait=30, request_wait=40, feeds=(FEED,))
# Cycles between the blocks of two events for their decisions to be taken in that order
ORDER_MARGIN = 20
VERDICT_SLACK = 60
QUIET_IRQ = ~(regs.IRQ_LINK_A | regs.IRQ_LINK_B) & 0xFF

# Per shape: the sizes of the exchange's [3, +2), P's first message, count and message size, and
# whether P is stored above expected 3 (after) or beside line B's copy of [1, +2) in flight.
SHAPES = {
    "straddling": dict(below=[600, 600], first=4, count=2, size=600, setup="after"),
    "past": dict(below=SMALL, first=5, count=1, size=1200, setup="after"),
    "covering": dict(below=[450, 450], first=3, count=3, size=450, setup="in_flight"),
    "ending": dict(below=[600, 600], first=3, count=2, size=600, setup="in_flight"),
}


def stored_packet(exchange, first, count, size):
    """A packet of feed 0 from first, with made-up messages where the exchange sent none."""
    feed = exchange.feeds[FEED]
    messages = [feed.messages.get(seq, exchange.message(FEED, seq, size)) for seq in range(first, first + count)]
    return mold.Packet(FEED, feed.session, first, messages)


def header_cycle(record):
    """Cycle of the block that holds the last byte of the MoldUDP64 header."""
    return record.byte_cycle(mold.payload_offset(record.vlan) + mold.HEADER_BYTES - 1)


async def run(dut, speed_25g, shape, answered=False):
    """Feed 0 delivers [1, +2), and A brings a stored packet P while B's session end at 5 is decided.

    In the after setup, [1, +2) comes on A and then, as a duplicate, on B, and P lies above expected
    3. In the in-flight setup only B carries [1, +2), and P's header comes while it is cut through,
    so P is stored although it covers 3. Both lines lose [3, +2). P reaches past the end unless it is
    [3, +2) itself, and is then dropped at its end with DECIDE_DISABLED, so the gap [3, 5) waits
    GAP_WAIT. With TRIES 0 it is declared lost, and with a server that answers, [3, +2) is
    requested and delivered ahead of the marker.
    """
    plan = SHAPES[shape]
    dropped = shape != "ending"
    tag = f"{shape}_{'answered' if answered else 'lost' if dropped else 'taken'}"
    timers = dict(TIMERS, tries=2 if answered else 0)
    seed = 50 + 2 * list(SHAPES).index(shape) + answered
    bench, board = await setup(dut, f"end_stored_past_{tag}", speed_25g, seed=seed, bring_up=timers)
    bench.server.mode = "same" if answered else "silent"
    lines = Lines(bench)
    exchange = bench.exchange
    after = plan["setup"] == "after"
    first = exchange.packet(FEED, SMALL if after else [300, 300])
    below = exchange.packet(FEED, plan["below"])
    end = exchange.end_session(FEED)
    if end.seq != END_SEQ:
        raise AssertionError(f"feed {FEED} ends at {end.seq}")
    packet = below if shape == "ending" else stored_packet(exchange, plan["first"], plan["count"], plan["size"])
    end_span = lines.span(end)

    # placement
    if after:
        span = lines.span(first)
        ahead = lines.send(A, first, 0)
        lines.send(B, first, span + 80)
        due = 2 * span + 150
        stored = lines.send(A, packet, due)
        b_end = lines.send(B, end, due + lines.span(packet) // 2 - end_span // 2)
    else:
        ahead = lines.send(B, first, 0)
        stored = lines.send(A, packet, lines.span(first) // 4)
        b_end = lines.send(B, end, lines.span(first))

    # P's header is routed before the end's verdict (and in flight, before [1, +2) ends), and P
    # ends after the end.
    await bench.until(lambda: stored.end_cycle is not None and b_end.end_cycle is not None, 10**6, "P and the end")
    header = header_cycle(stored)
    bench.record(p_header=header, p_end=stored.end_cycle, end_start=b_end.start_cycle, end_end=b_end.end_cycle,
                 first_end=ahead.end_cycle)
    expect(bench, header + ORDER_MARGIN <= b_end.end_cycle,
           f"P's header in cycle {header}, the end ends in cycle {b_end.end_cycle}")
    expect(bench, b_end.end_cycle + ORDER_MARGIN <= stored.end_cycle,
           f"the end ends in cycle {b_end.end_cycle}, P in cycle {stored.end_cycle}")
    if after:
        expect(bench, ahead.end_cycle + ORDER_MARGIN <= header, f"A's [1, +2) ends in cycle {ahead.end_cycle}, "
                                                                f"after P's header in cycle {header}")
    else:
        expect(bench, ahead.start_cycle < stored.start_cycle and header + ORDER_MARGIN <= ahead.end_cycle,
               f"B's [1, +2) in cycles {ahead.start_cycle} to {ahead.end_cycle}, P's header in cycle {header}")

    # the gap below the end once P is dropped
    if dropped:
        await bench.until(lambda: bench.cycle >= stored.end_cycle + VERDICT_SLACK, 10**6, "P's verdict")
        state, expected, gap_end = await feed_view(bench, FEED)
        read_end = bench.cycle
        bench.record(state_waiting=hex(state), expected_waiting=expected, gap_end_waiting=gap_end)
        limit = b_end.end_cycle + (bench.gap_wait - 1) * tick(bench)
        expect(bench, read_end < limit, f"the state reads ended in cycle {read_end}, after GAP_WAIT could end in "
                                        f"cycle {limit}")
        # ENABLED is left out, since the feed still takes copies below the end while its gap waits.
        waiting = regs.STATE_ENDED | regs.STATE_GAP_WAIT << regs.STATE_GAP_SHIFT
        expect(bench, state & ~regs.STATE_ENABLED == waiting and (expected, gap_end) == (3, END_SEQ),
               f"FEED_STATE {state:#x}, FEED_EXPECTED {expected}, FEED_GAP_END {gap_end} after P's end, "
               f"{waiting:#x} besides ENABLED, 3 and {END_SEQ} wanted")

    # P brought messages that the end drops, so good copies under the gap marker are expected.
    summary, counters = await finish(bench, board, feeds=[FEED], gap_slack=10**9)
    gaps = [(3, 2)] if dropped and not answered else []
    check_stream(bench, board, gaps)
    expect(bench, summary["cancelled_packets"] == 0 and summary["cancel_transfers"] == 0,
           f"{summary['cancelled_packets']} cancelled packets, {summary['cancel_transfers']} cancel transfers")
    wanted_requests = [(3, 2, A)] if answered else []
    expect(bench, requests_of(bench) == wanted_requests, f"requests {requests_of(bench)}, {wanted_requests} wanted")
    if answered and bench.requests:
        check_request_time(bench, bench.requests[0], b_end.end_cycle, "B's session end")
    delivered = 4 if answered or not dropped else 2
    check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_DISABLED=int(dropped), DECIDE_GAP_LOST=len(gaps),
                 OUT_GAP_MARKER=len(gaps), DECIDE_REQUEST=len(wanted_requests), DECIDE_STORE=1,
                 DECIDE_CUT=1 + answered, DECIDE_DUPLICATE=int(after), OUT_MESSAGE=delivered, OUT_CANCEL=0,
                 DECIDE_BAD_PACKET=0, DECIDE_NO_CELLS=0, DECIDE_NOT_ADJACENT=0, DECIDE_CHAIN_JOIN=0)
    check_balance(bench, counters)
    for line in (A, B):
        sent = (await bench.line_counters(line))["TX_REQUEST_FRAME"]
        wanted = sum(request[2] == line for request in wanted_requests)
        expect(bench, sent == wanted, f"line {'AB'[line]} TX_REQUEST_FRAME {sent}, {wanted} wanted")

    # The specification does not give expected after a session end, so only FEED_STATE is checked.
    value, seq = summary["feed_state"][FEED]
    bench.record(expected_after_marker=seq)
    expect(bench, int(value, 16) == regs.STATE_ENDED, f"FEED_STATE {value} after the marker, ENDED alone wanted")
    irq = await bench.read(regs.IRQ_STATUS)
    wanted_irq = regs.IRQ_SESSION_END | (regs.IRQ_GAP_LOST if gaps else 0)
    expect(bench, irq & QUIET_IRQ == wanted_irq, f"IRQ_STATUS {irq:#x}, {wanted_irq:#x} wanted besides the link bits")
    bench.finish()


def check_stream(bench, board, gaps):
    seen = stream_of(board, FEED)
    wanted = wanted_stream(1, END_SEQ, gaps=gaps)
    expect(bench, seen == wanted, f"feed {FEED} stream {seen}, {wanted} wanted")


@cocotb.test()
async def test_straddling_lost_25g(dut):
    await run(dut, True, "straddling")


@cocotb.test()
async def test_straddling_lost_10g(dut):
    await run(dut, False, "straddling")


@cocotb.test()
async def test_past_lost_25g(dut):
    await run(dut, True, "past")


@cocotb.test()
async def test_past_lost_10g(dut):
    await run(dut, False, "past")


@cocotb.test()
async def test_covering_lost_25g(dut):
    await run(dut, True, "covering")


@cocotb.test()
async def test_covering_lost_10g(dut):
    await run(dut, False, "covering")


@cocotb.test()
async def test_straddling_answered_25g(dut):
    await run(dut, True, "straddling", answered=True)


@cocotb.test()
async def test_straddling_answered_10g(dut):
    await run(dut, False, "straddling", answered=True)


@cocotb.test()
async def test_ending_taken_25g(dut):
    await run(dut, True, "ending")


@cocotb.test()
async def test_ending_taken_10g(dut):
    await run(dut, False, "ending")
