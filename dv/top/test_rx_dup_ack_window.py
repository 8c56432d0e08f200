"""Duplicate ACKs while the strategy drains: a peer that counts by RFC 5681 must still see three."""

import cocotb

from env.model import Template
from env.tb import standard_setup
from scenarios.control import settings
from scenarios.link import PayloadWords, session_quiet
from scenarios.wire import RxWatch, WireLog

IN_ORDER = 4
IN_ORDER_BYTES = 500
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
    starts the count again. A pure ACK with the same number and another window is not a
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
        self.frames.append((seen.start, seen.ack, seen.window, bool(seen.payload), duplicate))
        self.last = (seen.ack, seen.window)
        if duplicate and self.count == 3 and self.lost is not None and self.resent_at is None:
            self.resent_at = self.tb.cycle
            self.tb.rx_send(self.lost)


async def run(dut, speed_25g):
    name = f"rx_dup_ack_window_{'25g' if speed_25g else '10g'}"
    tb = await standard_setup(dut, name, speed_25g=speed_25g, seed=51 if speed_25g else 52, rx_offset=0,
                              tick_period=256, templates={0: Template(bytes(range(64)), [(8, 4)], 40, 0)},
                              watchdog=60_000)
    await settings(tb, ack_delay_us=4, ack_bound=ACK_BOUND)
    wire = WireLog(tb)
    rx = RxWatch(tb)
    words = PayloadWords(tb)
    counter = Rfc5681Peer(tb, wire, 0)
    peer = tb.peer.sessions[0]

    # in-order data that the strategy leaves in the buffer, so that the window is reduced
    tb.payload_ready = 0.0
    for number in range(IN_ORDER):
        rx.send(tb.peer.send_data(0, bytes((number * 31 + k) & 0xFF for k in range(IN_ORDER_BYTES))))
    await session_quiet(tb, 0)
    await tb.cycles(600)
    before = counter.last

    # a lost segment, then held segments with one packet drained before each of the later ones
    hole = peer.snd_nxt
    frames = [tb.peer.send_data(0, bytes((hole + number * 17 + k) & 0xFF for k in range(HELD_BYTES)))
              for number in range(HELD + 1)]
    counter.lost = frames[0]
    first = len(counter.frames)
    drained = []
    arrivals = []
    for number, frame in enumerate(frames[1:]):
        if number:
            taken = words.taken(0)
            await words.drain_packets(1)
            drained.append(words.taken(0) - taken)
            await tb.cycles(40)
        arrivals.append(await rx.arrived(rx.send(frame)))
        seen = len(counter.frames)
        await tb.until(lambda: len(counter.frames) > seen or counter.resent_at,
                       32 + ACK_BOUND + 200, f"duplicate ACK for held segment {number + 1}")
    await tb.until(lambda: counter.resent_at is not None or tb.cycle > arrivals[-1] + RESEND_LIMIT,
                   RESEND_LIMIT + 10, "third duplicate ACK")
    duplicates = [f for f in counter.frames[first:] if f[1] == hole and not f[3]]
    if counter.resent_at is None:
        tb.error(f"the peer counted {counter.count} duplicate ACKs for {HELD} held segments (ACK number, window, "
                 f"duplicate: {[(hex(a), w, d) for _, a, w, _, d in duplicates]}, window before the hole "
                 f"{before[1] if before else None}), so it would wait for its RTO")
        tb.rx_send(frames[0])
    for _, _, window, _, _ in duplicates:
        if before is not None and window != before[1]:
            tb.error(f"duplicate ACK with window {window}, the ACK before the hole carried {before[1]}")
            break

    # recovery: the fill is acknowledged and every byte reaches the strategy in order
    end = (hole + HELD_BYTES * (HELD + 1)) & 0xFFFFFFFF
    await tb.until(lambda: peer.last_engine_ack == end, 4000, "ACK of the filled gap")
    tb.payload_ready = 1.0
    segments = peer.sent_segments
    sent = b"".join(segments[s] for s in sorted(segments, key=lambda s: (s - peer.session.rcv_nxt) & 0xFFFFFFFF))
    await tb.until(lambda: delivered(tb, 0) == sent, 4000, "every byte at the strategy")
    await tb.cycles(600)
    tb.record(window_before=before[1] if before else None, drained=drained,
              duplicates=[(w, d) for _, _, w, _, d in duplicates],
              resend_after_last_held=None if counter.resent_at is None else counter.resent_at - arrivals[-1])
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_rx_dup_ack_window_25g(dut):
    await run(dut, True)


@cocotb.test()
async def test_rx_dup_ack_window_10g(dut):
    await run(dut, False)
