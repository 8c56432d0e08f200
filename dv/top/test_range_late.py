"""Late words exactly at their deadline and one cycle past it, for fields at both ends of the payload."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import check_error_block, nth_take, wait_done, wait_reply, wait_start
from scenarios.ranges import LAYOUTS, body, cover_phase, layout_config, layout_name, message_templates, range_setup

# (template, field): fields that start at byte 0 or end on the byte before a compensation field at the end
DEADLINE_CASES = ((0, 0), (1, 0), (1, 3), (2, 0), (4, 0), (5, 0), (5, 3), (6, 0))
LATE_LIMIT = 2


def anywhere_templates():
    """Late fields ending on the last message byte, and fields after the compensation field.

    A 4-byte field on the last byte starts in lane 4 with a VLAN tag or timestamps alone and in
    lane 0 otherwise, so both lanes are hit for 32 and 512 bytes.
    """
    return {
        0: Template(body(32, 20), [(28, 4)], 0, 0x0000),
        1: Template(body(32, 21), [(24, 8)], 2, 0xFFFF),
        2: Template(body(512, 22), [(508, 4)], 0, 0x1357),
        3: Template(body(512, 23), [(0, 1), (100, 8), (300, 3), (504, 8)], 200, 0x8000),
        # the first field right after the compensation field, in its block
        4: Template(body(32, 24), [(12, 2), (28, 4)], 10, 0x2468),
        # the compensation field first, a field some blocks later and one on the last two bytes
        5: Template(body(512, 25), [(20, 8), (510, 2)], 0, 0x0101),
        # the compensation field across a block boundary in lane 0 without a tag or timestamps
        6: Template(body(32, 26), [(0, 4), (28, 4)], 9, 0x7777),
    }


ANYWHERE_CASES = ((0, 0), (1, 0), (2, 0), (3, 0), (3, 1), (3, 2), (3, 3), (4, 0), (4, 1), (5, 0), (5, 1),
                  (6, 0), (6, 1))


def cover_on_time(tb, template, field):
    """A word at the deadline that committed, by where its field lies."""
    offset, size = template.late[field]
    comp = template.comp_offset
    if offset == 0:
        tb.cover("late field at the first payload byte at its deadline")
    # The last payload byte is the last message byte, or the byte ahead of a compensation field
    # that ends the message.
    if offset + size == template.length or (comp + 2 == template.length and offset + size == comp):
        tb.cover("late field at the last payload byte at its deadline")
    if offset + size == template.length:
        tb.cover("late field ending on the last byte")
    if offset >= comp + 2:
        tb.cover("late field after the compensation field")


async def deadline_order(tb, session, template_index, field, delay):
    """The word of field comes delay cycles after its deadline; the other fields come early."""
    template = tb.model.templates[template_index]
    header = tb.model.sessions[session].header_length
    await tb.quiesce()
    order = tb.arm(session, template_index)
    t = order.arm_cycle
    others = [i for i in range(len(template.late)) if i != field]
    for number, index in enumerate(others):
        tb.late(order, index, tb.rng.getrandbits(64), at=t + 2 + number)
    if await wait_reply(tb, order) != rm.ACCEPT:
        return order, None
    start = await wait_start(tb, order)
    take = nth_take(tb, start, template.due_block(field, order.lane, header))
    word = take - LATE_LIMIT + delay
    if word <= tb.cycle or word < t + 2 + len(others):
        tb.error(f"template {template_index} field {field}: deadline in cycle {word - delay} cannot be met "
                 f"(now {tb.cycle})")
    tb.late(order, field, tb.rng.getrandbits(64), at=word)
    tb.commit(order, at=word)
    await wait_done(tb, order)
    await tb.until(lambda: order.frame is not None, 3000, f"frame of order tag {order.tag}")
    return order, word


async def run_deadlines(dut, speed_25g, phase, name="deadlines", templates=None, cases=DEADLINE_CASES):
    # only the templates the cases use, so that each run needs no other template rule
    templates = templates or message_templates()
    templates = {index: templates[index] for index in sorted({index for index, _ in cases})}
    tb = await range_setup(dut, f"range_late_{name}_{'25g' if speed_25g else '10g'}", speed_25g=speed_25g,
                           sessions=range(4), templates=templates, tx_phase=phase,
                           rx_phase=(phase + 1) % 5, session_config=lambda s: dict(layout_config(s), quota=64),
                           seed=45 + phase, watchdog=150_000, allow_aborted=True)
    cover_phase(tb)
    tb.peer.round_trip = 300
    results = {"on_time": 0, "missed": 0, "due_at_compensation": 0, "lanes": {}}
    for session, (vlan, timestamps) in enumerate(LAYOUTS):
        header = tb.model.sessions[session].header_length
        for template_index, field in cases:
            template = tb.model.templates[template_index]
            if template is None:
                # its refused commit is already an error
                continue
            lane = template.start_lane(header)
            key = f"{template.length} bytes, lane {lane}"
            results["lanes"][key] = results["lanes"].get(key, 0) + 1
            if template.due_block(field, lane, header) < template.field_block(field, lane, header):
                results["due_at_compensation"] += 1
            label = f"{layout_name(vlan, timestamps)} template {template_index} field {field}"
            errors = len(tb.errors)
            order, _ = await deadline_order(tb, session, template_index, field, 0)
            if order.outcome != rm.COMMITTED:
                tb.error(f"{label}: word at its deadline gave {rm.outcome_name(order.outcome)}")
            else:
                results["on_time"] += 1
                if len(tb.errors) == errors:
                    cover_on_time(tb, template, field)
            order, _ = await deadline_order(tb, session, template_index, field, 1)
            if order.outcome != rm.LATE_MISS:
                tb.error(f"{label}: word one cycle past its deadline gave {rm.outcome_name(order.outcome)}")
            else:
                results["missed"] += 1
            # the error-block check needs the take cycles of every field block, also past the frame
            await tb.cycles(300)
            check_error_block(tb, order)
    if name == "anywhere":
        for wanted in ("32 bytes, lane 0", "32 bytes, lane 4", "512 bytes, lane 0", "512 bytes, lane 4"):
            if wanted not in results["lanes"]:
                tb.error(f"no case with a message of {wanted}")
    await tb.quiesce()
    await tb.cycles(1500)
    tb.check_streams()
    for session in range(4):
        await tb.check_snapshot(session)
    misses = await tb.counter("order_late_miss")
    if misses != results["missed"]:
        tb.error(f"order_late_miss counts {misses}, {results['missed']} orders missed")
    tb.record(**results)
    tb.finish(tshark=True)


@cocotb.test()
async def test_range_late_deadlines_25g(dut):
    await run_deadlines(dut, True, 0)


@cocotb.test()
async def test_range_late_deadlines_10g(dut):
    await run_deadlines(dut, False, 2)


@cocotb.test()
async def test_range_late_anywhere_25g(dut):
    await run_deadlines(dut, True, 0, "anywhere", anywhere_templates(), ANYWHERE_CASES)


@cocotb.test()
async def test_range_late_anywhere_10g(dut):
    await run_deadlines(dut, False, 4, "anywhere", anywhere_templates(), ANYWHERE_CASES)
