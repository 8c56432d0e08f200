"""Teardown cases from the design review: drain, freeze and remove against traffic in flight."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import standard_setup, wait_done, wait_reply
from scenarios.control import command, command_done, command_soon, model_removed, pool_free, state, wait_state
from scenarios.strategy import long_frame
from scenarios.wire import RxWatch, WireLog

SLOT = 5
TICK_PERIOD = 256
RTO_US = 20


def templates():
    return {0: Template(bytes((7 * i) & 0xFF for i in range(512)), [(200, 4)], 400, 0x2222),
            1: Template(bytes(range(64)), [(8, 4)], 40, 0x2222)}


def incarnation(number):
    """Tuple and sequence numbers of the slot's next connection, all different from the last."""
    return dict(local_port=41000 + number, peer_port=51000 + number, snd_nxt=0x30000000 + number * 0x01234567,
                rcv_nxt=0x40000000 + number * 0x00765431, rto=RTO_US, quota=16)


async def setup(dut, name, seed):
    tb = await standard_setup(dut, name, sessions=(1,), seed=seed, rx_offset=0, tick_period=TICK_PERIOD,
                              templates=templates(), session_config=lambda s: {"rto": RTO_US}, watchdog=80_000)
    tb.pool_offset = 0
    return tb, WireLog(tb), RxWatch(tb)


async def activate(tb, number):
    """Activate the slot afresh and check that it kept nothing of its last connection."""
    config = incarnation(number)
    _, generation = await state(tb, SLOT)
    session = await tb.activate(SLOT, **config)
    if session.generation != (generation + 1) & 0xF:
        tb.error(f"generation {session.generation} after activation, was {generation}")
    snap = await tb.snapshot(SLOT)
    expected = {"snd_una": config["snd_nxt"], "snd_nxt": config["snd_nxt"], "rcv_nxt": config["rcv_nxt"], "cells": 0}
    for name, value in expected.items():
        if snap[name] != value:
            tb.error(f"incarnation {number}: SNAP {name} {snap[name]:#x} after activation, expected {value:#x}")
    return session


async def remove(tb, session, wire, label):
    """Remove the slot, then check its cells, its peer stream and the silence of its old tuple."""
    await command(tb, rm.CMD_REMOVE, SLOT)
    if await command_done(tb):
        tb.error(f"{label}: remove refused")
    await wait_state(tb, SLOT, rm.STATE_FREE)
    removed = tb.cycle
    model_removed(tb, SLOT)
    tb.check_streams(sessions=(SLOT,))
    await tb.cycles(300)
    free = await pool_free(tb)
    # A cell lost earlier is reported once, so that each removal is judged on its own cells.
    if free != tb.model.pool_free - tb.pool_offset:
        tb.error(f"{label}: POOL_FREE {free} after remove, model {tb.model.pool_free - tb.pool_offset}")
        tb.pool_offset = tb.model.pool_free - free
        await tb.check_snapshot(1)
    late = [f for f in wire.of(session, since=removed)]
    if late:
        tb.error(f"{label}: {len(late)} frames of the removed connection after its removal, first {late[0]}")
    return removed


async def arm_until_accepted(tb, session, template, commit=True, first_at=None, tries=400):
    """Arm at first_at, then in every cycle until accepted; a refusal the model did not allow is reported."""
    armed = tb.arm(session, template, at=first_at)
    for _ in range(tries):
        t = armed.arm_cycle
        tb.late(armed, 0, 0x0A0B0C0D ^ t, at=t + 2)
        if commit:
            tb.commit(armed, at=t + 3)
        if await wait_reply(tb, armed) == rm.ACCEPT:
            return armed
        armed = tb.arm(session, template)
    raise AssertionError(f"no arm on session {session} accepted in {tries} tries")


async def phase_waiting_undecided(tb, wire, op):
    """An order of the slot is accepted behind a host frame and still undecided when the command lands."""
    arm_at = await long_frame(tb, "host")
    waiting = await arm_until_accepted(tb, SLOT, 1, commit=False, first_at=arm_at)
    waiting.forced_outcome = rm.OUT_SESSION
    record = command_soon(tb, op, SLOT)
    await wait_done(tb, waiting)
    await tb.until(lambda: record["done"] is not None, 200, "command write")
    if waiting.start_take is not None and waiting.start_take <= record["done"]:
        tb.error(f"the waiting order started in cycle {waiting.start_take}, before the command was written, "
                 "so the case was not reached")
    elif waiting.frame_start is not None:
        tb.error(f"{rm.outcome_name(waiting.outcome)} order that waited behind the host frame reached the wire")
    return record, waiting


async def phase_wire_undecided(tb, wire, op):
    armed = await arm_until_accepted(tb, SLOT, 0, commit=False)
    armed.forced_outcome = rm.OUT_SESSION
    await tb.until(lambda: armed.start_take is not None, 100, "start of the undecided order")
    record = command_soon(tb, op, SLOT)
    await wait_done(tb, armed)
    await tb.until(lambda: armed.frame is not None, 400, "end of the cut frame")
    if armed.frame.status != "aborted":
        tb.error(f"undecided order cut by the command ended {armed.frame.status}")
    return record, armed


async def phase_wire_committed(tb, wire, op):
    armed = await arm_until_accepted(tb, SLOT, 0)
    await tb.until(lambda: armed.start_take is not None, 100, "start of the committed order")
    await tb.cycles(4)
    record = command_soon(tb, op, SLOT)
    if await wait_done(tb, armed) != rm.COMMITTED:
        tb.error(f"committed order ended {rm.outcome_name(armed.outcome)}")
    await tb.until(lambda: armed.frame is not None, 400, "end of the committed frame")
    if armed.frame.status != "good":
        tb.error(f"committed order on the wire ended {armed.frame.status} after the command")
    return record, armed


async def phase_unacknowledged(tb, wire, op):
    tb.peer.ack_policy = "none"
    armed = await arm_until_accepted(tb, SLOT, 1)
    await wait_done(tb, armed)
    await tb.until(lambda: armed.frame is not None, 400, "end of the order frame")
    record = command_soon(tb, op, SLOT)
    await tb.cycles(600)
    current, _ = await state(tb, SLOT)
    expected = rm.STATE_DRAINING if op == rm.CMD_DRAIN else rm.STATE_FROZEN
    if current != expected:
        tb.error(f"state {current} with data unacknowledged, expected {expected}")
    tb.peer.ack_policy = "every"
    tb.peer.send_ack(SLOT)
    return record, armed


async def phase_retransmitting(tb, wire, op):
    """The peer loses the order, and the command lands as its retransmission starts."""
    session = tb.model.sessions[SLOT]
    tb.peer.drop_data_frames = 1
    armed = await arm_until_accepted(tb, SLOT, 1)
    await wait_done(tb, armed)
    holder = []

    def on_block(index, column, cycle):
        if column.kind == "S" and not holder and tb.peer.drop_data_frames == 0 and cycle > armed.start_take + 20:
            holder.append(command_soon(tb, op, SLOT))

    tb.on_tx_block.append(on_block)
    await tb.until(lambda: holder, 4 * RTO_US * TICK_PERIOD // 8 + 2000, "retransmission of the lost order")
    tb.on_tx_block.remove(on_block)
    record = holder[0]
    await tb.until(lambda: len(tb.peer.sessions[SLOT].stream) == len(session.committed_bytes), 3000,
                   "retransmitted order at the peer")
    return record, armed


PHASES = [
    ("waiting undecided", phase_waiting_undecided, rm.CMD_DRAIN),
    ("undecided on the wire", phase_wire_undecided, rm.CMD_DRAIN),
    ("committed on the wire", phase_wire_committed, rm.CMD_DRAIN),
    ("sent, unacknowledged", phase_unacknowledged, rm.CMD_DRAIN),
    ("retransmitting", phase_retransmitting, rm.CMD_DRAIN),
    ("undecided on the wire", phase_wire_undecided, rm.CMD_FREEZE),
    ("committed on the wire", phase_wire_committed, rm.CMD_FREEZE),
    ("sent, unacknowledged", phase_unacknowledged, rm.CMD_FREEZE),
    ("retransmitting", phase_retransmitting, rm.CMD_FREEZE),
]


@cocotb.test()
async def test_drain_remove_phases(dut):
    tb, wire, rx = await setup(dut, "drain_remove_phases", 7)
    session = await activate(tb, 0)
    results = []
    for number, (label, phase, op) in enumerate(PHASES, start=1):
        name = f"{'drain' if op == rm.CMD_DRAIN else 'freeze'} {label}"
        record, armed = await phase(tb, wire, op)
        if op == rm.CMD_DRAIN:
            await wait_state(tb, SLOT, rm.STATE_DRAINED, limit=6000)
            tb.model.sessions[SLOT].state = rm.STATE_DRAINED
        else:
            # Remove goes in at once, while the frozen slot may still have a frame on the wire.
            await tb.until(lambda: record.get("done") is not None, 200, "freeze write")
        removed = await remove(tb, session, wire, name)
        results.append((name, rm.outcome_name(armed.outcome), record.get("done"), removed))
        tb.log.info("%s: order %s, command written in cycle %s, removed in cycle %d", *results[-1])
        session = await activate(tb, number)

    # Held out-of-order segments go with the slot: four are held when it is removed, and
    # then seven held for session 1 must all fit in the table of eight.
    ooo_drops = await tb.counter("tcp_rx_ooo_drop")
    for number in range(5):
        frame = tb.peer.send_data(SLOT, bytes([number]) * 100)
        if number:
            last = rx.send(frame)
    await rx.arrived(last)
    await tb.cycles(200)
    await command(tb, rm.CMD_FREEZE, SLOT)
    await command_done(tb)
    await remove(tb, session, wire, "freeze with held segments")
    session = await activate(tb, len(PHASES) + 1)
    segments = [bytes([0x80 + number]) * 100 for number in range(8)]
    frames = [tb.peer.send_data(1, payload) for payload in segments]
    for frame in frames[1:]:
        last = rx.send(frame)
    await rx.arrived(last)
    await tb.cycles(200)
    await rx.arrived(rx.send(frames[0]))
    await tb.cycles(300)
    delivered = b"".join(d for u, d, _ in tb.payload_packets if u == 1)
    dropped = await tb.counter("tcp_rx_ooo_drop") - ooo_drops
    if dropped or delivered != b"".join(segments):
        tb.error(f"after removing a slot with four held segments, {dropped} of seven held segments of session 1 "
                 f"were dropped and {len(delivered)} of {100 * len(segments)} bytes delivered")

    # the last connection works from its own sequence numbers
    last = await arm_until_accepted(tb, SLOT, 1)
    if await wait_done(tb, last) != rm.COMMITTED:
        tb.error(f"order on the fresh connection: {rm.outcome_name(last.outcome)}")
    await tb.quiesce()
    await tb.cycles(600)
    tb.record(phases=[r[:2] for r in results])
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_drain_committed_waiting(dut):
    tb, wire, _ = await setup(dut, "drain_committed_waiting", 15)
    session = await activate(tb, 0)
    # The case as reviewed has order A ahead of B. A host frame ahead of B gives the same
    # committed-and-waiting state by another route.
    plan = [(kind, op) for kind in ("order", "host") for op in (rm.CMD_DRAIN, rm.CMD_FREEZE)]
    for number, (kind, op) in enumerate(plan, start=1):
        name = f"{'drain' if op == rm.CMD_DRAIN else 'freeze'} behind {kind}"
        arm_at = await long_frame(tb, kind)
        waiting = await arm_until_accepted(tb, SLOT, 1, first_at=arm_at)
        await tb.until(lambda: waiting.commit_cycle is not None and tb.cycle > waiting.commit_cycle, 20, "commit of B")
        record = command_soon(tb, op, SLOT)
        if await wait_done(tb, waiting) != rm.COMMITTED:
            tb.error(f"{name}: committed order B ended {rm.outcome_name(waiting.outcome)}")
        await tb.until(lambda: waiting.frame is not None, 600, f"{name}: order B on the wire")
        await tb.until(lambda: record["done"] is not None, 200, f"{name}: command write")
        if waiting.start_take <= record["done"]:
            tb.error(f"{name}: order B started in cycle {waiting.start_take}, before the command was written "
                     f"in cycle {record['done']}, so the case was not reached")
        if op == rm.CMD_DRAIN:
            await wait_state(tb, SLOT, rm.STATE_DRAINED, limit=4000)
            tb.model.sessions[SLOT].state = rm.STATE_DRAINED
        else:
            await wait_state(tb, SLOT, rm.STATE_FROZEN, limit=200)
            await tb.cycles(600)
        copies = [f for f in wire.data(session) if f.seq == waiting.seq]
        if len(copies) != 1:
            tb.error(f"{name}: the peer received order B {len(copies)} times")
        tb.record(**{f"{name} command cycle": record["done"], f"{name} order B start": waiting.start_take})
        await remove(tb, session, wire, name)
        session = await activate(tb, number)
    await tb.quiesce()
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_remove_waits_payload(dut):
    tb, _, rx = await setup(dut, "remove_waits_payload", 16)
    await activate(tb, 0)
    old = bytearray()
    tb.payload_ready = 0.0
    handles = []
    for index in range(3):
        payload = bytes((index * 37 + k) & 0xFF for k in range(300))
        old.extend(payload)
        handles.append(rx.send(tb.peer.send_data(SLOT, payload)))
    await rx.arrived(handles[-1])
    await tb.cycles(200)

    # drain and remove while the payload waits for tready
    await command(tb, rm.CMD_DRAIN, SLOT)
    await command_done(tb)
    await wait_state(tb, SLOT, rm.STATE_DRAINED, limit=3000)
    tb.model.sessions[SLOT].state = rm.STATE_DRAINED
    await command(tb, rm.CMD_REMOVE, SLOT)
    start = tb.cycle
    while tb.cycle - start < 800:
        current, _ = await state(tb, SLOT)
        if current == rm.STATE_FREE:
            tb.error(f"slot became FREE in cycle {tb.cycle} with its payload still queued")
            break
    await tb.cycles(4)
    taken = sum(len(d) for u, d, _ in tb.payload_packets if u == SLOT)
    if taken:
        tb.error(f"{taken} payload bytes moved with tready low")

    # the strategy takes the payload, and only then the slot is free
    tb.payload_ready = 1.0
    await wait_state(tb, SLOT, rm.STATE_FREE, limit=4000)
    free_seen = tb.cycle
    model_removed(tb, SLOT)
    old_packets = [(cycle, d) for u, d, cycle in tb.payload_packets if u == SLOT]
    if b"".join(d for _, d in old_packets) != bytes(old):
        tb.error(f"queued payload {sum(len(d) for _, d in old_packets)} bytes at removal, expected {len(old)}")
    elif old_packets[-1][0] > free_seen:
        tb.error(f"slot was FREE in cycle {free_seen}, before its last payload word left in {old_packets[-1][0]}")

    # the new connection sees only its own bytes
    await activate(tb, 1)
    activated = tb.cycle
    new = bytearray()
    for index in range(2):
        payload = bytes((index * 91 + 5 + k) & 0xFF for k in range(200))
        new.extend(payload)
        rx.send(tb.peer.send_data(SLOT, payload))
    await tb.until(lambda: sum(len(d) for u, d, c in tb.payload_packets if u == SLOT and c > activated) >= len(new),
                   4000, "payload of the new connection")
    after = b"".join(d for u, d, c in tb.payload_packets if u == SLOT and c > activated)
    if after != bytes(new):
        tb.error(f"payload after re-activation is {len(after)} bytes and not the new connection's {len(new)}")
    tb.record(free_seen=free_seen, last_old_payload=old_packets[-1][0] if old_packets else None)
    await tb.cycles(400)
    tb.finish()
