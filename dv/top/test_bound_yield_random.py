"""Seeded random mix of pure ACKs, duplicate ACKs, fast retransmissions and host frames behind
back-to-back orders, with waiting orders aborted and replaced at random around each frame end."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import scale, standard_setup
from scenarios import bound_yield as by
from scenarios.control import settings
from scenarios.template_traffic import HostTraffic
from scenarios.wire import RxWatch
from test_bound_yield_host import host_match

ACK_BOUND = 384
RETRANS_BOUND = 512
HOST_BOUND = 640
ORDER_SESSIONS = range(4)
PAIR_SESSIONS = range(4, 16)
HOLE_SESSIONS = range(16, 20)
FAST_SESSIONS = range(20, 28)
SEGMENT = 64


class RandomRun:
    def __init__(self, tb, pump, check, rx, host):
        self.tb = tb
        self.pump = pump
        self.check = check
        self.rx = rx
        self.host = host
        self.rng = tb.rng
        self.busy = set()
        self.running = True
        self.tasks = []
        self.counts = {"pairs": 0, "holes": 0, "fast": 0, "host_pairs": 0, "yields": 0}
        self.host_last_end = None

    def due(self, arrival):
        return arrival - by.ARRIVAL_BLOCK, arrival + by.RX_PROCESS + by.ARRIVAL_BLOCK

    def free(self, sessions):
        choices = [s for s in sessions if s not in self.busy]
        return self.rng.choice(choices) if choices else None

    async def yields(self):
        while self.running:
            await self.tb.cycles(self.rng.randrange(20, 200))
            if not self.running:
                break
            await self.pump.force_yield(self.rng.randrange(0, 7))
            self.counts["yields"] += 1

    async def pair(self, index):
        tb = self.tb
        session = tb.model.sessions[index]
        self.rx.send(tb.peer.send_data(index, bytes(self.rng.randrange(256) for _ in range(SEGMENT))))
        second = self.rx.send(tb.peer.send_data(index, bytes(self.rng.randrange(256) for _ in range(SEGMENT))))
        end = tb.peer.sessions[index].snd_nxt
        await self.rx.arrived(second)
        low, high = self.due(second["cycle"])
        entry = self.check.expect(f"session {index} ACK of the pair ending {end:#x}", "pure ACK",
                                  by.pure_ack_covering(session, end), low, high, ACK_BOUND, since=low)
        await self.check.wait_for(entry, 8 * ACK_BOUND)
        self.counts["pairs"] += 1
        self.busy.discard(index)

    async def hole(self, index):
        tb = self.tb
        session = tb.model.sessions[index]
        state = tb.peer.sessions[index]
        base = state.snd_nxt
        count = self.rng.randrange(1, 4)
        handles = [self.rx.send(tb.peer.send_data(index, bytes(self.rng.randrange(256) for _ in range(SEGMENT)),
                                                  seq=(base + n * SEGMENT) & 0xFFFFFFFF)) for n in range(1, count + 1)]
        for handle in handles:
            await self.rx.arrived(handle)
        low, high = self.due(handles[0]["cycle"])
        entries = [self.check.expect(f"session {index} duplicate ACK {n} of {base:#x}", "pure ACK",
                                     by.pure_ack_exact(session, base), low, high, ACK_BOUND, since=low)
                   for n in range(1, count + 1)]
        for entry in entries:
            await self.check.wait_for(entry, 8 * ACK_BOUND)
        await tb.cycles(self.rng.randrange(0, 400))
        fill = self.rx.send(tb.peer.send_data(index, bytes(self.rng.randrange(256) for _ in range(SEGMENT)), seq=base))
        state.snd_nxt = (base + (count + 1) * SEGMENT) & 0xFFFFFFFF
        await self.rx.arrived(fill)
        low, high = self.due(fill["cycle"])
        advance = self.check.expect(f"session {index} ACK of the filled hole at {base:#x}", "pure ACK",
                                    by.pure_ack_covering(session, state.snd_nxt), low, high, ACK_BOUND, since=low)
        await self.check.wait_for(advance, 8 * ACK_BOUND)
        self.counts["holes"] += 1
        self.busy.discard(index)

    async def fast(self, index):
        tb = self.tb
        session = tb.model.sessions[index]
        tb.peer.drop_data_frames = 1
        tb.peer.drop_filter = lambda peer, tcp: peer.session.index == index
        # The random yields may abort the order while it waits, so it is armed until one commits.
        order = None
        while order is None or order.outcome != rm.COMMITTED:
            self.pump.next_session = index
            since = tb.cycle
            await tb.until(lambda: any(o.session == index and o.reply == rm.ACCEPT and o.arm_cycle >= since
                                       for o in self.pump.orders), 4000, f"an accepted order on session {index}")
            order = next(o for o in self.pump.orders if o.session == index and o.reply == rm.ACCEPT and
                         o.arm_cycle >= since)
            await tb.until(lambda: order.outcome is not None, 8000, f"done of order tag {order.tag}")
        original = self.check.expect(f"session {index} order", "order", by.data_frame(session, order.seq),
                                     order.arm_cycle, order.arm_cycle, 1 << 30, since=order.arm_cycle)
        await self.check.wait_for(original, 8000)
        self.check.expected.remove(original)
        handles = [self.rx.send(tb.peer.segment(index)) for _ in range(3)]
        for handle in handles:
            await self.rx.arrived(handle)
        low, high = self.due(handles[2]["cycle"])
        entry = self.check.expect(f"session {index} fast retransmission of {order.seq:#x}", "retransmission",
                                  by.data_frame(session, order.seq), low, high, RETRANS_BOUND,
                                  since=original["frame"].end_cycle + 1)
        await self.check.wait_for(entry, 8 * RETRANS_BOUND)
        await tb.until(lambda: tb.peer.sessions[index].rcv_nxt == session.snd_nxt, 4000, "peer catches up")
        self.counts["fast"] += 1
        self.busy.discard(index)
        self.busy.discard("fast")

    async def host_pair(self):
        tb = self.tb
        host = self.host
        base = len(tb.host_tx_complete)
        lengths = [self.rng.randrange(1, 1519) for _ in range(self.rng.randrange(1, 3))]
        frames = []
        for length in lengths:
            frame = host.frame(len(host.sent), length)
            host.sent.append(frame)
            tb.host_send(frame)
            frames.append(frame)
        await tb.until(lambda: len(tb.host_tx_complete) >= base + len(frames), 4000, "host frames into the engine")
        previous_end = None
        for number, frame in enumerate(frames):
            ready = tb.host_tx_complete[base + number]
            if previous_end is None:
                previous_end = ready
            entry = self.check.expect(f"host frame {len(host.sent) - len(frames) + number} ({len(frame)} bytes)",
                                      "host", host_match(frame), ready, max(ready, previous_end), HOST_BOUND,
                                      since=ready)
            await self.check.wait_for(entry, 8 * HOST_BOUND)
            previous_end = entry["frame"].end_cycle
        self.counts["host_pairs"] += 1
        self.busy.discard("host")

    async def run(self, cycles):
        tb = self.tb
        end = tb.cycle + cycles
        self.tasks.append(cocotb.start_soon(self.yields()))
        while tb.cycle < end:
            await tb.cycles(self.rng.randrange(40, 400))
            draw = self.rng.random()
            if draw < 0.4:
                index = self.free(PAIR_SESSIONS)
                if index is not None:
                    self.busy.add(index)
                    self.tasks.append(cocotb.start_soon(self.pair(index)))
            elif draw < 0.6:
                index = self.free(HOLE_SESSIONS)
                if index is not None and sum(1 for s in HOLE_SESSIONS if s in self.busy) < 2:
                    self.busy.add(index)
                    self.tasks.append(cocotb.start_soon(self.hole(index)))
            elif draw < 0.8:
                index = self.free(FAST_SESSIONS)
                if index is not None and "fast" not in self.busy:
                    self.busy.update((index, "fast"))
                    self.tasks.append(cocotb.start_soon(self.fast(index)))
            elif "host" not in self.busy:
                self.busy.add("host")
                self.tasks.append(cocotb.start_soon(self.host_pair()))
        self.running = False
        await tb.until(lambda: all(task.done() for task in self.tasks), 20000, "open cases to end")
        for task in self.tasks:
            if task.done() and task.exception() is not None:
                raise task.exception()


async def run(dut, name, speed_25g, seed, cycles, tx_phase=0):
    message = bytes((11 * k + 5) & 0xFF for k in range(by.ORDER_LENGTH))
    tb = await standard_setup(dut, name, speed_25g=speed_25g, sessions=range(28), seed=seed, tx_phase=tx_phase,
                              templates={0: Template(message, [], None, 0)},
                              session_config=lambda s: {"quota": 64, "snd_wnd": 65535},
                              watchdog=cycles + 150_000)
    await settings(tb, ack_bound=ACK_BOUND, retrans_bound=RETRANS_BOUND, host_bound=HOST_BOUND)
    tb.reply_override = {rm.ACCEPT, rm.BUSY}
    rx = RxWatch(tb)
    host = HostTraffic(tb, 0, 1 << 30)
    fix = by.StartFix(tb)
    pump, task = by.start(tb, ORDER_SESSIONS)
    check = by.BoundCheck(tb, pump)
    mix = RandomRun(tb, pump, check, rx, host)
    await tb.cycles(400)
    await mix.run(cycles)
    await pump.stop(task)
    tb.reply_override = None
    await tb.quiesce(limit=20000)
    await tb.cycles(1500)
    rows = check.judge()
    by_kind = {}
    for row in rows:
        kind = by_kind.setdefault(row["kind"], {"frames": 0, "wait_max": None, "past_bound_max": None})
        kind["frames"] += 1
        kind["wait_max"] = max(row["wait_from_due_max"], kind["wait_max"] or 0)
        kind["past_bound_max"] = max(row["past_bound_by"], kind["past_bound_max"] if kind["past_bound_max"]
                                     is not None else -1 << 30)
    tb.cover(f"random frames past their bounds with yields {tb.results['speed']}")
    tb.record(bounds={"ack": ACK_BOUND, "retransmission": RETRANS_BOUND, "host": HOST_BOUND}, counts=mix.counts, frames=rows,
              kinds=by_kind, chained=sum(1 for r in rows if r["past_bound_frames_ahead"]),
              starts_given_back=fix.given_back + host.reattributed, **check.figures, **await host.check())
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_bound_yield_random(dut):
    await run(dut, "bound_yield_random", True, 331, max(8000, int(40000 * scale())))


@cocotb.test()
async def test_bound_yield_random_10g(dut):
    await run(dut, "bound_yield_random_10g", False, 332, max(8000, int(40000 * scale())), tx_phase=2)
