"""Sequence numbers across 2^32: window, retransmission and fast retransmission on send, in-order and held data on receive."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import wait_done, wait_reply
from scenarios.corner import bench_setup, each_speed
from scenarios.wire import RxWatch, WireLog

# 10G strobe phases whose bench saw its own order frames
PHASES_SEEN = set()


def cover_phases(tb, phases, name):
    if not tb.speed_25g and tb.cover_hits["order frame 10G"]:
        PHASES_SEEN.add(tb.tx_phase)
        if PHASES_SEEN >= set(phases):
            tb.cover(name)


TICK_PERIOD = 256
WINDOW = 1600
LENGTH = 200
MASK = 0xFFFFFFFF
SEND_START = 0xFFFFFE00
FAST_START = 0xFFFFFF40
RECEIVE_START = 0xFFFFFF00


def session_config(index):
    if index == 0:
        return {"snd_nxt": SEND_START, "snd_wnd": WINDOW, "rto": 20, "quota": 64}
    if index == 1:
        return {"snd_nxt": FAST_START, "rto": 2_000_000, "quota": 64}
    return {"rcv_nxt": RECEIVE_START, "rto": 2_000_000, "quota": 64}


def templates():
    return {0: Template(bytes((23 * i + 1) & 0xFF for i in range(LENGTH)), [(30, 4)], 150, 0x0A0A)}


def order(tb, session):
    armed = tb.arm(session, 0)
    tb.late(armed, 0, tb.rng.getrandbits(32), at=armed.arm_cycle + 2)
    tb.commit(armed, at=armed.arm_cycle + 2)
    return armed


async def arm_until_window(tb, session):
    """Orders until the window refuses one; the model judges every reply."""
    accepted = 0
    while True:
        armed = order(tb, session)
        code = await wait_reply(tb, armed)
        if code == rm.WINDOW:
            return accepted
        if code != rm.ACCEPT:
            tb.error(f"arm on session {session} refused {rm.REPLY_NAMES[code]}")
            return accepted
        accepted += 1
        await wait_done(tb, armed)
        await tb.until(lambda: armed.start_take is not None, 2000, "start of the order")


async def expect_snapshot(tb, index, **wanted):
    snap = await tb.snapshot(index)
    for name, value in wanted.items():
        if snap[name] != value:
            tb.error(f"session {index}: SNAP {name} {snap[name]:#x}, expected {value:#x}")
    return snap


def ack_frame(tb, index, ack):
    tb.rx_send(tb.peer.segment(index, ack=ack), ack=(index, ack))


async def send_side(tb, wire):
    session = tb.model.sessions[0]
    tb.peer.ack_policy = "none"

    # the window's right edge lies past the wrap
    accepted = await arm_until_window(tb, 0)
    if accepted != WINDOW // LENGTH:
        tb.error(f"{accepted} orders fit the window across the wrap, expected {WINDOW // LENGTH}")
    await tb.quiesce()
    await expect_snapshot(tb, 0, snd_una=SEND_START, snd_nxt=(SEND_START + WINDOW) & MASK)

    # RTO retransmission of the head, then of the message that straddles the wrap
    await tb.until(lambda: len([f for f in wire.data(session) if f.seq == SEND_START]) > 1, 20000,
                   "retransmission of the head message")
    straddle = (SEND_START + 2 * LENGTH) & MASK
    ack_frame(tb, 0, straddle)
    await tb.until(lambda: len([f for f in wire.data(session) if f.seq == straddle]) > 1, 20000,
                   "retransmission of the message across the wrap")
    copies = [f for f in wire.data(session) if f.seq == straddle]
    if len(copies[-1].payload) != LENGTH:
        tb.error(f"retransmission across the wrap carries {len(copies[-1].payload)} bytes")

    # the window slides across the wrap
    more = await arm_until_window(tb, 0)
    if more != 2:
        tb.error(f"{more} orders fit after the ACK to {straddle:#x}, expected 2")
    await tb.quiesce()
    tb.peer.ack_policy = "every"
    tb.peer.send_ack(0)
    await tb.cycles(2000)
    end = (SEND_START + WINDOW + 2 * LENGTH) & MASK
    snap = await expect_snapshot(tb, 0, snd_una=end, snd_nxt=end, cells=0)
    return {"send_end": snap["snd_nxt"], "rto_copies_of_straddle": len(copies)}


async def fast_side(tb):
    tb.peer.ack_policy = "every"
    tb.peer.drop_data_frames = 1
    tb.peer.drop_filter = lambda peer, tcp: peer.session.index == 1 and tcp.seq == FAST_START
    before = await tb.counter("fast_retransmit")
    for _ in range(5):
        armed = order(tb, 1)
        if await wait_reply(tb, armed) != rm.ACCEPT:
            tb.error(f"arm on session 1 refused {rm.REPLY_NAMES[armed.reply]}")
        await wait_done(tb, armed)
        await tb.until(lambda: armed.start_take is not None, 2000, "start of the order")
        await tb.cycles(40)
    peer = tb.peer.sessions[1]
    committed = tb.model.sessions[1].committed_bytes
    await tb.until(lambda: len(peer.stream) == len(committed), 20000, "fast retransmission across the wrap")
    await tb.cycles(1500)
    fast = await tb.counter("fast_retransmit") - before
    if fast != 1:
        tb.error(f"fast_retransmit counted {fast} for the segment across the wrap")
    end = (FAST_START + 5 * LENGTH) & MASK
    await expect_snapshot(tb, 1, snd_una=end, snd_nxt=end, cells=0)
    return {"fast_retransmit": fast}


async def receive_side(tb, rx):
    peer = tb.peer.sessions[2]
    old_before = await tb.counter("tcp_rx_old_drop")
    payloads = [bytes((k * 37 + j) & 0xFF for j in range(100)) for k in range(5)]
    frames = [tb.peer.send_data(2, payload) for payload in payloads]

    # two in order before the wrap, then the one after the wrap ahead of the one across it
    for frame in frames[:2]:
        rx.send(frame)
    await tb.cycles(300)
    rx.send(frames[3])
    await tb.cycles(300)
    rx.send(frames[2])
    rx.send(frames[4])
    await tb.cycles(300)

    # an old segment from before the wrap
    rx.send(frames[0])
    await tb.cycles(3000)
    delivered = b"".join(data for user, data, _ in tb.payload_packets if user == 2)
    if delivered != b"".join(payloads):
        tb.error(f"payload stream of session 2 holds {len(delivered)} bytes, not the 500 sent in order")
    end = (RECEIVE_START + 500) & MASK
    await expect_snapshot(tb, 2, rcv_nxt=end)
    if peer.last_engine_ack != end:
        tb.error(f"engine's last ACK {peer.last_engine_ack:#x}, expected {end:#x}")
    old = await tb.counter("tcp_rx_old_drop") - old_before
    if old != 1:
        tb.error(f"tcp_rx_old_drop counted {old} for the old segment before the wrap")
    return {"receive_end": end, "old_drop": old}


async def bench(dut, speed_25g, phase, label):
    tb = await bench_setup(dut, f"corner_seq_wrap_{label}", speed_25g=speed_25g, tx_phase=phase,
                           sessions=(0, 1, 2), session_config=session_config, rx_offset=0,
                           tick_period=TICK_PERIOD, templates=templates(), seed=110 + phase + 10 * speed_25g,
                           watchdog=150_000)
    wire = WireLog(tb)
    rx = RxWatch(tb)
    figures = {}
    figures.update(await send_side(tb, wire))
    figures.update(await fast_side(tb))
    figures.update(await receive_side(tb, rx))
    free = (await tb.read(rm.POOL_FREE)) & 0x3FF
    if free != 512:
        tb.error(f"POOL_FREE {free} at the end, expected 512")
    tb.record(**figures)
    cover_phases(tb, (1, 3), "two 10G phases")
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_corner_seq_wrap(dut):
    await each_speed(dut, bench, phases=(1, 3))
