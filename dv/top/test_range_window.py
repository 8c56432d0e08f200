"""Window scale 0 and 14 in both directions: the peer's window at the arm check and the engine's own window."""

import cocotb

from env import regmap as rm
from env.model import Template
from scenarios.control import settings
from scenarios.ranges import cover_phase, expect_refusal, order_values, range_setup
from scenarios.wire import RxWatch, WireLog

LONG = 0
SHORT = 1
RX_WINDOW = 32768
SEND_SCALES = {0: 0, 1: 14}
RECEIVE_SCALES = {0: 0, 1: 14}


def templates():
    return {LONG: Template(bytes((i * 7 + 1) & 0xFF for i in range(512)), [], None, 0x1234),
            SHORT: Template(bytes(range(64)), [(4, 4)], 60, 0x0F0F)}


def session_config(index):
    config = {"quota": 256, "rto": 2_000_000}
    if index in SEND_SCALES:
        config.update(send_scale=SEND_SCALES[index], receive_scale=RECEIVE_SCALES[index],
                      snd_wnd=65535 if SEND_SCALES[index] == 0 else 1 << 20)
    else:
        # staged window past 2^30, never advertised by the peer
        config.update(send_scale=14, receive_scale=14, snd_wnd=0x40000000, timestamps=True)
    return config


async def advertise(tb, rx, index, field, ack=None):
    """The peer sends an ACK carrying window field, without acknowledging anything new."""
    peer = tb.peer.sessions[index]
    session = tb.model.sessions[index]
    ack = session.snd_una if ack is None else ack
    frame = tb.peer.segment(index, ack=ack, window=field)
    handle = rx.send(frame, ack=(index, ack))
    session.snd_wnd = field << session.send_scale
    peer.window = session.snd_wnd
    await rx.arrived(handle)
    # ACK processing reaches the arm check within 24 cycles of the frame's last block
    await tb.cycles(40)


async def check_wnd(tb, index, label):
    snap = await tb.snapshot(index)
    expected = tb.model.sessions[index].snd_wnd
    if snap["snd_wnd"] != expected:
        tb.error(f"session {index} {label}: SNAP_SND_WND {snap['snd_wnd']:#x}, expected {expected:#x}")
    return snap["snd_wnd"]


def cover_wide_window(tb, value):
    """A window read back exactly, by the widest of 16, 24 and 30 bits that it passes."""
    for bits in (30, 24, 16):
        if value >= 1 << bits:
            tb.cover(f"snd_wnd past 2^{bits}")
            return


async def fill_window(tb, index, template_index):
    """Orders until the model's window is full; every one must be accepted."""
    session = tb.model.sessions[index]
    length = tb.model.templates[template_index].length
    count = 0
    while tb.model.arm_code(index, template_index) == rm.ACCEPT and count < 64:
        order = await order_values(tb, index, template_index)
        if order.reply != rm.ACCEPT:
            break
        count += 1
    room = (session.snd_una + session.snd_wnd - session.snd_nxt) & 0xFFFFFFFF
    if room >= length:
        tb.error(f"session {index}: window of {session.snd_wnd} filled with {count} orders, {room} bytes left")
    return count


async def send_direction(tb, rx):
    results = {}
    tb.peer.ack_policy = "none"
    for index, scale in SEND_SCALES.items():
        session = tb.model.sessions[index]
        base = session.snd_una
        await check_wnd(tb, index, "after activation")
        # three messages at scale 0 and one unit of 16,384 bytes at scale 14, filled to the edge
        unit = 1536 if scale == 0 else 1
        await advertise(tb, rx, index, unit)
        await check_wnd(tb, index, f"field {unit}")
        filled = await fill_window(tb, index, LONG)
        edge = [await expect_refusal(tb, index, LONG, rm.WINDOW, f"session {index} at the window edge"),
                await expect_refusal(tb, index, SHORT, rm.WINDOW, f"session {index} short order at the window edge")]
        if filled and edge == [rm.WINDOW, rm.WINDOW]:
            tb.cover(f"send scale {scale}")
        # At scale 14 the larger windows keep the low 16 and 24 bits of the full one, so a window
        # truncated to either width would refuse the arm.
        fields = [65535] if scale == 0 else [5, 1025, 65535]
        seen = []
        for field in fields:
            await advertise(tb, rx, index, field, ack=base)
            seen.append(await check_wnd(tb, index, f"field {field}"))
            order = await order_values(tb, index, LONG, tries=1)
            if order.reply != rm.ACCEPT:
                tb.error(f"session {index}: order past {filled} full messages refused with window field {field}")
            elif seen[-1] == field << scale:
                cover_wide_window(tb, seen[-1])
        results[index] = {"scale": scale, "filled": filled, "snd_wnd_seen": seen}

    # the peer catches up and every cell comes back
    tb.peer.ack_policy = "every"
    for index, scale in SEND_SCALES.items():
        tb.peer.sessions[index].window = 1 << 20 if scale else 65535
        tb.model.sessions[index].snd_wnd = tb.peer.sessions[index].window
        tb.peer.send_ack(index)
    await tb.cycles(2000)
    free = (await tb.read(rm.POOL_FREE)) & 0x3FF
    if free != 512:
        tb.error(f"POOL_FREE {free} after every order was acknowledged")
    return results


async def receive_direction(tb, rx, wire, strict_scales):
    await settings(tb, rx_window=RX_WINDOW)
    await tb.cycles(100)
    tb.payload_ready = 0.0
    since = tb.cycle
    base = {index: tb.peer.sessions[index].snd_nxt for index in RECEIVE_SCALES}
    sent = {index: bytearray() for index in RECEIVE_SCALES}
    for index in RECEIVE_SCALES:
        # two segments make the ACK due at once, then an order carries the same window
        last = None
        for number in range(2):
            payload = bytes((index + number + k) & 0xFF for k in range(1000))
            sent[index].extend(payload)
            last = rx.send(tb.peer.send_data(index, payload))
        await rx.arrived(last)
        await tb.cycles(400)
        await order_values(tb, index, SHORT)
        for number in range(4):
            payload = bytes((index * 3 + number + k) & 0xFF for k in range(1000))
            sent[index].extend(payload)
            last = rx.send(tb.peer.send_data(index, payload))
        await rx.arrived(last)
        await tb.cycles(600)
    stalled = tb.cycle

    # nothing is drained yet, so every window field is exact
    for index, scale in RECEIVE_SCALES.items():
        session = tb.model.sessions[index]
        exact = 0
        for frame in [f for f in wire.of(session, since=since) if f.good]:
            held = (frame.ack - base[index]) & 0xFFFFFFFF
            expected = (RX_WINDOW - held) >> scale
            if frame.window != expected:
                tb.error(f"session {index} (receive scale {scale}): window field {frame.window} with {held} bytes "
                         f"held, expected {expected} ({frame})")
            elif held:
                exact += 1
        if exact:
            tb.cover(f"receive scale {scale}", exact)

    # the strategy drains and each session sends window updates as its window opens
    tb.payload_ready = 1.0
    drain_start = tb.cycle

    def drained():
        return all(len(b"".join(d for u, d, _ in tb.payload_packets if u == i)) >= len(sent[i]) for i in sent)

    await tb.until(drained, 6000, "drain of the receive buffer")
    drained_by = tb.cycle
    # The strict check waits past ACK_DELAY_US (40 us), in case a late update rides on a timer.
    await tb.cycles(20000 if 14 in strict_scales else 600)
    results = {"counters": {name: await tb.counter(name) for name in (
        "rx_delivered_segment", "tcp_rx_old_drop", "tcp_rx_no_cell_drop", "tcp_rx_ooo_drop", "tcp_rx_freeze")}}
    for index, scale in RECEIVE_SCALES.items():
        session = tb.model.sessions[index]
        # No data reaches the engine during the drain, so each pure ACK then is a window update.
        updates = wire.pure_acks(session, since=drain_start)
        seen = [(f.start, (f.ack - base[index]) & 0xFFFFFFFF, f.window, len(f.payload))
                for f in wire.of(session, since=since) if f.good]
        threshold = min(session.mss, RX_WINDOW // 2)
        full = (RX_WINDOW >> scale) << scale
        if not updates:
            tb.error(f"session {index} (receive scale {scale}): no window update after the drain, which ended "
                     f"by cycle {drained_by}; frames (start, ACK past the base, window, payload): {seen}")
        elif scale in strict_scales and full - (updates[-1].window << scale) >= threshold:
            # Once drained, the window the peer was last told must be within the update threshold
            # of the whole window, or another update is due.
            tb.error(f"session {index} (receive scale {scale}): the last window update carries {updates[-1].window}, "
                     f"the drained window is {RX_WINDOW >> scale} units and the update threshold {threshold} "
                     f"bytes; frames (start, ACK past the base, window, payload): {seen}")
        elif scale == 14 and scale in strict_scales:
            tb.cover("rounded-down window at scale 14 after a drain")
        received = b"".join(d for u, d, _ in tb.payload_packets if u == index)
        if received != bytes(sent[index]):
            tb.error(f"session {index}: {len(received)} payload bytes at the strategy, sent {len(sent[index])}")
        results[index] = {"scale": scale, "windows": [f.window for f in wire.of(session, since=since) if f.good]}
    return results


async def run(dut, name, speed_25g, phase, send=True, strict_scales=(0,)):
    tb = await range_setup(dut, name, speed_25g=speed_25g,
                           sessions=(0, 1, 2), templates=templates(), tx_phase=phase, rx_phase=(phase + 3) % 5,
                           session_config=session_config, seed=51 + phase, rx_offset=0, watchdog=150_000)
    cover_phase(tb)
    wire = WireLog(tb)
    rx = RxWatch(tb)
    if await check_wnd(tb, 2, "staged past 2^30") == tb.model.sessions[2].snd_wnd:
        cover_wide_window(tb, tb.model.sessions[2].snd_wnd)
    if send:
        tb.record(send=await send_direction(tb, rx))
    tb.record(receive=await receive_direction(tb, rx, wire, strict_scales))
    await tb.quiesce()
    await tb.cycles(1000)
    tb.check_streams()
    tb.finish(tshark=True)


@cocotb.test()
async def test_range_window_25g(dut):
    await run(dut, "range_window_25g", True, 0)


@cocotb.test()
async def test_range_window_10g(dut):
    await run(dut, "range_window_10g", False, 1)


@cocotb.test()
async def test_range_rx_scale14_drained(dut):
    await run(dut, "range_rx_scale14_drained", True, 0, send=False, strict_scales=(0, 14))
