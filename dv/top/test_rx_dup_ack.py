"""Duplicate ACKs: one pure ACK for every segment past a hole, so that the peer can count three."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import simple_order, standard_setup, wait_done
from scenarios.control import settings
from scenarios.link import session_quiet
from scenarios.strategy import order_stream
from scenarios.wire import RxWatch, WireLog

SEGMENT = 8
ACK_BOUND = 1024
OWED_LIMIT = 15
HELD_LIMIT = 8


def delivered(tb, index):
    return b"".join(d for u, d, _ in tb.payload_packets if u == index)


class DuplicateCounter:
    """The peer's view: pure ACKs that repeat the ACK number and window, and a resend on the third."""

    def __init__(self, tb, wire, index):
        self.tb = tb
        self.wire = wire
        self.index = index
        self.hole = None
        self.window = None
        self.since = 0
        self.duplicates = []
        self.resend = None
        self.resent_at = None
        tb.on_tx_frame.append(self._frame)

    def arm(self, hole, window, resend):
        self.hole = hole
        self.window = window
        self.since = self.tb.cycle
        self.duplicates = []
        self.resend = resend
        self.resent_at = None

    def _frame(self, frame, order):
        seen = self.wire.frames[-1] if self.wire.frames else None
        session = self.tb.model.sessions[self.index]
        if self.hole is None or seen is None or seen.ports != (session.local_port, session.peer_port):
            return
        if not seen.pure_ack or seen.ack != self.hole:
            return
        if seen.window != self.window:
            self.tb.error(f"session {self.index}: duplicate ACK with window {seen.window}, "
                          f"the ACK before carried {self.window}")
        self.duplicates.append(seen.start)
        if len(self.duplicates) == 3 and self.resend is not None:
            # Fast retransmit of the missing segment
            self.resent_at = self.tb.cycle
            self.tb.rx_send(self.resend)


async def settle_window(tb, rx):
    """One in-order byte, so that the engine's last ACK is a delayed one carrying the drained window."""
    peer = tb.peer.sessions[0]
    await tb.until(lambda: len(delivered(tb, 0)) == (peer.snd_nxt - peer.session.rcv_nxt) & 0xFFFFFFFF,
                   4000, "earlier payload at the strategy")
    await tb.cycles(200)
    rx.send(tb.peer.send_data(0, b"\x5a"))
    await session_quiet(tb, 0)
    await tb.cycles(300)


async def hole_round(tb, wire, rx, counter, label, held=3, orders=False):
    """Send held segments past a one-segment hole; expect one duplicate ACK each, then the fill's ACK."""
    peer = tb.peer.sessions[0]
    await settle_window(tb, rx)
    window = peer.last_engine_window
    hole = peer.snd_nxt
    payloads = [bytes((hole + number * 59 + k) & 0xFF for k in range(SEGMENT)) for number in range(held + 1)]
    frames = [tb.peer.send_data(0, payload) for payload in payloads]
    counter.arm(hole, window, frames[0])
    started = tb.cycle
    placed = []
    if orders:
        # A long order holds the line while the segments arrive, so their duplicate ACKs wait behind it.
        tb.peer.ack_policy = "none"
        order = await simple_order(tb, 0, 1)
        placed.append(order)
        await tb.until(lambda: order.start_take is not None, 200, f"{label}: start of the long order")
    handles = [rx.send(frame) for frame in frames[1:]]
    if orders:
        await tb.cycles(60)
        placed.append(await simple_order(tb, 0, 0))
    last = await rx.arrived(handles[-1])
    tb.cover(f"{held} segments past a hole")
    limit = 32 + held * (ACK_BOUND + 400) + 400
    await tb.until(lambda: counter.resent_at is not None or tb.cycle > last + limit, limit + 10,
                   f"{label}: three duplicate ACKs")
    if counter.resent_at is None:
        tb.error(f"{label}: {len(counter.duplicates)} duplicate ACKs for {held} held segments within {limit} cycles "
                 f"of the last one's arrival, so the peer never retransmits")
        tb.rx_send(frames[0])
    fill_sent = tb.cycle
    end = (hole + SEGMENT * (held + 1)) & 0xFFFFFFFF
    await tb.until(lambda: peer.last_engine_ack == end, 4000, f"{label}: ACK of the filled gap")
    acked = tb.cycle
    await tb.until(lambda: len(delivered(tb, 0)) >= (end - peer.session.rcv_nxt) & 0xFFFFFFFF, 4000,
                   f"{label}: payload after the fill")
    await tb.cycles(300)
    seen = [s for s in counter.duplicates if s >= started]
    if len(seen) != held:
        tb.error(f"{label}: {len(seen)} duplicate ACKs for {held} held segments, cycles {seen}")
    for order in placed:
        if await wait_done(tb, order) != rm.COMMITTED:
            tb.error(f"{label}: order tag {order.tag} ended {rm.outcome_name(order.outcome)}")
    between = [f for f in wire.data(tb.model.sessions[0], since=started) if f.start < fill_sent]
    if orders and not between:
        tb.error(f"{label}: no order frame went out between the duplicate ACKs")
    for frame in between:
        if frame.ack != hole:
            tb.error(f"{label}: order frame {frame} carries ACK {frame.ack:#x}, hole at {hole:#x}")
    if orders and seen:
        # the long order was on the wire when the first held segment arrived, so its duplicate ACK waited
        long_order = placed[0].frame
        if long_order is not None and handles[0]["cycle"] < long_order.end_cycle <= seen[0]:
            tb.cover("duplicate ACKs behind orders")
    if orders:
        tb.peer.ack_policy = "every"
        tb.peer.send_ack(0)
    counter.hole = None
    return {"duplicates": len(seen), "first_duplicate": seen[0] - last if seen else None,
            "fill_to_ack": acked - fill_sent, "orders_between": len(between)}


async def owed_round(tb, wire, rx, label, count=17):
    """Orders hold the line while count segments arrive past a hole: eight are held, the rest dropped, and
    of the count duplicate ACKs owed the session keeps fifteen, which go out together once the bound passes."""
    peer = tb.peer.sessions[0]
    session = tb.model.sessions[0]
    await settle_window(tb, rx)
    drops_before = await tb.counter("tcp_rx_ooo_drop")
    hole = peer.snd_nxt
    payloads = [bytes((number * 13 + k) & 0xFF for k in range(SEGMENT)) for number in range(count + 1)]
    frames = [tb.peer.send_data(0, payload) for payload in payloads]
    tb.peer.ack_policy = "none"
    # The testbench cannot tell an order's start from a pure ACK's while the order waits, so the busy
    # rule is not judged here, and the session's quota runs out as nothing is acknowledged.
    tb.reply_override = {rm.ACCEPT, rm.BUSY, rm.QUOTA}
    stream = order_stream(tb, 0, 2, cycles=ACK_BOUND + 1200)
    await tb.until(lambda: tb.tx_mac.current is not None, 200, f"{label}: orders on the line")
    started = tb.cycle
    handles = [rx.send(frame) for frame in frames[1:]]
    first = await rx.arrived(handles[0])
    last = await rx.arrived(handles[-1])
    tb.cover(f"{count} segments past a hole")
    await tb.until(lambda: not stream["running"], 4 * ACK_BOUND, f"{label}: end of the order stream")
    await tb.quiesce()
    tb.reply_override = None
    await tb.cycles(400)
    duplicates = [f for f in wire.pure_acks(session, since=started) if f.ack == hole]
    drops = await tb.counter("tcp_rx_ooo_drop") - drops_before
    if len(duplicates) != min(count, OWED_LIMIT):
        tb.error(f"{label}: {len(duplicates)} duplicate ACKs for {count} segments past a hole arriving behind "
                 f"orders, expected {min(count, OWED_LIMIT)}")
    if drops != count - HELD_LIMIT:
        tb.error(f"{label}: tcp_rx_ooo_drop counted {drops}, expected {count - HELD_LIMIT}")
    if duplicates:
        if duplicates[0].start > first + 32 + ACK_BOUND + 300:
            tb.error(f"{label}: first duplicate ACK {duplicates[0].start - first} cycles after its segment arrived")
        between = [f for f in wire.data(session, since=duplicates[0].start) if f.start < duplicates[-1].start]
        if between:
            tb.error(f"{label}: {len(between)} order frames went out among the duplicate ACKs after their bound")
        if count > OWED_LIMIT and len(duplicates) == OWED_LIMIT:
            tb.cover("the limit of 15 duplicate ACKs")
        waited = [f for f in wire.data(session, since=first) if f.start < duplicates[0].start]
        if waited:
            tb.cover("duplicate ACKs behind orders")
    orders = [o for o in stream["orders"] if o.outcome == rm.COMMITTED]
    if not orders:
        tb.error(f"{label}: no order went out")

    # the gap fills, the held segments follow, and the peer sends the dropped ones again
    tb.peer.ack_policy = "every"
    await rx.arrived(rx.send(frames[0]))
    held_end = (hole + SEGMENT * (HELD_LIMIT + 1)) & 0xFFFFFFFF
    await tb.until(lambda: peer.last_engine_ack == held_end, 4000, f"{label}: ACK of the filled gap")
    for frame in frames[HELD_LIMIT + 1:]:
        rx.send(frame)
    await session_quiet(tb, 0)
    tb.peer.send_ack(0)
    await tb.quiesce()
    return {"duplicates": len(duplicates), "drops": drops, "orders": len(orders),
            "first_duplicate": duplicates[0].start - first if duplicates else None, "arrivals": last - first}


async def dropped_round(tb, wire, rx, label, count=5):
    """Duplicate ACKs still owed when the gap fills are dropped, and the advance is acknowledged."""
    peer = tb.peer.sessions[0]
    session = tb.model.sessions[0]
    await settle_window(tb, rx)
    hole = peer.snd_nxt
    payloads = [bytes((number * 29 + k) & 0xFF for k in range(SEGMENT)) for number in range(count + 1)]
    frames = [tb.peer.send_data(0, payload) for payload in payloads]
    tb.peer.ack_policy = "none"
    tb.reply_override = {rm.ACCEPT, rm.BUSY, rm.QUOTA}
    stream = order_stream(tb, 0, 2, cycles=ACK_BOUND // 2 + 300)
    await tb.until(lambda: tb.tx_mac.current is not None, 200, f"{label}: orders on the line")
    started = tb.cycle
    for frame in frames[1:]:
        rx.send(frame)
    filled = await rx.arrived(rx.send(frames[0]))
    await tb.until(lambda: not stream["running"], 4 * ACK_BOUND, f"{label}: end of the order stream")
    await tb.quiesce()
    tb.reply_override = None
    await tb.cycles(ACK_BOUND)
    end = (hole + SEGMENT * (count + 1)) & 0xFFFFFFFF
    duplicates = [f for f in wire.pure_acks(session, since=started) if f.ack == hole]
    if duplicates:
        tb.error(f"{label}: {len(duplicates)} duplicate ACKs went out after the gap filled in cycle {filled}, "
                 f"first in cycle {duplicates[0].start}")
    if peer.last_engine_ack != end:
        tb.error(f"{label}: last ACK {peer.last_engine_ack:#x} after the fill, expected {end:#x}")
    tb.peer.ack_policy = "every"
    tb.peer.send_ack(0)
    await tb.quiesce()
    return {"duplicates": len(duplicates), "fill_after_start": filled - started}


async def run(dut, speed_25g):
    name = f"rx_dup_ack_{'25g' if speed_25g else '10g'}"
    tb = await standard_setup(dut, name, speed_25g=speed_25g, seed=41 if speed_25g else 42, rx_offset=0,
                              tick_period=256, templates={0: Template(bytes(range(64)), [(8, 4)], 40, 0x1111),
                                         1: Template(bytes((k * 7) & 0xFF for k in range(512)), [(8, 4)], 500, 0),
                                         2: Template(bytes((k * 5) & 0xFF for k in range(64)), [], 40, 0)},
                              watchdog=80_000)
    await settings(tb, ack_delay_us=4)
    wire = WireLog(tb)
    rx = RxWatch(tb)
    counter = DuplicateCounter(tb, wire, 0)
    results = {
        "three back to back": await hole_round(tb, wire, rx, counter, "three back to back"),
        "three behind an order": await hole_round(tb, wire, rx, counter, "three behind an order", orders=True),
        "six back to back": await hole_round(tb, wire, rx, counter, "six back to back", held=6),
    }
    results["seventeen behind orders"] = await owed_round(tb, wire, rx, "seventeen behind orders")
    results["filled before the bound"] = await dropped_round(tb, wire, rx, "filled before the bound")
    await tb.quiesce()
    await tb.cycles(600)
    segments = tb.peer.sessions[0].sent_segments
    sent = b"".join(segments[s] for s in sorted(segments, key=lambda s: (s - tb.model.sessions[0].rcv_nxt) & 0xFFFFFFFF))
    if delivered(tb, 0) != sent:
        tb.error(f"payload stream {len(delivered(tb, 0))} bytes, the peer sent {len(sent)} distinct bytes")
    tb.record(rounds=results)
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_rx_dup_ack_25g(dut):
    await run(dut, True)


@cocotb.test()
async def test_rx_dup_ack_10g(dut):
    await run(dut, False)
