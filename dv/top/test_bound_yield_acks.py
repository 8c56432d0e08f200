"""Pure ACKs past ACK_BOUND behind back-to-back orders, with granted ACKs made to yield to new orders."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import standard_setup
from scenarios import bound_yield as by
from scenarios.control import settings
from scenarios.wire import RxWatch

ACK_BOUND = 384
ORDER_SESSIONS = range(4)
SEGMENT = 64
# Re-arm delays after the terminate load that keep a due ACK waiting: 0 at 25G, 0 to 3 at 10G
# (a re-arm one cycle later at 25G arrives in the cycle the ACK's start block is loaded).
YIELD_DELAYS = {True: (0, 0, 0), False: (2, 3, 2)}


class Cases:
    def __init__(self, tb, pump, check, rx):
        self.tb = tb
        self.pump = pump
        self.check = check
        self.rx = rx
        self.session = 4
        self.cases = {}

    def next_session(self):
        index = self.session
        self.session += 1
        return index

    def due(self, arrival):
        return arrival - by.ARRIVAL_BLOCK, arrival + by.RX_PROCESS + by.ARRIVAL_BLOCK

    async def yields_until(self, entries, base, plan):
        """Force a yield at each (fraction of the bound, delay) of plan, while the ACKs still wait."""
        tb = self.tb
        done = []
        for fraction, delay in plan:
            target = base + int(fraction * ACK_BOUND)
            await tb.until(lambda: tb.cycle >= target, 4 * ACK_BOUND, "yield point")
            if all(self.check.is_seen(entry) for entry in entries):
                break
            done.append(await self.pump.force_yield(delay))
        return done

    async def pair(self, label, plan, sessions=1, spacing=0):
        """Two in-order segments on each of sessions sessions, spacing cycles apart, so that an
        ACK is due on each when its second segment arrives."""
        tb = self.tb
        entries = []
        for number in range(sessions):
            if number and spacing:
                await tb.cycles(spacing)
            index = self.next_session()
            session = tb.model.sessions[index]
            peer = tb.peer
            self.rx.send(peer.send_data(index, bytes((index + k) & 0xFF for k in range(SEGMENT))))
            second = self.rx.send(peer.send_data(index, bytes((index * 3 + k) & 0xFF for k in range(SEGMENT))))
            end = peer.sessions[index].snd_nxt
            await self.rx.arrived(second)
            arrival = second["cycle"]
            low, high = self.due(arrival)
            entries.append(self.check.expect(f"{label}, session {index} ACK", "pure ACK",
                                             by.pure_ack_covering(session, end), low, high, ACK_BOUND,
                                             since=arrival - by.ARRIVAL_BLOCK))
        yields = await self.yields_until(entries, entries[0]["due_min"], plan)
        for entry in entries:
            await self.check.wait_for(entry, 8 * ACK_BOUND)
        self.cases[label] = {"sessions": sessions, "yields": yields,
                             "starts": [entry["frame"].start_cycle for entry in entries],
                             "due_max": [entry["due_max"] for entry in entries]}

    async def duplicates(self, label, plan):
        """Three segments past a hole, then the hole filled: three duplicate ACKs due at once,
        which must follow each other with no order between them, then the ACK of the advance."""
        tb = self.tb
        index = self.next_session()
        session = tb.model.sessions[index]
        peer = tb.peer
        state = peer.sessions[index]
        base = state.snd_nxt
        handles = []
        for number in (1, 2, 3):
            payload = bytes((base + number * 7 + k) & 0xFF for k in range(SEGMENT))
            handles.append(self.rx.send(peer.send_data(index, payload, seq=(base + number * SEGMENT) & 0xFFFFFFFF)))
        for handle in handles:
            await self.rx.arrived(handle)
        arrival = handles[0]["cycle"]
        low, high = self.due(arrival)
        entries = [self.check.expect(f"{label}, duplicate ACK {number}", "pure ACK",
                                     by.pure_ack_exact(session, base), low, high, ACK_BOUND,
                                     since=arrival - by.ARRIVAL_BLOCK) for number in (1, 2, 3)]
        yields = await self.yields_until(entries, low, plan)
        for entry in entries:
            await self.check.wait_for(entry, 8 * ACK_BOUND)
        # Past the bound the rest of the duplicate ACKs follow each other with no order between.
        passed = high + ACK_BOUND + by.start_slack(tb)
        last = entries[2]["frame"]
        between = [rx for rx, wire in self.check.seen if passed < rx.start_cycle < last.start_cycle and wire.payload]
        if between:
            tb.error(f"{label}: {len(between)} data frames started between the passing of the bound "
                     f"(cycle {passed}) and the third duplicate ACK (cycle {last.start_cycle})")

        # fill the hole: the ACK of the advance is due at once
        fill = self.rx.send(peer.send_data(index, bytes((base + k) & 0xFF for k in range(SEGMENT)), seq=base))
        state.snd_nxt = (base + 4 * SEGMENT) & 0xFFFFFFFF
        await self.rx.arrived(fill)
        low, high = self.due(fill["cycle"])
        advance = self.check.expect(f"{label}, ACK of the filled hole", "pure ACK",
                                    by.pure_ack_covering(session, state.snd_nxt), low, high, ACK_BOUND,
                                    since=fill["cycle"] - by.ARRIVAL_BLOCK)
        fill_yields = await self.yields_until([advance], low, plan)
        await self.check.wait_for(advance, 8 * ACK_BOUND)
        self.cases[label] = {"yields": yields, "fill_yields": fill_yields,
                             "starts": [entry["frame"].start_cycle for entry in entries + [advance]],
                             "data_frames_between_duplicates": len(between)}


async def run(dut, name, speed_25g, seed, tx_phase=0):
    message = bytes((5 * k + 3) & 0xFF for k in range(by.ORDER_LENGTH))
    tb = await standard_setup(dut, name, speed_25g=speed_25g, sessions=range(24), seed=seed, tx_phase=tx_phase,
                              templates={0: Template(message, [], None, 0)},
                              session_config=lambda s: {"quota": 64, "snd_wnd": 1 << 20})
    await settings(tb, ack_bound=ACK_BOUND)
    # A frame that goes ahead of a waiting order moves its start, which the reply check cannot
    # follow, so the order arms are only held to ACCEPT or BUSY here.
    tb.reply_override = {rm.ACCEPT, rm.BUSY}
    rx = RxWatch(tb)
    fix = by.StartFix(tb)
    pump, task = by.start(tb, ORDER_SESSIONS)
    check = by.BoundCheck(tb, pump)
    cases = Cases(tb, pump, check, rx)
    await tb.cycles(400)

    yield_delays = YIELD_DELAYS[speed_25g]
    await cases.pair("no yield", [])
    for delay in range(7):
        await cases.pair(f"one yield, re-arm {delay}", [(0.5, delay)])
    await cases.pair("three yields", [(0.25, yield_delays[0]), (0.5, yield_delays[1]), (0.75, yield_delays[2])])
    await cases.pair("yield at every order frame", [(k / 32, yield_delays[0]) for k in range(1, 32)])
    await cases.pair("three sessions one order frame apart", [(0.5, yield_delays[0])], sessions=3,
                     spacing=by.wire_cycles(tb, 54 + by.ORDER_LENGTH))
    await cases.pair("four sessions at once", [(0.5, yield_delays[1])], sessions=4)
    await cases.duplicates("three held segments", [(0.5, yield_delays[0]), (0.75, yield_delays[1])])

    await pump.stop(task)
    tb.reply_override = None
    await tb.quiesce(limit=20000)
    await tb.cycles(1000)
    rows = check.judge()
    tb.cover(f"pure ACK past its bound after a yield {tb.results['speed']}")
    tb.record(ack_bound=ACK_BOUND, cases=cases.cases, frames=rows, yields=len(pump.yields),
              starts_given_back=fix.given_back, **check.figures,
              ack_wait_max=max(r["wait_from_due_max"] for r in rows),
              ack_past_bound_max=max(r["past_bound_by"] for r in rows))
    tb.check_streams()
    for index in range(4, cases.session):
        received = sum(len(d) for u, d, _ in tb.payload_packets if u == index)
        expected = (tb.peer.sessions[index].snd_nxt - tb.model.sessions[index].rcv_nxt) & 0xFFFFFFFF
        if received != expected:
            tb.error(f"session {index}: {received} payload bytes at the strategy, peer sent {expected}")
    tb.finish()


@cocotb.test()
async def test_bound_yield_acks(dut):
    await run(dut, "bound_yield_acks", True, 301)


@cocotb.test()
async def test_bound_yield_acks_10g(dut):
    await run(dut, "bound_yield_acks_10g", False, 302, tx_phase=3)
