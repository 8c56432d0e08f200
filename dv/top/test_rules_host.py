"""Slow-path limits: host frames over 1518 bytes or of zero bytes, and frames for the host that overflow its FIFO."""

import cocotb
from scapy.all import Ether, raw

from env import regmap as rm
from env.model import Template
from env.tb import standard_setup
from scenarios.control import settings

HOST_MAC = "02:00:00:00:99:02"
ETHERTYPE = 0x88B5
HOST_DROPPED = 1 << 2
HOST_BOUND = 256
ORDER_SESSIONS = 8
ORDER_FRAME_CYCLES = 27  # 128-byte order, preamble, FCS and gap at 25G


def host_frame(tb, length, seed):
    """A frame of length bytes (no FCS) for the wire, from the host."""
    mac = ":".join(f"{b:02x}" for b in tb.model.local_mac)
    header = raw(Ether(dst="02:00:00:00:99:01", src=mac, type=ETHERTYPE))
    return header + bytes((seed + 7 * k) & 0xFF for k in range(length - len(header)))


def line_frame(tb, length, seed):
    """A frame of length bytes (no FCS) from the line, which goes to the host with reason 0."""
    mac = ":".join(f"{b:02x}" for b in tb.model.local_mac)
    header = raw(Ether(dst=mac, src=HOST_MAC, type=ETHERTYPE))
    return header + bytes((seed + 3 * k) & 0xFF for k in range(length - len(header)))


def sent_on_wire(tb, frame, since):
    return [f for f in tb.tx_frames if f.start_cycle >= since and f.status == "good" and f.frame == frame]


async def transmit_limits(tb):
    results = {}
    drops = await tb.counter("host_tx_drop")
    frames = await tb.counter("host_tx_frame")
    start = tb.cycle

    # 1,519 bytes are dropped and counted, 1,518 go out as given
    oversize = host_frame(tb, 1519, 1)
    longest = host_frame(tb, 1518, 2)
    tb.host_send(oversize)
    tb.host_send(longest)
    await tb.until(lambda: sent_on_wire(tb, longest, start), 8000, "the 1,518-byte host frame on the wire")
    await tb.cycles(400)
    wire = [f for f in tb.tx_frames if f.start_cycle >= start]
    if len(wire) != 1:
        tb.error(f"{len(wire)} frames on the wire for a 1,519-byte and a 1,518-byte host frame, expected 1")
    elif sent_on_wire(tb, longest, start):
        tb.cover("host frame of 1518 bytes")
    results["host_tx_drop"] = await tb.counter("host_tx_drop") - drops
    if results["host_tx_drop"] != 1:
        tb.error(f"host_tx_drop counted {results['host_tx_drop']}, expected 1")
    elif len(wire) == 1:
        tb.cover("host frame of 1519 bytes")

    # a frame of zero bytes is dropped without a count, and the frame behind it goes out
    drops = await tb.counter("host_tx_drop")
    start = tb.cycle
    tb.host_tx_queue.append([(0, 0, 1)])
    short = host_frame(tb, 42, 3)
    tb.host_send(short)
    await tb.until(lambda: sent_on_wire(tb, short.ljust(60, b"\0"), start), 8000, "the frame behind the empty one")
    await tb.cycles(400)
    wire = [f for f in tb.tx_frames if f.start_cycle >= start]
    if len(wire) != 1:
        tb.error(f"{len(wire)} frames on the wire for an empty host frame and a 42-byte one")
    if await tb.counter("host_tx_drop") != drops:
        tb.error("an empty host frame was counted in host_tx_drop")
    elif len(wire) == 1:
        tb.cover("empty host frame")
    results["host_tx_frame"] = await tb.counter("host_tx_frame") - frames
    if results["host_tx_frame"] != 2:
        tb.error(f"host_tx_frame counted {results['host_tx_frame']}, expected 2")
    # a frame whose second half comes 300 cycles after its first starts only once it is complete
    frame = host_frame(tb, 800, 4)
    start = tb.cycle
    tb.host_send(frame)
    words = tb.host_tx_queue.pop()
    half = len(words) // 2
    tb.host_tx_queue.append(words[:half])
    await tb.until(lambda: tb.host_tx_words is None and not tb.host_tx_queue, 400, "first half taken")
    await tb.cycles(300)
    tb.host_tx_queue.append(words[half:])
    await tb.until(lambda: tb.host_tx_words is None and not tb.host_tx_queue, 400, "second half taken")
    complete = tb.cycle
    await tb.until(lambda: sent_on_wire(tb, frame, start), 4000, "the frame sent in two halves")
    wire = [f for f in tb.tx_frames if f.start_cycle >= start]
    results["split frame start after its last word"] = wire[0].start_cycle - complete
    if len(wire) != 1 or wire[0].start_cycle < complete:
        tb.error(f"host frame sent in two halves: {len(wire)} frames, first started in cycle "
                 f"{wire[0].start_cycle}, its last word was taken in cycle {complete}")
    else:
        tb.cover("pause inside a host frame")

    status = await tb.read(rm.IRQ_STATUS)
    results["irq_status_after_transmit_drop"] = status
    await tb.write(rm.IRQ_STATUS, status)
    return results


async def receive_overflow(tb):
    """Three 1,400-byte frames and a 200-byte one while the host takes nothing: the third does not fit."""
    results = {}
    rollbacks = await tb.counter("host_rx_rollback")
    slow = await tb.counter("tcp_rx_slow_frame")
    tb.host_ready = 0.0
    frames = [line_frame(tb, 1400, 10), line_frame(tb, 1400, 20), line_frame(tb, 1400, 30), line_frame(tb, 200, 40)]
    for frame in frames:
        tb.rx_send(frame)
    await tb.until(lambda: not tb.rx_columns, 8000, "frames sent to the engine")
    await tb.cycles(400)
    kept = [frames[0], frames[1], frames[3]]
    level = await tb.read(rm.HOST_LEVEL) & 0x1FFF
    results["host_level"] = level
    if level != sum(len(f) for f in kept):
        tb.error(f"HOST_LEVEL reads {level} bytes kept, expected {sum(len(f) for f in kept)}")
    results["host_rx_rollback"] = await tb.counter("host_rx_rollback") - rollbacks
    if results["host_rx_rollback"] != 1:
        tb.error(f"host_rx_rollback counted {results['host_rx_rollback']}, expected 1")
    else:
        tb.cover("host FIFO overflow")
    status = await tb.read(rm.IRQ_STATUS)
    if not status & HOST_DROPPED:
        tb.error(f"IRQ_STATUS {status:#x} after a frame for the host was dropped, expected bit 2")
    if not int(tb.dut.toe_host_irq.value):
        tb.error("toe_host_irq low with IRQ_STATUS bit 2 enabled")
    await tb.write(rm.IRQ_STATUS, HOST_DROPPED)

    tb.host_ready = 1.0
    await tb.until(lambda: len(tb.host_packets) >= 3, 8000, "the kept frames at the host")
    await tb.cycles(400)
    seen = [data for _, data, _ in tb.host_packets]
    if seen != kept:
        tb.error(f"host received frames of {[len(d) for d in seen]} bytes, expected {[len(f) for f in kept]} "
                 f"whole and in order")
    reasons = sorted({user >> 5 for user, _, _ in tb.host_packets})
    if reasons != [rm.REASON_OTHER]:
        tb.error(f"host frames with reasons {reasons}, expected {rm.REASON_OTHER}")
    if await tb.read(rm.HOST_LEVEL) & 0x1FFF:
        tb.error("HOST_LEVEL not zero once the host took every frame")
    results["tcp_rx_slow_frame"] = await tb.counter("tcp_rx_slow_frame") - slow
    return results


@cocotb.test()
async def test_rules_host(dut):
    tb = await standard_setup(dut, "rules_host", sessions=(), seed=91)
    await tb.write(rm.IRQ_MASK, HOST_DROPPED)
    results = {"transmit": await transmit_limits(tb), "receive": await receive_overflow(tb)}
    tb.record(**results)
    tb.finish()


@cocotb.test()
async def test_rules_host_bound(dut):
    """Host frames while orders fill the line go out within HOST_BOUND and one order frame."""
    tb = await standard_setup(dut, "rules_host_bound", sessions=range(ORDER_SESSIONS), seed=92,
                              templates={0: Template(bytes(range(128)), [], None, 0)},
                              session_config=lambda s: {"quota": 64, "snd_wnd": 1 << 20, "send_scale": 4})
    await settings(tb, host_bound=HOST_BOUND)
    # A host frame that goes ahead of a waiting order moves its start, which the reply check
    # cannot follow, so replies are not judged here.
    tb.reply_override = {rm.ACCEPT, rm.BUSY}
    frames = [host_frame(tb, length, 50 + length) for length in (60, 200, 600, 1500)]
    complete = {}
    level = {}
    session = 0
    start = tb.cycle
    sent = 0
    while tb.cycle - start < 8000:
        now = tb.cycle - start
        if now >= 1000 and now % 1500 == 0 and sent < len(frames):
            tb.host_send(frames[sent])
            sent += 1
        if tb.host_tx_words is None and not tb.host_tx_queue and sent and sent - 1 not in complete:
            complete[sent - 1] = tb.cycle
            # The frame waits for its bound, so HOST_LEVEL still holds all of it.
            level[sent - 1] = (await tb.read(rm.HOST_LEVEL) >> 16) & 0xFFF
        order = tb.arm(session, 0)
        tb.commit(order, at=order.arm_cycle + 2)
        session = (session + 1) % ORDER_SESSIONS
        await tb.cycles(1)
    await tb.cycles(4)
    tb.reply_override = None
    await tb.quiesce(limit=40000)
    await tb.cycles(600)

    waits = {}
    for number, frame in enumerate(frames):
        seen = [f for f in tb.tx_frames if f.status == "good" and f.frame == frame.ljust(60, b"\0")]
        if number not in complete or not seen:
            tb.error(f"host frame of {len(frame)} bytes: complete in the FIFO {complete.get(number)}, "
                     f"on the wire {len(seen)} times")
            continue
        waits[len(frame)] = seen[0].start_cycle - complete[number]
        if level.get(number) != len(frame):
            tb.error(f"HOST_LEVEL 27:16 read {level.get(number)} while a {len(frame)}-byte host frame waited")
        if len(seen) != 1:
            tb.error(f"host frame of {len(frame)} bytes went out {len(seen)} times")
    orders = [f for f in tb.tx_frames if f.status == "good" and len(f.frame) == 14 + 20 + 20 + 128]
    limit = HOST_BOUND + ORDER_FRAME_CYCLES + 32
    for length, wait in waits.items():
        if wait > limit:
            tb.error(f"host frame of {length} bytes started {wait} cycles after it was complete, "
                     f"limit HOST_BOUND + one order frame + 32 = {limit}")
        elif wait >= HOST_BOUND:
            tb.cover("host frame past its bound under full order load")
    after = (await tb.read(rm.HOST_LEVEL) >> 16) & 0xFFF
    if after:
        tb.error(f"HOST_LEVEL 27:16 reads {after} once every host frame was sent")
    tb.record(host_waits=waits, limit=limit, order_frames=len(orders), host_level_waiting=level)
    if len(orders) < 200:
        tb.error(f"only {len(orders)} order frames, so the orders did not fill the line")
    tb.check_streams()
    tb.finish()
