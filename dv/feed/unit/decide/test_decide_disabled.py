"""Packets of an ended or disabled feed dropped after their route: each counts DECIDE_DISABLED once."""

from cocotb.triggers import FallingEdge

from decide_bench import Packet
from decide_model import (CMD_DISABLE, CMD_ENABLE, CUT, DROP, END, HEARTBEAT, LINES, OUT_END,
                          ROUTE_REQ, STORE, VERDICT)
from test_decide import start, watchdog

# Cycle of the first end's verdict in every schedule
VERDICT_AT = 20

# A verdict comes this long after its own route request, past the slowest answer
ANSWER_TIME = 12


def ends_sent(bench, feed):
    return sum(1 for command in bench.output.commands
               if command["op"] == OUT_END and command["feed"] == feed)


async def play(run, actions):
    """Drive route requests and verdicts of heartbeats and session ends at fixed cycles, and give
    the model the events in the order stage 3 takes them. actions holds (cycle, "route" or
    "verdict", line, packet). A route request reaches stage 3 ahead of a verdict of the same
    cycle, and of two verdicts in one cycle line A goes first."""
    bench, model = run.bench, run.model
    routes = [action for action in actions if action[1] == "route"]
    for _, _, line, _ in routes:
        bench.answers[line].clear()

    asked = [0] * LINES
    for step in range(max(action[0] for action in actions) + 1):
        for cycle, kind, line, packet in actions:
            if cycle != step:
                continue
            if kind == "route":
                bench.route_req[line] = ROUTE_REQ.pack(
                    valid=1, feed=packet.feed, session_ok=1, kind=packet.kind, seq=packet.seq,
                    count=packet.count, length=packet.length)
                asked[line] += 1
            else:
                assert len(bench.answers[line]) == asked[line], \
                    f"line {line}: verdict before its route answer"
                bench.verdict[line] = VERDICT.pack(valid=1, good=int(packet.good))
        await FallingEdge(bench.dut.clk)

    order = sorted(actions, key=lambda action: (action[0], action[1] != "route", action[2]))
    for _, kind, line, packet in order:
        if kind == "route":
            outputs = model.route(line, packet.feed, packet.seq, packet.count, packet.kind)
            assert outputs.route == DROP
            run.take(outputs)
        else:
            run.take(model.verdict(line, packet.good))
    for line in {action[2] for action in routes}:
        answers = [route for _, route in bench.answers[line]]
        assert answers == [DROP] * asked[line], f"line {line}: route answers {answers}"


def delta(bench, before, *names):
    return tuple(bench.counts[name] - before[name] for name in names)


@watchdog(60000)
async def test_end_copy_routed_before_end_verdict(dut):
    """The first session end and its copy on the other line are both routed, and the copy's
    verdict comes 0 to 8 cycles after the end's verdict. The copy's route request also comes 2
    cycles before to 6 cycles after the end's verdict. Either line carries the first end. Each
    run gives one marker, DECIDE_SESSION_END +1 and DECIDE_DISABLED +1."""
    bench, run = await start(dut)
    feed = 3
    base = 1
    schedules = [(4, VERDICT_AT + later) for later in (0, 1, 2, 3, 5, 8)]
    schedules += [(VERDICT_AT + offset, VERDICT_AT + offset + ANSWER_TIME)
                  for offset in (-2, -1, 0, 1, 2, 6)]
    for first_line in (0, 1):
        for copy_route, copy_verdict in schedules:
            case = f"end on line {first_line}, copy routed at {copy_route}, judged at {copy_verdict}"
            await run.enable(feed, base)
            assert await run.send(0, Packet(feed, base, 2)) == CUT
            end = base + 2
            first = Packet(feed, end, 0xFFFF, kind=END)
            copy = Packet(feed, end, 0xFFFF, kind=END)
            before = dict(bench.counts)
            markers = ends_sent(bench, feed)
            await play(run, [(0, "route", first_line, first), (VERDICT_AT, "verdict", first_line, first),
                             (copy_route, "route", 1 - first_line, copy),
                             (copy_verdict, "verdict", 1 - first_line, copy)])
            await bench.settle()
            seen = delta(bench, before, "decide_session_end", "decide_disabled")
            assert seen == (1, 1), f"{case}: session end, disabled {seen}"
            sent = ends_sent(bench, feed) - markers
            assert sent == 1, f"{case}: {sent} markers"
            run.compare()
            base = end + 10
    bench.check_store_empty()


@watchdog(60000)
async def test_heartbeat_routed_before_end_verdict(dut):
    """A heartbeat at the end's sequence number on the other line is routed before the end's
    verdict and judged 3 cycles before to 8 cycles after it, or its route request comes 2 cycles
    before to 6 cycles after the end's verdict. A heartbeat judged ahead of the end counts
    DECIDE_HEARTBEAT, and one judged behind it, or routed behind it, counts DECIDE_DISABLED. The
    heartbeat's line then brings its own copy of the end, which counts DECIDE_DISABLED."""
    bench, run = await start(dut)
    feed = 6
    base = 1
    schedules = [(4, VERDICT_AT + later) for later in (-3, -1, 0, 1, 2, 5, 8)]
    schedules += [(VERDICT_AT + offset, VERDICT_AT + offset + ANSWER_TIME)
                  for offset in (-2, -1, 0, 1, 2, 6)]
    for end_line in (0, 1):
        beat_line = 1 - end_line
        for beat_route, beat_verdict in schedules:
            case = f"end on line {end_line}, heartbeat routed at {beat_route}, judged at {beat_verdict}"
            await run.enable(feed, base)
            assert await run.send(end_line, Packet(feed, base, 2)) == CUT
            end = base + 2
            first = Packet(feed, end, 0xFFFF, kind=END)
            beat = Packet(feed, end, 0, kind=HEARTBEAT)
            copy = Packet(feed, end, 0xFFFF, kind=END)
            before = dict(bench.counts)
            markers = ends_sent(bench, feed)
            copy_route = beat_verdict + 40
            await play(run, [(0, "route", end_line, first), (VERDICT_AT, "verdict", end_line, first),
                             (beat_route, "route", beat_line, beat),
                             (beat_verdict, "verdict", beat_line, beat),
                             (copy_route, "route", beat_line, copy),
                             (copy_route + ANSWER_TIME, "verdict", beat_line, copy)])
            await bench.settle()
            ahead = beat_verdict < VERDICT_AT or (beat_verdict == VERDICT_AT and beat_line == 0)
            seen = delta(bench, before, "decide_session_end", "decide_heartbeat", "decide_disabled")
            assert seen == ((1, 1, 1) if ahead else (1, 0, 2)), \
                f"{case}: session end, heartbeat, disabled {seen}"
            sent = ends_sent(bench, feed) - markers
            assert sent == 1, f"{case}: {sent} markers"
            run.compare()
            base = end + 10
    bench.check_store_empty()


@watchdog(40000)
async def test_routed_before_disable(dut):
    """A heartbeat and a session end are routed while the feed is enabled, DISABLE is applied, and
    the verdict comes 0 or 3 cycles later. Each counts DECIDE_DISABLED once, the end sends no
    marker and leaves the feed not ended, and the heartbeat counts no DECIDE_HEARTBEAT."""
    bench, run = await start(dut)
    feed = 1
    base = 1
    for kind, count in ((HEARTBEAT, 0), (END, 0xFFFF)):
        for wait in (0, 3):
            case = f"kind {kind}, verdict {wait} cycles after DISABLE"
            await run.enable(feed, base)
            assert await run.send(0, Packet(feed, base, 2)) == CUT
            packet = Packet(feed, base + 2, count, kind=kind)
            before = dict(bench.counts)
            assert await run.ask(1, packet) == DROP

            bench.host(feed, CMD_DISABLE)
            for _ in range(40):
                if not bench.state(feed)["enabled"]:
                    break
                await bench.cycles(1)
            assert not bench.state(feed)["enabled"], f"{case}: DISABLE not applied"
            await bench.cycles(wait)
            await bench.end(1, packet)
            await bench.host_done()
            run.take(run.model.host(feed, CMD_DISABLE))
            run.take(run.model.verdict(1, True))
            await bench.settle()
            seen = delta(bench, before, "decide_disabled", "decide_heartbeat", "decide_session_end")
            assert seen == (1, 0, 0), f"{case}: disabled, heartbeat, session end {seen}"
            assert bench.state(feed)["ended"] == 0, f"{case}: feed ended"
            run.compare()
            base += 10
    assert ends_sent(bench, feed) == 0
    bench.check_store_empty()


async def copy_behind_cut(run, feed, expected):
    """Line A's packet at expected is cut through and line B's copy, routed while it is in flight,
    goes to the store. Returns the copy after line A's verdict, with its own verdict still to come."""
    await run.enable(feed, expected)
    cut = Packet(feed, expected, 2)
    copy = Packet(feed, expected, 2)
    assert await run.ask(0, cut) == CUT
    assert await run.ask(1, copy) == STORE
    await run.end(0, cut)
    return copy


@watchdog(40000)
async def test_stored_after_end_marker(dut):
    """Line B's copy of the last range is stored only after line A's session end and its marker
    have been decided. Ending good it is freed and counts DECIDE_DISABLED once, ending bad it is
    left to the error counters."""
    bench, run = await start(dut)
    for feed, good in ((0, True), (1, False)):
        copy = await copy_behind_cut(run, feed, 1)
        assert await run.send(0, Packet(feed, 3, 0xFFFF, kind=END)) == DROP
        await bench.settle(20)
        assert ends_sent(bench, feed) == 1, f"feed {feed}: marker not sent"
        assert bench.state(feed)["ended"] == 1
        before = dict(bench.counts)
        await run.end(1, copy, good=good)
        await bench.settle()
        seen = delta(bench, before, "decide_disabled", "decide_duplicate")
        assert seen == ((1, 0) if good else (0, 0)), \
            f"feed {feed}, good {good}: disabled, duplicate {seen}"
        run.compare()
    bench.check_store_empty()


@watchdog(40000)
async def test_stored_past_end_while_marker_due(dut):
    """Line B's [3, +4) is routed to the store before line A's session end at 5 and stored while
    the marker is due. Ending good it reaches past the end, so it is freed and counts
    DECIDE_DISABLED once, ending bad it counts none. Either way the gap [3, 5) stays open until
    line A's [3, +2) fills it, and the marker at 5 follows."""
    bench, run = await start(dut)
    for feed, good in ((5, True), (6, False)):
        await run.enable(feed, 1)
        cut = Packet(feed, 1, 2)
        past = Packet(feed, 3, 4)
        assert await run.ask(0, cut) == CUT
        assert await run.ask(1, past) == STORE
        await run.end(0, cut)
        assert await run.send(0, Packet(feed, 5, 0xFFFF, kind=END)) == DROP
        assert bench.state(feed)["ended"] == 1 and ends_sent(bench, feed) == 0
        before = dict(bench.counts)
        await run.end(1, past, good=good)
        seen = delta(bench, before, "decide_disabled", "decide_not_adjacent", "decide_duplicate")
        assert seen == ((1, 0, 0) if good else (0, 0, 0)), f"feed {feed}, good {good}: disabled, " \
            f"not adjacent, duplicate {seen}"
        state = bench.state(feed)
        assert (state["held"], state["front"], state["expected"], state["gap_end"]) == (0, 0, 3, 5), \
            f"feed {feed}, good {good}: {state}"
        assert await run.send(0, Packet(feed, 3, 2)) == CUT
        await bench.settle()
        run.compare()
        assert bench.strategy.delivered[feed] == [(1, 3), (3, 5)]
        assert bench.strategy.ends[feed] == [5] and not bench.strategy.gaps[feed]
    bench.check_store_empty()


@watchdog(40000)
async def test_stored_while_disabled(dut):
    """Line B's copy is routed to the store before DISABLE and stored after it. Ending good while
    the feed is still disabled it is freed and counts DECIDE_DISABLED once, ending bad it counts
    none, and with ENABLE applied before its end it is judged as usual (a duplicate)."""
    bench, run = await start(dut)
    for feed, good, enable in ((2, True, False), (3, False, False), (4, True, True)):
        copy = await copy_behind_cut(run, feed, 1)
        await run.host(feed, CMD_DISABLE)
        assert bench.state(feed)["enabled"] == 0
        if enable:
            await run.host(feed, CMD_ENABLE)
        before = dict(bench.counts)
        await run.end(1, copy, good=good)
        await bench.settle()
        seen = delta(bench, before, "decide_disabled", "decide_duplicate")
        expected = (0, 1) if enable else ((1, 0) if good else (0, 0))
        assert seen == expected, f"feed {feed}, good {good}, enable {enable}: disabled, duplicate {seen}"
        run.compare()
    bench.check_store_empty()
