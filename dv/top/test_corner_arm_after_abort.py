"""Arm in the cycles right after an abort, before the aborted order's start block and on the wire."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import wait_done, wait_reply, wait_start
from scenarios.corner import bench_setup, check_quiet_state, each_speed, load_of, pattern_position

# 10G strobe phases whose bench saw its own order frames
PHASES_SEEN = set()


def cover_phases(tb, phases, name):
    if not tb.speed_25g and tb.cover_hits["order frame 10G"]:
        PHASES_SEEN.add(tb.tx_phase)
        if PHASES_SEEN >= set(phases):
            tb.cover(name)


GAPS = (0, 1, 2, 3, 4)
DELAYS_10G = (0, 1, 2, 3, 4)


def templates():
    return {0: Template(bytes((5 * i) & 0xFF for i in range(64)), [(20, 4)], 62, 0x0F0F),
            1: Template(bytes((3 * i) & 0xFF for i in range(512)), [(100, 8)], 300, 0x1111)}


async def ahead_frame(tb):
    """A committed 512-byte order of session 1; returns the load cycle of its terminate block."""
    ahead = tb.arm(1, 1)
    tb.late(ahead, 0, 0x5A, at=ahead.arm_cycle + 2)
    tb.commit(ahead, at=ahead.arm_cycle + 2)
    await tb.until(lambda: ahead.start_take is not None, 400, "start of the frame ahead")
    header = tb.model.sessions[1].header_length
    return load_of(tb, ahead, tb.model.templates[1].terminate_block(ahead.lane, header))



async def case(tb, where, shift, gap, refused, positions, delay=0):
    """Abort the undecided order of session 0, then arm gap cycles after the abort.

    On the wire the abort comes delay cycles after the cycle following the start take, so
    that at 10G it meets every position of the request pattern."""
    if where == "waiting":
        end_load = await ahead_frame(tb)
    first = tb.arm(0, 0)
    tb.late(first, 0, 0x0102030405060708, at=first.arm_cycle + 2)
    if await wait_reply(tb, first) != rm.ACCEPT:
        tb.error(f"{where}: first arm refused {rm.REPLY_NAMES[first.reply]}")
        return
    if where == "wire":
        await wait_start(tb, first)
        abort_at = tb.cycle + 2 + delay
    else:
        # Around the end of the frame ahead, where the waiting order's start block falls due
        abort_at = max(tb.cycle + 1, end_load + shift)
    tb.abort(first, at=abort_at)
    second = tb.arm(0, 0, at=abort_at + gap)
    tb.late(second, 0, 0x1111 * (gap + 1), at=second.arm_cycle + 2)
    tb.commit(second, at=second.arm_cycle + 3)
    await tb.until(lambda: tb.cycle >= second.arm_cycle, 400, "second arm")
    code = await wait_reply(tb, second)
    if await wait_done(tb, first) != rm.ABORTED:
        tb.error(f"{where}: first order {rm.outcome_name(first.outcome)}, expected ABORTED")
    started = first.frame_start is not None
    await tb.until(lambda: tb.take_cycles[-1] > abort_at + 8, 40, "takes after the abort")
    positions.setdefault((where, gap), set()).add(pattern_position(tb, abort_at))
    if code != rm.ACCEPT:
        refused.append({"where": where, "abort_vs_frame_end": shift if where == "waiting" else None,
                        "delay": delay, "gap": gap, "aborted_order_started": started,
                        "takes_after_abort": pattern_position(tb, abort_at)})
    elif await wait_done(tb, second) != rm.COMMITTED:
        tb.error(f"{where}, arm {gap} cycles after the abort: {rm.outcome_name(second.outcome)}")
    await tb.quiesce()


async def bench(dut, speed_25g, phase, label):
    tb = await bench_setup(dut, f"corner_arm_after_abort_{label}", speed_25g=speed_25g, tx_phase=phase,
                              sessions=(0, 1), templates=templates(), seed=60 + phase + 10 * speed_25g)
    refused = []
    positions = {}
    for gap in GAPS:
        for delay in (0,) if speed_25g else DELAYS_10G:
            await case(tb, "wire", None, gap, refused, positions, delay)
        for shift in range(-6, 3):
            await case(tb, "waiting", shift, gap, refused, positions)
    tb.record(refused_after_abort=refused,
              abort_positions={f"{where}, gap {gap}": sorted(seen) for (where, gap), seen in positions.items()})
    if not speed_25g:
        for (where, gap), seen in positions.items():
            if len(seen) != 5:
                tb.error(f"{label}: abort {where}, arm {gap} cycles later, met {len(seen)} positions of the "
                         f"request pattern ({sorted(seen)}), expected all five")
        cases = {(where, gap) for where in ("wire", "waiting") for gap in GAPS}
        if set(positions) == cases and all(len(seen) == 5 for seen in positions.values()):
            tb.cover("every position of the pattern for the abort")
    for entry in refused:
        tb.log.info("arm refused BUSY after an abort: %s", entry)
    await tb.cycles(1500)
    await check_quiet_state(tb, 0, label)
    cover_phases(tb, (0, 2), "two 10G phases")
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_corner_arm_after_abort(dut):
    await each_speed(dut, bench, phases=(0, 2))

