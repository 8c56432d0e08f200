"""Retransmissions past RETRANS_BOUND behind back-to-back orders, made due by three duplicate ACKs
or an RTO expiry, with granted retransmissions made to yield to new orders."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import standard_setup
from scenarios import bound_yield as by
from scenarios.control import settings
from scenarios.wire import RxWatch

RETRANS_BOUND = 512
ORDER_SESSIONS = range(4)
FAST_SESSIONS = range(4, 20)
RTO_SESSIONS = range(20, 24)
# Longer re-arm delays find how long a due retransmission leaves the line idle before it starts.
LONG_DELAYS = (8, 12, 16, 24, 32)
RTO_US = 20
TICK_PERIOD = 256  # 32 cycles a µs
CYCLES_PER_US = TICK_PERIOD // 8
YIELD_DELAYS = {True: (0, 0, 0), False: (2, 3, 2)}


class Cases:
    def __init__(self, tb, pump, check, rx):
        self.tb = tb
        self.pump = pump
        self.check = check
        self.rx = rx
        self.fast_sessions = iter(FAST_SESSIONS)
        self.rto_sessions = iter(RTO_SESSIONS)
        self.cases = {}
        self.excluded = set()

    async def lost_order(self, index):
        """One order on session index that the peer loses; returns it once it has left the wire."""
        tb = self.tb
        tb.peer.drop_data_frames = 1
        tb.peer.drop_filter = lambda peer, tcp: peer.session.index == index
        self.pump.next_session = index
        await tb.until(lambda: any(o.session == index and o.reply == rm.ACCEPT for o in self.pump.orders), 2000,
                       f"an accepted order on session {index}")
        order = next(o for o in self.pump.orders if o.session == index and o.reply == rm.ACCEPT)
        await tb.until(lambda: order.outcome is not None, 4000, f"done of order tag {order.tag}")
        session = tb.model.sessions[index]
        original = self.check.expect(f"session {index} order", "order", by.data_frame(session, order.seq),
                                     order.arm_cycle, order.arm_cycle, 1 << 30, since=order.arm_cycle)
        await self.check.wait_for(original, 4000)
        self.check.expected.remove(original)
        return order, original["frame"]

    async def yields_until(self, entry, base, plan):
        tb = self.tb
        done = []
        for fraction, delay in plan:
            target = base + int(fraction * RETRANS_BOUND)
            await tb.until(lambda: tb.cycle >= target, 4 * RETRANS_BOUND, "yield point")
            if self.check.is_seen(entry):
                break
            done.append(await self.pump.force_yield(delay))
        return done

    async def fast(self, label, plan):
        tb = self.tb
        index = next(self.fast_sessions)
        session = tb.model.sessions[index]
        order, original = await self.lost_order(index)
        handles = [self.rx.send(tb.peer.segment(index)) for _ in range(3)]
        for handle in handles:
            await self.rx.arrived(handle)
        arrival = handles[2]["cycle"]
        # The specification does not say how soon the third duplicate ACK makes the retransmission
        # due; we take the 32 cycles within which a segment is processed.
        entry = self.check.expect(f"{label}, session {index} retransmission", "retransmission",
                                  by.data_frame(session, order.seq), arrival - by.ARRIVAL_BLOCK,
                                  arrival + by.RX_PROCESS + by.ARRIVAL_BLOCK, RETRANS_BOUND,
                                  since=original.end_cycle + 1)
        yields = await self.yields_until(entry, entry["due_min"], plan)
        await self.check.wait_for(entry, 8 * RETRANS_BOUND)
        self.cases[label] = {"session": index, "yields": yields, "third_duplicate_arrival": arrival,
                             "start": entry["frame"].start_cycle}

    async def acknowledged(self, label, delay):
        """A fast retransmission made to yield, whose message the peer then acknowledges while it
        waits, must be dropped: no frame of that sequence number goes out again."""
        tb = self.tb
        index = next(self.fast_sessions)
        session = tb.model.sessions[index]
        order, original = await self.lost_order(index)
        handles = [self.rx.send(tb.peer.segment(index)) for _ in range(3)]
        for handle in handles:
            await self.rx.arrived(handle)
        arrival = handles[2]["cycle"]
        await tb.until(lambda: tb.cycle >= arrival + RETRANS_BOUND // 4, RETRANS_BOUND, "yield point")
        yielded = await self.pump.force_yield(delay)
        # The peer never got the message, so its stream leaves this session out.
        end = (order.seq + by.ORDER_LENGTH) & 0xFFFFFFFF
        ack = self.rx.send(tb.peer.segment(index, ack=end), ack=(index, end))
        await self.rx.arrived(ack)
        acked = ack["cycle"]
        await tb.cycles(2 * RETRANS_BOUND)
        again = [rx for rx, wire in self.check.seen if rx.start_cycle > original.end_cycle and
                 by.data_frame(session, order.seq)(wire)]
        sent_before_ack = [rx for rx in again if rx.start_cycle <= acked + by.RX_PROCESS]
        if len(again) > len(sent_before_ack):
            tb.error(f"{label}: the message of session {index} was acknowledged in cycle {acked} while its "
                     f"retransmission waited, yet it was sent in cycle {again[-1].start_cycle}")
        self.excluded.add(index)
        self.cases[label] = {"session": index, "yields": [yielded], "third_duplicate_arrival": arrival,
                             "acknowledged": acked, "sent_again": [rx.start_cycle for rx in again]}

    async def rto(self, label, plan):
        tb = self.tb
        index = next(self.rto_sessions)
        session = tb.model.sessions[index]
        order, original = await self.lost_order(index)
        # The RTO timer starts at the commit point, and an expiry may come one tick either side.
        commit = order.commit_cycle
        low = commit + (RTO_US - 1) * CYCLES_PER_US
        high = commit + (RTO_US + 1) * CYCLES_PER_US
        entry = self.check.expect(f"{label}, session {index} retransmission", "retransmission",
                                  by.data_frame(session, order.seq), low, high, RETRANS_BOUND,
                                  since=original.end_cycle + 1)
        yields = await self.yields_until(entry, low, plan)
        await self.check.wait_for(entry, 8 * RETRANS_BOUND)
        self.cases[label] = {"session": index, "yields": yields, "commit": commit,
                             "start": entry["frame"].start_cycle}


async def run(dut, name, speed_25g, seed, tx_phase=0):
    message = bytes((7 * k + 1) & 0xFF for k in range(by.ORDER_LENGTH))

    def config(index):
        return {"quota": 64, "snd_wnd": 65535, "rto": RTO_US if index in RTO_SESSIONS else 2_000_000}

    tb = await standard_setup(dut, name, speed_25g=speed_25g, sessions=range(24), seed=seed, tx_phase=tx_phase,
                              templates={0: Template(message, [], None, 0)}, session_config=config,
                              tick_period=TICK_PERIOD)
    await settings(tb, retrans_bound=RETRANS_BOUND)
    tb.reply_override = {rm.ACCEPT, rm.BUSY}
    rx = RxWatch(tb)
    fix = by.StartFix(tb)
    pump, task = by.start(tb, ORDER_SESSIONS)
    check = by.BoundCheck(tb, pump)
    cases = Cases(tb, pump, check, rx)
    await tb.cycles(400)

    yield_delays = YIELD_DELAYS[speed_25g]
    await cases.fast("fast retransmit, no yield", [])
    for delay in range(7):
        await cases.fast(f"fast retransmit, one yield, re-arm {delay}", [(0.5, delay)])
    for delay in LONG_DELAYS:
        await cases.fast(f"fast retransmit, one yield, re-arm {delay}", [(0.5, delay)])
    await cases.fast("fast retransmit, three yields",
                     [(0.25, yield_delays[0]), (0.5, yield_delays[1]), (0.75, yield_delays[2])])
    await cases.fast("fast retransmit, yield at every order frame", [(k / 32, yield_delays[0]) for k in range(1, 32)])
    await cases.acknowledged("fast retransmit acknowledged after a yield", yield_delays[0])
    await cases.rto("RTO, no yield", [])
    await cases.rto("RTO, one yield", [(0.5, yield_delays[0])])
    await cases.rto("RTO, three yields", [(0.25, yield_delays[0]), (0.5, yield_delays[1]), (0.75, yield_delays[2])])

    await pump.stop(task)
    tb.reply_override = None
    await tb.quiesce(limit=20000)
    await tb.cycles(1500)
    rows = check.judge()
    fast_count = await tb.counter("fast_retransmit")
    expiries = await tb.counter("rto_expiry")
    if fast_count != 11 + len(LONG_DELAYS):
        tb.error(f"fast_retransmit counted {fast_count}, {11 + len(LONG_DELAYS)} expected")
    if expiries < 3:
        tb.error(f"rto_expiry counted {expiries}, at least 3 expected")
    tb.cover(f"retransmission past its bound after a yield {tb.results['speed']}")
    tb.record(retrans_bound=RETRANS_BOUND, cases=cases.cases, frames=rows, yields=len(pump.yields),
              starts_given_back=fix.given_back, fast_retransmit=fast_count, rto_expiry=expiries, **check.figures,
              retrans_wait_max=max(r["wait_from_due_max"] for r in rows),
              retrans_past_bound_max=max(r["past_bound_by"] for r in rows))
    tb.check_streams(sessions=[s for s in range(24) if s not in cases.excluded])
    tb.finish()


@cocotb.test()
async def test_bound_yield_retransmit(dut):
    await run(dut, "bound_yield_retransmit", True, 311)


@cocotb.test()
async def test_bound_yield_retransmit_10g(dut):
    await run(dut, "bound_yield_retransmit_10g", False, 312, tx_phase=1)
