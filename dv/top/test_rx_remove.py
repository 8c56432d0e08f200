"""Removes that wait for queued payload run in the background while other sessions' commands complete."""

import cocotb

from env import regmap as rm
from env.model import Session, Template
from env.tb import simple_order, standard_setup, wait_done
from scenarios.control import model_removed, pool_free, state
from scenarios.wire import RxWatch

COMMAND_LIMIT = 64
SESSIONS = (1, 2, 3, 5, 6)


def delivered(tb, index):
    return b"".join(d for u, d, _ in tb.payload_packets if u == index)


COMMANDS = (rm.CMD_ACTIVATE, rm.CMD_DRAIN, rm.CMD_FREEZE, rm.CMD_REMOVE, rm.CMD_SNAPSHOT)


async def timed_command(tb, op, index, label, refused=False, done=None):
    """Write a session command and check that busy clears within the limit, with the refusal expected.

    A command that completes within the limit as expected is added to done."""
    await tb.write(rm.SESSION_CMD, op | index << 8)
    written = tb.cycle
    while True:
        asked = tb.cycle
        status = await tb.read(rm.SESSION_CMD_STATUS)
        if not status & 1:
            break
        if asked > written + COMMAND_LIMIT:
            tb.error(f"{label}: SESSION_CMD still busy {asked - written} cycles after the write")
            status = await tb.poll(rm.SESSION_CMD_STATUS, 1, 0, limit=20000)
            break
    if bool(status & 2) != refused:
        tb.error(f"{label}: command {'not ' if refused else ''}refused (SESSION_CMD_STATUS {status:#x})")
    elif done is not None and asked <= written + COMMAND_LIMIT:
        done.add(op)
    return tb.cycle - written


async def expect_state(tb, index, wanted, label):
    current, _ = await state(tb, index)
    if current != wanted:
        tb.error(f"{label}: session {index} in state {current}, expected {wanted}")
    return current


@cocotb.test()
async def test_rx_remove_background(dut):
    tb = await standard_setup(dut, "rx_remove_background", sessions=SESSIONS, seed=48, rx_offset=0, tick_period=256,
                              templates={0: Template(bytes(range(64)), [(8, 4)], 40, 0x3131)}, watchdog=80_000)
    rx = RxWatch(tb)
    times = {}

    # payload of sessions 5 and 6 queued on the stream, and a held segment of session 6
    tb.payload_ready = 0.0
    queued = {5: bytes((k * 3) & 0xFF for k in range(300)), 6: bytes((k * 5 + 1) & 0xFF for k in range(300))}
    for index, payload in queued.items():
        last = rx.send(tb.peer.send_data(index, payload))
    skipped = tb.peer.send_data(6, bytes(40))
    last = rx.send(tb.peer.send_data(6, bytes(range(40))))
    await rx.arrived(last)
    await tb.cycles(200)
    del skipped

    # drain 5, then remove it; the remove completes at once and the session waits in DRAINED
    times["drain 5"] = await timed_command(tb, rm.CMD_DRAIN, 5, "drain of session 5")
    await tb.poll(rm.session_state(5), 7, rm.STATE_DRAINED, limit=3000)
    tb.model.sessions[5].state = rm.STATE_DRAINED
    times["remove 5"] = await timed_command(tb, rm.CMD_REMOVE, 5, "remove of session 5")
    await expect_state(tb, 5, rm.STATE_DRAINED, "remove waiting on payload")
    waiting = set()

    # commands for other sessions complete meanwhile
    times["snapshot 1"] = await timed_command(tb, rm.CMD_SNAPSHOT, 1, "snapshot of session 1", done=waiting)
    snap_session = await tb.read(rm.SNAP_SESSION)
    if snap_session & 0x1F != 1:
        tb.error(f"SNAP_SESSION {snap_session} after a snapshot of session 1")
    fresh = Session(7, rto=2_000_000, quota=64)
    for address, value in fresh.staging():
        await tb.write(address, value)
    times["activate 7"] = await timed_command(tb, rm.CMD_ACTIVATE, 7, "activation of session 7", done=waiting)
    await expect_state(tb, 7, rm.STATE_ACTIVE, "activation during a waiting remove")
    fresh.state = rm.STATE_ACTIVE
    tb.model.sessions[7] = fresh
    tb.peer.attach(fresh)
    times["freeze 6"] = await timed_command(tb, rm.CMD_FREEZE, 6, "freeze of session 6", done=waiting)
    await expect_state(tb, 6, rm.STATE_FROZEN, "freeze during a waiting remove")
    tb.model.sessions[6].state = rm.STATE_FROZEN
    times["remove 6"] = await timed_command(tb, rm.CMD_REMOVE, 6, "remove of session 6", done=waiting)
    await expect_state(tb, 6, rm.STATE_FROZEN, "second remove waiting on payload")
    times["drain 2"] = await timed_command(tb, rm.CMD_DRAIN, 2, "drain of session 2", done=waiting)
    await tb.poll(rm.session_state(2), 7, rm.STATE_DRAINED, limit=3000)
    tb.model.sessions[2].state = rm.STATE_DRAINED

    # the waiting session refuses activate and drain, takes a second remove, and freezes
    times["activate 5"] = await timed_command(tb, rm.CMD_ACTIVATE, 5, "activate of a removing session",
                                              refused=True, done=waiting)
    times["drain 5 again"] = await timed_command(tb, rm.CMD_DRAIN, 5, "drain of a removing session", refused=True,
                                                 done=waiting)
    times["remove 5 again"] = await timed_command(tb, rm.CMD_REMOVE, 5, "second remove of session 5", done=waiting)
    await expect_state(tb, 5, rm.STATE_DRAINED, "second remove")
    times["freeze 5"] = await timed_command(tb, rm.CMD_FREEZE, 5, "freeze of a removing session", done=waiting)
    await expect_state(tb, 5, rm.STATE_FROZEN, "freeze of a removing DRAINED session")
    tb.model.sessions[5].state = rm.STATE_FROZEN

    # orders go on meanwhile, and the new session takes data
    order = await simple_order(tb, 3, 0)
    if await wait_done(tb, order) != rm.COMMITTED:
        tb.error(f"order during the waiting removes ended {rm.outcome_name(order.outcome)}")
    order = await simple_order(tb, 7, 0)
    await wait_done(tb, order)
    await tb.cycles(600)
    still_waiting = 0
    for index in (5, 6):
        current, _ = await state(tb, index)
        if current == rm.STATE_FREE:
            tb.error(f"session {index} became FREE with its payload still queued")
        else:
            still_waiting += 1
    if still_waiting == 2:
        tb.cover("two removes waiting at once")
        if waiting >= set(COMMANDS):
            tb.cover("every command during the wait")

    # the strategy takes the payload, and both removes finish
    tb.payload_ready = 1.0
    for index in (5, 6):
        await tb.poll(rm.session_state(index), 7, rm.STATE_FREE, limit=4000)
        model_removed(tb, index)
        if delivered(tb, index) != queued[index]:
            tb.error(f"session {index}: {len(delivered(tb, index))} payload bytes taken, {len(queued[index])} queued")
    await tb.quiesce()
    await tb.cycles(600)
    free = await pool_free(tb)
    if free != tb.model.pool_free:
        tb.error(f"POOL_FREE {free} after the removes, model {tb.model.pool_free}")

    # the slots take new connections
    for index in (5, 6):
        session = await tb.activate(index, local_port=42000 + index, peer_port=52000 + index,
                                    snd_nxt=0x51000000 + index, rcv_nxt=0x61000000 + index, rto=2_000_000, quota=64)
        payload = bytes([index]) * 100
        await rx.arrived(rx.send(tb.peer.send_data(index, payload)))
        await tb.until(lambda: delivered(tb, index).endswith(payload), 2000, f"payload of the new session {index}")
        del session
    await tb.cycles(400)
    tb.record(command_cycles=times)
    tb.check_streams()
    tb.finish()
