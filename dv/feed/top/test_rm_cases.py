"""Route and link cases of the route model, with each copy placed on its line by cycle."""

import cocotb

from env import exchange as ex
from env import mold
from env.scenario import FAST_TICK, expect, finish, setup

FEED = 0
OTHER = 1
A = 0
B = 1


class Lines:
    """Copies of single packets, each sent on one line at a chosen cycle."""

    def __init__(self, bench):
        self.bench = bench
        self.exchange = bench.exchange
        self.start = bench.publisher.time

    def span(self, packet):
        """Cycles a copy takes on the line with its preamble and gap."""
        return ex.wire_cycles(len(self.exchange.frame(packet, A)) + 4, self.bench.speed_25g)

    def send(self, line, packet, due, fate="good", answer=False, error_at=None):
        exchange = self.exchange
        frame = exchange.answer_frame(packet) if answer else exchange.frame(packet, line)
        return self.bench.drivers[line].send(frame, due=self.start + due, packet=packet, fate=fate,
                                             source="answer" if answer else "feed", vlan=exchange.vlan,
                                             error_at=error_at)

    def answer(self, first, count):
        """A server answer for [first, first + count) of FEED, from the exchange's messages."""
        feed = self.exchange.feeds[FEED]
        return mold.Packet(FEED, feed.session, first, [feed.messages[seq] for seq in range(first, first + count)])


def stream_of(board, feed):
    return [(item.kind, item.seq) for item in board.assembler.kept() if item.feed == feed]


async def run_rm1(dut, speed_25g):
    """B's copy of the next packet is held while A's copy of expected is cut through."""
    bench, board = await setup(dut, "rm1", speed_25g,
                               bring_up=dict(tick_period=FAST_TICK, gap_wait=5, request_wait=40, tries=2))
    lines = Lines(bench)
    packet = [bench.exchange.packet(FEED, [size]) for size in (1400, 200, 100, 100)]
    lines.send(A, packet[0], 0)
    lines.send(B, packet[1], lines.span(packet[0]) // 4)
    due = lines.span(packet[0]) + 50
    for later in packet[2:]:
        lines.send(A, later, due)
        lines.send(B, later, due + 5)
        due += lines.span(later) + 20
    summary, counters = await finish(bench, board, feeds=[FEED])
    expect(bench, counters["DECIDE_STORE"] >= 1, "B's copy of the second packet was not stored")
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    expect(bench, not bench.requests, f"requests {[(r['seq'], r['count']) for r in bench.requests]}")
    expect(bench, counters["DECIDE_GAP_OPEN"] == 0, f"DECIDE_GAP_OPEN {counters['DECIDE_GAP_OPEN']}")
    if not bench.errors:
        bench.cover("held chain made the front chain")
    bench.finish()


async def run_rm1_answer(dut, speed_25g):
    """A server answer cut through over a held packet: the held chain has nothing new and is freed."""
    bench, board = await setup(dut, "rm1_answer", speed_25g)
    lines = Lines(bench)
    packet = [bench.exchange.packet(FEED, [size]) for size in (300, 200, 100)]
    lines.send(B, packet[1], 0)
    due = lines.span(packet[1]) + 200
    answer = lines.answer(packet[0].seq, 2)
    lines.send(A, answer, due, answer=True)
    due += lines.span(answer) + 100
    lines.send(A, packet[2], due)
    lines.send(B, packet[2], due + 5)
    summary, counters = await finish(bench, board, feeds=[FEED])
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    expect(bench, not bench.requests, f"{len(bench.requests)} requests")
    expect(bench, counters["DECIDE_STORE"] >= 1, "B's held packet was not stored")
    bench.finish()


async def run_rm2(dut, speed_25g):
    """A stored packet that continues the front chain above expected joins it."""
    bench, board = await setup(dut, "rm2", speed_25g)
    lines = Lines(bench)
    exchange = bench.exchange
    other = exchange.packet(OTHER, [1400])
    packet = [exchange.packet(FEED, [100]) for _ in range(4)]
    # A delivers only packet 3, which is held above the gap.
    lines.send(A, packet[3], 0)
    # While A cuts through a long packet of another feed, B brings the answer for packet 0 and then packet 1.
    busy = 200
    lines.send(A, other, busy)
    lines.send(B, lines.answer(packet[0].seq, 1), busy + lines.span(other) // 6, answer=True)
    lines.send(B, packet[1], busy + lines.span(other) // 6)
    lines.send(B, packet[2], busy + 2 * lines.span(other))
    summary, counters = await finish(bench, board, feeds=[FEED, OTHER])
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    expect(bench, not bench.requests, f"{len(bench.requests)} requests")
    expect(bench, counters["DECIDE_NOT_ADJACENT"] == 0, f"DECIDE_NOT_ADJACENT {counters['DECIDE_NOT_ADJACENT']}")
    expect(bench, counters["DECIDE_STORE"] >= 3, f"DECIDE_STORE {counters['DECIDE_STORE']}, 3 copies meant to be stored")
    if not bench.errors:
        bench.cover("front chain extended above expected")
    bench.finish()


async def run_rm3(dut, speed_25g):
    """A copy above expected ends good while the answer covering it is cut through and then ends bad."""
    bench, board = await setup(dut, "rm3", speed_25g,
                               bring_up=dict(tick_period=FAST_TICK, gap_wait=5, request_wait=20, tries=2))
    bench.server.mode = "silent"
    lines = Lines(bench)
    exchange = bench.exchange
    packet = [exchange.packet(FEED, [size]) for size in (700, 500, 100, 100)]
    heartbeat = exchange.heartbeat(FEED)
    lines.send(B, packet[1], 0)
    answer = lines.answer(packet[0].seq, 2)
    lines.send(A, answer, lines.span(packet[1]) // 4, fate="fcs", answer=True)
    due = lines.span(answer) + 200
    lines.send(A, heartbeat, due)
    lines.send(B, heartbeat, due + 5)
    # The rules free B's good copy of packet 1 because it does not cover expected, so the gap marker
    # may cover it and the arrival check is switched off.
    summary, counters = await finish(bench, board, feeds=[FEED], gap_slack=10**9)
    first = packet[0].seq
    expect(bench, stream_of(board, FEED) == [(1, first)], f"stream {stream_of(board, FEED)}, one gap marker at {first}")
    expect(bench, board.gaps[FEED] and board.gaps[FEED][0][:2] == (first, 4),
           f"gap markers {board.gaps[FEED]}, lost [{first}, {first + 4})")
    expect(bench, summary["cancelled_packets"] + summary["cancel_transfers"] >= 1, "the bad answer was not cancelled")
    if not bench.errors:
        bench.cover("copy freed inside the range in flight")
    bench.finish()


async def run_rm4(dut, speed_25g, fate):
    """A cut-through copy ends bad and a stored copy of the same range delivers it.

    With an FCS error A's copy ends after B's, which waits as the standby copy. A truncated copy ends
    first, and B's copy then starts the front chain.
    """
    bench, board = await setup(dut, f"rm4_{fate}", speed_25g)
    lines = Lines(bench)
    exchange = bench.exchange
    other = exchange.packet(OTHER, [1400])
    packet = [exchange.packet(FEED, [size]) for size in (1000, 100)]
    long_span = lines.span(other)
    lines.send(A, other, 0)
    # B's copy is routed while the other feed's packet holds the output, and ends after A's copy is routed.
    lines.send(B, packet[0], long_span - long_span // 4)
    lines.send(A, packet[0], long_span + long_span // 5, fate=fate, error_at=120)
    lines.send(A, packet[1], long_span + long_span // 5)
    summary, counters = await finish(bench, board, feeds=[FEED, OTHER])
    expect(bench, counters["DECIDE_BAD_PACKET"] >= 1, "A's copy was not cut through and cancelled")
    standby = counters["DECIDE_STANDBY_USED"]
    expect(bench, standby == (fate == "fcs"), f"DECIDE_STANDBY_USED {standby} with A's copy ending by {fate}")
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    expect(bench, not bench.requests, f"{len(bench.requests)} requests")
    bench.finish()


@cocotb.test()
async def test_rm1_25g(dut):
    await run_rm1(dut, True)


@cocotb.test()
async def test_rm1_10g(dut):
    await run_rm1(dut, False)


@cocotb.test()
async def test_rm1_answer_25g(dut):
    await run_rm1_answer(dut, True)


@cocotb.test()
async def test_rm2_25g(dut):
    await run_rm2(dut, True)


@cocotb.test()
async def test_rm2_10g(dut):
    await run_rm2(dut, False)


@cocotb.test()
async def test_rm3_25g(dut):
    await run_rm3(dut, True)


@cocotb.test()
async def test_rm3_10g(dut):
    await run_rm3(dut, False)


@cocotb.test()
async def test_rm4_standby_25g(dut):
    await run_rm4(dut, True, "fcs")


@cocotb.test()
async def test_rm4_standby_10g(dut):
    await run_rm4(dut, False, "fcs")


@cocotb.test()
async def test_rm4_front_25g(dut):
    await run_rm4(dut, True, "truncate")


@cocotb.test()
async def test_rm4_front_10g(dut):
    await run_rm4(dut, False, "truncate")
