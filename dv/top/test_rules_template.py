"""Template commands while an order of the template is armed wait for its frame, which goes out as armed."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import simple_order, standard_setup, wait_done, wait_reply

INDEX = 3
OTHER = 6
LAST_LINE = 15
COMMIT_AT = 30
BUSY = 1


def message(seed):
    return bytes((seed + 11 * k) & 0xFF for k in range(512))


def template(seed):
    return Template(message(seed), [(100, 8)], 300, 0x2468)


async def fill_line_buffer(tb, data):
    for k in range(8):
        await tb.write(rm.tmpl_line(k), int.from_bytes(data[4 * k:4 * k + 4], "little"))


async def command_during_order(tb, command, label, second=None):
    """Arm an order of the template, give the command three cycles later and commit at t+30.

    Returns the order, TMPL_STATUS read right after the command's write, and the cycle in which
    the command showed done."""
    order = tb.arm(0, INDEX)
    t = order.arm_cycle
    tb.late(order, 0, 0x1122334455667788 + t, at=t + 2)
    tb.commit(order, at=t + COMMIT_AT)
    if await wait_reply(tb, order) != rm.ACCEPT:
        tb.error(f"{label}: arm refused {rm.REPLY_NAMES[order.reply]}")
        return order, None, None
    await tb.until(lambda: tb.cycle >= t + 3, 10, "command cycle")
    await tb.write(rm.TMPL_CMD, command)
    status = await tb.read(rm.TMPL_STATUS)
    if second is not None:
        await tb.write(rm.TMPL_CMD, second)
        order.second_written = tb.cycle
    await tb.command_wait(rm.TMPL_STATUS)
    done = tb.cycle
    if await wait_done(tb, order) != rm.COMMITTED:
        tb.error(f"{label}: order ended {rm.outcome_name(order.outcome)}")
    await tb.until(lambda: order.frame is not None, 2000, f"{label}: end of the order's frame")
    if not status & BUSY:
        tb.error(f"{label}: TMPL_STATUS {status:#x} right after the command while the order is armed, "
                 f"expected busy")
    elif order.outcome == rm.COMMITTED:
        tb.cover(f"{label} while an order holds the template")
    return order, status, done


@cocotb.test()
async def test_rules_template_busy(dut):
    old = template(1)
    new = template(2)
    tb = await standard_setup(dut, "rules_template_busy", seed=31,
                              templates={INDEX: old, OTHER: Template(message(7)[:96], [(20, 4)], 90, 0x1357)})
    results = {}

    # write line 15 while an order of the template is on the wire: the order keeps the old bytes
    await fill_line_buffer(tb, new.message[LAST_LINE * 32:])
    order, status, done = await command_during_order(
        tb, rm.TMPL_WRITE_LINE | INDEX << 4 | LAST_LINE << 8, "write line")
    results["write line"] = {"status": status, "done_after_arm": None if done is None else done - order.arm_cycle,
                             "frame_end_after_arm": order.frame.end_cycle - order.arm_cycle if order.frame else None}
    await tb.quiesce()

    # commit again with no order: the new sum within 2,000 cycles, and orders with the new bytes
    start = tb.cycle
    await tb.write(rm.TMPL_CMD, rm.TMPL_COMMIT | INDEX << 4)
    status = await tb.command_wait(rm.TMPL_STATUS)
    results["commit with no order, cycles"] = tb.cycle - start
    if tb.cycle - start > 2000:
        tb.error(f"commit of a 512-byte template with no order took {tb.cycle - start} cycles (limit 2,000)")
    mixed = Template(old.message[:LAST_LINE * 32] + new.message[LAST_LINE * 32:], old.late, old.comp_offset,
                     old.declared)
    if status & 2 or status >> 16 != mixed.template_sum():
        tb.error(f"commit after the line write: TMPL_STATUS {status:#x}, model sum {mixed.template_sum():#06x}")
    tb.model.templates[INDEX] = mixed

    # commit while an order is armed, and an invalidate of another template while that waits
    order, status, done = await command_during_order(tb, rm.TMPL_COMMIT | INDEX << 4, "commit",
                                                     second=rm.TMPL_INVALIDATE | OTHER << 4)
    results["commit"] = {"status": status, "done_after_arm": None if done is None else done - order.arm_cycle,
                         "second_written_after_arm": order.second_written - order.arm_cycle}
    await tb.quiesce()
    if order.second_written >= done:
        tb.error(f"the second command was written in cycle {order.second_written}, after the first showed done "
                 f"in cycle {done}, so it does not test a write while busy")
    else:
        tb.cover("command written while busy")
    if not await tb.read(rm.TMPL_VALID) & 1 << OTHER:
        tb.error(f"template {OTHER} invalid after an invalidate written while TMPL_STATUS was busy")
    other = await simple_order(tb, 0, OTHER)
    results["order on the other template"] = rm.outcome_name(await wait_done(tb, other))
    await tb.quiesce()

    # invalidate while an order is armed: the order goes out, later arms are refused
    order, status, done = await command_during_order(tb, rm.TMPL_INVALIDATE | INDEX << 4, "invalidate")
    results["invalidate"] = {"status": status, "done_after_arm": None if done is None else done - order.arm_cycle}
    await tb.quiesce()
    tb.model.templates[INDEX] = None
    if await tb.read(rm.TMPL_VALID) & 1 << INDEX:
        tb.error("template still valid after the invalidate")
    refused = tb.arm(0, INDEX)
    results["arm after the invalidate"] = rm.REPLY_NAMES[await wait_reply(tb, refused)]

    await tb.cycles(1000)
    tb.record(**results)
    tb.check_streams()
    tb.finish()
