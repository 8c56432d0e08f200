"""Late words around their deadline, in the cycles without a strobe at 10G and on either side of them."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import check_error_block, wait_done, wait_reply
from scenarios.corner import bench_setup, check_quiet_state, each_speed, load_of, strobe

# 10G strobe phases whose bench saw its own order frames
PHASES_SEEN = set()


def cover_phases(tb, phases, name):
    if not tb.speed_25g and tb.cover_hits["order frame 10G"]:
        PHASES_SEEN.add(tb.tx_phase)
        if PHASES_SEEN >= set(phases):
            tb.cover(name)


# A word in the cycle before its block's load makes it; offsets are counted from that cycle. At 10G
# offsets 2 and 3 put a missing word in the cycles without a strobe after that load.
OFFSETS = (-4, -3, -2, -1, 0, 1, 2, 3)


def templates():
    body = bytes((17 * i + 2) & 0xFF for i in range(128))
    return {
        # fields in three consecutive blocks, lane-aligned
        0: Template(body, [(42, 4), (50, 4), (58, 4)], 100, 0x6060),
        # one 8-byte field that must cross a block boundary
        1: Template(body[:96], [(45, 8)], 80, 0x7070),
    }


async def probe(tb, template_index, field, offset, tally):
    """Every field early except one, whose word comes offset cycles after its last good cycle."""
    template = tb.model.templates[template_index]
    header = tb.model.sessions[0].header_length
    # the arm in any cycle of the strobe pattern
    await tb.cycles(tb.rng.randrange(5))
    order = tb.arm(0, template_index)
    t = order.arm_cycle
    for index in range(len(template.late)):
        if index != field:
            tb.late(order, index, tb.rng.getrandbits(64), at=t + 2 + index)
    tb.commit(order, at=t + 2)
    if await wait_reply(tb, order) != rm.ACCEPT:
        tb.error(f"arm refused {rm.REPLY_NAMES[order.reply]}")
        return
    await tb.until(lambda: order.start_take is not None, 400, "start of the order")
    block = template.field_block(field, order.lane, header)
    deadline = load_of(tb, order, block) - 1
    word_at = deadline + offset
    if word_at <= tb.cycle:
        tb.error(f"field {field} block {block}: word cycle {word_at} already past")
        return
    tb.late(order, field, tb.rng.getrandbits(64), at=word_at)
    outcome = await wait_done(tb, order)
    expected = rm.COMMITTED if offset <= 0 else rm.LATE_MISS
    gap = not strobe(tb, word_at)
    key = f"{'gap' if gap else 'strobe'}_{rm.outcome_name(outcome)}"
    tally[key] = tally.get(key, 0) + 1
    if not tb.speed_25g:
        tb.cover(f"late word in a cycle {'without' if gap else 'with'} a strobe")
    if outcome != expected:
        tb.error(f"template {template_index} field {field}: word {offset:+d} from its deadline "
                 f"({'no strobe' if gap else 'strobe'} in that cycle) gave {rm.outcome_name(outcome)}")
    await tb.quiesce()
    check_error_block(tb, order)
    if outcome == rm.COMMITTED and order.frame is not None:
        take = tb.take_cycles[order.frame.start_block + block]
        tb.latency["late_to_block"].append((take - word_at, {"field": field, "offset": offset}))
        if offset == 0 and take - word_at != 2:
            tb.error(f"word at its deadline reached its block {take - word_at} cycles later, expected 2")


async def bench(dut, speed_25g, phase, label):
    tb = await bench_setup(dut, f"corner_strobe_gap_{label}", speed_25g=speed_25g, tx_phase=phase,
                           templates=templates(), seed=90 + phase + 10 * speed_25g)
    tally = {}
    for template_index, fields in ((0, (0, 1, 2)), (1, (0,))):
        for field in fields:
            for offset in OFFSETS:
                await probe(tb, template_index, field, offset, tally)
    await tb.cycles(1500)
    await check_quiet_state(tb, 0, label)
    tb.record(words=tally)
    tb.log.info("late words by cycle kind and outcome: %s", tally)
    if not speed_25g and not (tally.get("gap_COMMITTED") and tally.get("gap_LATE_MISS")):
        tb.error(f"no word in a cycle without a strobe both made and missed its block: {tally}")
    cover_phases(tb, (0, 1, 2, 3, 4), "all five 10G phases")
    tb.check_streams()
    tb.finish(tshark=True)


@cocotb.test()
async def test_corner_strobe_gap(dut):
    await each_speed(dut, bench)
