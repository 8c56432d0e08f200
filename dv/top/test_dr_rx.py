"""Receive window cases from the design review: window scales, a full buffer and the right edge."""

import cocotb

from env.tb import standard_setup
from scenarios.control import settings, wait_for
from scenarios.peer_actions import resend_from_ack
from scenarios.wire import RxWatch, WireLog


def delivered(tb, index):
    return b"".join(d for u, d, _ in tb.payload_packets if u == index)


def check_edges(tb, wire, session, base, label):
    """The right edge (ACK plus scaled window) never moves left by a whole scale unit."""
    unit = 1 << session.receive_scale
    edge = None
    for frame in [f for f in wire.of(session) if f.good]:
        current = ((frame.ack - base) & 0xFFFFFFFF) + (frame.window << session.receive_scale)
        if edge is not None and current <= edge - unit:
            tb.error(f"{label}: right edge moved left from {edge} to {current} (frame {frame})")
        edge = current if edge is None else max(edge, current)
    return edge


@cocotb.test()
async def test_rx_window_scale(dut):
    rx_window = 65535
    scales = {0: 0, 1: 14}
    tb = await standard_setup(dut, "rx_window_scale", sessions=(0, 1), seed=13, rx_offset=0, tick_period=256,
                              session_config=lambda s: {"receive_scale": scales[s]}, watchdog=100_000)
    wire = WireLog(tb)
    rx = RxWatch(tb)
    await settings(tb, rx_window=rx_window, ack_delay_us=4)
    drops_before = await tb.counter("tcp_rx_no_cell_drop")
    sessions = {index: tb.model.sessions[index] for index in scales}
    base = {index: tb.peer.sessions[index].snd_nxt for index in scales}
    sent = {index: bytearray() for index in scales}

    # with the strategy stalled, 24 KiB for two sessions overfill the 16 KiB buffer
    tb.payload_ready = 0.0
    last = None
    for number in range(24):
        index = number % 2
        payload = bytes((number * 17 + k) & 0xFF for k in range(1024))
        sent[index].extend(payload)
        last = rx.send(tb.peer.send_data(index, payload))
    await rx.arrived(last)
    await tb.cycles(600)
    stalled = tb.cycle
    drops = await tb.counter("tcp_rx_no_cell_drop") - drops_before
    if drops < 1:
        tb.error("no segment was dropped for want of a receive cell")

    # nothing has been drained, so every window is exact
    for index, session in sessions.items():
        for frame in [f for f in wire.of(session) if f.good]:
            held = (frame.ack - base[index]) & 0xFFFFFFFF
            expected = (rx_window - held) >> session.receive_scale
            if frame.window != expected:
                tb.error(f"session {index} (scale {session.receive_scale}): window {frame.window} with {held} bytes "
                         f"held, expected {expected}")
    accepted = {index: (tb.peer.sessions[index].last_engine_ack - base[index]) & 0xFFFFFFFF for index in scales}

    # the strategy drains, and a session sends a window update only if the edge it can tell moves
    # by the threshold, then the peer resends what was dropped
    tb.payload_ready = 1.0
    await tb.until(lambda: all(len(delivered(tb, i)) >= accepted[i] for i in scales), 20000, "drain of the buffer")
    await tb.cycles(600)
    updates_due = {}
    for index, session in sessions.items():
        unit = 1 << session.receive_scale
        before = [f for f in wire.of(session) if f.good and f.start < stalled]
        reference = ((before[-1].ack - base[index]) & 0xFFFFFFFF) + before[-1].window * unit if before else rx_window
        told = accepted[index] + rx_window // unit * unit
        due = told - reference >= min(session.mss, rx_window // 2)
        updates_due[index] = due
        # No data reaches the engine while the strategy drains, so any pure ACK then is a window update.
        updates = wire.pure_acks(session, since=stalled)
        if due and not [f for f in updates if not before or f.window >= before[-1].window]:
            tb.error(f"session {index}: no window update after the strategy drained {accepted[index]} bytes")
        if not due and updates:
            tb.error(f"session {index}: {len(updates)} pure ACKs while the strategy drained, though the edge that "
                     f"can be told stays at {told} bytes past the start (last carried {reference}): {updates[:3]}")
        resend_from_ack(tb, index)
    await tb.until(lambda: all(len(delivered(tb, i)) >= len(sent[i]) for i in scales), 30000,
                   "resent segments at the strategy")
    await tb.cycles(600)
    for index, session in sessions.items():
        if delivered(tb, index) != bytes(sent[index]):
            tb.error(f"session {index}: payload stream {len(delivered(tb, index))} bytes, sent {len(sent[index])}")
        check_edges(tb, wire, session, base[index], f"session {index}")
    tb.record(no_cell_drops=drops, accepted_before_drain=accepted, updates_due=updates_due)
    tb.finish()


@cocotb.test()
async def test_rx_window_edge(dut):
    rx_window = 8192
    scales = {0: 0, 1: 5}
    ack_delay_us = 4
    tb = await standard_setup(dut, "rx_window_edge", sessions=(0, 1), seed=18, rx_offset=0, tick_period=256,
                              session_config=lambda s: {"receive_scale": scales[s]}, watchdog=60_000)
    wire = WireLog(tb)
    rx = RxWatch(tb)
    await settings(tb, ack_delay_us=ack_delay_us)
    tb.payload_ready = 0.0
    results = {}

    # the first of eight segments is lost, the other seven are held, then the first comes
    for index, session in ((i, tb.model.sessions[i]) for i in scales):
        base = tb.peer.sessions[index].snd_nxt
        payloads = [bytes((index * 50 + number * 7 + k) & 0xFF for k in range(500)) for number in range(8)]
        frames = [tb.peer.send_data(index, payload) for payload in payloads]
        start = tb.cycle
        for frame in frames[1:]:
            last = rx.send(frame)
        await rx.arrived(last)
        await tb.cycles(300)
        duplicates = [f for f in wire.pure_acks(session, since=start) if f.ack == base]
        if len(duplicates) < 7:
            tb.error(f"session {index}: {len(duplicates)} duplicate ACKs for 7 segments past a hole")
        # Whether held segments delivered after the gap fills count as newly arrived is not
        # stated, so the ACK of all eight may wait for the delayed-ACK timer.
        await rx.arrived(rx.send(frames[0]))
        full = (base + 4000) & 0xFFFFFFFF
        def acked():
            return [f for f in wire.of(session, since=start) if f.good and f.ack == full]

        if not await wait_for(tb, acked, (ack_delay_us + 2) * 32 + 200):
            seen = [(f.start, (f.ack - base) & 0xFFFFFFFF, f.window) for f in wire.of(session, since=start)]
            tb.error(f"session {index}: no ACK of all eight segments once the hole filled "
                     f"(cycle, ACK past the start, window: {seen})")
        edge = check_edges(tb, wire, session, base, f"session {index}")
        unit = 1 << session.receive_scale
        if edge is None or not rx_window - unit < edge <= rx_window:
            tb.error(f"session {index}: right edge {edge} bytes past the start, RX_WINDOW is {rx_window}")

        tb.payload_ready = 1.0
        await tb.until(lambda: len(delivered(tb, index)) >= 4000, 6000, f"session {index}: payload")
        if delivered(tb, index) != b"".join(payloads):
            tb.error(f"session {index}: payload stream is not the eight segments in order")
        tb.payload_ready = 0.0
        await tb.cycles(300)
        results[index] = {"duplicate_acks": len(duplicates), "edge": edge,
                          "all_acked_by": acked()[0].start if acked() else None}
    ooo_drops = await tb.counter("tcp_rx_ooo_drop")
    if ooo_drops:
        tb.error(f"tcp_rx_ooo_drop counted {ooo_drops} with at most seven segments held")
    tb.record(sessions=results)
    tb.finish()
