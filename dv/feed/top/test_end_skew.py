"""Session ends that come on one line just after its losses, with the other line behind."""

import cocotb

from env import mold, regs
from env.scenario import FAST_TICK, expect, finish, setup
from env.stream import KIND_END, KIND_MESSAGE

FEED = 0
A = 0
B = 1
LINE_NAMES = "AB"
# The leading line's first copy is due in cycle 645, or 50 cycles after the bring-up where that ends
# later (it does at both speeds), and every other copy is placed from there.
START = 645
SKEW = 60
# With the held packet on the leading line its end comes later, so the line behind is placed further
# back so that the end still finds the gap open.
HELD_SKEW = {True: 120, False: 240}
SIZES = [60, 60]
END_SEQ = 7
DECIDE_SLACK = 20
END_DECIDE_LIMIT = 200
# A "microsecond" of 40 cycles, so GAP_WAIT is 800 cycles, far above the 60-cycle skew, and any
# request the feed wrongly sends still goes out within the run.
TIMERS = dict(tick_period=FAST_TICK, gap_wait=20, request_wait=40, tries=2, feeds=(FEED,))
WANTED = [(KIND_MESSAGE, seq) for seq in range(1, END_SEQ)] + [(KIND_END, END_SEQ)]
QUIET_IRQ = ~(regs.IRQ_LINK_A | regs.IRQ_LINK_B) & 0xFF


class Lines:
    """Copies of feed 0's packets, each placed on its line at a due cycle."""

    def __init__(self, bench):
        self.bench = bench
        self.exchange = bench.exchange
        self.start = max(START, bench.cycle + 50)
        bench.record(start_cycle=self.start)

    def send(self, line, packet, due=0, answer=False, absolute=False):
        exchange = self.exchange
        frame = exchange.answer_frame(packet) if answer else exchange.frame(packet, line)
        return self.bench.drivers[line].send(frame, due=due if absolute else self.start + due, packet=packet,
                                             source="answer" if answer else "feed", vlan=exchange.vlan)

    def raw(self, first, count):
        """A packet of feed 0 from first, with the exchange's message contents also past its last one."""
        feed = self.exchange.feeds[FEED]
        messages = [feed.messages.get(seq, self.exchange.message(FEED, seq, SIZES[0]))
                    for seq in range(first, first + count)]
        return mold.Packet(FEED, feed.session, first, messages)


def session_packets(bench):
    """[1, +2), [3, +2), [5, +2) and the session end at 7."""
    exchange = bench.exchange
    packets = [exchange.packet(FEED, SIZES) for _ in range(3)]
    end = exchange.end_session(FEED)
    if (packets[0].seq, end.seq) != (1, END_SEQ):
        raise AssertionError(f"feed {FEED} starts at {packets[0].seq} and ends at {end.seq}")
    return packets, end


def stream_of(board):
    return [(item.kind, item.seq) for item in board.assembler.kept() if item.feed == FEED]


def marker_sent(board):
    return any(item.kind == KIND_END and item.feed == FEED for item in board.assembler.items)


async def wait_marker(bench, board, limit=30000):
    await bench.until(lambda: marker_sent(board), limit, "the session-end marker")


async def read_waiting(bench, board, end_copy, filler, expected_state, gap_end, expected=None):
    """FEED_STATE, gap_end and expected once the end copy is taken and before the filling copy comes.

    FEED_STATE is read until it shows ENDED, since the time from the end copy's last block to its
    decision is not specified. Every read must be issued before the filling copy's first block
    reaches the block, or what they show is not the waiting gap, and the check fails.
    """
    await bench.until(lambda: end_copy.end_cycle is not None, 20000, "the leading copy of the session end")
    first_issue = bench.cycle
    while True:
        state = await bench.read(regs.feed_register("STATE", FEED))
        if state & regs.STATE_ENDED or bench.cycle - first_issue > END_DECIDE_LIMIT or filler.block_cycles:
            break
    last_issue = bench.cycle
    gap_value = await bench.read(regs.feed_register("GAP_END_LO", FEED))
    value = None
    if expected is not None:
        last_issue = bench.cycle
        value = await bench.read(regs.feed_register("EXPECTED_LO", FEED))
    arrived = filler.block_cycles[0] if filler.block_cycles else None
    bench.record(waiting_state=hex(state), waiting_gap_end=gap_value, waiting_expected=value, read_cycle=first_issue,
                 last_read_cycle=last_issue, filler_first_block=arrived)
    if arrived is not None and arrived <= last_issue:
        bench.error(f"the filling copy reached the block in cycle {arrived}, before the state reads ended in "
                    f"cycle {last_issue}, so the waiting gap could not be read")
        return
    expect(bench, not marker_sent(board), "session-end marker sent while messages below the end are still missing")
    # ENABLED is left out: the feed still takes copies below the end while the marker waits.
    shown = state & ~regs.STATE_ENABLED
    expect(bench, shown == expected_state, f"FEED_STATE {state:#x} while the gap waits, {expected_state:#x} "
                                           f"wanted besides ENABLED")
    expect(bench, gap_value == gap_end, f"FEED_GAP_END {gap_value} while the gap waits, {gap_end} wanted")
    if expected is not None:
        expect(bench, value == expected, f"FEED_EXPECTED {value} while the gap waits, {expected} wanted")


def waiting_state():
    return regs.STATE_ENDED | regs.STATE_GAP_WAIT << regs.STATE_GAP_SHIFT


def check_from_line(bench, board, line, seqs):
    """Every message of seqs came out after its only good copy that had reached the block, on line."""
    delivered = {item.seq: item.cycle for item in board.assembler.kept()
                 if item.feed == FEED and item.kind == KIND_MESSAGE}
    for seq in seqs:
        if seq not in delivered:
            continue
        copies = [record for record in board.records() if record.packet is not None and record.good
                  and not record.packet.end and record.packet.feed == FEED
                  and record.packet.seq <= seq < record.packet.last and record.block_cycles[0] < delivered[seq]]
        lines = sorted({(record.line, record.source) for record in copies})
        expect(bench, lines == [(line, "feed")], f"message {seq}: good copies from {lines} before it came out, "
                                                 f"only line {LINE_NAMES[line]} meant to carry it")
        if copies:
            block = copies[0].message_end_cycles()[seq - copies[0].packet.seq]
            expect(bench, delivered[seq] > block, f"message {seq} out in cycle {delivered[seq]}, before line "
                                                  f"{LINE_NAMES[line]}'s block of its last byte in cycle {block}")


async def check_ended(bench, board, summary, counters, drops, feed_packets, stream=WANTED, state=regs.STATE_ENDED,
                      expected=END_SEQ):
    """The stream, counters, requests, feed state and interrupts of a feed that ended at 7 with no loss.

    drops gives the least and most of DECIDE_DUPLICATE and of DECIDE_DISABLED and their sum. A copy
    with nothing new is a duplicate before the marker and disabled after it, so where a copy can
    come either side of the marker only the sum is exact.
    """
    seen = stream_of(board)
    expect(bench, seen == stream, f"feed {FEED} stream {seen}, {stream} wanted")
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    expect(bench, summary["cancelled_packets"] == 0 and summary["cancel_transfers"] == 0,
           f"{summary['cancelled_packets']} cancelled packets, {summary['cancel_transfers']} cancel transfers")
    expect(bench, not bench.requests, f"requests {[(r['line'], r['seq'], r['count']) for r in bench.requests]}")
    zero = ("OUT_GAP_MARKER", "DECIDE_GAP_LOST", "DECIDE_REQUEST", "OUT_CANCEL", "DECIDE_BAD_PACKET",
            "DECIDE_NO_CELLS", "DECIDE_NOT_ADJACENT", "OUT_MALFORMED", "DECIDE_SESSION_MISMATCH")
    for name in zero:
        expect(bench, counters[name] == 0, f"{name} {counters[name]}")
    messages = sum(kind == KIND_MESSAGE for kind, _ in stream)
    expect(bench, counters["OUT_MESSAGE"] == messages, f"OUT_MESSAGE {counters['OUT_MESSAGE']}, {messages} sent")
    expect(bench, counters["DECIDE_SESSION_END"] == 1, f"DECIDE_SESSION_END {counters['DECIDE_SESSION_END']}")
    opened = counters["DECIDE_GAP_OPEN"]
    expect(bench, opened >= 1 and counters["DECIDE_GAP_FILLED"] == opened,
           f"DECIDE_GAP_OPEN {opened}, DECIDE_GAP_FILLED {counters['DECIDE_GAP_FILLED']}: the end's gap must "
           f"open and every gap fill")
    (least_duplicate, most_duplicate), (least_disabled, most_disabled), total = drops
    duplicate = counters["DECIDE_DUPLICATE"]
    dropped = counters["DECIDE_DISABLED"]
    expect(bench, least_duplicate <= duplicate <= most_duplicate and least_disabled <= dropped <= most_disabled
           and duplicate + dropped == total,
           f"DECIDE_DUPLICATE {duplicate} and DECIDE_DISABLED {dropped}, {drops} wanted")
    for line in (A, B):
        line_counts = await bench.line_counters(line)
        expect(bench, line_counts["TX_REQUEST_FRAME"] == 0,
               f"line {LINE_NAMES[line]} TX_REQUEST_FRAME {line_counts['TX_REQUEST_FRAME']}")
        expect(bench, line_counts["PARSE_FEED_PACKET"] == feed_packets[line],
               f"line {LINE_NAMES[line]} PARSE_FEED_PACKET {line_counts['PARSE_FEED_PACKET']}, "
               f"{feed_packets[line]} sent")
    value, seq = summary["feed_state"][FEED]
    expect(bench, int(value, 16) == state and seq == expected,
           f"FEED_STATE {value} and FEED_EXPECTED {seq} at the end, {state:#x} and {expected} wanted")
    irq = await bench.read(regs.IRQ_STATUS)
    expect(bench, irq & QUIET_IRQ == regs.IRQ_SESSION_END, f"IRQ_STATUS {irq:#x}, SESSION_END alone wanted "
                                                           f"besides the link bits")
    bench.record(stream=seen, counters_seen={name: counters[name] for name in (
        "DECIDE_CUT", "DECIDE_STORE", "DECIDE_DUPLICATE", "DECIDE_DISABLED", "DECIDE_GAP_OPEN",
        "DECIDE_GAP_FILLED", "DECIDE_HEARTBEAT")})


async def run_skew(dut, speed_25g, lead, held=False):
    """The end comes on the leading line just after its losses, and the line behind fills them.

    Without held, the leading line carries [1, +2) and the end from the start cycle, and the line
    60 cycles behind [1, +2), [3, +2), [5, +2) and its copy of the end. With held, the leading line
    also carries [5, +2), which waits as the held chain above the loss of [3, +2).
    """
    behind = 1 - lead
    tag = f"{'held_' if held else ''}{LINE_NAMES[lead].lower()}_lead"
    bench, board = await setup(dut, f"end_skew_{tag}", speed_25g, seed=32 + lead + 2 * held,
                               bring_up=TIMERS)
    lines = Lines(bench)
    packets, end = session_packets(bench)
    lines.send(lead, packets[0])
    if held:
        lines.send(lead, packets[2])
    end_copy = lines.send(lead, end)
    skew = HELD_SKEW[speed_25g] if held else SKEW
    behind_copies = [lines.send(behind, packet, skew) for packet in packets + [end]]
    if held:
        await read_waiting(bench, board, end_copy, behind_copies[1], waiting_state() | regs.STATE_HELD, 5,
                           expected=3)
    else:
        await read_waiting(bench, board, end_copy, behind_copies[1], waiting_state(), END_SEQ)
    await wait_marker(bench, board)
    summary, counters = await finish(bench, board, feeds=[FEED])
    check_from_line(bench, board, behind, range(3, 5) if held else range(3, END_SEQ))
    if held:
        expect(bench, counters["DECIDE_STORE"] >= 1, "the leading copy of [5, +2) was not stored")
        # The copy behind of [5, +2) is a duplicate before the marker and disabled after it.
        await check_ended(bench, board, summary, counters, ((1, 2), (1, 2), 3), (3, 4))
    else:
        await check_ended(bench, board, summary, counters, ((1, 1), (1, 1), 2), (2, 4) if lead == A else (4, 2))
    if not bench.errors:
        point = "session end gap below a held chain" if held else "session end gap"
        bench.cover(f"{point} filled from line {LINE_NAMES[behind]}")
    bench.finish()


async def run_past_end(dut, speed_25g):
    """Line B brings copies that reach past the end, a heartbeat and its copy of the end before [5, +2).

    A carries [1, +2) and the end. B, 60 cycles behind, carries [1, +2), [3, +2), [5, +3) over the
    end, [7, +2) above it, a heartbeat at 7 and its copy of the end, and [5, +2) only once these are
    decided, well inside GAP_WAIT. The four are dropped as DECIDE_DISABLED while the gap [5, 7)
    waits, and [5, +2) then fills it.
    """
    bench, board = await setup(dut, "end_skew_past_end", speed_25g, seed=40, bring_up=TIMERS)
    lines = Lines(bench)
    packets, end = session_packets(bench)
    lines.send(A, packets[0])
    lines.send(A, end)
    straddling = lines.raw(5, 3)
    above = lines.raw(END_SEQ, 2)
    heartbeat = mold.Packet(FEED, bench.exchange.feeds[FEED].session, END_SEQ, [])
    copies = [lines.send(B, packet, SKEW) for packet in (packets[0], packets[1], straddling, above, heartbeat, end)]
    second_end = copies[-1]
    await bench.until(lambda: second_end.end_cycle is not None, 30000, "line B's copy of the session end")
    await bench.cycles(DECIDE_SLACK)
    counters = await bench.counters()
    expect(bench, counters["DECIDE_DISABLED"] == 4, f"DECIDE_DISABLED {counters['DECIDE_DISABLED']} before "
                                                    f"[5, +2), 4 wanted (over the end, above it, heartbeat, end)")
    expect(bench, counters["DECIDE_DUPLICATE"] == 1, f"DECIDE_DUPLICATE {counters['DECIDE_DUPLICATE']} before "
                                                     f"[5, +2), 1 wanted")
    filler = lines.send(B, packets[2], bench.cycle + 60, absolute=True)
    await read_waiting(bench, board, second_end, filler, waiting_state(), END_SEQ, expected=5)
    await wait_marker(bench, board)
    summary, counters = await finish(bench, board, feeds=[FEED])
    check_from_line(bench, board, B, range(3, END_SEQ))
    await check_ended(bench, board, summary, counters, ((1, 1), (4, 4), 5), (2, 7))
    if not bench.errors:
        bench.cover("copy past the session end dropped")
        bench.cover("heartbeat and second session end dropped before the marker")
    bench.finish()


async def run_after_marker(dut, speed_25g):
    """Late copies below the end after the marker are dropped, and ENABLE lets the feed take packets.

    The input is the same as with A leading. After the marker A sends [5, +2) again and the server
    an unasked answer for [3, +4) on B: both dropped as DECIDE_DISABLED. After ENABLE another copy of
    [5, +2) has nothing new (DECIDE_DUPLICATE), and [7, +2) on both lines comes out as messages 7
    and 8.
    """
    bench, board = await setup(dut, "end_skew_after_marker", speed_25g, seed=41, bring_up=TIMERS)
    lines = Lines(bench)
    exchange = bench.exchange
    packets, end = session_packets(bench)
    lines.send(A, packets[0])
    lines.send(A, end)
    behind_copies = [lines.send(B, packet, SKEW) for packet in packets + [end]]
    await wait_marker(bench, board)
    await bench.until(lambda: behind_copies[-1].end_cycle is not None, 30000, "line B's copy of the end")
    await bench.cycles(DECIDE_SLACK)
    before = await bench.counters()
    marker_cycle = max(item.cycle for item in board.assembler.items if item.kind == KIND_END)

    # late copies after the marker
    late = [lines.send(A, packets[2], bench.cycle + 20, absolute=True),
            lines.send(B, lines.raw(3, 4), bench.cycle + 20, answer=True, absolute=True)]
    await bench.until(lambda: all(record.end_cycle is not None for record in late), 20000, "the late copies")
    await bench.cycles(DECIDE_SLACK)
    after = await bench.counters()
    for name, step in (("DECIDE_DISABLED", 2), ("DECIDE_DUPLICATE", 0), ("DECIDE_CUT", 0), ("DECIDE_STORE", 0),
                       ("OUT_MESSAGE", 0)):
        expect(bench, after[name] - before[name] == step,
               f"{name} moved by {after[name] - before[name]} over the late copies, {step} wanted")
    later = [item for item in board.assembler.items if item.feed == FEED and item.cycle > marker_cycle]
    expect(bench, not later, f"{len(later)} messages or markers after the session-end marker")
    state, seq = await bench.feed_state(FEED)
    expect(bench, state == regs.STATE_ENDED and seq == END_SEQ,
           f"FEED_STATE {state:#x} and FEED_EXPECTED {seq} after the late copies")

    # ENABLE, then a copy with nothing new and the next packet
    await bench.command(FEED, regs.CMD_ENABLE)
    state = await bench.poll(regs.feed_register("STATE", FEED), regs.STATE_COMMAND_PENDING, 0)
    expect(bench, state == regs.STATE_ENABLED, f"FEED_STATE {state:#x} after ENABLE, {regs.STATE_ENABLED:#x} wanted")
    feed = exchange.feeds[FEED]
    feed.end_seq = None
    following = exchange.packet(FEED, SIZES)
    feed.end_seq = END_SEQ
    again = lines.send(A, packets[2], bench.cycle + 20, absolute=True)
    await bench.until(lambda: again.end_cycle is not None, 20000, "the copy after ENABLE")
    await bench.cycles(DECIDE_SLACK)
    enabled = await bench.counters()
    expect(bench, enabled["DECIDE_DUPLICATE"] - after["DECIDE_DUPLICATE"] == 1
           and enabled["DECIDE_DISABLED"] == after["DECIDE_DISABLED"],
           f"DECIDE_DUPLICATE moved by {enabled['DECIDE_DUPLICATE'] - after['DECIDE_DUPLICATE']} and "
           f"DECIDE_DISABLED by {enabled['DECIDE_DISABLED'] - after['DECIDE_DISABLED']} over a copy of [5, +2) "
           f"after ENABLE, 1 and 0 wanted")
    lines.send(A, following, bench.cycle + 20, absolute=True)
    lines.send(B, following, bench.cycle + 20 + SKEW, absolute=True)

    summary, counters = await finish(bench, board, feeds=[FEED])
    check_from_line(bench, board, B, range(3, END_SEQ))
    wanted = WANTED + [(KIND_MESSAGE, END_SEQ), (KIND_MESSAGE, END_SEQ + 1)]
    await check_ended(bench, board, summary, counters, ((3, 3), (3, 3), 6), (5, 6), stream=wanted,
                      state=regs.STATE_ENABLED, expected=END_SEQ + 2)
    if not bench.errors:
        bench.cover("copy below the session end dropped after the marker")
        bench.cover("ENABLE after a session end")
    bench.finish()


@cocotb.test()
async def test_end_a_lead_25g(dut):
    await run_skew(dut, True, A)


@cocotb.test()
async def test_end_a_lead_10g(dut):
    await run_skew(dut, False, A)


@cocotb.test()
async def test_end_b_lead_25g(dut):
    await run_skew(dut, True, B)


@cocotb.test()
async def test_end_b_lead_10g(dut):
    await run_skew(dut, False, B)


@cocotb.test()
async def test_end_held_a_lead_25g(dut):
    await run_skew(dut, True, A, held=True)


@cocotb.test()
async def test_end_held_a_lead_10g(dut):
    await run_skew(dut, False, A, held=True)


@cocotb.test()
async def test_end_past_end_25g(dut):
    await run_past_end(dut, True)


@cocotb.test()
async def test_end_past_end_10g(dut):
    await run_past_end(dut, False)


@cocotb.test()
async def test_end_after_marker_25g(dut):
    await run_after_marker(dut, True)


@cocotb.test()
async def test_end_after_marker_10g(dut):
    await run_after_marker(dut, False)
