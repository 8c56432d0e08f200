"""An order armed in the cycle a waiting order is aborted, around the end of the frame ahead, at 25G and 10G."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import wait_done, wait_reply
from scenarios.corner import bench_setup, each_speed, load_of, pattern_position

SESSION = 0
AHEAD = 0
WAITING = 1
SHIFTS = range(-6, 7)
ARM_OFFSETS = (0, 1, 2, 3, 4)
LIMIT_10G = 3


def templates():
    return {AHEAD: Template(bytes((9 * k + 1) & 0xFF for k in range(96)), [], None, 0),
            WAITING: Template(bytes((5 * k + 2) & 0xFF for k in range(64)), [(10, 4)], 62, 0x0202)}


def first_allowed_block(frame, lane):
    """First block in which a start in lane may follow frame (Gearbox interface, Transmit)."""
    if frame.status == "good":
        last = frame.start_lane + 8 + len(frame.data) - 1
        block, fcs_lane = frame.start_block + last // 8, last % 8
    else:
        # an error block counts as a terminate character in lane 7
        block, fcs_lane = frame.end_block, 6
    return block - (-(13 + fcs_lane - lane) // 8)


async def case(tb, arm_offset, shift, results, failures):
    """Frame ahead armed at arm_offset in the request pattern, abort and arm shift cycles from its terminate load."""
    header = tb.model.sessions[SESSION].header_length
    while (tb.cycle + 1 + tb.tx_phase) % 5 != arm_offset:
        await tb.cycles(1)
    ahead = tb.arm(SESSION, AHEAD)
    tb.commit(ahead, at=ahead.arm_cycle + 2)
    await tb.until(lambda: ahead.start_take is not None, 400, "start of the frame ahead")
    terminate_load = load_of(tb, ahead, tb.model.templates[AHEAD].terminate_block(ahead.lane, header))

    waiting = tb.arm(SESSION, WAITING)
    t = terminate_load + shift
    if t < waiting.arm_cycle + 2:
        tb.error(f"shift {shift}: abort cycle {t} comes before the waiting order can be aborted")
        return
    tb.abort(waiting, at=t)
    order = tb.arm(SESSION, WAITING, at=t)
    tb.late(order, 0, 0x0A0B0C00 + (shift & 0xFF), at=t + 2)
    tb.commit(order, at=t + 2)
    if await wait_reply(tb, waiting) != rm.ACCEPT:
        tb.error(f"shift {shift}: waiting order refused {rm.REPLY_NAMES[waiting.reply]}")
    if await wait_reply(tb, order, limit=400) != rm.ACCEPT:
        tb.error(f"shift {shift}: order armed in the abort cycle refused {rm.REPLY_NAMES[order.reply]}")
        await tb.quiesce()
        return
    await wait_done(tb, waiting)
    if await wait_done(tb, order) != rm.COMMITTED:
        tb.error(f"shift {shift}: order armed in the abort cycle ended {rm.outcome_name(order.outcome)}")
    await tb.until(lambda: order.frame is not None, 2000, "frame of the order armed in the abort cycle")
    await tb.quiesce()

    # The start is bounded by the arm and by the gap after the last frame before it.
    before = [f for f in tb.tx_frames if f.end_block is not None and f.end_block < order.frame_start]
    previous = max(before, key=lambda f: f.end_block)
    allowed = tb.take_cycles[first_allowed_block(previous, order.lane)]
    by_arm = tb.take_cycle_at_or_after(t + 2)
    expected = max(by_arm, allowed)
    seen = order.start_take
    first_take = tb.take_cycle_at_or_after(t)
    waiting_started = waiting.frame_start is not None
    # The waiting order was dropped in the cycle before its own start slot when the slot the gap
    # rule gives the new order, which is the waiting order's, is the first take at or after t+2.
    dropped_at_slot = not waiting_started and allowed == by_arm
    entry = {"arm_offset": arm_offset, "shift": shift, "abort_and_arm": t, "terminate_load": terminate_load, "expected_take": expected,
             "seen_take": seen, "after_first_take": seen - first_take, "gap_bound": allowed > by_arm,
             "waiting_order_started": waiting_started, "dropped_at_its_slot": dropped_at_slot,
             "takes_after_t": pattern_position(tb, t)}
    results.append(entry)
    if seen != expected:
        text = (f"{tb.results['speed']} phase {tb.tx_phase}, frame ahead armed at offset {arm_offset}, "
                f"abort and arm in cycle {t} ({shift:+d} from the "
                f"load of the terminate block ahead, waiting order {'started' if waiting_started else 'dropped'}): "
                f"start block taken in cycle {seen}, expected {expected} "
                f"({'gap after the frame ahead' if allowed > by_arm else 'first take at or after t+2'})")
        if not tb.speed_25g and allowed <= by_arm:
            text += f", {seen - first_take} cycles after the first take at or after t (limit {LIMIT_10G})"
        failures.append(text)
        tb.error(text)
    else:
        tb.cover(f"order armed in the abort cycle of a waiting order {'started' if waiting_started else 'dropped'}")


async def bench(dut, speed_25g, phase, label):
    tb = await bench_setup(dut, f"abort_rearm_{label}", speed_25g=speed_25g, tx_phase=phase,
                           sessions=(SESSION,), templates=templates(), seed=110 + phase + 10 * speed_25g)
    results = []
    failures = []
    for arm_offset in ARM_OFFSETS if not speed_25g else (0,):
        for shift in SHIFTS:
            await case(tb, arm_offset, shift, results, failures)
    # Every position of the request pattern must have met an abort right before the waiting order's slot.
    positions = sorted({entry["takes_after_t"] for entry in results if entry["dropped_at_its_slot"]})
    tb.record(cases=results, positions_dropped_at_slot=positions)
    if not speed_25g and len(positions) != 5:
        text = (f"{label}: an abort right before the waiting order's slot met {len(positions)} positions of the "
                f"request pattern ({positions}), expected all five")
        failures.append(text)
        tb.error(text)
    elif not speed_25g:
        tb.cover("every position of the pattern at 10G")
    for text in failures:
        dut._log.error("%s", text)
    await tb.cycles(600)
    tb.check_streams()
    tb.finish(tshark=True)


@cocotb.test()
async def test_abort_rearm(dut):
    await each_speed(dut, bench)
