"""Host frames of every length from 1 to 20 bytes and a few longer at 10G, back to back and between orders."""

import cocotb
from scapy.all import Ether, raw

from env import regmap as rm
from env.model import Template
from env.tb import standard_setup
from scenarios.control import settings
from scenarios.corner import pattern_position
from scenarios.link import max_frame_cycles

HOST_BOUND = 256
ETHERTYPE = 0x88B5
LENGTHS = tuple(range(1, 21)) + (24, 59, 60, 61, 64, 200, 1518, 2, 1, 16)
OFFSETS = (0, 1, 2, 3, 4)
SLACK = 16
ORDER_SESSIONS = 4
ORDER_LENGTH = 128
ORDER_BYTES = ORDER_LENGTH + 54 + 4 + 8 + 12  # headers, FCS, preamble and gap of one order frame


def host_frame(tb, index, length):
    """The first length bytes of a frame from the host, told apart from the others by its first two bytes.

    The destination MAC starts with a unicast byte and the frame's number, so even a frame of one
    byte, padded with zeros on the wire, is unlike every other frame of the test."""
    mac = ":".join(f"{b:02x}" for b in tb.model.local_mac)
    header = raw(Ether(dst=f"{(4 * index + 2) & 0xFF:02x}:{index + 1:02x}:00:00:99:04", src=mac, type=ETHERTYPE))
    body = bytes((index + 3 * k) & 0xFF for k in range(max(0, length - len(header))))
    return (header + body)[:length]


def order_frame_cycles():
    """Cycles of one order frame at 10G, two blocks in five cycles."""
    blocks = -(-ORDER_BYTES // 8)
    return -(-blocks * 5 // 2)


async def send_all(tb, label, frames, limit, orders):
    """Queue every frame at once, wait until all are on the wire, and check them.

    A frame may wait from the later of the cycle its last word was taken and the end of
    the host frame before it on the wire. Returns the frames' records."""
    since = tb.cycle
    first_complete = len(tb.host_tx_complete)
    sent_before = await tb.counter("host_tx_frame")
    drops_before = await tb.counter("host_tx_drop")
    for frame in frames:
        tb.host_send(frame)

    expected = [frame.ljust(60, b"\0") for frame in frames]

    def host_frames_seen():
        return [f for f in tb.tx_frames if f.start_cycle > since and f.status == "good" and f.frame in expected]

    deadline = len(frames) * (limit + 200) + 2000
    start = tb.cycle
    while tb.cycle - start < deadline and len(host_frames_seen()) < len(frames):
        await orders(tb)
    await tb.cycles(200)

    seen = host_frames_seen()
    records = []
    if [f.frame for f in seen] != expected:
        lengths = {frame.ljust(60, b"\0"): len(frame) for frame in frames}
        tb.error(f"{label}: host frames on the wire by length {[lengths[f.frame] for f in seen]}, "
                 f"expected {[len(frame) for frame in frames]} each once and in order")
    completes = tb.host_tx_complete[first_complete:]
    if len(completes) != len(frames):
        tb.error(f"{label}: the engine took the last word of {len(completes)} of {len(frames)} frames")
    previous_end = None
    for number, frame in enumerate(frames):
        if number >= len(seen) or number >= len(completes) or seen[number].frame != expected[number]:
            break
        wire = seen[number]
        ready = completes[number] if previous_end is None else max(completes[number], previous_end)
        wait = wire.start_cycle - ready
        records.append({"length": len(frame), "complete": completes[number], "start": wire.start_cycle,
                        "wait": wait, "complete_position": pattern_position(tb, completes[number])})
        if wait > limit:
            tb.error(f"{label}: host frame {number} of {len(frame)} bytes started {wait} cycles after it was "
                     f"complete and the host frame before it had ended, limit {limit}")
        previous_end = wire.end_cycle

    others = [f for f in tb.tx_frames if f.start_cycle > since and f.status != "good"]
    if others:
        tb.error(f"{label}: {len(others)} frames on the wire did not end good ({[f.status for f in others]})")
    sent = await tb.counter("host_tx_frame") - sent_before
    if sent != len(frames):
        tb.error(f"{label}: host_tx_frame counted {sent}, expected {len(frames)}")
    drops = await tb.counter("host_tx_drop") - drops_before
    if drops:
        tb.error(f"{label}: host_tx_drop counted {drops}")
    level = (await tb.read(rm.HOST_LEVEL) >> 16) & 0xFFF
    if level:
        tb.error(f"{label}: HOST_LEVEL 27:16 reads {level:#x} once every host frame was sent")
    return records


async def idle(tb):
    await tb.cycles(1)


async def back_to_back(tb, results):
    """Every frame queued at once on an idle line, the first word at each offset of the request pattern."""
    limit = HOST_BOUND + max_frame_cycles(tb) + SLACK
    positions = {}
    for offset in OFFSETS:
        try:
            await tb.until(lambda: tb.host_tx_words is None and not tb.host_tx_queue and tb.tx_mac.current is None,
                           4000, "idle host source and line")
        except AssertionError as failure:
            # The host path is stuck, so every later case would fail the same way.
            tb.error(f"back to back, before offset {offset}: {failure}")
            return limit
        await tb.cycles(24)
        while (tb.cycle + 1 + tb.tx_phase) % 5 != offset:
            await tb.cycles(1)
        frames = [host_frame(tb, 32 * offset + number, length) for number, length in enumerate(LENGTHS)]
        records = await send_all(tb, f"back to back, offset {offset}", frames, limit, idle)
        for record in records:
            if record["length"] <= 20:
                positions.setdefault(record["length"], set()).add(record["complete_position"])
        results[f"back to back, offset {offset}"] = {
            "max_wait": max((r["wait"] for r in records), default=None), "frames": records}
    for length in range(1, 21):
        if len(positions.get(length, ())) != 5:
            tb.error(f"a {length}-byte frame was completed at {len(positions.get(length, ()))} positions of the "
                     f"request pattern, expected all five")
    tb.cover("host frames of 1 to 20 bytes back to back at 10G")
    return limit


async def between_orders(tb, results):
    """Every frame queued at once while orders are armed in every cycle and fill the line."""
    limit = HOST_BOUND + order_frame_cycles() + SLACK
    state = {"session": 0}

    async def orders(bench):
        order = bench.arm(state["session"], 0)
        bench.commit(order, at=order.arm_cycle + 2)
        state["session"] = (state["session"] + 1) % ORDER_SESSIONS
        await bench.cycles(1)

    # A host frame that goes ahead of a waiting order moves its start, which the reply check
    # cannot follow, so replies are not judged here.
    tb.reply_override = {rm.ACCEPT, rm.BUSY}
    orders_before = len(tb.tx_frames)
    frames = [host_frame(tb, 200 + number, length) for number, length in enumerate(LENGTHS)]
    records = await send_all(tb, "between orders", frames, limit, orders)
    await tb.cycles(4)
    tb.reply_override = None
    await tb.quiesce(limit=40000)
    order_frames = [f for f in tb.tx_frames[orders_before:]
                    if f.status == "good" and len(f.frame) == ORDER_LENGTH + 54]
    between = sum(1 for a, b in zip(tb.tx_frames[orders_before:], tb.tx_frames[orders_before + 1:])
                  if len(a.frame) != ORDER_LENGTH + 54 and len(b.frame) == ORDER_LENGTH + 54)
    results["between orders"] = {"limit": limit, "order_frames": len(order_frames),
                                 "host_frames_followed_by_an_order": between,
                                 "max_wait": max((r["wait"] for r in records), default=None), "frames": records}
    if between < len(LENGTHS) // 2:
        tb.error(f"only {between} host frames were followed by an order frame, so the orders did not "
                 f"interleave with them")
    else:
        tb.cover("host frames of 1 to 20 bytes between orders at 10G")
    return limit


@cocotb.test()
async def test_host_lengths_10g(dut):
    tb = await standard_setup(dut, "host_lengths_10g", speed_25g=False, sessions=range(ORDER_SESSIONS), seed=250,
                              templates={0: Template(bytes((7 * k + 1) & 0xFF for k in range(ORDER_LENGTH)),
                                                     [], None, 0)},
                              session_config=lambda s: {"quota": 64, "snd_wnd": 1 << 20})
    await settings(tb, host_bound=HOST_BOUND)
    results = {}
    limits = {"idle line": await back_to_back(tb, results)}
    if not tb.errors:
        limits["between orders"] = await between_orders(tb, results)
    await tb.cycles(600)
    tb.record(limits=limits, cases=results)
    tb.check_streams()
    tb.finish()
