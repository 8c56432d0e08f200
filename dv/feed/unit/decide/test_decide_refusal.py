"""Store refusals whose lost event meets a fill of the same gap in the decision pipeline."""

import cocotb
from cocotb.triggers import FallingEdge

from decide_bench import Packet, read
from decide_model import CUT, DROP, GAP_NONE, GAP_WAIT, OUT_GAP, STORE
from test_decide import start, watchdog
from test_decide_end import REACTION

# Event kinds at stage 3, and the leading fields of the pipeline's event word
KIND_ROUTE, KIND_VERDICT, KIND_STORED, KIND_DELIVER, KIND_TIMER, KIND_LOST = 0, 1, 2, 3, 4, 5
EVENT_HEAD_BITS = 8

FEED = 3
SETTLE = 200


class StageThree:
    """Every event that leaves stage 3 of the pipeline, with its cycle.

    The test uses the order only to apply the same events to the rule model in
    the order the pipeline decided them. It never takes an outcome from it.
    """

    def __init__(self, bench):
        self.bench = bench
        self.signal = bench.dut.u_decide.done_event
        self.shift = len(self.signal) - EVENT_HEAD_BITS
        self.events = []
        cocotb.start_soon(self.watch())

    async def watch(self):
        while True:
            await FallingEdge(self.bench.dut.clk)
            head = read(self.signal) >> self.shift
            if head >> 7:
                kind, line, feed = (head >> 4) & 7, (head >> 3) & 1, head & 7
                self.events.append((self.bench.cycle, kind, line, feed))

    def since(self, cycle, feed):
        return [(at, kind, line) for at, kind, line, event_feed in self.events
                if at >= cycle and event_feed == feed]


async def send_after(bench, line, packet, delay, hold):
    """Ask for the route after delay cycles and send the verdict hold cycles after the answer."""
    await bench.cycles(delay)
    await bench.ask(line, packet)
    answered = bench.cycle
    await bench.cycles(hold)
    await bench.end(line, packet, store_delay=1)
    return answered


def replay(run, trace, refused, fill, fill_cut_ready):
    """Apply the refusal and the fill to the rule model in the pipeline's order.

    The refusal's cell answer goes in where its lost event first reaches stage
    3, or two cycles after its route if none does. The model then declares the
    gap lost there, or keeps the mark until the fill has left, as the rules
    give. Returns the routes the model gives both packets.
    """
    model = run.model
    routes = {}
    steps = []
    refused_route = next(at for at, kind, line in trace if kind == KIND_ROUTE and line == 1)
    lost = [at for at, kind, _ in trace if kind == KIND_LOST]
    steps.append((lost[0] if lost else refused_route + 2, "answer"))
    for at, kind, line in trace:
        if kind == KIND_ROUTE:
            steps.append((at, "route fill" if line == 0 else "route refused"))
        elif kind == KIND_VERDICT and line == 0:
            steps.append((at, "verdict fill"))
        elif kind == KIND_STORED and line == 0:
            steps.append((at, "stored fill"))
    steps.sort(key=lambda step: step[0])

    fill_verdict_taken = False
    for _, step in steps:
        if step == "route refused":
            outputs = model.route(1, FEED, refused.seq, refused.count)
            assert outputs.alloc and not outputs.covers_expected, "refused packet not offered to the store"
            run.take(outputs)
        elif step == "answer":
            outputs = model.alloc_answer(1, grant=False)
            routes["refused"] = outputs.route
            run.take(outputs)
        elif step == "route fill":
            outputs = model.route(0, FEED, fill.seq, fill.count, cut_ready=fill_cut_ready)
            run.take(outputs)
            if outputs.alloc:
                outputs = model.alloc_answer(0, grant=True)
                run.take(outputs)
            routes["fill"] = outputs.route
        elif step == "verdict fill":
            run.take(model.verdict(0, True))
            fill_verdict_taken = True
        elif step == "stored fill":
            run.take(model.verdict(0, True))
            fill_verdict_taken = True
            run.tag += 1
            run.take(model.stored(0, ("fill", run.tag), True))
    run.take(model.verdict(1, True))
    if not fill_verdict_taken:
        run.take(model.verdict(0, True))
    return routes


def meeting(trace, fill_route):
    """Where the lost event first reached stage 3, against the fill's own decisions."""
    lost = next((at for at, kind, _ in trace if kind == KIND_LOST), None)
    if lost is None:
        return "no lost event", None
    route = next(at for at, kind, line in trace if kind == KIND_ROUTE and line == 0)
    if lost < route:
        return "before the fill", route - lost
    if fill_route == CUT:
        verdict = next(at for at, kind, line in trace if kind == KIND_VERDICT and line == 0)
        if lost < verdict:
            return "fill in flight", lost - route
        return "after the fill", lost - verdict
    stored = next(at for at, kind, line in trace if kind == KIND_STORED and line == 0)
    deliver = next((at for at, kind, _ in trace if kind == KIND_DELIVER and at > stored), None)
    if lost < stored:
        return "before the fill", stored - lost
    if deliver is not None and lost < deliver:
        return "fill is the front chain", lost - stored
    return "after the fill", lost - (deliver if deliver is not None else stored)


async def sweep(dut, stored, offsets):
    """One refusal and one fill of the gap per offset, on feed 3 from a fresh base each time.

    Line A carries [base, +2) and line B the held [base + 6, +2), so the gap
    [base + 2, base + 6) waits. Line B's [base + 8, +2) is refused at the
    quota, and line A's fill [base + 2, +2) asks for its route offset cycles
    after it (before it for a negative offset). The fill is cut through, or,
    with stored set, stored while the output takes no cut and made the front
    chain at once. Whatever the order, the gap left at the lost event must be
    declared lost at once, so every case ends at base + 8 within a few cycles.
    """
    bench, run = await start(dut, gap_wait=1000, request_wait=1000)
    trace = StageThree(bench)
    await run.enable(FEED, 1)
    base = 1
    seen = {}
    for offset in offsets:
        where = f"offset {offset}"
        assert await run.send(0, Packet(FEED, base, 2)) == CUT, where
        assert await run.send(1, Packet(FEED, base + 6, 2)) == STORE, where
        await bench.settle(20)
        state = bench.state(FEED)
        assert state["gap"] == GAP_WAIT and state["held"] == 1, f"{where}: {state}"

        refused = Packet(FEED, base + 8, 2)
        fill = Packet(FEED, base + 2, 2)
        bench.store.refuse = lambda request: "quota" if request["line"] == 1 else None
        bench.output.block_cut = stored
        first = bench.cycle + 1
        out_mark, seen_mark = len(run.out), len(bench.output.commands)
        refusal = cocotb.start_soon(send_after(bench, 1, refused, max(0, -offset), 2))
        filling = cocotb.start_soon(send_after(bench, 0, fill, max(0, offset), 0 if stored else 6))
        refusal_answer = await refusal
        await filling
        bench.store.refuse = None
        bench.output.block_cut = False
        await bench.settle(SETTLE)

        events = trace.since(first, FEED)
        routes = replay(run, events, refused, fill, not stored)
        assert refused.route == routes["refused"] == DROP, \
            f"{where}: refused packet routed {refused.route}, model {routes['refused']}"
        assert fill.route == routes["fill"], f"{where}: fill routed {fill.route}, model {routes['fill']}"
        model_gaps = [command[2:] for command in run.out[out_mark:] if command[0] == OUT_GAP]
        seen_gaps = [command[2:] for command in run.seen_out()[seen_mark:] if command[0] == OUT_GAP]
        assert seen_gaps == model_gaps, \
            f"{where}: gap markers (seq, count) {seen_gaps}, model {model_gaps}"
        run.compare([FEED])
        assert bench.strategy.next[FEED] == base + 8, \
            f"{where}: stream at {bench.strategy.next[FEED]}, gap markers {bench.strategy.gaps[FEED]}"
        state = bench.state(FEED)
        assert state["gap"] == GAP_NONE and not state["front"] and not state["held"], f"{where}: {state}"
        assert not run.model.lost_pending[FEED], f"{where}: the model still holds the mark"

        # Only the fill may hold the lost event back
        lost = next((at for at, kind, _ in events if kind == KIND_LOST), None)
        fill_last = max((at for at, kind, line in events
                         if (line == 0 and kind in (KIND_ROUTE, KIND_VERDICT, KIND_STORED))
                         or kind == KIND_DELIVER), default=refusal_answer)
        assert lost is not None and lost <= max(refusal_answer, fill_last) + REACTION, \
            f"{where}: lost event at {lost}, refusal answered at {refusal_answer}, fill done at {fill_last}"

        seen[offset] = meeting(events, fill.route) + (bench.strategy.gaps[FEED][-1:],)
        dut._log.info("%s: fill %s, lost event %s by %s cycles, gap markers %s", where,
                      {CUT: "cut", STORE: "stored", DROP: "dropped"}[fill.route], *seen[offset])
        bench.check_store_empty()
        base += 8
    return seen


@watchdog(100000)
async def test_refusal_meets_cut_fill(dut):
    """The lost event of a refusal reaches stage 3 before the cut fill's route, while the fill is
    in flight and after its verdict. In flight the event must wait and declare what is left of the
    gap as soon as the fill ends good."""
    seen = await sweep(dut, stored=False, offsets=range(-3, 12))
    reached = {where for where, _, _ in seen.values()}
    assert {"before the fill", "fill in flight", "after the fill"} <= reached, f"sweep reached {seen}"


@watchdog(100000)
async def test_refusal_meets_stored_fill(dut):
    """The lost event of a refusal reaches stage 3 before the stored fill's stored pulse, while
    the fill is the front chain waiting for its delivery and after it. As the front chain the event
    must wait and declare what is left of the gap once the chain is delivered."""
    seen = await sweep(dut, stored=True, offsets=range(-10, 10))
    reached = {where for where, _, _ in seen.values()}
    assert {"before the fill", "fill is the front chain", "after the fill"} <= reached, \
        f"sweep reached {seen}"
