"""Session ends whose gap below the end is still open: copies, waits, requests, marks and commands."""

import cocotb

from decide_bench import Packet, read
from decide_model import (CMD_ENABLE, CMD_LEARN, CMD_SET_EXPECTED, CUT, DROP, END, GAP_NONE, GAP_REQUEST,
                          GAP_WAIT, HEARTBEAT, OUT_END, STORE)
from test_decide import start, watchdog

# Cycles from a verdict or a timer expiry to the command or request it gives, at most
REACTION = 20


def end_marker(bench, feed):
    """The END command of the feed that the output took, or None."""
    ends = [command for command in bench.output.commands
            if command["op"] == OUT_END and command["feed"] == feed]
    assert len(ends) <= 1, f"feed {feed}: {len(ends)} session-end markers"
    return ends[0] if ends else None


@watchdog(40000)
async def test_end_copies_below_taken(dut):
    """Line A carries [1, +2) and the session end at 7, line B its copies behind it. B's copy of
    [5, +2) is stored above the gap and B's [3, +2) is cut through, so messages 1 to 6 come out
    and the marker follows with no gap marker and no request. B's copy of the end is dropped."""
    bench, run = await start(dut, gap_wait=200, request_wait=300)
    await run.enable(0, 1)
    assert await run.send(0, Packet(0, 1, 2)) == CUT
    assert await run.send(0, Packet(0, 7, 0xFFFF, kind=END)) == DROP
    state = bench.state(0)
    assert (state["gap"], state["gap_end"], state["ended"], state["enabled"]) == (GAP_WAIT, 7, 1, 1), \
        f"after the end {state}"

    assert await run.send(1, Packet(0, 1, 2)) == DROP
    assert await run.send(1, Packet(0, 5, 2)) == STORE
    assert bench.state(0)["held"] == 1
    assert bench.state(0)["gap_end"] == 5
    assert await run.send(1, Packet(0, 3, 2)) == CUT
    await bench.settle()
    assert await run.send(1, Packet(0, 7, 0xFFFF, kind=END)) == DROP
    await bench.settle()
    run.compare()
    assert bench.strategy.next[0] == 7
    assert bench.strategy.delivered[0] == [(1, 3), (3, 5), (5, 7)]
    assert not bench.strategy.gaps[0]
    assert bench.strategy.ends[0] == [7]
    assert not bench.requests
    assert bench.counts["decide_duplicate"] == 1
    assert bench.counts["decide_disabled"] == 1
    state = bench.state(0)
    assert (state["enabled"], state["ended"], state["gap"]) == (0, 1, GAP_NONE), f"after the marker {state}"
    bench.check_store_empty()


@watchdog(40000)
async def test_end_straddling_copies_dropped(dut):
    """While the marker is due, a copy that reaches past the end, one above it, a heartbeat and a
    second session end are dropped as disabled and leave the gap as it was. The copy below the
    end then fills the gap and the marker follows."""
    bench, run = await start(dut, gap_wait=300, request_wait=300)
    await run.enable(2, 1)
    assert await run.send(0, Packet(2, 1, 2)) == CUT
    assert await run.send(0, Packet(2, 7, 0xFFFF, kind=END)) == DROP
    for packet in (Packet(2, 3, 5), Packet(2, 6, 2), Packet(2, 7, 2), Packet(2, 9, 0, kind=HEARTBEAT),
                   Packet(2, 7, 0xFFFF, kind=END)):
        assert await run.send(1, packet) == DROP, f"{vars(packet)} not dropped"
    state = bench.state(2)
    assert (state["gap"], state["gap_end"], state["expected"]) == (GAP_WAIT, 7, 3), f"gap {state}"
    assert bench.counts["decide_disabled"] == 5
    assert bench.counts["decide_heartbeat"] == 0
    assert await run.send(1, Packet(2, 3, 4)) == CUT
    await bench.settle()
    run.compare()
    assert not bench.strategy.gaps[2]
    assert bench.strategy.ends[2] == [7]
    assert not bench.requests
    bench.check_store_empty()


@watchdog(40000)
async def test_end_gap_waits_then_requests(dut):
    """Messages 3 to 6 are lost on both lines before the session end at 7. The gap waits
    GAP_WAIT, then [3, +4) is requested. On feed 0 the server answers and the marker follows the
    answer. On feed 1 nothing answers, so the gap is requested REQUEST_TRIES times REQUEST_WAIT
    apart, and only then comes its gap marker and the session-end marker."""
    gap_wait, request_wait = 200, 300
    bench, run = await start(dut, gap_wait=gap_wait, request_wait=request_wait, request_tries=3)
    for feed in (0, 1):
        await run.enable(feed, 1)

    # Answered
    assert await run.send(0, Packet(0, 1, 2)) == CUT
    assert await run.send(0, Packet(0, 7, 0xFFFF, kind=END)) == DROP
    opened = bench.verdict_cycle
    assert bench.counts["decide_gap_open"] == 1
    await bench.cycles(gap_wait - 60)
    assert not bench.requests, f"request {bench.requests} before GAP_WAIT"
    assert bench.state(0)["enabled"] == 1
    await run.timers(0, [50])
    assert bench.requests == [(0, 3, 4, 0)]
    assert gap_wait - 2 <= bench.request_cycles[0] - opened <= gap_wait + REACTION, \
        f"request {bench.request_cycles[0] - opened} cycles after the end, GAP_WAIT {gap_wait}"
    assert bench.state(0)["gap"] == GAP_REQUEST and bench.state(0)["tries"] == 1
    assert await run.send(1, Packet(0, 3, 4, answer=True)) == CUT
    answered = bench.verdict_cycle
    await bench.settle()
    marker = end_marker(bench, 0)
    assert marker is not None and marker["seq"] == 7
    assert marker["cycle"] - answered <= REACTION, f"marker {marker['cycle'] - answered} cycles after the answer"
    assert not bench.strategy.gaps[0]
    assert bench.counts["decide_gap_filled"] == 1

    # Not answered
    assert await run.send(0, Packet(1, 1, 2)) == CUT
    assert await run.send(0, Packet(1, 7, 0xFFFF, kind=END)) == DROP
    opened = bench.verdict_cycle
    await run.timers(1, [gap_wait] + [request_wait] * 3)
    run.compare()
    times = [cycle for cycle, request in zip(bench.request_cycles, bench.requests) if request[0] == 1]
    assert [request for request in bench.requests if request[0] == 1] == [(1, 3, 4, attempt) for attempt in range(3)]
    assert gap_wait - 2 <= times[0] - opened <= gap_wait + REACTION
    for first, second in zip(times, times[1:]):
        assert request_wait - 2 <= second - first <= request_wait + REACTION, f"requests at {times}"
    marker = end_marker(bench, 1)
    assert marker is not None and marker["cycle"] - times[-1] >= request_wait - 2
    assert bench.strategy.gaps[1] == [(3, 4)]
    assert bench.strategy.ends[1] == [7]
    assert bench.counts["decide_gap_lost"] == 1
    bench.check_store_empty()


@watchdog(40000)
async def test_end_empty_gap_marker(dut):
    """A heartbeat at 7 opened the gap [3, 7) and the session end at 7 keeps its wait. Line B's
    copy of [3, +4) fills it after the end, the empty gap at the end is loaded with no wait, and
    the marker leaves a few cycles after the copy's verdict although GAP_WAIT is long. The empty
    gap counts no opening. A copy cut through when the end's verdict comes and ending good, with
    messages still missing above it, leaves a gap that waits the whole GAP_WAIT."""
    gap_wait = 1000
    bench, run = await start(dut, gap_wait=gap_wait, request_wait=1000)
    await run.enable(0, 1)
    assert await run.send(0, Packet(0, 1, 2)) == CUT
    assert await run.send(1, Packet(0, 7, 0, kind=HEARTBEAT)) == DROP
    assert bench.state(0)["gap"] == GAP_WAIT
    assert await run.send(0, Packet(0, 7, 0xFFFF, kind=END)) == DROP
    assert await run.send(1, Packet(0, 3, 4)) == CUT
    filled = bench.verdict_cycle
    await bench.settle()
    run.compare()
    marker = end_marker(bench, 0)
    assert marker is not None and marker["seq"] == 7
    assert marker["cycle"] - filled <= REACTION, f"marker {marker['cycle'] - filled} cycles after the fill"
    assert bench.counts["decide_gap_open"] == 1 and bench.counts["decide_gap_filled"] == 1
    assert not bench.strategy.gaps[0] and not bench.requests

    # Copy in flight at the end's verdict
    await run.enable(1, 1)
    assert await run.send(0, Packet(1, 1, 2)) == CUT
    cut = Packet(1, 3, 2)
    assert await run.ask(1, cut) == CUT
    assert await run.send(0, Packet(1, 9, 0xFFFF, kind=END)) == DROP
    assert bench.state(1)["in_flight"] == 1
    await run.end(1, cut)
    opened = bench.verdict_cycle
    assert bench.state(1)["gap"] == GAP_WAIT and bench.state(1)["gap_end"] == 9
    await bench.cycles(gap_wait - 60)
    assert not bench.requests and end_marker(bench, 1) is None
    await run.timers(1, [50])
    assert bench.requests == [(1, 5, 4, 0)]
    assert bench.request_cycles[0] - opened >= gap_wait - 2
    assert await run.send(1, Packet(1, 5, 4, answer=True)) == CUT
    await bench.settle()
    run.compare()
    assert bench.strategy.ends[1] == [9] and not bench.strategy.gaps[1]
    bench.check_store_empty()


@watchdog(40000)
async def test_end_over_request_gap(dut):
    """A session end over a gap whose first request is out keeps the gap's tries and its running
    REQUEST_WAIT: the next request goes REQUEST_WAIT after the first, not after the end. Feed 0
    has a held chain above the gap, feed 1 a heartbeat at the end."""
    gap_wait, request_wait = 200, 300
    bench, run = await start(dut, gap_wait=gap_wait, request_wait=request_wait, request_tries=3)
    for feed, above in ((0, Packet(0, 5, 2)), (1, Packet(1, 7, 0, kind=HEARTBEAT))):
        await run.enable(feed, 1)
        assert await run.send(0, Packet(feed, 1, 2)) == CUT
        assert await run.send(0, above) in (STORE, DROP)
        await run.timers(feed, [gap_wait])
        first = bench.request_cycles[-1]
        assert bench.requests[-1][:2] == (feed, 3)
        assert await run.send(1, Packet(feed, 7, 0xFFFF, kind=END)) == DROP
        state = bench.state(feed)
        assert (state["gap"], state["tries"], state["ended"]) == (GAP_REQUEST, 1, 1), f"feed {feed}: {state}"
        await run.timers(feed, [request_wait] * 3)
        run.compare()
        times = [cycle for cycle, request in zip(bench.request_cycles, bench.requests) if request[0] == feed]
        assert [request[3] for request in bench.requests if request[0] == feed] == [0, 1, 2]
        assert times[0] == first
        assert request_wait - 2 <= times[1] - first <= request_wait + REACTION, \
            f"feed {feed}: second request {times[1] - first} cycles after the first"
        assert bench.strategy.ends[feed] == [7]
    assert bench.strategy.gaps[0] == [(3, 2)]
    assert bench.strategy.delivered[0][-1] == (5, 7)
    assert bench.strategy.gaps[1] == [(3, 4)]
    bench.check_store_empty()


@watchdog(40000)
async def test_end_refusal_marks(dut):
    """A copy below the end refused at the quota while the end's gap is open declares that gap
    lost at once, as any refusal with a gap open does, and the marker follows. On feed 5 a
    refusal marks the gap up to a heartbeat at 20 while the output queue is full, and a session
    end at 10, where the feed already is, then leaves the gap empty. Once the output takes
    commands, the lost event finds nothing to lose and sends no gap marker of no messages, and the
    marker follows."""
    bench, run = await start(dut, gap_wait=1000, request_wait=1000)
    await run.enable(0, 1)
    assert await run.send(0, Packet(0, 1, 2)) == CUT
    assert await run.send(0, Packet(0, 7, 0xFFFF, kind=END)) == DROP
    bench.store.refuse = lambda request: "quota"
    assert await run.send(1, Packet(0, 5, 2)) == DROP
    bench.store.refuse = None
    await bench.settle()
    run.compare()
    assert bench.strategy.gaps[0] == [(3, 4)]
    assert bench.strategy.ends[0] == [7]
    assert bench.counts["decide_no_cells"] == 1 and bench.counts["decide_disabled"] == 0
    assert not bench.requests

    # Lost event held back by a full output queue
    for feed in range(1, 6):
        bench.host(feed, CMD_ENABLE)
        bench.host(feed, CMD_SET_EXPECTED, 10 if feed == 5 else 1)
    await bench.host_done()
    bench.strategy.next[5] = 10
    bench.output.block_cut = True
    bench.output.ready_chance = 0.0
    for feed in range(1, 5):
        assert await bench.send(feed % 2, Packet(feed, 1, 2)) == STORE
    await bench.settle(20)
    assert await bench.send(1, Packet(5, 20, 0, kind=HEARTBEAT)) == DROP
    await bench.settle(20)
    assert bench.state(5)["gap"] == GAP_WAIT
    bench.store.refuse = lambda request: "quota"
    assert await bench.send(0, Packet(5, 15, 2)) == DROP
    bench.store.refuse = None
    await bench.settle(20)
    assert (read(bench.dut.u_decide.u_events.lost_pending_q) >> 5) & 1, "the refusal left no mark"
    assert await bench.send(1, Packet(5, 10, 0xFFFF, kind=END)) == DROP
    await bench.settle(20)
    state = bench.state(5)
    assert (state["gap"], state["expected"], state["gap_end"]) == (GAP_WAIT, 10, 10), f"{state}"
    assert (read(bench.dut.u_decide.u_events.lost_pending_q) >> 5) & 1, "the mark is gone before the end's gap"
    bench.output.ready_chance = 1.0
    bench.output.block_cut = False
    await bench.settle(200)
    assert not bench.strategy.gaps[5], f"gap markers {bench.strategy.gaps[5]}"
    assert bench.strategy.ends[5] == [10]
    assert bench.counts["decide_gap_lost"] == 1
    assert bench.state(5)["gap"] == GAP_NONE
    assert not (read(bench.dut.u_decide.u_events.lost_pending_q) >> 5) & 1
    bench.check_store_empty()


@watchdog(40000)
async def test_end_learning_feed(dut):
    """A learning feed with nothing in flight sends the marker alone, at once, although a
    heartbeat seen while learning opened a gap with a long wait. A learning feed whose learned
    packet is being cut through when the end comes takes line B's copy of the next range, which
    ends learning, and the marker follows both with no gap marker."""
    bench, run = await start(dut, gap_wait=1000, request_wait=1000)
    await run.enable(4, 10)
    await run.host(4, CMD_LEARN)
    assert await run.send(1, Packet(4, 40, 0, kind=HEARTBEAT)) == DROP
    assert bench.state(4)["gap"] == GAP_WAIT
    bench.strategy.next[4] = 50
    assert await run.send(0, Packet(4, 50, 0xFFFF, kind=END)) == DROP
    ended = bench.verdict_cycle
    await bench.settle()
    run.compare()
    marker = end_marker(bench, 4)
    assert marker is not None and marker["seq"] == 50
    assert marker["cycle"] - ended <= REACTION, f"marker {marker['cycle'] - ended} cycles after the end"
    assert not bench.strategy.gaps[4] and not bench.requests

    # Learned packet in flight
    await run.enable(5, 1)
    await run.host(5, CMD_LEARN)
    bench.strategy.next[5] = 20
    learned = Packet(5, 20, 2)
    assert await run.ask(0, learned) == CUT
    assert await run.send(1, Packet(5, 24, 0xFFFF, kind=END)) == DROP
    assert bench.state(5)["learning"] == 1
    assert await run.send(1, Packet(5, 22, 2)) == STORE
    assert bench.state(5)["learning"] == 0
    await run.end(0, learned)
    await bench.settle()
    run.compare()
    assert bench.strategy.next[5] == 24
    assert not bench.strategy.gaps[5]
    assert bench.strategy.ends[5] == [24]
    assert not bench.requests
    bench.check_store_empty()


@watchdog(40000)
async def test_end_command_waits_for_recovery(dut):
    """SET_EXPECTED written just after a session end over a gap stays pending while the gap waits,
    is requested, is partly filled by the server's answer, waits again, is requested twice more
    and is declared lost. It is applied only after the session-end marker."""
    gap_wait, request_wait = 200, 300
    bench, run = await start(dut, gap_wait=gap_wait, request_wait=request_wait, request_tries=2)
    await run.enable(0, 1)
    assert await run.send(0, Packet(0, 1, 2)) == CUT
    assert await run.send(0, Packet(0, 7, 0xFFFF, kind=END)) == DROP
    bench.host(0, CMD_SET_EXPECTED, 100)
    await bench.host_done()
    pending = []

    async def watch():
        while True:
            await bench.cycles(1)
            pending.append((bench.cycle, bench.state(0)["command_pending"]))

    watcher = cocotb.start_soon(watch())
    await run.timers(0, [gap_wait])
    assert bench.requests == [(0, 3, 4, 0)]
    assert await run.send(1, Packet(0, 3, 2, answer=True)) == CUT
    await run.timers(0, [gap_wait, request_wait, request_wait])
    await bench.settle()
    watcher.cancel()
    run.take(run.model.host(0, CMD_SET_EXPECTED, 100))
    run.compare()
    assert bench.requests == [(0, 3, 4, 0), (0, 5, 2, 0), (0, 5, 2, 1)]
    assert bench.strategy.gaps[0] == [(5, 2)]
    marker = end_marker(bench, 0)
    assert marker is not None and marker["seq"] == 7
    released = [cycle for cycle, value in pending if not value]
    assert released, "command still pending"
    assert released[0] > marker["cycle"], \
        f"command applied at {released[0]}, before the marker at {marker['cycle']}"
    assert all(value for cycle, value in pending if cycle < marker["cycle"])
    assert bench.state(0)["expected"] == 100
    bench.check_store_empty()
