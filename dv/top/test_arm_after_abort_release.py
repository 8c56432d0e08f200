"""Arms 0 to 4 cycles after an abort, on a session at its quota and on a pool with one free cell."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import standard_setup, wait_done, wait_reply
from scenarios.corner import pattern_position

ONE_CELL = 0
FOUR_CELLS = 1
QUOTA_SESSION = 7
FILL_SESSION = 3
TOP_UP_SESSION = 4
ABORTED_SESSION = 1
ARM_SESSION = 2
GAPS = (0, 1, 2, 3, 4)
GAPS_10G = (0, 1, 2)
OFFSETS_10G = (0, 1, 2, 3, 4)
ABORT_AFTER_ARM = (2, 5)
HELD_CELLS = 511


def templates():
    return {ONE_CELL: Template(bytes((7 * k + 3) & 0xFF for k in range(128)), [(10, 4)], 126, 0x0101),
            FOUR_CELLS: Template(bytes((11 * k + 5) & 0xFF for k in range(512)), [], None, 0)}


def session_config(index):
    if index == QUOTA_SESSION:
        return {"quota": 1}
    if index == FILL_SESSION:
        return {"quota": 1023, "snd_wnd": 1 << 20}
    return {"quota": 64}


def expected_code(gap, refusal):
    """An abort's cells count as free from the cycle after the abort, so only the abort cycle refuses."""
    return refusal if gap == 0 else rm.ACCEPT


async def abort_then_arm(tb, first_session, second_session, abort_after, gap, commit_second, offset=None):
    """Arm a one-cell order, abort it abort_after cycles later and arm again gap cycles after the abort.

    With offset, the first arm is placed at that offset of the request pattern, so the abort
    and the second arm fall on every position of it as offset runs from 0 to 4.
    Returns the first and the second order."""
    if offset is not None:
        while (tb.cycle + 1 + tb.tx_phase) % 5 != offset:
            await tb.cycles(1)
    first = tb.arm(first_session, ONE_CELL)
    a = first.arm_cycle
    abort_at = a + abort_after
    tb.abort(first, at=abort_at)
    second = tb.arm(second_session, ONE_CELL, at=abort_at + gap)
    t = second.arm_cycle
    tb.late(second, 0, 0x10203040 + gap, at=t + 2)
    if commit_second:
        tb.commit(second, at=t + 3)
    else:
        tb.abort(second, at=t + 5)
    if await wait_reply(tb, first) != rm.ACCEPT:
        tb.error(f"first arm of session {first_session} refused {rm.REPLY_NAMES[first.reply]}")
    await tb.until(lambda: tb.cycle > t + 2, 40, "second reply")
    outcome = await wait_done(tb, first)
    if outcome is not None and outcome != rm.ABORTED:
        tb.error(f"aborted order ended {rm.outcome_name(outcome)}")
    if second.reply == rm.ACCEPT:
        await wait_done(tb, second)
    await tb.until(lambda: len(tb.take_cycles) and tb.take_cycles[-1] > abort_at + 8, 40, "takes after the abort")
    return first, second


def note_case(tb, results, positions, label, key, first, second, expected):
    """Check and record one arm after an abort, with where the abort fell in the request pattern."""
    position = pattern_position(tb, first.abort_cycle)
    started = first.frame_start is not None
    positions.setdefault(key, set()).add(position)
    results[label] = {"reply": rm.REPLY_NAMES[second.reply], "abort_cycle": first.abort_cycle,
                      "takes_after_abort": position, "aborted_order_started": started}
    if second.reply != expected:
        tb.error(f"{label}: reply {rm.REPLY_NAMES[second.reply]} ({second.reply}), "
                 f"expected {rm.REPLY_NAMES[expected]} (abort in cycle {first.abort_cycle}, next takes "
                 f"{position} cycles later, aborted order {'started' if started else 'dropped'})")
        return False
    return True


def check_positions(tb, positions):
    """At 10G every key must have met all five positions of the request pattern."""
    if tb.speed_25g:
        return
    for key, seen in positions.items():
        if len(seen) != 5:
            tb.error(f"{key}: the abort met {len(seen)} positions of the request pattern ({sorted(seen)}), "
                     f"expected all five")
    if positions and all(len(seen) == 5 for seen in positions.values()):
        tb.cover("every position of the pattern at 10G")


async def quota_case(tb, results, gaps=GAPS, offsets=(None,)):
    """Session at quota 1: the aborted order's cell is the only one it may hold."""
    positions = {}
    for abort_after in ABORT_AFTER_ARM:
        for gap in gaps:
            for offset in offsets:
                first, second = await abort_then_arm(tb, QUOTA_SESSION, QUOTA_SESSION, abort_after, gap,
                                                     commit_second=True, offset=offset)
                expected = expected_code(gap, rm.QUOTA)
                label = f"quota 1, abort at a+{abort_after}, arm {gap} cycles after the abort"
                if offset is not None:
                    label += f", first arm at pattern offset {offset}"
                key = f"quota 1, abort at a+{abort_after}, arm {gap} cycles after the abort"
                if note_case(tb, results, positions, label, key, first, second, expected) and gap:
                    tb.cover("arm on the quota an abort just released")
                # The committed order holds the cell until the peer's ACK returns it.
                await tb.until(lambda: tb.model.sessions[QUOTA_SESSION].cells == 0 and not tb.rx_columns,
                               4000, "ACK of the session's order")
                await tb.quiesce()
    check_positions(tb, positions)


async def fill_pool(tb, held):
    """Committed, unacknowledged messages of other sessions until held cells are in use."""
    tb.peer.ack_policy = "none"
    while tb.model.pool_free - 4 >= 512 - held:
        order = tb.arm(FILL_SESSION, FOUR_CELLS)
        tb.commit(order, at=order.arm_cycle + 2)
        if await wait_reply(tb, order) != rm.ACCEPT:
            tb.error(f"filling arm refused {rm.REPLY_NAMES[order.reply]} with {tb.model.pool_free} cells free")
            return
        await tb.until(lambda: order.start_take is not None, 2000, "start of a filling order")
    while tb.model.pool_free > 512 - held:
        order = tb.arm(TOP_UP_SESSION, ONE_CELL)
        tb.late(order, 0, 0x55, at=order.arm_cycle + 2)
        tb.commit(order, at=order.arm_cycle + 2)
        if await wait_reply(tb, order) != rm.ACCEPT:
            tb.error(f"filling arm refused {rm.REPLY_NAMES[order.reply]} with {tb.model.pool_free} cells free")
            return
        await tb.until(lambda: order.start_take is not None, 2000, "start of a filling order")
    await tb.quiesce()


async def pool_case(tb, results, gaps=GAPS, offsets=(None,)):
    """One free cell: the arm after the abort needs the cell that the abort returned."""
    await fill_pool(tb, HELD_CELLS)
    free = await tb.read(rm.POOL_FREE) & 0x3FF
    results["POOL_FREE with the pool filled"] = free
    if free != 512 - HELD_CELLS or tb.model.pool_free != free:
        tb.error(f"POOL_FREE {free}, model {tb.model.pool_free}, expected {512 - HELD_CELLS}")
        return
    positions = {}
    for abort_after in ABORT_AFTER_ARM:
        for gap in gaps:
            for offset in offsets:
                first, second = await abort_then_arm(tb, ABORTED_SESSION, ARM_SESSION, abort_after, gap,
                                                     commit_second=False, offset=offset)
                expected = expected_code(gap, rm.POOL)
                label = f"one cell free, abort at p+{abort_after}, arm {gap} cycles after the abort"
                if offset is not None:
                    label += f", first arm at pattern offset {offset}"
                key = f"one cell free, abort at p+{abort_after}, arm {gap} cycles after the abort"
                if note_case(tb, results, positions, label, key, first, second, expected) and gap:
                    tb.cover("arm on the pool cell an abort just released")
                await tb.quiesce()
                free = await tb.read(rm.POOL_FREE) & 0x3FF
                if free != 512 - HELD_CELLS:
                    tb.error(f"{label}: POOL_FREE {free} afterwards, expected {512 - HELD_CELLS}")
    check_positions(tb, positions)


async def run(dut, name, speed_25g, gaps, offsets, seed):
    tb = await standard_setup(dut, name, seed=seed, templates=templates(), speed_25g=speed_25g,
                              sessions=(QUOTA_SESSION, ABORTED_SESSION, ARM_SESSION, FILL_SESSION, TOP_UP_SESSION),
                              session_config=session_config)
    results = {}
    await quota_case(tb, results, gaps, offsets)
    await tb.check_snapshot(QUOTA_SESSION)
    await pool_case(tb, results, gaps, offsets)
    for index in (ABORTED_SESSION, ARM_SESSION):
        await tb.check_snapshot(index)
    tb.record(replies=results)
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_arm_after_abort_release(dut):
    await run(dut, "arm_after_abort_release", True, GAPS, (None,), 83)


@cocotb.test()
async def test_arm_after_abort_release_10g(dut):
    """The same at 10G, with the first arm at each offset of the request pattern."""
    await run(dut, "arm_after_abort_release_10g", False, GAPS_10G, OFFSETS_10G, 84)
