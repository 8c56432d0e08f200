"""Packets of another session are dropped; a session end ends the feed until it is enabled again."""

import cocotb

from env import exchange as ex
from env import regs
from env.scenario import FAST_TICK, close_feeds, expect, finish, recovery_cycles, setup
from env.stream import KIND_END, KIND_GAP, KIND_MESSAGE

# A request frame is seen up to this many cycles after the decision that sent it
REQUEST_LAG = 100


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


def gap_field(state):
    return (state & regs.STATE_GAP_MASK) >> regs.STATE_GAP_SHIFT


def tries_field(state):
    return (state & regs.STATE_TRIES_MASK) >> regs.STATE_TRIES_SHIFT


def check_timing(bench, what, cycle, low, high):
    expect(bench, low <= cycle <= high, f"{what} in cycle {cycle}, {low} to {high} expected")


async def run_end_over_gap(dut, speed_25g):
    """A session end on line A alone, 200 cycles after a packet held above a packet lost on both lines.

    The gap below the held packet keeps its wait: FEED_STATE shows ENDED and the gap waiting after
    the session end came in, one request goes out once GAP_WAIT has run from the held packet, and
    the server's answer fills the gap. Messages 1 to 6 then come out in order, with no gap marker,
    and the session-end marker follows them.
    """
    bench, board = await setup(dut, "session_end_gap", speed_25g,
                               bring_up=dict(tick_period=FAST_TICK, gap_wait=20, request_wait=40, tries=2))
    exchange = bench.exchange
    publish = bench.publisher.publish
    first = exchange.feeds[0].next_seq
    publish(exchange.packet(0, [60] * 2), fates=("good", "good"))
    publish(exchange.packet(0, [60] * 2), fates=("lost", "lost"))
    held = exchange.packet(0, [60] * 2)
    held_copies = publish(held, fates=("good", "good"))
    bench.publisher.wait(200)
    end_copies = publish(exchange.end_session(0), fates=("good", "lost"))
    end_seq = exchange.feeds[0].end_seq

    # The feed has ended but still waits for the lost packet
    await bench.until(lambda: end_copies[0].end_cycle is not None, 20000, "session end sent")
    await bench.cycles(40)
    state = await bench.read(regs.feed_register("STATE", 0))
    bench.record(state_after_end=hex(state))
    expect(bench, state & regs.STATE_ENDED and gap_field(state) == regs.STATE_GAP_WAIT and not bench.requests,
           f"FEED_STATE {state:#x} with {len(bench.requests)} requests after the session end came in")
    await bench.until(lambda: bench.requests, 20000, "the request")
    state = await bench.read(regs.feed_register("STATE", 0))
    bench.record(state_after_request=hex(state))
    expect(bench, state & regs.STATE_ENDED and gap_field(state) == regs.STATE_GAP_REQUEST
           and tries_field(state) == 1, f"FEED_STATE {state:#x} after the first request")

    summary, counters = await finish(bench, board, feeds=[0])
    stream = [(item.kind, item.seq) for item in board.assembler.kept() if item.feed == 0]
    wanted = [(KIND_MESSAGE, seq) for seq in range(first, first + 6)] + [(KIND_END, end_seq)]
    expect(bench, stream == wanted, f"feed 0 stream {stream}, {wanted} wanted")
    requests = [(request["seq"], request["count"], request["line"]) for request in bench.requests]
    expect(bench, requests == [(first + 2, 2, 0)], f"requests {requests}")
    if bench.requests:
        held_end = min(copy.end_cycle for copy in held_copies if copy is not None)
        check_timing(bench, "the request", bench.requests[0]["cycle"],
                     held_end + bench.timer_cycles(bench.gap_wait - 1),
                     held_end + bench.timer_cycles(bench.gap_wait + 1) + REQUEST_LAG)
    for name, wanted_count in (("DECIDE_SESSION_END", 1), ("DECIDE_GAP_LOST", 0), ("OUT_GAP_MARKER", 0),
                               ("DECIDE_REQUEST", 1)):
        expect(bench, counters[name] == wanted_count, f"{name} {counters[name]}, {wanted_count} expected")
    expect(bench, counters["DECIDE_GAP_FILLED"] >= 1, f"DECIDE_GAP_FILLED {counters['DECIDE_GAP_FILLED']}")
    state, expected = await bench.feed_state(0)
    expect(bench, state == regs.STATE_ENDED and expected == end_seq,
           f"FEED_STATE {state:#x}, FEED_EXPECTED {expected} after the marker")
    bench.record(stream=stream)
    bench.finish()


async def run_end_after_losses(dut, speed_25g, silent=False):
    """A session end on both lines that finds a gap below a held packet and the packet just below the
    end lost on both lines, with the timers at their reset values.

    Each gap waits GAP_WAIT before its first request, and the second one only opens, with a new wait,
    once the first is closed and the held messages are out. With the server answering, both are
    filled and no gap marker comes. With a silent server (and shortened timers), each gap is declared
    lost one REQUEST_WAIT after its last try, so a gap marker for 3 and 4 comes ahead of the held
    messages and one for 7 and 8 ahead of the session-end marker.
    """
    timers = dict(tick_period=FAST_TICK, gap_wait=20, request_wait=40, tries=2) if silent else {}
    bench, board = await setup(dut, "session_end_losses" + ("_silent" if silent else ""), speed_25g,
                               bring_up=timers)
    if silent:
        bench.server.mode = "silent"
    exchange = bench.exchange
    publish = bench.publisher.publish
    first = exchange.feeds[5].next_seq
    copies = []
    for fates in (("good", "good"), ("lost", "lost"), ("good", "good"), ("lost", "lost")):
        copies.append(publish(exchange.packet(5, [60] * 2), fates=fates))
    publish(exchange.end_session(5), fates=("good", "good"))
    end_seq = exchange.feeds[5].end_seq

    # Stop once the session-end marker is out, or after two whole recoveries
    def ended():
        return any(item.kind == KIND_END and item.feed == 5 for item in board.assembler.items)
    await bench.until(ended, 2 * recovery_cycles(bench) + 20000, "the session-end marker")
    summary, counters = await finish(bench, board, feeds=[5])
    stream = [(item.kind, item.seq) for item in board.assembler.kept() if item.feed == 5]
    if silent:
        wanted = [(KIND_MESSAGE, first), (KIND_MESSAGE, first + 1), (KIND_GAP, first + 2),
                  (KIND_MESSAGE, first + 4), (KIND_MESSAGE, first + 5), (KIND_GAP, first + 6),
                  (KIND_END, end_seq)]
    else:
        wanted = [(KIND_MESSAGE, seq) for seq in range(first, end_seq)] + [(KIND_END, end_seq)]
    expect(bench, stream == wanted, f"feed 5 stream {stream}, {wanted} wanted")
    bench.record(stream=stream)

    # Requests: each gap starts on line A and, unanswered, tries line B once
    requests = [(request["seq"], request["count"], request["line"]) for request in bench.requests]
    if silent:
        wanted_requests = [(first + 2, 2, 0), (first + 2, 2, 1), (first + 6, 2, 0), (first + 6, 2, 1)]
    else:
        wanted_requests = [(first + 2, 2, 0), (first + 6, 2, 0)]
    expect(bench, requests == wanted_requests, f"requests {requests}, {wanted_requests} wanted")
    if requests == wanted_requests:
        gap_wait = (bench.timer_cycles(bench.gap_wait - 1), bench.timer_cycles(bench.gap_wait + 1) + REQUEST_LAG)
        request_wait = (bench.timer_cycles(bench.request_wait - 1),
                        bench.timer_cycles(bench.request_wait + 1) + REQUEST_LAG)
        cycles = [request["cycle"] for request in bench.requests]
        held_end = min(copy.end_cycle for copy in copies[2] if copy is not None)
        check_timing(bench, "the first request", cycles[0], held_end + gap_wait[0], held_end + gap_wait[1])
        items = {(item.kind, item.seq): item.cycle for item in board.assembler.kept() if item.feed == 5}
        if silent:
            check_timing(bench, "the second try", cycles[1], cycles[0] + request_wait[0],
                         cycles[0] + request_wait[1])
            # The gap is declared lost one REQUEST_WAIT after the try was decided, up to REQUEST_LAG
            # before its frame was seen.
            lost = items.get((KIND_GAP, first + 2), 0)
            expect(bench, lost >= cycles[1] - REQUEST_LAG + request_wait[0],
                   f"gap marker for {first + 2} in cycle {lost}, the last try in cycle {cycles[1]}")
            # The second gap opens when expected passes the held messages, after the first is declared
            check_timing(bench, "the first request of the second gap", cycles[2],
                         cycles[1] - REQUEST_LAG + request_wait[0] + gap_wait[0],
                         items.get((KIND_MESSAGE, first + 5), 0) + gap_wait[1])
            check_timing(bench, "the second try of the second gap", cycles[3], cycles[2] + request_wait[0],
                         cycles[2] + request_wait[1])
            lost = items.get((KIND_GAP, first + 6), 0)
            expect(bench, lost >= cycles[3] - REQUEST_LAG + request_wait[0],
                   f"gap marker for {first + 6} in cycle {lost}, the last try in cycle {cycles[3]}")
        else:
            # The second gap opens once the answer has filled the first and the held messages are out
            answers = [record.end_cycle for record in bench.server.answers
                       if record.packet.seq <= first + 3 < record.packet.last]
            filled = min(answers, default=0)
            check_timing(bench, "the first request of the second gap", cycles[1], filled + gap_wait[0],
                         items.get((KIND_MESSAGE, first + 5), 0) + gap_wait[1])

    lost = 2 if silent else 0
    for name, wanted_count in (("DECIDE_SESSION_END", 1), ("DECIDE_GAP_LOST", lost), ("OUT_GAP_MARKER", lost),
                               ("DECIDE_REQUEST", len(wanted_requests))):
        expect(bench, counters[name] == wanted_count, f"{name} {counters[name]}, {wanted_count} expected")
    expect(bench, counters["DECIDE_GAP_OPEN"] == counters["DECIDE_GAP_FILLED"] + counters["DECIDE_GAP_LOST"],
           f"DECIDE_GAP_OPEN {counters['DECIDE_GAP_OPEN']}, FILLED {counters['DECIDE_GAP_FILLED']}, "
           f"LOST {counters['DECIDE_GAP_LOST']}")
    status = await bench.read(regs.IRQ_STATUS)
    expect(bench, bool(status & regs.IRQ_GAP_LOST) == silent, f"IRQ_STATUS {status:#x}")
    state, expected = await bench.feed_state(5)
    expect(bench, state == regs.STATE_ENDED and expected == end_seq,
           f"FEED_STATE {state:#x}, FEED_EXPECTED {expected} after the marker")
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


@cocotb.test()
async def test_end_after_losses_silent_25g(dut):
    await run_end_after_losses(dut, True, silent=True)


@cocotb.test()
async def test_end_after_losses_silent_10g(dut):
    await run_end_after_losses(dut, False, silent=True)
