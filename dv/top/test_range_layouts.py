"""VLAN on and off crossed with timestamps on and off: orders, pure ACKs, window updates and retransmissions."""

import cocotb

from env import regmap as rm
from env.model import Template
from scenarios.ranges import (LAYOUTS, cover_phase, drop_next, frame_kinds, layout_config, layout_name,
                              order_values, range_setup, timestamps_of, tshark_so_far)
from scenarios.wire import RxWatch, WireLog

TICK_PERIOD = 256
# The peer's ACKs queue behind its own 1000-byte segments at 10G, so the RTO leaves room for them.
RTO_US = 100
TS_RECENT = 500  # below the peer's first TSval


def templates():
    return {0: Template(bytes((i * 9) & 0xFF for i in range(32)), [(0, 4)], 30, 0x0001),
            1: Template(bytes((i * 5 + 1) & 0xFF for i in range(128)), [(3, 3), (64, 8)], 100, 0xABCD),
            2: Template(bytes((i * 13 + 7) & 0xFF for i in range(512)), [(0, 8), (250, 2), (400, 5), (502, 8)], 510,
                        0x5555)}


def watch_peer_timestamps(tb):
    """Note the TSval of every segment the peer builds, per session."""
    sent = {index: [] for index in range(4)}
    original = tb.peer.segment

    def segment(index, **options):
        frame = original(index, **options)
        if tb.model.sessions[index].timestamps:
            sent[index].append((tb.peer.clock_us, bool(options.get("payload"))))
        return frame

    tb.peer.segment = segment
    return sent


def check_timestamps(tb, wire, peer_tsvals, reference):
    """TSecr echoes the peer, and TSval is US_COUNT when the headers were built, some cycles ahead
    of the start block (up to one long frame ahead, so 10 us here)."""
    reference_cycle, reference_us = reference
    cycles_per_us = TICK_PERIOD / 8
    for index, (vlan, timestamps) in enumerate(LAYOUTS):
        session = tb.model.sessions[index]
        if not timestamps:
            continue
        allowed = {TS_RECENT, *(value for value, _ in peer_tsvals[index])}
        last_data = max((value for value, data in peer_tsvals[index] if data), default=None)
        previous = last_tsval = None
        frames = [f for f in wire.of(session) if f.good]
        for frame in frames:
            values = timestamps_of(frame)
            if values is None:
                tb.error(f"{layout_name(vlan, timestamps)}: frame without timestamps ({frame})")
                continue
            tsval, tsecr = values
            if tsecr not in allowed:
                tb.error(f"{layout_name(vlan, timestamps)}: TSecr {tsecr:#x} was never sent by the peer ({frame})")
            if previous is not None and tsecr < previous:
                tb.error(f"{layout_name(vlan, timestamps)}: TSecr went back from {previous:#x} to {tsecr:#x}")
            previous = tsecr
            if last_tsval is not None and tsval < last_tsval:
                tb.error(f"TSval went back from {last_tsval} to {tsval}")
            last_tsval = tsval
            clock = reference_us - (reference_cycle - frame.start) / cycles_per_us
            if not -10 <= tsval - clock <= 1:
                tb.error(f"{layout_name(vlan, timestamps)}: TSval {tsval} in a frame that started at US_COUNT "
                         f"{clock:.1f} ({frame})")
        if last_data is not None and (previous is None or previous < last_data):
            tb.error(f"{layout_name(vlan, timestamps)}: last TSecr {previous}, below the TSval {last_data} of the "
                     f"peer's last data segment")


async def run(dut, speed_25g, phase):
    tb = await range_setup(dut, f"range_layouts_{'25g' if speed_25g else '10g'}", speed_25g=speed_25g,
                           sessions=range(4), templates=templates(), tx_phase=phase, rx_phase=(phase + 1) % 5,
                           tick_period=TICK_PERIOD, seed=81 + phase, rx_offset=0, watchdog=150_000,
                           session_config=lambda s: dict(layout_config(s), rto=RTO_US, ts_recent=TS_RECENT))
    cover_phase(tb)
    wire = WireLog(tb)
    rx = RxWatch(tb)
    peer_tsvals = watch_peer_timestamps(tb)
    # The peer answers well inside the 640-cycle RTO, so the first part has no spurious retransmission.
    tb.peer.round_trip = 150

    # loss-free: orders of every length, received data with the strategy stalled, then its drain
    for index in range(4):
        for template in (0, 1, 2):
            await order_values(tb, index, template)
        tb.payload_ready = 0.0
        handles = [rx.send(tb.peer.send_data(index, bytes((index * 31 + k) & 0xFF for k in range(1000))))
                   for _ in range(2)]
        await rx.arrived(handles[1])
        await tb.cycles(300)
        tb.payload_ready = 1.0
        await tb.cycles(800)
        await order_values(tb, index, 1)
    await tb.quiesce()
    await tb.cycles(800)
    tshark_so_far(tb, "loss_free")

    # each layout loses one order, which its RTO sends again
    expiries = await tb.counter("rto_expiry")
    for index in range(4):
        drop_next(tb, [index], 1)
        await order_values(tb, index, index % 3)
        session = tb.model.sessions[index]
        await tb.until(lambda: tb.peer.sessions[index].rcv_nxt == session.snd_nxt, 2 * RTO_US * TICK_PERIOD // 8 + 3000,
                       f"{layout_name(*LAYOUTS[index])}: retransmission of the lost order")
        await tb.cycles(200)
    await tb.quiesce()
    await tb.cycles(1000)
    expiries = await tb.counter("rto_expiry") - expiries
    if expiries != 4:
        tb.error(f"rto_expiry counted {expiries} for four lost orders")

    summary = {}
    layouts_seen = {"retransmission": 0, "pure_ack": 0, "window_update": 0}
    for index, (vlan, timestamps) in enumerate(LAYOUTS):
        kinds = frame_kinds(wire, tb.model.sessions[index])
        summary[layout_name(vlan, timestamps)] = {kind: len(frames) for kind, frames in kinds.items()}
        for kind, frames in kinds.items():
            if not frames:
                tb.error(f"{layout_name(vlan, timestamps)}: no {kind.replace('_', ' ')} frame")
            elif kind in layouts_seen:
                layouts_seen[kind] += 1
                tb.cover(f"{kind.replace('_', ' ')} in layout {layout_name(vlan, timestamps)}")
    for kind, point in (("retransmission", "retransmission"), ("pure_ack", "pure ACK"),
                        ("window_update", "window update")):
        if layouts_seen[kind] == len(LAYOUTS):
            tb.cover(f"{point} in each layout")
        received = b"".join(d for u, d, _ in tb.payload_packets if u == index)
        if len(received) != 2000:
            tb.error(f"{layout_name(vlan, timestamps)}: {len(received)} payload bytes at the strategy, sent 2000")
    reference = (tb.cycle, await tb.read(rm.US_COUNT))
    check_timestamps(tb, wire, peer_tsvals, reference)
    for index in range(4):
        await tb.check_snapshot(index)
    tb.check_streams()
    tb.record(frames=summary)
    tb.finish()


@cocotb.test()
async def test_range_layouts_25g(dut):
    await run(dut, True, 0)


@cocotb.test()
async def test_range_layouts_10g(dut):
    await run(dut, False, 4)
