"""An ACK that covers a message while its retransmission is on the wire, with the pool full."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import wait_done, wait_reply
from scenarios.corner import bench_setup, check_quiet_state, each_speed
from scenarios.wire import RxWatch, WireLog

# 10G strobe phases whose bench saw its own order frames
PHASES_SEEN = set()


def cover_phases(tb, phases, name):
    if not tb.speed_25g and tb.cover_hits["order frame 10G"]:
        PHASES_SEEN.add(tb.tx_phase)
        if PHASES_SEEN >= set(phases):
            tb.cover(name)


TICK_PERIOD = 256
FILLER_ORDERS = 127  # 4 cells each, so 4 of the 512 cells stay free
SENDER, FILLER, REUSER = 0, 1, 2


def session_config(index):
    if index == SENDER:
        return {"rto": 20, "quota": 8}
    if index == FILLER:
        return {"rto": 2_000_000, "quota": 512}
    return {"rto": 2_000_000, "quota": 8}


def templates():
    return {0: Template(bytes((19 * i + 5) & 0xFF for i in range(512)), [(200, 8)], 400, 0x1F1F)}


def order(tb, session):
    armed = tb.arm(session, 0)
    tb.late(armed, 0, tb.rng.getrandbits(64), at=armed.arm_cycle + 2)
    tb.commit(armed, at=armed.arm_cycle + 2)
    return armed


async def fill_pool(tb):
    """The filler session holds 508 cells, as the peer does not acknowledge it."""
    tb.reply_override = {rm.ACCEPT, rm.BUSY}
    filled = 0
    while filled < FILLER_ORDERS:
        armed = order(tb, FILLER)
        if await wait_reply(tb, armed) == rm.ACCEPT:
            filled += 1
    tb.reply_override = None
    await tb.quiesce(limit=60000)


async def variant(tb, wire, rx, delay):
    """Send the ACK delay cycles after the retransmission's start block is taken."""
    sender = tb.model.sessions[SENDER]
    first = order(tb, SENDER)
    if await wait_done(tb, first) != rm.COMMITTED:
        tb.error(f"delay {delay}: sender order {rm.outcome_name(first.outcome)}")
        return None
    await tb.until(lambda: first.frame is not None, 3000, "first copy of the order")
    seen = {}

    def on_block(index, column, cycle):
        if column.kind == "S" and "start" not in seen:
            seen.update(start=cycle, block=index)

    tb.on_tx_block.append(on_block)
    await tb.until(lambda: "start" in seen, 20000, "retransmission by RTO")
    tb.on_tx_block.remove(on_block)
    await tb.cycles(delay)
    handle = rx.send(tb.peer.segment(SENDER), ack=(SENDER, tb.peer.sessions[SENDER].rcv_nxt))

    # the reusing session gets the cells only once the retransmission has ended
    tb.reply_override = {rm.ACCEPT, rm.POOL}
    reused = None
    for _ in range(4000):
        armed = order(tb, REUSER)
        if await wait_reply(tb, armed) == rm.ACCEPT:
            reused = armed
            break
    tb.reply_override = None
    await tb.until(lambda: [f for f in tb.tx_frames if f.start_block == seen["block"]], 3000,
                   "end of the retransmission")
    frame = [f for f in tb.tx_frames if f.start_block == seen["block"]][0]
    copy = [f for f in wire.frames if f.start == frame.start_cycle][0]
    arrived = await rx.arrived(handle)
    end_load = tb.take_cycles[frame.end_block] - 1
    if copy.ports != (sender.local_port, sender.peer_port) or copy.seq != first.seq:
        tb.error(f"delay {delay}: the frame after the first copy is not its retransmission: {copy}")
    if not copy.good or copy.payload != first.message():
        tb.error(f"delay {delay}: retransmission ended {copy.status} with {len(copy.payload)} bytes")
    if reused is None:
        tb.error(f"delay {delay}: the cells never came back after the ACK")
        return None
    if reused.arm_cycle < end_load:
        tb.error(f"delay {delay}: arm in cycle {reused.arm_cycle} got the cells before the retransmission "
                 f"loaded its terminate block in cycle {end_load}")
    if await wait_done(tb, reused) != rm.COMMITTED:
        tb.error(f"delay {delay}: order on the freed cells {rm.outcome_name(reused.outcome)}")
    await tb.until(lambda: reused.frame is not None, 3000, "order on the freed cells")
    tb.peer.send_ack(REUSER)
    await tb.poll(rm.POOL_FREE, 0x3FF, 4, limit=3000)
    tb.cover(f"ACK {'before' if arrived < end_load else 'after'} the retransmission ends")
    record = {"delay": delay, "retransmission_start": frame.start_cycle, "terminate_load": end_load,
              "ack_arrived": arrived, "cells_reused_at": reused.arm_cycle}
    tb.log.info("ACK during retransmission: %s", record)
    return record


async def bench(dut, speed_25g, phase, label):
    tb = await bench_setup(dut, f"corner_ack_retransmit_{label}", speed_25g=speed_25g, tx_phase=phase,
                           sessions=(SENDER, FILLER, REUSER), session_config=session_config, rx_offset=0,
                           tick_period=TICK_PERIOD, templates=templates(), seed=100 + phase + 10 * speed_25g,
                           watchdog=200_000)
    wire = WireLog(tb)
    rx = RxWatch(tb)
    tb.peer.ack_policy = "none"
    await fill_pool(tb)
    free = (await tb.read(rm.POOL_FREE)) & 0x3FF
    if free != 4:
        tb.error(f"POOL_FREE {free} with the filler holding its cells, expected 4")
    frame_cycles = 80 * (1 if speed_25g else 5) // 2
    records = []
    for step in range(6):
        result = await variant(tb, wire, rx, step * frame_cycles // 4)
        if result:
            records.append(result)
    inside = [r for r in records if r["ack_arrived"] < r["terminate_load"]]
    if len(inside) < 3:
        tb.error(f"only {len(inside)} ACKs arrived while the retransmission was on the wire")
    tb.record(cases=records, acks_inside_retransmission=len(inside))

    # the filler's ACK returns every cell
    tb.peer.send_ack(FILLER)
    await tb.cycles(3000)
    for index in (SENDER, FILLER, REUSER):
        await tb.check_snapshot(index)
    await check_quiet_state(tb, SENDER, label)
    if tb.model.pool_free != 512:
        tb.error(f"model pool {tb.model.pool_free} at the end, expected 512")
    cover_phases(tb, (1, 4), "two 10G phases")
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_corner_ack_retransmit(dut):
    await each_speed(dut, bench, phases=(1, 4))
