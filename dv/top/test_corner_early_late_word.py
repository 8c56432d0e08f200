"""Late words in the arm cycle and the next one are ignored, also when the next order is armed behind them."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import wait_done, wait_reply
from scenarios.corner import bench_setup, check_quiet_state, each_speed

# 10G strobe phases whose bench saw its own order frames
PHASES_SEEN = set()


def cover_phases(tb, phases, name):
    if not tb.speed_25g and tb.cover_hits["order frame 10G"]:
        PHASES_SEEN.add(tb.tx_phase)
        if PHASES_SEEN >= set(phases):
            tb.cover(name)



def templates():
    body = bytes((11 * i + 3) & 0xFF for i in range(512))
    return {0: Template(body[:64], [(10, 4)], 60, 0x2222),
            1: Template(body[:512], [(1, 8), (100, 4), (300, 8), (500, 8)], 509, 0x3333)}


async def bench(dut, speed_25g, phase, label):
    tb = await bench_setup(dut, f"corner_early_late_word_{label}", speed_25g=speed_25g, tx_phase=phase,
                              templates=templates(), seed=70 + phase + 10 * speed_25g)
    ignored_before = await tb.counter("late_duplicate") + await tb.counter("stray_command")
    ignored = 0
    for template_index, before, early, real in [(k, b, e, r) for k in (0, 1) for b in ("committed", "late_miss")
                                                for e in (0, 1) for r in (2, 4, 6)]:
        fields = len(tb.model.templates[template_index].late)
        await tb.cycles(20)
        if before == "late_miss":
            # The order ahead misses its last field, whose word then comes with the next arm.
            ahead = tb.arm(0, template_index)
            for index in range(fields - 1):
                tb.late(ahead, index, tb.rng.getrandbits(64), at=ahead.arm_cycle + 2 + index)
            tb.commit(ahead, at=ahead.arm_cycle + 2)
            if await wait_done(tb, ahead) != rm.LATE_MISS:
                tb.error(f"order ahead: {rm.outcome_name(ahead.outcome)}, expected LATE_MISS")
            await tb.quiesce()
        order = tb.arm(0, template_index)
        t = order.arm_cycle
        # The early word belongs to no order, as a left-over word of a finished order would.
        tb.late(None, fields - 1, 0xBADBADBADBADBAD0 | early, at=t + early)
        ignored += 1
        for index in range(fields):
            tb.late(order, index, tb.rng.getrandbits(64), at=t + real + index)
        tb.commit(order, at=t + real + fields)
        if await wait_reply(tb, order) != rm.ACCEPT:
            tb.error(f"arm refused {rm.REPLY_NAMES[order.reply]}")
            continue
        if await wait_done(tb, order) != rm.COMMITTED:
            tb.error(f"template {template_index} after a {before} order, early word at t+{early}: "
                     f"{rm.outcome_name(order.outcome)}")
        elif fields in (1, 4):
            tb.cover(f"early word with {'one late field' if fields == 1 else 'four late fields'}")
        await tb.quiesce()
    await tb.cycles(1500)
    counted = await tb.counter("late_duplicate") + await tb.counter("stray_command") - ignored_before
    if counted != ignored:
        tb.error(f"late_duplicate and stray_command counted {counted} ignored words, {ignored} sent")
    await check_quiet_state(tb, 0, label)
    cover_phases(tb, (1, 3), "two 10G phases")
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_corner_early_late_word(dut):
    await each_speed(dut, bench, phases=(1, 3))
