"""Out-of-order limit: eight held segments across sessions, a ninth dropped, then every gap filled."""

import cocotb

from env.tb import standard_setup
from scenarios.control import settings
from scenarios.link import session_quiet
from scenarios.wire import RxWatch, WireLog

SESSIONS = (0, 1, 2, 3)
HELD = {0: 3, 1: 3, 2: 2}
SEGMENT = 8
ACK_BOUND = 1024


def delivered(tb, index):
    return b"".join(d for u, d, _ in tb.payload_packets if u == index)


def segment_bytes(index, number):
    return bytes((index * 71 + number * 13 + k) & 0xFF for k in range(SEGMENT))


@cocotb.test()
async def test_rx_ooo_limit(dut):
    tb = await standard_setup(dut, "rx_ooo_limit", sessions=SESSIONS, seed=44, rx_offset=0, tick_period=256,
                              watchdog=80_000)
    await settings(tb, ack_delay_us=4)
    wire = WireLog(tb)
    rx = RxWatch(tb)
    peers = tb.peer.sessions
    sessions = tb.model.sessions
    sent = {index: bytearray() for index in SESSIONS}

    # an in-order segment on each session first
    for index in SESSIONS:
        payload = segment_bytes(index, 99)
        sent[index].extend(payload)
        rx.send(tb.peer.send_data(index, payload))
    for index in SESSIONS:
        await session_quiet(tb, index)
    await tb.until(lambda: all(len(delivered(tb, i)) == len(sent[i]) for i in SESSIONS), 4000, "first segments")
    await tb.cycles(300)
    drops_before = await tb.counter("tcp_rx_ooo_drop")

    # eight held over three sessions, back to back, so that each session's duplicate ACKs are due together
    holes = {}
    frames = {}
    for index in SESSIONS:
        holes[index] = peers[index].snd_nxt
        count = HELD.get(index, 1) + 1
        frames[index] = [tb.peer.send_data(index, segment_bytes(index, number)) for number in range(count)]
        for number in range(count):
            sent[index].extend(segment_bytes(index, number))
    windows = {index: peers[index].last_engine_window for index in SESSIONS}
    started = tb.cycle
    order = [(index, number) for index in (0, 1, 2) for number in range(1, HELD[index] + 1)]
    for index, number in order:
        rx.send(frames[index][number])

    # the ninth: past the hole of session 3, and no room left
    ninth = rx.send(frames[3][1])
    ninth_arrival = await rx.arrived(ninth)
    await tb.cycles(32 + 9 * 300 + ACK_BOUND)
    drops = await tb.counter("tcp_rx_ooo_drop") - drops_before
    if drops != 1:
        tb.error(f"tcp_rx_ooo_drop counted {drops} for one segment past the eight held")
    expected_duplicates = {index: HELD.get(index, 1) for index in SESSIONS}
    duplicates = {}
    for index in SESSIONS:
        acks = [f for f in wire.pure_acks(sessions[index], since=started) if f.ack == holes[index]]
        duplicates[index] = len(acks)
        if len(acks) != expected_duplicates[index]:
            tb.error(f"session {index}: {len(acks)} duplicate ACKs for {expected_duplicates[index]} segments "
                     f"past its hole")
        for frame in acks:
            if frame.window != windows[index]:
                tb.error(f"session {index}: duplicate ACK window {frame.window}, before {windows[index]}")
    ninth_acks = [f for f in wire.pure_acks(sessions[3], since=ninth_arrival) if f.ack == holes[3]]
    if not ninth_acks:
        tb.error("no duplicate ACK for the dropped ninth segment")
    ninth_ack_delay = ninth_acks[0].start - ninth_arrival if ninth_acks else None
    if ninth_ack_delay is not None and ninth_ack_delay > 32 + ACK_BOUND + 300:
        tb.error(f"the dropped segment's duplicate ACK went out {ninth_ack_delay} cycles after its arrival")
    if delivered(tb, 3) != bytes(sent[3][:SEGMENT]):
        tb.error("session 3 delivered data past its hole")
    if drops == 1 and sum(duplicates[index] for index in HELD) == sum(HELD.values()):
        tb.cover("held table full")
    if drops == 1 and ninth_acks:
        tb.cover("segment dropped")

    # session 0 fills its gap, which makes room, and the next segment of session 3 past its hole is held
    await rx.arrived(rx.send(frames[0][0]))
    await tb.until(lambda: len(delivered(tb, 0)) == len(sent[0]), 4000, "session 0 after its gap filled")
    extra = segment_bytes(3, 2)
    extra_frame = tb.peer.send_data(3, extra)
    sent[3].extend(extra)
    await rx.arrived(rx.send(extra_frame))
    await tb.cycles(400)
    drops = await tb.counter("tcp_rx_ooo_drop") - drops_before
    if drops != 1:
        tb.error(f"tcp_rx_ooo_drop counted {drops} after room was made, a segment was dropped again")
    elif delivered(tb, 0) == bytes(sent[0]):
        tb.cover("room after a fill")

    # the other gaps fill, and session 3 resends the dropped segment
    for index in (1, 2, 3):
        rx.send(frames[index][0])
    await tb.until(lambda: peers[3].last_engine_ack == (holes[3] + SEGMENT) & 0xFFFFFFFF, 4000,
                   "session 3 ACK of its filled hole")
    await rx.arrived(rx.send(frames[3][1]))
    for index in SESSIONS:
        await session_quiet(tb, index)
    await tb.until(lambda: all(len(delivered(tb, i)) >= len(sent[i]) for i in SESSIONS), 6000, "all payload")
    await tb.cycles(400)
    for index in SESSIONS:
        if delivered(tb, index) != bytes(sent[index]):
            got = delivered(tb, index)
            common = next((k for k in range(min(len(got), len(sent[index]))) if got[k] != sent[index][k]),
                          min(len(got), len(sent[index])))
            tb.error(f"session {index}: payload stream {len(got)} bytes, sent {len(sent[index])}, "
                     f"first difference at {common}")
    tb.record(duplicates=duplicates, ninth_ack_delay=ninth_ack_delay, ooo_drops=drops)
    tb.finish()
