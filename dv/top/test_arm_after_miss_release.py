"""Arms around the cycle in which an order ends by a late miss or a missing commit, on a full quota and a full pool."""

import cocotb

from env import regmap as rm
from env.tb import nth_take, standard_setup, wait_done, wait_reply
from scenarios.corner import pattern_position
from test_arm_after_abort_release import (ABORTED_SESSION, ARM_SESSION, FILL_SESSION, HELD_CELLS, ONE_CELL,
                                          QUOTA_SESSION, TOP_UP_SESSION, fill_pool, session_config, templates)

KINDS = ("late miss", "missing commit")
GAPS = (-1, 0, 1, 2)
OFFSETS_10G = (0, 1, 2, 3, 4)


def expected_code(gap, refusal):
    """The specification times only an abort's release: its cells count as free from the cycle
    after the abort. A late miss or missing commit settles in the load cycle of its error block,
    so by that rule the order is undecided before that cycle, its cells are still held in it,
    and they are free from the cycle after it."""
    if gap < 0:
        return rm.BUSY
    return refusal if gap == 0 else rm.ACCEPT


def error_block_load(tb, order, kind):
    """Load cycle of the block the order's outcome replaces with an error block."""
    session = tb.model.sessions[order.session]
    template = order.template
    header = session.header_length
    if kind == "late miss":
        block = template.due_block(0, order.lane, header)
    else:
        block = template.terminate_block(order.lane, header)
    return nth_take(tb, order.start_take, block) - 1


async def miss_then_arm(tb, first_session, second_session, kind, gap, commit_second, offset=None):
    """Arm a one-cell order that ends by kind, and arm again gap cycles from its error block's load.

    Returns the first order, the second, and the load cycle of the error block."""
    if offset is not None:
        while (tb.cycle + 1 + tb.tx_phase) % 5 != offset:
            await tb.cycles(1)
    first = tb.arm(first_session, ONE_CELL)
    a = first.arm_cycle
    if kind == "late miss":
        tb.commit(first, at=a + 3)
    else:
        tb.late(first, 0, 0x01020304, at=a + 2)
    if await wait_reply(tb, first) != rm.ACCEPT:
        tb.error(f"{kind}: first arm of session {first_session} refused {rm.REPLY_NAMES[first.reply]}")
        return first, None, None
    await tb.until(lambda: first.start_take is not None, 400, f"{kind}: start of the first order")
    load = error_block_load(tb, first, kind)
    arm_at = load + gap
    if arm_at <= tb.cycle:
        tb.error(f"{kind}: the arm for cycle {arm_at} cannot be placed any more in cycle {tb.cycle}")
        return first, None, load
    tb.reply_override = set(range(16))
    second = tb.arm(second_session, ONE_CELL, at=arm_at)
    t = second.arm_cycle
    tb.late(second, 0, 0x10203040 + gap, at=t + 2)
    if commit_second:
        tb.commit(second, at=t + 3)
    else:
        tb.abort(second, at=t + 5)
    await wait_reply(tb, second, limit=arm_at - tb.cycle + 10)
    tb.reply_override = None
    outcome = await wait_done(tb, first)
    wanted = rm.LATE_MISS if kind == "late miss" else rm.NO_COMMIT
    if outcome != wanted:
        tb.error(f"{kind}: first order ended {rm.outcome_name(outcome)}, expected {rm.OUTCOME_NAMES[wanted]}")
    await tb.until(lambda: first.frame is not None, 400, f"{kind}: end of the first order's frame")
    seen = tb.take_cycles[first.frame.end_block] - 1
    if seen != load:
        tb.error(f"{kind}: error block loaded in cycle {seen}, expected {load}")
    if second.reply == rm.ACCEPT:
        await wait_done(tb, second)
    await tb.until(lambda: tb.take_cycles[-1] > load + 8, 40, "takes after the error block")
    return first, second, load


def note(tb, results, label, kind, first, second, load, expected):
    if second is None:
        return
    results[label] = {"reply": rm.REPLY_NAMES[second.reply], "expected": rm.REPLY_NAMES[expected],
                      "error_block_load": load, "arm": second.arm_cycle,
                      "takes_after_load": pattern_position(tb, load)}
    if second.reply != expected:
        tb.error(f"{label}: reply {rm.REPLY_NAMES[second.reply]} ({second.reply}), expected "
                 f"{rm.REPLY_NAMES[expected]} ({expected}) (first order {kind}, its error block loaded in cycle "
                 f"{load}, arm in cycle {second.arm_cycle})")
    elif second.reply == rm.ACCEPT:
        tb.cover(f"arm on the cells that a {kind} just released")


async def quota_case(tb, results, offsets):
    """Session at quota 1: the first order's cell is the only one it may hold."""
    for kind in KINDS:
        for gap in GAPS:
            for offset in offsets:
                first, second, load = await miss_then_arm(tb, QUOTA_SESSION, QUOTA_SESSION, kind, gap,
                                                          commit_second=True, offset=offset)
                label = f"quota 1, {kind}, arm {gap:+d} cycles from the error block's load"
                if offset is not None:
                    label += f", first arm at pattern offset {offset}"
                note(tb, results, label, kind, first, second, load, expected_code(gap, rm.QUOTA))
                await tb.until(lambda: tb.model.sessions[QUOTA_SESSION].cells == 0 and not tb.rx_columns,
                               4000, "ACK of the session's order")
                await tb.quiesce()


async def pool_case(tb, results, offsets):
    """One free cell: the arm needs the cell that the first order held."""
    await fill_pool(tb, HELD_CELLS)
    free = await tb.read(rm.POOL_FREE) & 0x3FF
    if free != 512 - HELD_CELLS or tb.model.pool_free != free:
        tb.error(f"POOL_FREE {free}, model {tb.model.pool_free}, expected {512 - HELD_CELLS}")
        return
    for kind in KINDS:
        for gap in GAPS:
            for offset in offsets:
                first, second, load = await miss_then_arm(tb, ABORTED_SESSION, ARM_SESSION, kind, gap,
                                                          commit_second=False, offset=offset)
                label = f"one cell free, {kind}, arm {gap:+d} cycles from the error block's load"
                if offset is not None:
                    label += f", first arm at pattern offset {offset}"
                note(tb, results, label, kind, first, second, load, expected_code(gap, rm.POOL))
                await tb.quiesce()
                free = await tb.read(rm.POOL_FREE) & 0x3FF
                if free != 512 - HELD_CELLS:
                    tb.error(f"{label}: POOL_FREE {free} afterwards, expected {512 - HELD_CELLS}")


async def run(dut, name, speed_25g, offsets, seed):
    tb = await standard_setup(dut, name, seed=seed, templates=templates(), speed_25g=speed_25g,
                              sessions=(QUOTA_SESSION, ABORTED_SESSION, ARM_SESSION, FILL_SESSION, TOP_UP_SESSION),
                              session_config=session_config)
    results = {}
    await quota_case(tb, results, offsets)
    await tb.check_snapshot(QUOTA_SESSION)
    await pool_case(tb, results, offsets)
    for index in (ABORTED_SESSION, ARM_SESSION):
        await tb.check_snapshot(index)
    tb.record(replies=results)
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_arm_after_miss_release(dut):
    await run(dut, "arm_after_miss_release", True, (None,), 85)


@cocotb.test()
async def test_arm_after_miss_release_10g(dut):
    """The same at 10G, with the first arm at each offset of the request pattern."""
    await run(dut, "arm_after_miss_release_10g", False, OFFSETS_10G, 86)
