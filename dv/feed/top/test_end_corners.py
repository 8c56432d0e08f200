"""Session-end corners: copies below the end from either line or the server, refusals, resets and commands."""

import collections

import cocotb

from env import mold, regs
from env import exchange as ex
from env.scenario import FAST_TICK, expect, finish, setup
from env.scoreboard import Scoreboard
from env.stream import KIND_END, KIND_GAP, KIND_MESSAGE

A = 0
B = 1
FEED = 0
TIMERS = dict(tick_period=FAST_TICK, gap_wait=50, request_wait=40, tries=2)
SMALL = [60, 60]
# From a request frame at the monitor back to the timer that sent it: decision, frame build and wire
REQUEST_SLACK = 400


def trailer_fcs_errors(driver):
    """Copies sent with fate fcs get their flipped bit in the FCS itself, so their header stays the packet's own."""
    if getattr(driver, "fcs_in_trailer", False):
        return
    driver.fcs_in_trailer = True
    wire_bytes = driver._wire_bytes

    def damaged(record):
        if record.fate != "fcs":
            return wire_bytes(record)
        data = mold.with_fcs(record.frame)
        return data[:-1] + bytes([data[-1] ^ 0x01])

    driver._wire_bytes = damaged


class Lines:
    """Single copies placed on a line at a chosen cycle from the start of the traffic."""

    def __init__(self, bench):
        self.bench = bench
        self.exchange = bench.exchange
        self.start = bench.publisher.time
        for driver in bench.drivers:
            trailer_fcs_errors(driver)

    def span(self, packet):
        return ex.wire_cycles(len(self.exchange.frame(packet, A)) + 4, self.bench.speed_25g)

    def send(self, line, packet, due, fate="good", answer=False):
        if answer:
            frame = self.exchange.answer_frame(packet)
        else:
            frame = self.exchange.frame(packet, line, bad_udp_checksum=fate == "udp")
        return self.bench.drivers[line].send(frame, due=self.start + due, packet=packet, fate=fate,
                                             source="answer" if answer else "feed", vlan=self.exchange.vlan)

    def both(self, packet, due, skew, fates=("good", "good")):
        """A copy on each line, B skew cycles after A; a fate of lost sends none."""
        return [None if fates[line] == "lost" else self.send(line, packet, due + skew * line, fates[line])
                for line in (A, B)]


def stream_of(board, feed):
    return [(item.kind, item.seq, item.count) for item in board.assembler.kept() if item.feed == feed]


def wanted_stream(first, end, gaps=()):
    """Messages from first up to the end, with gap markers (seq, count) in their place, then the end marker."""
    starts = dict(gaps)
    items = []
    seq = first
    while seq < end:
        if seq in starts:
            items.append((KIND_GAP, seq, starts[seq]))
            seq += starts[seq]
        else:
            items.append((KIND_MESSAGE, seq, 0))
            seq += 1
    return items + [(KIND_END, end, 0)]


def requests_of(bench):
    return [(request["seq"], request["count"], request["line"]) for request in bench.requests]


def tick(bench):
    return bench.tick_period // 8


def marker_cycle(board, feed):
    cycles = [item.cycle for item in board.assembler.kept() if item.feed == feed and item.kind == KIND_END]
    return cycles[0] if cycles else None


async def feed_view(bench, feed):
    """FEED_STATE, FEED_EXPECTED and FEED_GAP_END of one feed."""
    state = await bench.read(regs.feed_register("STATE", feed))
    expected = await bench.read64(regs.feed_register("EXPECTED_LO", feed))
    gap_end = await bench.read64(regs.feed_register("GAP_END_LO", feed))
    return state, expected, gap_end


def gap_field(state):
    return (state & regs.STATE_GAP_MASK) >> regs.STATE_GAP_SHIFT


async def wait_ended(bench, record, margin):
    await bench.until(lambda: record.end_cycle is not None and bench.cycle >= record.end_cycle + margin, 10**6,
                      "a copy on its line")


def check_stream(bench, board, feed, wanted):
    seen = stream_of(board, feed)
    expect(bench, seen == wanted, f"feed {feed} stream {seen}, {wanted} wanted")


def check_counts(bench, counters, **wanted):
    for name, value in wanted.items():
        expect(bench, counters[name] == value, f"{name} {counters[name]}, {value} wanted")


def check_balance(bench, counters):
    opened = counters["DECIDE_GAP_OPEN"]
    closed = counters["DECIDE_GAP_FILLED"] + counters["DECIDE_GAP_LOST"]
    expect(bench, opened == closed, f"DECIDE_GAP_OPEN {opened} with {closed} gaps filled or lost")


def check_request_time(bench, request, opened, what):
    """A first request of a gap comes GAP_WAIT after the wait started, give or take a tick."""
    earliest = opened + (bench.gap_wait - 1) * tick(bench)
    latest = opened + (bench.gap_wait + 1) * tick(bench) + REQUEST_SLACK
    expect(bench, earliest <= request["cycle"] <= latest,
           f"request for {request['seq']}+{request['count']} in cycle {request['cycle']}, {what} in cycle {opened} "
           f"puts it in {earliest} to {latest}")


async def check_irq(bench, bits):
    status = await bench.read(regs.IRQ_STATUS)
    expect(bench, status & bits == bits, f"IRQ_STATUS {status:#x} without {bits:#x}")
    return status


# A copy from B in flight when A's session end is decided
async def run_cut_at_end(dut, speed_25g, verdict):
    """A loses [3, +2), and its session end at 5 ends while B's long copy of [3, +2) is being cut through.

    A good copy is delivered and the marker follows it. A copy that ends bad is cancelled, the gap
    [3, 5) waits GAP_WAIT, is requested and the server's answer is delivered ahead of the marker.
    """
    bench, board = await setup(dut, f"end_corners_cut_{verdict}", speed_25g, bring_up=TIMERS)
    bench.server.mode = "same"
    lines = Lines(bench)
    exchange = bench.exchange
    first = exchange.packet(FEED, SMALL)
    long = exchange.packet(FEED, [700, 700])
    end = exchange.end_session(FEED)
    lines.send(A, first, 0)
    lines.send(B, first, 150)
    end_due = lines.span(first) + 400
    in_flight = lines.send(B, long, end_due - lines.span(long) // 2, verdict)
    a_end = lines.send(A, end, end_due)
    lines.send(B, end, end_due + lines.span(long) // 2 + 50)
    summary, counters = await finish(bench, board, feeds=[FEED])

    expect(bench, in_flight.start_cycle < a_end.end_cycle < in_flight.end_cycle,
           f"B's copy in cycles {in_flight.start_cycle} to {in_flight.end_cycle} does not span A's end in cycle "
           f"{a_end.end_cycle}")
    check_stream(bench, board, FEED, wanted_stream(1, end.seq))
    check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_DISABLED=1, DECIDE_GAP_LOST=0, OUT_GAP_MARKER=0)
    check_balance(bench, counters)
    if verdict == "good":
        expect(bench, not bench.requests, f"requests {requests_of(bench)}")
        check_counts(bench, counters, OUT_CANCEL=0, DECIDE_BAD_PACKET=0)
    else:
        expect(bench, requests_of(bench) == [(long.seq, 2, A)], f"requests {requests_of(bench)}, one for [3, +2)")
        if bench.requests:
            check_request_time(bench, bench.requests[0], a_end.end_cycle, "A's session end")
            latest = in_flight.end_cycle + (bench.gap_wait + 1) * tick(bench) + REQUEST_SLACK
            expect(bench, bench.requests[0]["cycle"] <= latest,
                   f"request in cycle {bench.requests[0]['cycle']}, after {latest} (GAP_WAIT from B's bad end)")
        check_counts(bench, counters, OUT_CANCEL=1, DECIDE_BAD_PACKET=1)
        expect(bench, summary["cancelled_packets"] == 1, f"{summary['cancelled_packets']} cancelled packets")
    await check_irq(bench, regs.IRQ_SESSION_END)
    if not bench.errors:
        bench.cover("end decided with a good copy below it in flight" if verdict == "good"
                    else "end decided with a bad copy below it in flight")
    bench.finish()


# A bad copy from B below the end, then good data
async def run_bad_then_good(dut, speed_25g):
    """A loses [3, +2) and [5, +2) before its end at 7. B's copy of [3, +2) has an FCS error and its
    [5, +2) is good, so [5, 7) is held and [3, 5) is requested GAP_WAIT after A's end.

    B's bad copy closes the gap only for a time, so the wait is not restarted by it.
    """
    bench, board = await setup(dut, "end_corners_bad_good", speed_25g, bring_up=TIMERS)
    bench.server.mode = "same"
    lines = Lines(bench)
    exchange = bench.exchange
    packet = [exchange.packet(FEED, SMALL) for _ in range(3)]
    end = exchange.end_session(FEED)
    skew = 20 * tick(bench)
    lines.both(packet[0], 0, skew)
    end_due = 3 * lines.span(packet[0]) + 100
    a_end = lines.send(A, end, end_due)
    bad = lines.send(B, packet[1], end_due + skew, "fcs")
    held = lines.send(B, packet[2], end_due + skew + lines.span(packet[1]) + 100)
    lines.send(B, end, end_due + skew + lines.span(packet[1]) + lines.span(packet[2]) + 200)

    await wait_ended(bench, held, 60)
    state, expected, gap_end = await feed_view(bench, FEED)
    bench.record(state_held=hex(state))
    expect(bench, state & (regs.STATE_ENDED | regs.STATE_HELD) == regs.STATE_ENDED | regs.STATE_HELD
           and gap_field(state) == regs.STATE_GAP_WAIT and (expected, gap_end) == (packet[1].seq, packet[2].seq),
           f"FEED_STATE {state:#x}, FEED_EXPECTED {expected}, FEED_GAP_END {gap_end} with [5, 7) held below the end")

    summary, counters = await finish(bench, board, feeds=[FEED])
    check_stream(bench, board, FEED, wanted_stream(1, end.seq))
    expect(bench, requests_of(bench) == [(packet[1].seq, 2, A)], f"requests {requests_of(bench)}, one for [3, +2)")
    if bench.requests:
        check_request_time(bench, bench.requests[0], a_end.end_cycle, "A's session end")
    check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_DISABLED=1, DECIDE_BAD_PACKET=1, OUT_CANCEL=1,
                 OUT_GAP_MARKER=0, DECIDE_GAP_LOST=0)
    check_balance(bench, counters)
    expect(bench, bad.end_cycle is not None and not bad.good, "B's copy of [3, +2) was not sent bad")
    if not bench.errors:
        bench.cover("bad copy below the end then a good one")
    bench.finish()


# Session end over a held chain, the loss below it filled from B
async def run_held_filled(dut, speed_25g):
    """A loses [3, +2) and holds [5, +2) when its end at 7 comes. B, 20 ticks behind, fills [3, +2):
    every message, then the marker, with no request. B's later copies come after the marker."""
    bench, board = await setup(dut, "end_corners_held", speed_25g, bring_up=TIMERS)
    lines = Lines(bench)
    exchange = bench.exchange
    packet = [exchange.packet(FEED, SMALL) for _ in range(3)]
    end = exchange.end_session(FEED)
    skew = 20 * tick(bench)
    span = lines.span(packet[0])
    lines.both(packet[0], 0, skew)
    lines.both(packet[1], span, skew, ("lost", "good"))
    lines.send(A, packet[2], 2 * span)
    a_end = lines.send(A, end, 3 * span + 50)
    # B's copy of the held range and of the end come well after the fill
    lines.send(B, packet[2], 2 * span + skew + 400)
    lines.send(B, end, 3 * span + skew + 450)

    await wait_ended(bench, a_end, 60)
    state, expected, gap_end = await feed_view(bench, FEED)
    bench.record(state_at_end=hex(state))
    expect(bench, state & (regs.STATE_ENDED | regs.STATE_HELD) == regs.STATE_ENDED | regs.STATE_HELD
           and gap_field(state) == regs.STATE_GAP_WAIT and (expected, gap_end) == (packet[1].seq, packet[2].seq),
           f"FEED_STATE {state:#x}, FEED_EXPECTED {expected}, FEED_GAP_END {gap_end} after the end over [5, 7) held")

    summary, counters = await finish(bench, board, feeds=[FEED])
    check_stream(bench, board, FEED, wanted_stream(1, end.seq))
    expect(bench, not bench.requests, f"requests {requests_of(bench)}")
    check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_DISABLED=2, DECIDE_DUPLICATE=1, OUT_GAP_MARKER=0,
                 DECIDE_GAP_LOST=0)
    check_balance(bench, counters)
    if not bench.errors:
        bench.cover("end over a held chain filled from the other line")
    bench.finish()


# Store refusals below the end
async def run_refusal(dut, speed_25g, when):
    """A feed quota of 2 cells refuses a copy of [5, +2) of 4 cells, with [3, +2) lost on both lines.

    After the end, the refusal finds the end's gap [3, 7) open and declares it lost at once, with no
    request. Before the end there is no gap, so the copy is only dropped, and the end's gap is requested
    after GAP_WAIT and filled by the server.
    """
    bench, board = await setup(dut, f"end_corners_refusal_{when}", speed_25g, bring_up=dict(TIMERS, quota=2))
    await bench.write(regs.IRQ_STATUS, 0xFF)
    bench.server.mode = "same"
    lines = Lines(bench)
    exchange = bench.exchange
    first = exchange.packet(FEED, SMALL)
    lost = exchange.packet(FEED, SMALL)
    big = exchange.packet(FEED, [200, 200])
    end = exchange.end_session(FEED)
    span = lines.span(first)
    lines.both(first, 0, 300)
    if when == "after":
        a_end = lines.send(A, end, 3 * span)
        refused = lines.send(B, big, 3 * span + 300)
        lines.send(B, end, 3 * span + 300 + lines.span(big) + 100)
    else:
        refused = lines.send(A, big, 2 * span)
        a_end = lines.send(A, end, 2 * span + lines.span(big) + 200)
        lines.send(B, end, 2 * span + lines.span(big) + 500)
    summary, counters = await finish(bench, board, feeds=[FEED], allow_refused_gaps=True)

    check_counts(bench, counters, DECIDE_NO_CELLS=1, DECIDE_SESSION_END=1, DECIDE_DISABLED=1)
    check_balance(bench, counters)
    if when == "after":
        check_stream(bench, board, FEED, wanted_stream(1, end.seq, gaps=[(lost.seq, 4)]))
        expect(bench, not bench.requests, f"requests {requests_of(bench)}")
        check_counts(bench, counters, DECIDE_GAP_LOST=1, OUT_GAP_MARKER=1)
        markers = [item.cycle for item in board.assembler.kept() if item.kind == KIND_GAP]
        limit = a_end.end_cycle + (bench.gap_wait - 1) * tick(bench)
        expect(bench, markers and markers[0] < limit,
               f"gap marker in cycle {markers[0] if markers else None}, not before {limit} where GAP_WAIT would end")
        await check_irq(bench, regs.IRQ_STORE_FULL | regs.IRQ_GAP_LOST | regs.IRQ_SESSION_END)
    else:
        check_stream(bench, board, FEED, wanted_stream(1, end.seq))
        expect(bench, requests_of(bench) == [(lost.seq, 4, A)], f"requests {requests_of(bench)}, one for [3, +4)")
        if bench.requests:
            check_request_time(bench, bench.requests[0], a_end.end_cycle, "A's session end")
        check_counts(bench, counters, DECIDE_GAP_LOST=0, OUT_GAP_MARKER=0)
        status = await check_irq(bench, regs.IRQ_STORE_FULL | regs.IRQ_SESSION_END)
        expect(bench, not status & regs.IRQ_GAP_LOST, f"IRQ_STATUS {status:#x} with GAP_LOST")
    expect(bench, refused.good, "the refused copy was not sent good")
    if not bench.errors:
        bench.cover(f"store refusal {when} the session end")
    bench.finish()


# Several feeds ending at once, heartbeats after the ends
async def run_feeds_at_once(dut, speed_25g):
    """Feeds 0 to 3 end back to back on both lines, B 15 ticks behind A.

    Feed 0 lost [3, +2) on A, feed 1 lost [3, +2) on B and [5, +2) on A, feed 2 lost [3, +2) on both
    lines, and feed 3 lost [3, +2) on A and its end on B. Every feed is filled from B except feed 2,
    which is requested once. Heartbeats of the four feeds follow on both lines while the gaps wait,
    and again on A once everything has settled; all of them are dropped.
    """
    bench, board = await setup(dut, "end_corners_feeds", speed_25g, bring_up=TIMERS)
    bench.server.mode = "same"
    exchange = bench.exchange
    publisher = bench.publisher
    publisher.offsets = [0, 15 * tick(bench)]
    feeds = (0, 1, 2, 3)
    losses = {0: ("lost", "good"), 1: ("good", "lost"), 2: ("lost", "lost"), 3: ("lost", "good")}
    for feed in feeds:
        publisher.publish(exchange.packet(feed, SMALL), fates=("good", "good"))
    for feed in feeds:
        publisher.publish(exchange.packet(feed, SMALL), fates=losses[feed])
    publisher.publish(exchange.packet(1, SMALL), fates=("lost", "good"))
    ends = {}
    for feed in feeds:
        ends[feed] = publisher.publish(exchange.end_session(feed), fates=("good", "lost" if feed == 3 else "good"))
    for feed in feeds:
        publisher.publish(exchange.heartbeat(feed), fates=("good", "good"))
    publisher.wait(bench.timer_cycles(bench.gap_wait + bench.request_wait) + 2000)
    for feed in feeds:
        publisher.publish(exchange.heartbeat(feed), fates=("good", "lost"))
    summary, counters = await finish(bench, board, feeds=feeds)

    for feed in feeds:
        check_stream(bench, board, feed, wanted_stream(1, exchange.feeds[feed].end_seq))
    expect(bench, requests_of(bench) == [(3, 2, A)], f"requests {requests_of(bench)}, one for feed 2's [3, +2)")
    if bench.requests:
        feed_of = exchange.feed_by_session(bench.requests[0]["session"])
        expect(bench, feed_of is not None and feed_of.index == 2, "the request is not feed 2's")
        check_request_time(bench, bench.requests[0], ends[2][A].end_cycle, "feed 2's end on A")
    check_counts(bench, counters, DECIDE_SESSION_END=4, DECIDE_DISABLED=15, DECIDE_DUPLICATE=4, OUT_GAP_MARKER=0,
                 DECIDE_GAP_LOST=0)
    check_balance(bench, counters)
    for feed in feeds:
        state = await bench.read(regs.feed_register("STATE", feed))
        expect(bench, state & (regs.STATE_ENDED | regs.STATE_ENABLED) == regs.STATE_ENDED,
               f"feed {feed}: FEED_STATE {state:#x} after its session end")
    if not bench.errors:
        bench.cover("feeds ending at once with losses on different lines")
        bench.cover("heartbeat after the end")
    bench.finish()


# Packets that reach past the end while its gap waits
async def run_strays(dut, speed_25g):
    """While the gap [3, 7) below A's end waits for B, line A brings a heartbeat at 7, a heartbeat at
    10, a packet [6, +2) that reaches past the end, a packet [7, +2) of the same session and a second
    copy of the end. Each is dropped and the gap keeps its end, so B fills it and the marker follows."""
    bench, board = await setup(dut, "end_corners_strays", speed_25g, bring_up=TIMERS)
    lines = Lines(bench)
    exchange = bench.exchange
    feed = exchange.feeds[FEED]
    packet = [exchange.packet(FEED, SMALL) for _ in range(3)]
    end = exchange.end_session(FEED)
    skew = 30 * tick(bench)
    span = lines.span(packet[0])
    lines.both(packet[0], 0, skew)
    lines.both(packet[1], span, skew, ("lost", "good"))
    lines.both(packet[2], 2 * span, skew, ("lost", "good"))
    a_end = lines.send(A, end, 3 * span)
    lines.send(B, end, 3 * span + skew)
    strays = [mold.Packet(FEED, feed.session, end.seq, []),
              mold.Packet(FEED, feed.session, end.seq + 3, []),
              mold.Packet(FEED, feed.session, end.seq - 1, [feed.messages[end.seq - 1], b"past the end"]),
              mold.Packet(FEED, feed.session, end.seq, [b"past the end", b"and further"]),
              end]
    due = 3 * span + 200
    for stray in strays:
        lines.send(A, stray, due)
        due += lines.span(stray) + 20
    expect(bench, due + 200 < skew, "the strays do not come before B's fill")

    await bench.until(lambda: bench.cycle >= lines.start + due + 100, 10**6, "the strays")
    state, expected, gap_end = await feed_view(bench, FEED)
    bench.record(state_after_strays=hex(state))
    expect(bench, state & regs.STATE_ENDED and gap_field(state) == regs.STATE_GAP_WAIT
           and (expected, gap_end) == (packet[1].seq, end.seq),
           f"FEED_STATE {state:#x}, FEED_EXPECTED {expected}, FEED_GAP_END {gap_end} after the strays")

    summary, counters = await finish(bench, board, feeds=[FEED])
    check_stream(bench, board, FEED, wanted_stream(1, end.seq))
    expect(bench, not bench.requests, f"requests {requests_of(bench)}")
    check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_DISABLED=len(strays) + 1, DECIDE_DUPLICATE=1,
                 OUT_GAP_MARKER=0, DECIDE_GAP_LOST=0)
    expect(bench, a_end.good, "A's end was not sent good")
    if not bench.errors:
        bench.cover("packets past the end while its gap waits")
    bench.finish()


# The session end on line B only
async def run_end_on_b(dut, speed_25g, both_lost):
    """B leads by 20 ticks. A loses [3, +2) and the end, B loses [5, +2), so B's end at 7 opens [5, 7)
    and A's copy fills it. When A loses [5, +2) too, it is requested and answered."""
    bench, board = await setup(dut, f"end_corners_on_b_{'requested' if both_lost else 'filled'}", speed_25g,
                               bring_up=TIMERS)
    bench.server.mode = "same"
    exchange = bench.exchange
    publisher = bench.publisher
    publisher.offsets = [20 * tick(bench), 0]
    publisher.publish(exchange.packet(FEED, SMALL), fates=("good", "good"))
    publisher.publish(exchange.packet(FEED, SMALL), fates=("lost", "good"))
    last = exchange.packet(FEED, SMALL)
    publisher.publish(last, fates=("lost" if both_lost else "good", "lost"))
    end = exchange.end_session(FEED)
    b_end = publisher.publish(end, fates=("lost", "good"))[B]
    summary, counters = await finish(bench, board, feeds=[FEED])

    check_stream(bench, board, FEED, wanted_stream(1, end.seq))
    if both_lost:
        expect(bench, requests_of(bench) == [(last.seq, 2, A)], f"requests {requests_of(bench)}, one for [5, +2)")
        if bench.requests:
            check_request_time(bench, bench.requests[0], b_end.end_cycle, "B's session end")
    else:
        expect(bench, not bench.requests, f"requests {requests_of(bench)}")
    check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_DISABLED=0, DECIDE_DUPLICATE=1, OUT_GAP_MARKER=0,
                 DECIDE_GAP_LOST=0)
    check_balance(bench, counters)
    if not bench.errors:
        bench.cover("end on line B only and requested" if both_lost else "end on line B only and filled from A")
    bench.finish()


# A bad copy of the end on A, a good one on B
async def run_bad_end_on_a(dut, speed_25g, damage):
    """A loses [3, +2) and its copy of the end at 5 ends bad (FCS error or UDP checksum). The feed must
    not end on it; B's copies, 20 ticks behind, deliver [3, +2) and end the session."""
    bench, board = await setup(dut, f"end_corners_bad_end_{damage}", speed_25g, bring_up=TIMERS)
    lines = Lines(bench)
    exchange = bench.exchange
    packet = [exchange.packet(FEED, SMALL) for _ in range(2)]
    end = exchange.end_session(FEED)
    skew = 20 * tick(bench)
    span = lines.span(packet[0])
    lines.both(packet[0], 0, skew)
    lines.both(packet[1], span, skew, ("lost", "good"))
    a_end = lines.send(A, end, 2 * span, damage)
    b_end = lines.send(B, end, 2 * span + skew)

    await wait_ended(bench, a_end, 60)
    state, expected, _ = await feed_view(bench, FEED)
    bench.record(state_after_bad_end=hex(state))
    expect(bench, state & (regs.STATE_ENDED | regs.STATE_ENABLED) == regs.STATE_ENABLED
           and gap_field(state) == regs.STATE_GAP_NONE and expected == packet[1].seq,
           f"FEED_STATE {state:#x}, FEED_EXPECTED {expected} after A's bad copy of the end")
    status = await bench.read(regs.IRQ_STATUS)
    expect(bench, not status & regs.IRQ_SESSION_END, f"IRQ_STATUS {status:#x} after A's bad copy of the end")

    summary, counters = await finish(bench, board, feeds=[FEED])
    check_stream(bench, board, FEED, wanted_stream(1, end.seq))
    marker = marker_cycle(board, FEED)
    expect(bench, marker is not None and marker > b_end.end_cycle,
           f"session-end marker in cycle {marker}, B's good copy ended in cycle {b_end.end_cycle}")
    expect(bench, not bench.requests, f"requests {requests_of(bench)}")
    check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_DISABLED=0, DECIDE_DUPLICATE=1, OUT_GAP_MARKER=0,
                 OUT_CANCEL=0)
    line = await bench.line_counters(A)
    counter = "MAC_RX_CRC_ERROR" if damage == "fcs" else "PARSE_UDP_CHECKSUM_ERROR"
    expect(bench, line[counter] == 1, f"line A {counter} {line[counter]}")
    if not bench.errors:
        bench.cover(f"end copy bad on A by {'FCS' if damage == 'fcs' else 'UDP checksum'} and good on B")
    bench.finish()


# Reset while the end's gap waits
async def run_reset(dut, speed_25g):
    """A loses [3, +2) and [5, +2) and ends at 7, B is 100 ticks behind, and the block is reset while
    the gap [3, 7) waits. Feed 1 sends packets on both lines through the reset and the store's sweep.

    Before the reset the stream holds messages 1 and 2 alone. After it nothing comes out, and no
    request is sent, until the host enables the feeds again. Feed 0 then runs a new session with a
    loss on A before its end, and feed 1 goes on from where the exchange is, both checked in full.
    """
    bench, board = await setup(dut, "end_corners_reset", speed_25g, bring_up=dict(TIMERS, gap_wait=100))
    lines = Lines(bench)
    exchange = bench.exchange
    packet = [exchange.packet(FEED, SMALL) for _ in range(3)]
    end = exchange.end_session(FEED)
    skew = 50 * tick(bench)
    span = lines.span(packet[0])
    lines.both(packet[0], 0, skew)
    lines.both(packet[1], span, skew, ("lost", "good"))
    lines.both(packet[2], 2 * span, skew, ("lost", "good"))
    a_end = lines.send(A, end, 3 * span)
    lines.send(B, end, 3 * span + skew)
    due = 0
    while due < 3 * skew:
        lines.both(exchange.packet(1, [100]), due + 3 * span + 100, 30)
        due += 200

    # Before the reset
    await wait_ended(bench, a_end, 300)
    state, expected, gap_end = await feed_view(bench, FEED)
    bench.record(state_before_reset=hex(state))
    expect(bench, state & regs.STATE_ENDED and gap_field(state) == regs.STATE_GAP_WAIT
           and (expected, gap_end) == (packet[1].seq, end.seq),
           f"FEED_STATE {state:#x}, FEED_EXPECTED {expected}, FEED_GAP_END {gap_end} with the end's gap waiting")
    prefix = stream_of(board, FEED)
    expect(bench, prefix == wanted_stream(1, packet[1].seq)[:-1], f"feed 0 stream {prefix} before the reset")

    # Reset, with a read of the feed's state in the first cycle after it
    reset_at = bench.cycle
    requests_before = len(bench.requests)
    state = await bench.reset(cycles=20, access=lambda: bench.read(regs.feed_register("STATE", FEED)))
    expect(bench, state == 0, f"FEED_STATE {state:#x} in the first cycle after reset")
    transfers_at_reset = len(bench.stream.transfers)
    state, expected, _ = await feed_view(bench, FEED)
    cells = await bench.read(regs.feed_register("CELLS", FEED))
    expect(bench, (state, expected, cells) == (0, 1, 0),
           f"FEED_STATE {state:#x}, FEED_EXPECTED {expected}, FEED_CELLS {cells} after reset")
    await bench.poll(regs.STATUS, regs.STATUS_INIT_DONE, regs.STATUS_INIT_DONE, limit=5000)
    free = await bench.read(regs.STORE_FREE)
    expect(bench, free == 512, f"STORE_FREE {free} after INIT_DONE")

    # The lines run on while every feed is disabled
    await bench.until(lambda: not bench.lines_busy(), 10**6, "the traffic of the first session")
    await bench.cycles(bench.timer_cycles(bench.gap_wait + bench.request_wait))
    expect(bench, len(bench.stream.transfers) == transfers_at_reset,
           f"{len(bench.stream.transfers) - transfers_at_reset} transfers after the reset with every feed disabled")
    expect(bench, len(bench.requests) == requests_before, f"requests {requests_of(bench)[requests_before:]} after "
                                                          f"the reset in cycle {reset_at}")
    for feed in (FEED, 1):
        state = await bench.read(regs.feed_register("STATE", feed))
        expect(bench, state == 0, f"feed {feed}: FEED_STATE {state:#x} before it is enabled again")

    # A new session on feed 0 and more of feed 1, checked from the restart on
    board = Scoreboard(bench)
    bench.stream.on_transfer[:] = [board.assembler.push]
    for driver in bench.drivers:
        driver.sent.clear()
    old = exchange.feeds[FEED]
    exchange.feeds[FEED] = ex.Feed(FEED, ex.feed_session(FEED, 1), old.groups, old.ports)
    await bench.configure(**TIMERS | dict(gap_wait=100))
    for feed in (FEED, 1):
        await bench.start_feed(feed)
    bench.publisher.start_at(bench.cycle + 50)
    lines = Lines(bench)
    again = [exchange.packet(FEED, SMALL) for _ in range(2)]
    second_end = exchange.end_session(FEED)
    lines.both(again[0], 0, 20 * tick(bench))
    lines.both(again[1], span, 20 * tick(bench), ("lost", "good"))
    lines.both(second_end, 2 * span, 20 * tick(bench))
    for index in range(6):
        lines.both(exchange.packet(1, [100]), 3 * span + 150 * index, 30)
    summary, counters = await finish(bench, board, feeds=[FEED, 1])
    check_stream(bench, board, FEED, wanted_stream(1, second_end.seq))
    expect(bench, not bench.requests[requests_before:], f"requests {requests_of(bench)[requests_before:]}")
    check_counts(bench, counters, DECIDE_SESSION_END=1, OUT_GAP_MARKER=0)
    if not bench.errors:
        bench.cover("reset while the end's gap waits")
    bench.finish()


# Host commands while the end's gap waits
COMMANDS = {"disable": regs.CMD_DISABLE, "set": regs.CMD_SET_EXPECTED, "learn": regs.CMD_LEARN,
            "disable_lost": regs.CMD_DISABLE}
COMMAND_POINTS = {"disable": "DISABLE while the end's gap waits", "set": "SET_EXPECTED while the end's gap waits",
                  "learn": "LEARN while the end's gap waits",
                  "disable_lost": "DISABLE while the end's gap is requested and declared lost"}
NEW_EXPECTED = 1000


async def run_command(dut, speed_25g, kind):
    """A loses [3, +2), both lines lose [5, +2), and A's end at 7 opens the gap [3, 7). The host writes
    the command 200 cycles later. B fills [3, +2) 40 ticks behind A, which restarts the wait, and
    [5, +2) is requested GAP_WAIT later. The server answers it, or ignores the only try.

    The command must wait until the marker has been sent, so the stream is whole and COMMAND_PENDING
    stays set until the answer has come or the last wait has ended.
    """
    lost = kind == "disable_lost"
    timers = dict(TIMERS, gap_wait=100, tries=1 if lost else 2)
    bench, board = await setup(dut, f"end_corners_command_{kind}", speed_25g, bring_up=timers)
    bench.server.mode = "silent" if lost else "same"
    lines = Lines(bench)
    exchange = bench.exchange
    packet = [exchange.packet(FEED, SMALL) for _ in range(3)]
    end = exchange.end_session(FEED)
    skew = 40 * tick(bench)
    span = lines.span(packet[0])
    lines.both(packet[0], 0, skew)
    fill = lines.both(packet[1], span, skew, ("lost", "good"))[B]
    a_end = lines.send(A, end, 3 * span)
    lines.send(B, end, 3 * span + skew + 100)

    await wait_ended(bench, a_end, 200)
    await bench.command(FEED, COMMANDS[kind], NEW_EXPECTED)
    state, expected, gap_end = await feed_view(bench, FEED)
    bench.record(state_after_command=hex(state))
    expect(bench, state & (regs.STATE_COMMAND_PENDING | regs.STATE_ENDED) == regs.STATE_COMMAND_PENDING |
           regs.STATE_ENDED and gap_field(state) == regs.STATE_GAP_WAIT and (expected, gap_end) == (3, end.seq),
           f"FEED_STATE {state:#x}, FEED_EXPECTED {expected}, FEED_GAP_END {gap_end} with the command taken")

    # COMMAND_PENDING until the marker
    applied = None
    while applied is None and bench.cycle < a_end.end_cycle + 40 * bench.timer_cycles(bench.gap_wait):
        state = await bench.read(regs.feed_register("STATE", FEED))
        if not state & regs.STATE_COMMAND_PENDING:
            applied = bench.cycle
    expect(bench, applied is not None, "COMMAND_PENDING never cleared")
    # The request frame ends some cycles after its timer started, and a wait may end a tick early
    if lost:
        settled = bench.requests[0]["cycle"] + (bench.request_wait - 2) * tick(bench) if bench.requests else None
        what = "the request's wait ended"
    else:
        settled = bench.server.answers[0].end_cycle if bench.server.answers else None
        what = "the answer ended"
    expect(bench, applied is None or settled is None or applied >= settled,
           f"COMMAND_PENDING clear in cycle {applied}, before {what} in cycle {settled}")

    # The command's own effect once applied
    state, expected, _ = await feed_view(bench, FEED)
    bench.record(state_applied=hex(state), expected_applied=expected)
    if kind in ("disable", "disable_lost"):
        expect(bench, not state & (regs.STATE_ENABLED | regs.STATE_COMMAND_PENDING),
               f"FEED_STATE {state:#x} after DISABLE")
    elif kind == "set":
        expect(bench, expected == NEW_EXPECTED, f"FEED_EXPECTED {expected} after SET_EXPECTED {NEW_EXPECTED}")
    else:
        expect(bench, state & regs.STATE_LEARNING, f"FEED_STATE {state:#x} without LEARNING after LEARN")

    summary, counters = await finish(bench, board, feeds=[FEED])
    gaps = [(packet[2].seq, 2)] if lost else []
    check_stream(bench, board, FEED, wanted_stream(1, end.seq, gaps=gaps))
    expect(bench, requests_of(bench) == [(packet[2].seq, 2, A)], f"requests {requests_of(bench)}, one for [5, +2)")
    if bench.requests:
        check_request_time(bench, bench.requests[0], fill.end_cycle, "B's fill of [3, +2)")
    check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_DISABLED=1, DECIDE_GAP_LOST=int(lost),
                 OUT_GAP_MARKER=int(lost))
    await bench.command(FEED, regs.CMD_ENABLE)
    state = await bench.poll(regs.feed_register("STATE", FEED), regs.STATE_COMMAND_PENDING, 0)
    expect(bench, state & (regs.STATE_ENABLED | regs.STATE_ENDED) == regs.STATE_ENABLED,
           f"FEED_STATE {state:#x} after ENABLE")
    if not bench.errors:
        bench.cover(COMMAND_POINTS[kind])
    bench.finish()



# The end while a request for a gap below a held chain is out
async def run_end_after_request(dut, speed_25g, answered):
    """Both lines lose [3, +2) and hold [5, +2), so [3, 5) is requested GAP_WAIT later. The end at 7
    comes between the first request and its retry, and changes neither the gap nor its count of
    tries: the retry goes on line B one REQUEST_WAIT after the first, and either its answer fills the
    gap or the last wait declares [3, 5) lost ahead of 5, 6 and the marker."""
    bench, board = await setup(dut, f"end_corners_after_request_{'answered' if answered else 'silent'}", speed_25g,
                               bring_up=TIMERS)
    bench.server.mode = "same" if answered else "silent"
    bench.server.drop_first = 1
    lines = Lines(bench)
    exchange = bench.exchange
    packet = [exchange.packet(FEED, SMALL) for _ in range(3)]
    end = exchange.end_session(FEED)
    span = lines.span(packet[0])
    lines.both(packet[0], 0, 30)
    held = lines.both(packet[2], 2 * span, 30)[A]
    end_due = 3 * span + (bench.gap_wait + bench.request_wait // 2) * tick(bench)
    a_end = lines.both(end, end_due, 30)[A]

    await wait_ended(bench, a_end, 60)
    state, expected, gap_end = await feed_view(bench, FEED)
    bench.record(state_at_end=hex(state))
    tries = (state & regs.STATE_TRIES_MASK) >> regs.STATE_TRIES_SHIFT
    expect(bench, state & (regs.STATE_ENDED | regs.STATE_HELD) == regs.STATE_ENDED | regs.STATE_HELD
           and gap_field(state) == regs.STATE_GAP_REQUEST and tries == 1
           and (expected, gap_end) == (packet[1].seq, packet[2].seq),
           f"FEED_STATE {state:#x}, FEED_EXPECTED {expected}, FEED_GAP_END {gap_end} with the end after one request")

    summary, counters = await finish(bench, board, feeds=[FEED])
    gaps = [] if answered else [(packet[1].seq, 2)]
    check_stream(bench, board, FEED, wanted_stream(1, end.seq, gaps=gaps))
    expect(bench, requests_of(bench) == [(packet[1].seq, 2, A), (packet[1].seq, 2, B)],
           f"requests {requests_of(bench)}, [3, +2) on A and then on B")
    if len(bench.requests) == 2:
        first, retry = bench.requests
        check_request_time(bench, first, held.end_cycle, "A's copy of the held packet")
        spacing = retry["cycle"] - first["cycle"]
        expect(bench, (bench.request_wait - 1) * tick(bench) <= spacing <= (bench.request_wait + 1) * tick(bench),
               f"retry {spacing} cycles after the first request, REQUEST_WAIT is {bench.request_wait * tick(bench)}")
        expect(bench, first["cycle"] < a_end.end_cycle < retry["cycle"],
               f"the end in cycle {a_end.end_cycle} is not between the requests")
    check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_DISABLED=1, DECIDE_REQUEST=2,
                 DECIDE_GAP_LOST=int(not answered), OUT_GAP_MARKER=int(not answered))
    check_balance(bench, counters)
    if not bench.errors:
        bench.cover("end between a request and its retry then " + ("answered" if answered else "declared lost"))
    bench.finish()


# The end over a gap that a heartbeat opened
async def run_end_over_heartbeat(dut, speed_25g, answered):
    """Both lines lose [3, +2) and a heartbeat at 5 opens [3, 5), requested GAP_WAIT later. Both lines
    then lose [5, +2) and the end at 7 comes before the retry, so the gap reaches 7 and the retry on B
    asks for [3, +4). The server answers it, or ignores both and [3, 7) is declared lost."""
    bench, board = await setup(dut, f"end_corners_heartbeat_{'answered' if answered else 'silent'}", speed_25g,
                               bring_up=TIMERS)
    bench.server.mode = "same" if answered else "silent"
    bench.server.drop_first = 1
    lines = Lines(bench)
    exchange = bench.exchange
    first = exchange.packet(FEED, SMALL)
    lost = exchange.packet(FEED, SMALL)
    heartbeat = exchange.heartbeat(FEED)
    exchange.packet(FEED, SMALL)
    end = exchange.end_session(FEED)
    span = lines.span(first)
    lines.both(first, 0, 30)
    beat = lines.both(heartbeat, 2 * span, 30)[A]
    a_end = lines.both(end, 3 * span + (bench.gap_wait + bench.request_wait // 2) * tick(bench), 30)[A]

    await wait_ended(bench, a_end, 60)
    state, expected, gap_end = await feed_view(bench, FEED)
    bench.record(state_at_end=hex(state))
    expect(bench, state & regs.STATE_ENDED and gap_field(state) == regs.STATE_GAP_REQUEST
           and (expected, gap_end) == (lost.seq, end.seq),
           f"FEED_STATE {state:#x}, FEED_EXPECTED {expected}, FEED_GAP_END {gap_end} after the end over the "
           f"heartbeat's gap")

    summary, counters = await finish(bench, board, feeds=[FEED])
    gaps = [] if answered else [(lost.seq, 4)]
    check_stream(bench, board, FEED, wanted_stream(1, end.seq, gaps=gaps))
    expect(bench, requests_of(bench) == [(lost.seq, 2, A), (lost.seq, 4, B)],
           f"requests {requests_of(bench)}, [3, +2) on A and [3, +4) on B")
    if bench.requests:
        check_request_time(bench, bench.requests[0], beat.end_cycle, "the heartbeat")
    check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_DISABLED=1, DECIDE_GAP_LOST=int(not answered),
                 OUT_GAP_MARKER=int(not answered))
    check_balance(bench, counters)
    if not bench.errors:
        bench.cover("end over a heartbeat's gap then " + ("answered" if answered else "declared lost"))
    bench.finish()


# Five feeds whose ends find gaps on both lines at once
async def run_ends_requested(dut, speed_25g, answered):
    """Feeds 0 to 4 lose [3, +2) on both lines and end back to back, B's copy of feed k's end k cycles
    after A's. Each gap is requested once on A and answered, or requested on A and B and declared
    lost, and each feed gets one marker."""
    feeds = range(5)
    bench, board = await setup(dut, f"end_corners_ends_{'answered' if answered else 'silent'}", speed_25g,
                               bring_up=TIMERS)
    bench.server.mode = "same" if answered else "silent"
    lines = Lines(bench)
    exchange = bench.exchange
    for feed in feeds:
        lines.both(exchange.packet(feed, SMALL), 60 * feed, 30)
        exchange.packet(feed, SMALL)
    ends = {}
    due = 60 * len(feeds) + 200
    for feed in feeds:
        end = exchange.end_session(feed)
        ends[feed] = (lines.send(A, end, due), lines.send(B, end, due + feed))
        due += lines.span(end)
    summary, counters = await finish(bench, board, feeds=feeds)

    offsets = [copies[B].start_cycle - copies[A].start_cycle for copies in ends.values()]
    bench.record(end_offsets=offsets)
    tries = 1 if answered else 2
    by_feed = collections.defaultdict(list)
    for request in bench.requests:
        owner = exchange.feed_by_session(request["session"])
        by_feed[None if owner is None else owner.index].append(request)
    for feed in feeds:
        check_stream(bench, board, feed, wanted_stream(1, 5, gaps=[] if answered else [(3, 2)]))
        asked = [(request["seq"], request["count"], request["line"]) for request in by_feed[feed]]
        expect(bench, asked == [(3, 2, A), (3, 2, B)][:tries], f"feed {feed} requests {asked}")
        if asked:
            check_request_time(bench, by_feed[feed][0], min(copy.end_cycle for copy in ends[feed]),
                               f"feed {feed}'s end")
    expect(bench, len(bench.requests) == tries * len(feeds), f"{len(bench.requests)} requests")
    check_counts(bench, counters, DECIDE_SESSION_END=len(feeds), DECIDE_DISABLED=len(feeds),
                 DECIDE_GAP_LOST=0 if answered else len(feeds), OUT_GAP_MARKER=0 if answered else len(feeds))
    check_balance(bench, counters)
    if not bench.errors:
        bench.cover("five ends with gaps on both lines then " + ("answered" if answered else "declared lost"))
    bench.finish()


# TRIES 0: the end's gap waits GAP_WAIT and is then lost
async def run_no_tries(dut, speed_25g, late):
    """With TRIES 0, A loses [3, +2) before its end at 5. B's copy within GAP_WAIT fills it. B 70 ticks
    behind is too late: a gap marker for 3 and 4 comes GAP_WAIT after the end, then the marker, and
    B's copies are dropped."""
    bench, board = await setup(dut, f"end_corners_no_tries_{'late' if late else 'in_time'}", speed_25g,
                               bring_up=dict(TIMERS, tries=0))
    lines = Lines(bench)
    exchange = bench.exchange
    packet = [exchange.packet(FEED, SMALL) for _ in range(2)]
    end = exchange.end_session(FEED)
    skew = (70 if late else 30) * tick(bench)
    span = lines.span(packet[0])
    lines.both(packet[0], 0, skew)
    lines.both(packet[1], span, skew, ("lost", "good"))
    a_end = lines.both(end, 2 * span, skew)[A]
    summary, counters = await finish(bench, board, feeds=[FEED])

    expect(bench, not bench.requests, f"requests {requests_of(bench)} with TRIES 0")
    if late:
        check_stream(bench, board, FEED, wanted_stream(1, end.seq, gaps=[(packet[1].seq, 2)]))
        markers = [item.cycle for item in board.assembler.kept() if item.kind == KIND_GAP]
        earliest = a_end.end_cycle + (bench.gap_wait - 1) * tick(bench)
        latest = a_end.end_cycle + (bench.gap_wait + 1) * tick(bench) + REQUEST_SLACK
        expect(bench, markers and earliest <= markers[0] <= latest,
               f"gap marker in cycle {markers[0] if markers else None}, GAP_WAIT puts it in {earliest} to {latest}")
        check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_DISABLED=3, DECIDE_GAP_LOST=1, OUT_GAP_MARKER=1)
    else:
        check_stream(bench, board, FEED, wanted_stream(1, end.seq))
        check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_DISABLED=1, DECIDE_DUPLICATE=1,
                     DECIDE_GAP_LOST=0, OUT_GAP_MARKER=0)
    check_balance(bench, counters)
    if not bench.errors:
        bench.cover("end's gap with TRIES 0 " + ("lost after GAP_WAIT" if late else "filled from B"))
    bench.finish()


# REQUEST_MAX smaller than the end's gap
async def run_request_max(dut, speed_25g):
    """REQUEST_MAX 3 and [3, 9) lost on both lines below the end at 9: [3, +3) is asked for, its
    answer raises expected, and [6, +3) follows GAP_WAIT later as a first request again, on A."""
    bench, board = await setup(dut, "end_corners_request_max", speed_25g, bring_up=dict(TIMERS, request_max=3))
    bench.server.mode = "same"
    lines = Lines(bench)
    exchange = bench.exchange
    first = exchange.packet(FEED, SMALL)
    for _ in range(3):
        exchange.packet(FEED, SMALL)
    end = exchange.end_session(FEED)
    span = lines.span(first)
    lines.both(first, 0, 30)
    a_end = lines.both(end, span, 30)[A]
    summary, counters = await finish(bench, board, feeds=[FEED])

    check_stream(bench, board, FEED, wanted_stream(1, end.seq))
    expect(bench, requests_of(bench) == [(3, 3, A), (6, 3, A)], f"requests {requests_of(bench)}")
    if len(bench.requests) == 2 and bench.server.answers:
        check_request_time(bench, bench.requests[0], a_end.end_cycle, "A's end")
        check_request_time(bench, bench.requests[1], bench.server.answers[0].end_cycle, "the first answer")
    check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_DISABLED=1, OUT_GAP_MARKER=0)
    check_balance(bench, counters)
    if not bench.errors:
        bench.cover("end's gap cut by REQUEST_MAX")
    bench.finish()


# An answer that comes after B has filled the gap and the marker has gone
async def run_late_answer(dut, speed_25g):
    """A loses [3, +2) before its end at 5 and B is 65 ticks behind, past GAP_WAIT. [3, +2) is
    requested, B's copy fills it before the answer, whose copy comes after the marker and is dropped."""
    bench, board = await setup(dut, "end_corners_late_answer", speed_25g, bring_up=TIMERS)
    bench.server.mode = "same"
    bench.server.delay = 40 * tick(bench)
    lines = Lines(bench)
    exchange = bench.exchange
    packet = [exchange.packet(FEED, SMALL) for _ in range(2)]
    end = exchange.end_session(FEED)
    skew = 65 * tick(bench)
    span = lines.span(packet[0])
    lines.both(packet[0], 0, skew)
    fill = lines.both(packet[1], span, skew, ("lost", "good"))[B]
    a_end = lines.both(end, 2 * span, skew)[A]
    summary, counters = await finish(bench, board, feeds=[FEED])

    check_stream(bench, board, FEED, wanted_stream(1, end.seq))
    expect(bench, requests_of(bench) == [(3, 2, A)], f"requests {requests_of(bench)}")
    answers = bench.server.answers
    if bench.requests and answers:
        check_request_time(bench, bench.requests[0], a_end.end_cycle, "A's end")
        expect(bench, bench.requests[0]["cycle"] < fill.start_cycle and answers[0].start_cycle > fill.end_cycle,
               f"B's copy in cycles {fill.start_cycle} to {fill.end_cycle} is not between the request in cycle "
               f"{bench.requests[0]['cycle']} and the answer from cycle {answers[0].start_cycle}")
        marker = marker_cycle(board, FEED)
        expect(bench, marker is not None and marker < answers[0].start_cycle,
               f"marker in cycle {marker}, the answer started in cycle {answers[0].start_cycle}")
    check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_DISABLED=2, DECIDE_DUPLICATE=1, OUT_GAP_MARKER=0,
                 DECIDE_GAP_LOST=0)
    check_balance(bench, counters)
    if not bench.errors:
        bench.cover("answer after the end's marker")
    bench.finish()


# The end behind a front chain that waits for a full output
async def run_output_full(dut, speed_25g):
    """With tready low, feed 1 fills the output, so feed 0's copies are stored. A loses [3, +2) and
    [5, +2) before its end at 7 and B, 15 ticks behind, brings them into feed 0's front chain. The
    strategy then reads again: every message, then the marker, with no request."""
    bench, board = await setup(dut, "end_corners_output_full", speed_25g, bring_up=TIMERS)
    bench.stream_ready.set(0.0)
    lines = Lines(bench)
    exchange = bench.exchange
    other = [exchange.packet(1, [1000]) for _ in range(4)]
    due = 0
    for packet in other:
        lines.both(packet, due, 30)
        due += lines.span(packet) + 10
    packet = [exchange.packet(FEED, SMALL) for _ in range(3)]
    end = exchange.end_session(FEED)
    skew = 15 * tick(bench)
    span = lines.span(packet[0])
    lines.both(packet[0], due, skew)
    lines.both(packet[1], due + span, skew, ("lost", "good"))
    last = lines.both(packet[2], due + 2 * span, skew, ("lost", "good"))[B]
    lines.both(end, due + 3 * span, skew)

    await wait_ended(bench, last, 300)
    state, expected, _ = await feed_view(bench, FEED)
    bench.record(state_output_full=hex(state), expected_output_full=expected)
    expect(bench, state & regs.STATE_ENDED and gap_field(state) != regs.STATE_GAP_REQUEST,
           f"FEED_STATE {state:#x} with feed 0's chain behind the full output")
    expect(bench, not bench.stream.transfers or all(transfer.feed == 1 for transfer in bench.stream.transfers),
           "feed 0 came out while tready was low")
    bench.stream_ready.set(1.0)
    summary, counters = await finish(bench, board, feeds=[FEED, 1])

    check_stream(bench, board, FEED, wanted_stream(1, end.seq))
    expect(bench, not bench.requests, f"requests {requests_of(bench)}")
    expect(bench, counters["DECIDE_STORE"] >= 3, f"DECIDE_STORE {counters['DECIDE_STORE']}, feed 0 alone stores 3")
    check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_DISABLED=1, OUT_GAP_MARKER=0, DECIDE_NO_CELLS=0)
    if not bench.errors:
        bench.cover("end behind a front chain held by a full output")
    bench.finish()


# A learning feed ends at once
async def run_learning(dut, speed_25g):
    """A feed that is learning gets only the end at 7 from A, with everything before it lost there.
    It sends the marker alone at once, and B's copies of [3, +2) and [5, +2) that follow are dropped."""
    bench, board = await setup(dut, "end_corners_learning", speed_25g, bring_up=TIMERS)
    await bench.command(FEED, regs.CMD_LEARN)
    state = await bench.poll(regs.feed_register("STATE", FEED), regs.STATE_COMMAND_PENDING, 0)
    expect(bench, state & regs.STATE_LEARNING, f"FEED_STATE {state:#x} without LEARNING")
    bench.publisher.start_at(bench.cycle + 50)
    lines = Lines(bench)
    exchange = bench.exchange
    packet = [exchange.packet(FEED, SMALL) for _ in range(3)]
    end = exchange.end_session(FEED)
    board.jump(FEED, end.seq)
    span = lines.span(packet[0])
    a_end = lines.send(A, end, 0)
    lines.send(B, packet[1], 300)
    lines.send(B, packet[2], 300 + span)
    lines.send(B, end, 300 + 2 * span)
    summary, counters = await finish(bench, board, feeds=[FEED])

    check_stream(bench, board, FEED, [(KIND_END, end.seq, 0)])
    marker = marker_cycle(board, FEED)
    expect(bench, marker is not None and marker < a_end.end_cycle + 200,
           f"marker in cycle {marker}, A's end ended in cycle {a_end.end_cycle}")
    expect(bench, not bench.requests, f"requests {requests_of(bench)}")
    check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_DISABLED=3, OUT_GAP_MARKER=0, OUT_MESSAGE=0)
    if not bench.errors:
        bench.cover("end of a learning feed")
    bench.finish()


# Sequence numbers across 2^32
async def run_wide(dut, speed_25g):
    """The feed starts at 2^32 - 3. A loses [2^32 - 1, +2) and [2^32 + 1, +2) before its end at
    2^32 + 3, then sends a heartbeat at 2^32 + 7 and a packet at the end's number. B fills the gap."""
    bench, board = await setup(dut, "end_corners_wide", speed_25g, bring_up=TIMERS)
    exchange = bench.exchange
    feed = exchange.feeds[FEED]
    feed.next_seq = (1 << 32) - 3
    await bench.start_feed(FEED)
    bench.publisher.start_at(bench.cycle + 50)
    lines = Lines(bench)
    packet = [exchange.packet(FEED, SMALL) for _ in range(3)]
    end = exchange.end_session(FEED)
    skew = 30 * tick(bench)
    span = lines.span(packet[0])
    lines.both(packet[0], 0, skew)
    lines.both(packet[1], span, skew, ("lost", "good"))
    lines.both(packet[2], 2 * span, skew, ("lost", "good"))
    lines.both(end, 3 * span, skew)
    strays = [mold.Packet(FEED, feed.session, end.seq + 4, []),
              mold.Packet(FEED, feed.session, end.seq, [b"past the end"])]
    due = 3 * span + 100
    for stray in strays:
        lines.send(A, stray, due)
        due += lines.span(stray) + 20

    await bench.until(lambda: bench.cycle >= lines.start + due + 100, 10**6, "the strays")
    state, expected, gap_end = await feed_view(bench, FEED)
    bench.record(state_wide=hex(state), expected_wide=expected, gap_end_wide=gap_end)
    expect(bench, state & regs.STATE_ENDED and gap_field(state) == regs.STATE_GAP_WAIT
           and (expected, gap_end) == (packet[1].seq, end.seq),
           f"FEED_STATE {state:#x}, FEED_EXPECTED {expected:#x}, FEED_GAP_END {gap_end:#x} across 2^32")

    summary, counters = await finish(bench, board, feeds=[FEED])
    check_stream(bench, board, FEED, wanted_stream(packet[0].seq, end.seq))
    expect(bench, not bench.requests, f"requests {requests_of(bench)}")
    check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_DISABLED=3, DECIDE_DUPLICATE=1, OUT_GAP_MARKER=0)
    if not bench.errors:
        bench.cover("end's gap across 2^32")
    bench.finish()


# The end decided while a standby copy waits for the cut-through copy's verdict
async def run_standby(dut, speed_25g):
    """B's copy of [3, +1) is stored while feed 1's long packet holds the output, and A's copy is cut
    through. B's copy ends good as the standby copy and B's end at 4 follows while A's copy is still
    arriving. A's copy ends bad, the standby copy delivers message 3 and the marker follows."""
    bench, board = await setup(dut, "end_corners_standby", speed_25g, bring_up=TIMERS)
    lines = Lines(bench)
    exchange = bench.exchange
    first = exchange.packet(FEED, SMALL)
    other = exchange.packet(1, [1400])
    packet = exchange.packet(FEED, [1000])
    end = exchange.end_session(FEED)
    lines.both(first, 0, 30)
    start = lines.span(first) + 100
    long_span = lines.span(other)
    lines.send(A, other, start)
    standby = lines.send(B, packet, start + long_span - long_span // 4)
    cut = lines.send(A, packet, start + long_span + long_span // 5, "fcs")
    b_end = lines.send(B, end, start + long_span)
    lines.send(A, end, start + long_span + long_span // 5 + 1)
    summary, counters = await finish(bench, board, feeds=[FEED, 1])

    expect(bench, cut.start_cycle < standby.end_cycle < b_end.end_cycle < cut.end_cycle,
           f"A's copy in cycles {cut.start_cycle} to {cut.end_cycle}, B's copy ends in {standby.end_cycle} and its "
           f"end in {b_end.end_cycle}")
    check_stream(bench, board, FEED, wanted_stream(1, end.seq))
    expect(bench, summary["cancelled_packets"] == 1, f"{summary['cancelled_packets']} cancelled packets")
    expect(bench, not bench.requests, f"requests {requests_of(bench)}")
    check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_DISABLED=1, DECIDE_BAD_PACKET=1,
                 DECIDE_STANDBY_USED=1, OUT_GAP_MARKER=0)
    if not bench.errors:
        bench.cover("end decided with a standby copy waiting")
    bench.finish()


# A session end that comes from the server
async def run_server_end(dut, speed_25g):
    """Both lines lose [3, +2) and the end at 5, and a heartbeat at 5 opens [3, 5). The end then comes
    to the unicast response address. It ends the feed, but its gap still waits, is requested and is
    filled by the answer before the marker."""
    bench, board = await setup(dut, "end_corners_server_end", speed_25g, bring_up=TIMERS)
    bench.server.mode = "same"
    lines = Lines(bench)
    exchange = bench.exchange
    first = exchange.packet(FEED, SMALL)
    lost = exchange.packet(FEED, SMALL)
    heartbeat = exchange.heartbeat(FEED)
    end = exchange.end_session(FEED)
    span = lines.span(first)
    lines.both(first, 0, 30)
    beat = lines.both(heartbeat, 2 * span, 30)[A]
    server_end = lines.send(A, end, 2 * span + 400, answer=True)

    await wait_ended(bench, server_end, 60)
    state, expected, gap_end = await feed_view(bench, FEED)
    bench.record(state_server_end=hex(state))
    expect(bench, state & regs.STATE_ENDED and gap_field(state) == regs.STATE_GAP_WAIT
           and (expected, gap_end) == (lost.seq, end.seq),
           f"FEED_STATE {state:#x}, FEED_EXPECTED {expected}, FEED_GAP_END {gap_end} after the server's end")

    summary, counters = await finish(bench, board, feeds=[FEED])
    check_stream(bench, board, FEED, wanted_stream(1, end.seq))
    expect(bench, requests_of(bench) == [(lost.seq, 2, A)], f"requests {requests_of(bench)}, one for [3, +2)")
    if bench.requests:
        check_request_time(bench, bench.requests[0], beat.end_cycle, "the heartbeat")
    check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_DISABLED=0, OUT_GAP_MARKER=0, DECIDE_GAP_LOST=0)
    check_balance(bench, counters)
    if not bench.errors:
        bench.cover("end from the server over an open gap")
    bench.finish()


# B's copy still being stored when the end's marker goes
async def run_copy_stored(dut, speed_25g):
    """Eight feeds each cut through A's long copy of [3, +2) and then end at 5 on A. B's copy of
    [3, +2) starts 6 to 160 cycles (15 to 400 at 10G) after A's, so it is stored beside the copy in
    flight and ends before or after the marker. It must never come out, and its cells are freed."""
    bench, board = await setup(dut, "end_corners_copy_stored", speed_25g, bring_up=TIMERS)
    lines = Lines(bench)
    exchange = bench.exchange
    scale = 1 if speed_25g else 2.5
    delays = [int(delay * scale) for delay in (6, 12, 20, 30, 50, 80, 120, 160)]
    feeds = range(len(delays))
    copies = []
    base = 0
    for feed, delay in zip(feeds, delays):
        first = exchange.packet(feed, SMALL)
        long = exchange.packet(feed, [700, 700])
        end = exchange.end_session(feed)
        lines.send(A, first, base)
        due = base + lines.span(first) + 20
        lines.send(A, long, due)
        a_end = lines.send(A, end, due + 1)
        b_copy = lines.send(B, long, due + delay)
        copies.append((a_end, b_copy))
        base = due + 3 * lines.span(long)
    summary, counters = await finish(bench, board, feeds=feeds)

    for feed in feeds:
        check_stream(bench, board, feed, wanted_stream(1, 5))
    after_marker = sum(b_copy.end_cycle > marker_cycle(board, feed) for feed, (_, b_copy) in zip(feeds, copies)
                       if marker_cycle(board, feed) is not None)
    bench.record(copies_ending_after_marker=after_marker)
    expect(bench, after_marker >= 1, "no copy of B ended after its feed's marker")
    expect(bench, not bench.requests, f"requests {requests_of(bench)}")
    check_counts(bench, counters, DECIDE_SESSION_END=len(delays), OUT_GAP_MARKER=0, OUT_CANCEL=0,
                 OUT_MESSAGE=4 * len(delays))
    if not bench.errors:
        bench.cover("end's marker while the other line's copy is stored")
    bench.finish()


# A malformed copy below the end
async def run_malformed(dut, speed_25g):
    """A loses [3, +2) before its end at 5, and B's copy of [3, +2) is good but carries bytes after
    its last message. It is cancelled and covered by a gap marker at once, and the marker follows
    without a request."""
    bench, board = await setup(dut, "end_corners_malformed", speed_25g, bring_up=TIMERS)
    lines = Lines(bench)
    exchange = bench.exchange
    packet = [exchange.packet(FEED, SMALL) for _ in range(2)]
    end = exchange.end_session(FEED)
    skew = 20 * tick(bench)
    span = lines.span(packet[0])
    lines.both(packet[0], 0, skew)
    a_end = lines.both(end, 2 * span, skew)[A]
    feed = exchange.feeds[FEED]
    frame = mold.udp_frame(mold.multicast_mac(feed.groups[B]), ex.EXCHANGE_MAC, ex.EXCHANGE_IP, feed.groups[B],
                           ex.EXCHANGE_PORT, feed.ports[B], packet[1].payload() + bytes(5))
    broken = bench.drivers[B].send(frame, due=lines.start + span + skew, packet=packet[1], source="malformed")
    summary, counters = await finish(bench, board, feeds=[FEED])

    check_stream(bench, board, FEED, wanted_stream(1, end.seq, gaps=[(packet[1].seq, 2)]))
    markers = [item.cycle for item in board.assembler.kept() if item.kind == KIND_GAP]
    expect(bench, markers and markers[0] < broken.end_cycle + 200,
           f"gap marker in cycle {markers[0] if markers else None}, B's malformed copy ended in {broken.end_cycle}")
    expect(bench, broken.end_cycle > a_end.end_cycle, "B's malformed copy came before A's end")
    expect(bench, not bench.requests, f"requests {requests_of(bench)}")
    check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_DISABLED=1, OUT_MALFORMED=1, OUT_CANCEL=1,
                 OUT_GAP_MARKER=1)
    if not bench.errors:
        bench.cover("malformed copy below the end")
    bench.finish()


# A second server answer below the end refused while the first is cut through
async def run_answer_refused(dut, speed_25g):
    """Both lines lose [3, +2) of 700-byte messages and [5, +2) of 200 bytes before the end at 7, and the
    feed quota is 2 cells. The request for [3, +4) is ignored, but answers come on A for [3, +2) and,
    while that one is cut through, on B for [5, +2), which needs 4 cells and is refused. Once A's answer
    ends the gap [5, 7) is open and is declared lost at once, without the retry."""
    bench, board = await setup(dut, "end_corners_answer_refused", speed_25g,
                               bring_up=dict(TIMERS, quota=2, request_wait=100))
    bench.server.mode = "silent"
    lines = Lines(bench)
    exchange = bench.exchange
    feed = exchange.feeds[FEED]
    first = exchange.packet(FEED, SMALL)
    long = exchange.packet(FEED, [700, 700])
    big = exchange.packet(FEED, [200, 200])
    end = exchange.end_session(FEED)
    span = lines.span(first)
    lines.both(first, 0, 30)
    lines.both(end, span, 30)
    due = span + (bench.gap_wait + 20) * tick(bench)
    cut = lines.send(A, mold.Packet(FEED, feed.session, long.seq, long.messages), due, answer=True)
    refused = lines.send(B, mold.Packet(FEED, feed.session, big.seq, big.messages), due + lines.span(long) // 2,
                         answer=True)
    summary, counters = await finish(bench, board, feeds=[FEED], allow_refused_gaps=True)

    expect(bench, cut.start_cycle < refused.start_cycle and refused.end_cycle < cut.end_cycle,
           f"B's answer in cycles {refused.start_cycle} to {refused.end_cycle} is not inside A's "
           f"{cut.start_cycle} to {cut.end_cycle}")
    check_stream(bench, board, FEED, wanted_stream(1, end.seq, gaps=[(big.seq, 2)]))
    expect(bench, requests_of(bench) == [(long.seq, 4, A)], f"requests {requests_of(bench)}, one for [3, +4)")
    expect(bench, bench.requests and bench.requests[0]["cycle"] < cut.start_cycle,
           "the answers came before the request")
    markers = [item.cycle for item in board.assembler.kept() if item.kind == KIND_GAP]
    expect(bench, markers and markers[0] < cut.end_cycle + 200,
           f"gap marker in cycle {markers[0] if markers else None}, A's answer ended in {cut.end_cycle}")
    check_counts(bench, counters, DECIDE_SESSION_END=1, DECIDE_NO_CELLS=1, DECIDE_GAP_LOST=1, OUT_GAP_MARKER=1,
                 DECIDE_REQUEST=1, DECIDE_DISABLED=1)
    check_balance(bench, counters)
    if not bench.errors:
        bench.cover("answer below the end refused beside an answer in flight")
    bench.finish()


# Two commands for the ended feed queued behind its marker, one for another feed applied at once
async def run_two_commands(dut, speed_25g):
    """While the gap [3, 7) below A's end waits, the host writes SET_EXPECTED 1000 and then ENABLE for
    feed 0 and SET_EXPECTED 50 for idle feed 1. Each write is taken at once. Feed 1's command is applied
    at once, feed 0's two wait for the marker and are then applied in order."""
    bench, board = await setup(dut, "end_corners_two_commands", speed_25g, bring_up=dict(TIMERS, gap_wait=100))
    bench.server.mode = "same"
    lines = Lines(bench)
    exchange = bench.exchange
    packet = [exchange.packet(FEED, SMALL) for _ in range(3)]
    end = exchange.end_session(FEED)
    skew = 40 * tick(bench)
    span = lines.span(packet[0])
    lines.both(packet[0], 0, skew)
    lines.both(packet[1], span, skew, ("lost", "good"))
    a_end = lines.send(A, end, 3 * span)
    lines.send(B, end, 3 * span + skew + 100)

    await wait_ended(bench, a_end, 200)
    for feed, code, value in ((FEED, regs.CMD_SET_EXPECTED, NEW_EXPECTED), (FEED, regs.CMD_ENABLE, 0),
                              (1, regs.CMD_SET_EXPECTED, 50)):
        written = bench.cycle
        await bench.command(feed, code, value)
        expect(bench, bench.cycle - written < 60, f"CMD {code} for feed {feed} was taken {bench.cycle - written} "
                                                  f"cycles after its value was written")
    # Feed 1 has nothing in flight, so its command must not wait for feed 0's marker
    await bench.poll(regs.feed_register("STATE", 1), regs.STATE_COMMAND_PENDING, 0, limit=400)
    state, expected, _ = await feed_view(bench, 1)
    expect(bench, (state, expected) == (regs.STATE_ENABLED, 50), f"feed 1: FEED_STATE {state:#x}, FEED_EXPECTED "
                                                                 f"{expected} after its SET_EXPECTED")
    state, expected, _ = await feed_view(bench, FEED)
    expect(bench, state & (regs.STATE_COMMAND_PENDING | regs.STATE_ENDED) == regs.STATE_COMMAND_PENDING |
           regs.STATE_ENDED and expected == 3, f"feed 0: FEED_STATE {state:#x}, FEED_EXPECTED {expected} with two "
                                               f"commands waiting")

    summary, counters = await finish(bench, board, feeds=[FEED])
    check_stream(bench, board, FEED, wanted_stream(1, end.seq))
    state, expected, _ = await feed_view(bench, FEED)
    expect(bench, (state, expected) == (regs.STATE_ENABLED, NEW_EXPECTED),
           f"feed 0: FEED_STATE {state:#x}, FEED_EXPECTED {expected} after SET_EXPECTED {NEW_EXPECTED} and ENABLE")
    check_counts(bench, counters, DECIDE_SESSION_END=1, OUT_GAP_MARKER=0)
    if not bench.errors:
        bench.cover("two commands waiting behind the end")
    bench.finish()

@cocotb.test()
async def test_cut_good_25g(dut):
    await run_cut_at_end(dut, True, "good")


@cocotb.test()
async def test_cut_good_10g(dut):
    await run_cut_at_end(dut, False, "good")


@cocotb.test()
async def test_cut_bad_25g(dut):
    await run_cut_at_end(dut, True, "fcs")


@cocotb.test()
async def test_cut_bad_10g(dut):
    await run_cut_at_end(dut, False, "fcs")


@cocotb.test()
async def test_bad_then_good_25g(dut):
    await run_bad_then_good(dut, True)


@cocotb.test()
async def test_bad_then_good_10g(dut):
    await run_bad_then_good(dut, False)


@cocotb.test()
async def test_held_filled_25g(dut):
    await run_held_filled(dut, True)


@cocotb.test()
async def test_held_filled_10g(dut):
    await run_held_filled(dut, False)


@cocotb.test()
async def test_refusal_after_end_25g(dut):
    await run_refusal(dut, True, "after")


@cocotb.test()
async def test_refusal_after_end_10g(dut):
    await run_refusal(dut, False, "after")


@cocotb.test()
async def test_refusal_before_end_25g(dut):
    await run_refusal(dut, True, "before")


@cocotb.test()
async def test_refusal_before_end_10g(dut):
    await run_refusal(dut, False, "before")


@cocotb.test()
async def test_feeds_at_once_25g(dut):
    await run_feeds_at_once(dut, True)


@cocotb.test()
async def test_feeds_at_once_10g(dut):
    await run_feeds_at_once(dut, False)


@cocotb.test()
async def test_strays_25g(dut):
    await run_strays(dut, True)


@cocotb.test()
async def test_strays_10g(dut):
    await run_strays(dut, False)


@cocotb.test()
async def test_end_on_b_filled_25g(dut):
    await run_end_on_b(dut, True, False)


@cocotb.test()
async def test_end_on_b_filled_10g(dut):
    await run_end_on_b(dut, False, False)


@cocotb.test()
async def test_end_on_b_requested_25g(dut):
    await run_end_on_b(dut, True, True)


@cocotb.test()
async def test_end_on_b_requested_10g(dut):
    await run_end_on_b(dut, False, True)


@cocotb.test()
async def test_bad_end_fcs_25g(dut):
    await run_bad_end_on_a(dut, True, "fcs")


@cocotb.test()
async def test_bad_end_fcs_10g(dut):
    await run_bad_end_on_a(dut, False, "fcs")


@cocotb.test()
async def test_bad_end_udp_25g(dut):
    await run_bad_end_on_a(dut, True, "udp")


@cocotb.test()
async def test_bad_end_udp_10g(dut):
    await run_bad_end_on_a(dut, False, "udp")


@cocotb.test()
async def test_reset_25g(dut):
    await run_reset(dut, True)


@cocotb.test()
async def test_reset_10g(dut):
    await run_reset(dut, False)


@cocotb.test()
async def test_disable_25g(dut):
    await run_command(dut, True, "disable")


@cocotb.test()
async def test_disable_10g(dut):
    await run_command(dut, False, "disable")


@cocotb.test()
async def test_set_expected_25g(dut):
    await run_command(dut, True, "set")


@cocotb.test()
async def test_set_expected_10g(dut):
    await run_command(dut, False, "set")


@cocotb.test()
async def test_learn_25g(dut):
    await run_command(dut, True, "learn")


@cocotb.test()
async def test_learn_10g(dut):
    await run_command(dut, False, "learn")


@cocotb.test()
async def test_disable_lost_25g(dut):
    await run_command(dut, True, "disable_lost")


@cocotb.test()
async def test_disable_lost_10g(dut):
    await run_command(dut, False, "disable_lost")


@cocotb.test()
async def test_after_request_answered_25g(dut):
    await run_end_after_request(dut, True, True)


@cocotb.test()
async def test_after_request_answered_10g(dut):
    await run_end_after_request(dut, False, True)


@cocotb.test()
async def test_after_request_lost_25g(dut):
    await run_end_after_request(dut, True, False)


@cocotb.test()
async def test_after_request_lost_10g(dut):
    await run_end_after_request(dut, False, False)


@cocotb.test()
async def test_heartbeat_gap_answered_25g(dut):
    await run_end_over_heartbeat(dut, True, True)


@cocotb.test()
async def test_heartbeat_gap_answered_10g(dut):
    await run_end_over_heartbeat(dut, False, True)


@cocotb.test()
async def test_heartbeat_gap_lost_25g(dut):
    await run_end_over_heartbeat(dut, True, False)


@cocotb.test()
async def test_heartbeat_gap_lost_10g(dut):
    await run_end_over_heartbeat(dut, False, False)


@cocotb.test()
async def test_ends_answered_25g(dut):
    await run_ends_requested(dut, True, True)


@cocotb.test()
async def test_ends_answered_10g(dut):
    await run_ends_requested(dut, False, True)


@cocotb.test()
async def test_ends_lost_25g(dut):
    await run_ends_requested(dut, True, False)


@cocotb.test()
async def test_ends_lost_10g(dut):
    await run_ends_requested(dut, False, False)


@cocotb.test()
async def test_no_tries_in_time_25g(dut):
    await run_no_tries(dut, True, False)


@cocotb.test()
async def test_no_tries_in_time_10g(dut):
    await run_no_tries(dut, False, False)


@cocotb.test()
async def test_no_tries_late_25g(dut):
    await run_no_tries(dut, True, True)


@cocotb.test()
async def test_no_tries_late_10g(dut):
    await run_no_tries(dut, False, True)


@cocotb.test()
async def test_request_max_25g(dut):
    await run_request_max(dut, True)


@cocotb.test()
async def test_request_max_10g(dut):
    await run_request_max(dut, False)


@cocotb.test()
async def test_late_answer_25g(dut):
    await run_late_answer(dut, True)


@cocotb.test()
async def test_late_answer_10g(dut):
    await run_late_answer(dut, False)


@cocotb.test()
async def test_output_full_25g(dut):
    await run_output_full(dut, True)


@cocotb.test()
async def test_output_full_10g(dut):
    await run_output_full(dut, False)


@cocotb.test()
async def test_learning_25g(dut):
    await run_learning(dut, True)


@cocotb.test()
async def test_learning_10g(dut):
    await run_learning(dut, False)


@cocotb.test()
async def test_wide_25g(dut):
    await run_wide(dut, True)


@cocotb.test()
async def test_wide_10g(dut):
    await run_wide(dut, False)


@cocotb.test()
async def test_standby_25g(dut):
    await run_standby(dut, True)


@cocotb.test()
async def test_standby_10g(dut):
    await run_standby(dut, False)


@cocotb.test()
async def test_server_end_25g(dut):
    await run_server_end(dut, True)


@cocotb.test()
async def test_server_end_10g(dut):
    await run_server_end(dut, False)


@cocotb.test()
async def test_copy_stored_25g(dut):
    await run_copy_stored(dut, True)


@cocotb.test()
async def test_copy_stored_10g(dut):
    await run_copy_stored(dut, False)


@cocotb.test()
async def test_malformed_25g(dut):
    await run_malformed(dut, True)


@cocotb.test()
async def test_malformed_10g(dut):
    await run_malformed(dut, False)


@cocotb.test()
async def test_answer_refused_25g(dut):
    await run_answer_refused(dut, True)


@cocotb.test()
async def test_answer_refused_10g(dut):
    await run_answer_refused(dut, False)


@cocotb.test()
async def test_two_commands_25g(dut):
    await run_two_commands(dut, True)


@cocotb.test()
async def test_two_commands_10g(dut):
    await run_two_commands(dut, False)
