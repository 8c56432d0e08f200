"""Received data that overlaps what came before, overlaps a held segment, or lies outside the window."""

import cocotb
from scapy.all import TCP, Ether

from env import regmap as rm
from env.model import Template, serial_gt
from env.tb import standard_setup
from scenarios.control import settings
from scenarios.wire import RxWatch, WireLog

ACK_DUE = 32 + 1024 + 200  # due at once, then its bound and a frame on a quiet line
ACK_DELAY_US = 40
CYCLES_PER_US = 32
RX_WINDOW = 8192


def delivered(tb, index):
    return b"".join(d for u, d, _ in tb.payload_packets if u == index)


def tsecr(frame):
    for name, value in Ether(frame.data)[TCP].options:
        if name == "Timestamp":
            return value[1]
    return None


class Stream:
    """The peer's byte stream of session 0 and segments cut from it at offsets from rcv_nxt."""

    def __init__(self, tb, rx, wire):
        self.tb = tb
        self.rx = rx
        self.wire = wire
        self.peer = tb.peer.sessions[0]
        self.session = tb.model.sessions[0]
        self.start = self.peer.snd_nxt
        self.data = bytes((k * 7 + k // 251) & 0xFF for k in range(RX_WINDOW * 2))
        self.next = 0
        self.ts_recent = None

    def seq(self, offset):
        return (self.start + offset) & 0xFFFFFFFF

    async def send(self, first, last):
        """Send bytes first to last (exclusive); return the cycle it arrived.

        Only a segment that starts at rcv_nxt sets ts_recent."""
        frame = self.tb.peer.segment(0, flags="PA", payload=self.data[first:last], seq=self.seq(first))
        if first == self.next:
            self.ts_recent = self.tb.peer.clock_us
        if serial_gt(self.seq(last), self.peer.snd_nxt):
            self.peer.snd_nxt = self.seq(last)
        return await self.rx.arrived(self.rx.send(frame))

    async def expect(self, upto, label):
        """Everything up to offset upto delivered once and in order, and acknowledged."""
        tb = self.tb
        await tb.until(lambda: len(delivered(tb, 0)) >= upto, 4000, f"{label}: payload up to {upto}")
        await tb.until(lambda: self.peer.last_engine_ack == self.seq(upto), ACK_DELAY_US * CYCLES_PER_US + ACK_DUE,
                       f"{label}: ACK of {upto}")
        self.next = upto
        if delivered(tb, 0) != self.data[:upto]:
            got = delivered(tb, 0)
            differ = next((k for k in range(min(len(got), upto)) if got[k] != self.data[k]), min(len(got), upto))
            tb.error(f"{label}: payload stream of {len(got)} bytes differs from the peer's first {upto} at {differ}")

    async def immediate_ack(self, since, upto, label):
        """A pure ACK of offset upto after cycle since, as for a segment that makes one due at once."""
        tb = self.tb

        def found():
            return [f for f in self.wire.pure_acks(self.session, since=since) if f.ack == self.seq(upto)]

        await tb.until(lambda: found(), ACK_DUE, f"{label}: immediate ACK of {upto}")
        return found()[0]


@cocotb.test()
async def test_rules_rx_overlap(dut):
    tb = await standard_setup(dut, "rules_rx_overlap", seed=71, rx_offset=0, tick_period=256,
                              session_config=lambda s: {"timestamps": True},
                              templates={0: Template(bytes(range(64)), [(8, 4)], 40, 0)})
    await settings(tb, ack_delay_us=ACK_DELAY_US)
    wire = WireLog(tb)
    rx = RxWatch(tb)
    stream = Stream(tb, rx, wire)
    names = ("tcp_rx_old_drop", "tcp_rx_ooo_drop")
    results = {}

    def check_tsecr(ack, label):
        if tsecr(ack) != stream.ts_recent:
            tb.error(f"{label}: ACK carries TSecr {tsecr(ack)}, the last segment that started at rcv_nxt "
                     f"had TSval {stream.ts_recent}")
        else:
            tb.cover("ts_recent rule")

    # in order, then a segment that starts 50 bytes back: only its new bytes are delivered
    await stream.send(0, 100)
    await stream.send(50, 200)
    await stream.expect(200, "overlap with delivered bytes")
    if delivered(tb, 0) == stream.data[:200]:
        tb.cover("front overlap")

    # a held segment, then the fill that overlaps it by 50 bytes: the held one is delivered trimmed
    arrived = await stream.send(300, 400)
    check_tsecr(await stream.immediate_ack(arrived, 200, "segment past the hole"), "segment past the hole")
    await stream.send(200, 350)
    await stream.expect(400, "fill that overlaps a held segment")
    if delivered(tb, 0) == stream.data[:400]:
        tb.cover("back overlap")

    # a segment that overlaps a held one is dropped with a duplicate ACK
    before = {name: await tb.counter(name) for name in names}
    await stream.send(500, 600)
    arrived = await stream.send(550, 650)
    await stream.immediate_ack(arrived, 400, "segment overlapping a held one")
    counted = {name: await tb.counter(name) - before[name] for name in names}
    results["overlapping held segment"] = counted
    if counted != {"tcp_rx_old_drop": 0, "tcp_rx_ooo_drop": 1}:
        tb.error(f"segment overlapping a held one counted {counted}, expected one tcp_rx_ooo_drop")
    else:
        tb.cover("overlap with a held segment")
    await stream.send(400, 500)
    await stream.expect(600, "fill before the held segment")
    await stream.send(600, 650)
    await stream.expect(650, "the dropped bytes sent again")

    # old data and data past the right edge are dropped with an ACK at once
    points = {"old segment": "old data", "past the window": "out-of-window data"}
    for label, first, last in (("old segment", 0, 100), ("past the window", 650 + RX_WINDOW, 700 + RX_WINDOW)):
        before = {name: await tb.counter(name) for name in names}
        arrived = await stream.send(first, last)
        ack = await stream.immediate_ack(arrived, 650, label)
        counted = {name: await tb.counter(name) - before[name] for name in names}
        results[label] = counted
        if counted != {"tcp_rx_old_drop": 1, "tcp_rx_ooo_drop": 0}:
            tb.error(f"{label}: counted {counted}, expected one tcp_rx_old_drop")
        else:
            tb.cover(points[label])
        check_tsecr(ack, label)
    await tb.cycles(600)
    if delivered(tb, 0) != stream.data[:650]:
        tb.error(f"payload stream of {len(delivered(tb, 0))} bytes after the dropped segments, expected 650")
    stream.peer.snd_nxt = stream.seq(650)
    tb.record(cases=results)
    tb.finish()
