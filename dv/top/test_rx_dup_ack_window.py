"""Duplicate ACKs while the strategy drains: a peer that counts by RFC 5681 must still see three."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import simple_order, standard_setup, wait_done
from scenarios.control import settings
from scenarios.link import PayloadWords, session_quiet
from scenarios.strategy import order_stream
from scenarios.wire import RxWatch, WireLog

HELD = 3
HELD_BYTES = 100
ACK_BOUND = 1024
# Every duplicate is due at most 32 cycles after its segment and waits at most its bound
RESEND_LIMIT = HELD * (32 + ACK_BOUND + 200)


def delivered(tb, index):
    return b"".join(d for u, d, _ in tb.payload_packets if u == index)


class Rfc5681Peer:
    """Counts duplicate ACKs as RFC 5681, section 2 defines them, and retransmits on the third.

    A duplicate is a frame without data that carries the same ACK number and window as the
    frame before it while the peer has data outstanding. A frame that moves the ACK number
    starts the count again. A frame with the same number and another window is not a
    duplicate and becomes the window to match.
    """

    def __init__(self, tb, wire, index):
        self.tb = tb
        self.wire = wire
        self.index = index
        self.last = None
        self.count = 0
        self.frames = []
        self.lost = None
        self.resent_at = None
        tb.on_tx_frame.append(self._frame)

    def _frame(self, frame, order):
        seen = self.wire.frames[-1] if self.wire.frames else None
        session = self.tb.model.sessions[self.index]
        if seen is None or not seen.good or seen.ports != (session.local_port, session.peer_port):
            return
        peer = self.tb.peer.sessions[self.index]
        duplicate = (self.last is not None and not seen.payload and (seen.ack, seen.window) == self.last
                     and seen.ack != peer.snd_nxt)
        if self.last is not None and seen.ack != self.last[0]:
            self.count = 0
        if duplicate:
            self.count += 1
        self.frames.append(seen)
        self.last = (seen.ack, seen.window)
        if duplicate and self.count == 3 and self.lost is not None and self.resent_at is None:
            self.resent_at = self.tb.cycle
            self.tb.rx_send(self.lost)


class Bench:
    def __init__(self, tb, rx_window, scale, packet):
        self.tb = tb
        self.rx_window = rx_window
        self.scale = scale
        self.packet = packet
        self.wire = WireLog(tb)
        self.rx = RxWatch(tb)
        self.words = PayloadWords(tb)
        self.counter = Rfc5681Peer(tb, self.wire, 0)
        self.arrivals = []
        self.peer = tb.peer.sessions[0]
        self.session = tb.model.sessions[0]

    def field(self):
        """The window field the engine would send now: RX_WINDOW less what waits in the buffer."""
        waiting = ((self.peer.last_engine_ack - self.session.rcv_nxt) & 0xFFFFFFFF) - self.words.taken(0)
        return (self.rx_window - waiting) >> self.scale

    def held_field(self, arrival):
        """Window field of the session's frame that ended last before arrival, or was on the wire then."""
        frames = [f for f in self.wire.of(self.session) if f.good and f.start < arrival]
        return frames[-1].window if frames else None

    async def fill_buffer(self, packets):
        tb = self.tb
        tb.payload_ready = 0.0
        for number in range(packets):
            self.rx.send(tb.peer.send_data(0, bytes((number * 31 + k) & 0xFF for k in range(self.packet))))
        await session_quiet(tb, 0)
        await tb.cycles(600)

    async def drain_all(self):
        tb = self.tb
        tb.payload_ready = 1.0
        total = (self.peer.snd_nxt - self.session.rcv_nxt) & 0xFFFFFFFF
        await tb.until(lambda: len(delivered(tb, 0)) >= total, 8000, "the buffer drained")
        await tb.cycles(1500)
        tb.payload_ready = 0.0

    async def hole(self, label, drains, update_waiting=False):
        """A lost segment and HELD segments behind it, with drains[k] packets taken before segment k.

        With update_waiting a window update due before the hole may go out as one more duplicate."""
        tb = self.tb
        hole = self.peer.snd_nxt
        frames = [tb.peer.send_data(0, bytes((hole + number * 17 + k) & 0xFF for k in range(HELD_BYTES)))
                  for number in range(HELD + 1)]
        self.counter.lost = frames[0]
        self.counter.resent_at = None
        taken = self.words.taken(0)
        arrivals = []
        for number, frame in enumerate(frames[1:]):
            if drains[number]:
                await self.words.drain_packets(drains[number])
                await tb.cycles(40)
            arrivals.append(await self.rx.arrived(self.rx.send(frame)))
        self.arrivals = arrivals
        held = self.held_field(arrivals[0])
        await tb.until(lambda: self.counter.resent_at is not None or tb.cycle > arrivals[-1] + RESEND_LIMIT,
                       RESEND_LIMIT + 10, f"{label}: third duplicate ACK")
        if self.counter.resent_at is None:
            tb.error(f"{label}: the peer counted {self.counter.count} duplicate ACKs for {HELD} held segments, "
                     f"so it would wait for its RTO")
            tb.rx_send(frames[0])
        end = (hole + HELD_BYTES * (HELD + 1)) & 0xFFFFFFFF
        await tb.until(lambda: self.peer.last_engine_ack == end, 4000, f"{label}: ACK of the filled gap")
        opening = self.field()
        await tb.cycles(300)

        # one pure ACK for each held segment, and none that the peer could take for one before
        pure = [f for f in self.wire.of(self.session, since=arrivals[0]) if f.pure_ack and f.ack == hole]
        allowed = (HELD, HELD + 1) if update_waiting else (HELD,)
        if len(pure) not in allowed:
            tb.error(f"{label}: {len(pure)} pure ACKs of the hole for {HELD} held segments")
        if self.counter.resent_at is not None and self.counter.resent_at < arrivals[-1]:
            tb.error(f"{label}: the peer counted three duplicates {arrivals[-1] - self.counter.resent_at} cycles "
                     f"before the third held segment arrived")

        # while the hole was open every frame of the session kept the held field
        during_hole = [f for f in self.wire.of(self.session, since=arrivals[0]) if f.good and f.ack == hole]
        moved = [(f.start, f.window) for f in during_hole if f.window != held]
        if moved:
            tb.error(f"{label}: frames while the hole was open carried windows {moved}, the held field is {held}")
        fill = [f for f in self.wire.of(self.session, since=arrivals[-1]) if f.good and f.ack == end]
        if fill and fill[0].window != opening:
            tb.error(f"{label}: the ACK of the filled gap carries window {fill[0].window}, the buffer gives {opening}")

        # drain while the hole was open, against the update threshold
        if pure and self.counter.resent_at is not None and self.session.receive_scale == self.scale:
            tb.cover(f"scale {self.scale}")
            drained = self.words.taken(0) - taken
            threshold = min(self.session.mss, self.rx_window // 2)
            if 0 < drained < threshold:
                tb.cover("drain below the threshold")
            elif drained >= threshold:
                tb.cover("drain past the threshold")
        return {"held_field": held, "duplicates": len(pure),
                "frames_with_data": len([f for f in during_hole if f.payload]),
                "drained_during_hole": self.words.taken(0) - taken, "fill_field": fill[0].window if fill else None,
                "resend_after_last_held": None if self.counter.resent_at is None
                else self.counter.resent_at - arrivals[-1]}

    def finish(self):
        tb = self.tb
        segments = self.peer.sent_segments
        sent = b"".join(segments[s] for s in sorted(segments, key=lambda s: (s - self.session.rcv_nxt) & 0xFFFFFFFF))
        if delivered(tb, 0) != sent:
            tb.error(f"payload stream {len(delivered(tb, 0))} bytes, the peer sent {len(sent)} distinct bytes")
        tb.check_streams()
        tb.finish()


def templates():
    return {0: Template(bytes(range(64)), [(8, 4)], 40, 0x1111),
            1: Template(bytes((k * 7) & 0xFF for k in range(512)), [(8, 4)], 500, 0)}


@cocotb.test()
async def test_rx_dup_ack_window_25g(dut):
    """Receive scale 0: drains below and past the update threshold, an order on the wire, an update waiting."""
    tb = await standard_setup(dut, "rx_dup_ack_window_25g", seed=51, rx_offset=0, tick_period=256,
                              sessions=(0, 1), templates=templates(), watchdog=120_000)
    await settings(tb, ack_delay_us=4, ack_bound=ACK_BOUND)
    bench = Bench(tb, 8192, 0, 500)
    results = {}

    # drains below the threshold, then past it, while the hole is open
    for label, drains in (("below the threshold", (0, 1, 1)), ("past the threshold", (0, 2, 2))):
        await bench.fill_buffer(6)
        results[label] = await bench.hole(label, drains)
        await bench.drain_all()

    # an order of the session on the wire when the first held segment arrives
    await bench.fill_buffer(6)
    await bench.words.drain_packets(1)
    await tb.cycles(100)
    order = await simple_order(tb, 0, 1)
    await tb.until(lambda: order.start_take is not None, 200, "start of the order")
    results["order on the wire"] = await bench.hole("order on the wire", (0, 1, 1))
    if await wait_done(tb, order) != rm.COMMITTED:
        tb.error(f"order on the wire ended {rm.outcome_name(order.outcome)}")
    if order.frame is not None and order.start_take <= bench.arrivals[0] < order.frame.end_cycle:
        tb.cover("order on the wire")
    await bench.drain_all()

    # an update due behind orders of another session when the hole opens
    await bench.fill_buffer(6)
    tb.reply_override = {rm.ACCEPT, rm.BUSY, rm.QUOTA}
    stream = order_stream(tb, 1, 0, cycles=ACK_BOUND // 2)
    await tb.until(lambda: tb.tx_mac.current is not None, 200, "orders on the line")
    drained_from = tb.cycle
    taken = bench.words.taken(0)
    await bench.words.drain_packets(3)
    due = bench.words.taken(0) - taken >= min(bench.session.mss, bench.rx_window // 2)
    results["update waiting"] = await bench.hole("update waiting", (0, 0, 0), update_waiting=True)
    # no frame of the session between the drain and the hole, with orders of session 1 on the line
    sent = [f for f in bench.wire.of(bench.session, since=drained_from) if f.start < bench.arrivals[0]]
    others = [f for f in bench.wire.of(tb.model.sessions[1], since=drained_from) if f.start < bench.arrivals[0]]
    if due and not sent and others:
        tb.cover("waiting update")
    await tb.until(lambda: not stream["running"], 4 * ACK_BOUND, "end of the order stream")
    await tb.quiesce()
    tb.reply_override = None
    await bench.drain_all()
    tb.record(rounds=results)
    bench.finish()


@cocotb.test()
async def test_rx_dup_ack_window_10g(dut):
    """Receive scale 14 with RX_WINDOW 32,768: the drain during the hole would raise the field from 1 to 2."""
    tb = await standard_setup(dut, "rx_dup_ack_window_10g", speed_25g=False, seed=52, rx_offset=0, tick_period=256,
                              session_config=lambda s: {"receive_scale": 14}, templates=templates(), watchdog=120_000)
    await settings(tb, ack_delay_us=4, ack_bound=ACK_BOUND, rx_window=32768)
    bench = Bench(tb, 32768, 14, 1000)
    await bench.fill_buffer(12)
    results = {"scale 14": await bench.hole("scale 14", (0, 6, 6))}
    await bench.drain_all()
    tb.record(rounds=results)
    bench.finish()
