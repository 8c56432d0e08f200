"""Message length and late-field placement at both ends of their ranges, in every header layout."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import check_error_block
from scenarios.ranges import (LAYOUTS, body, cover_phase, expect_refusal, layout_config, layout_name,
                              message_templates, order_values, range_setup)

REFUSED = (
    ("compensation field inside a late field", Template(body(32, 8), [(24, 8)], 30, 0)),
    ("compensation field on the first byte of a late field", Template(body(32, 14), [(0, 4), (20, 8)], 19, 0)),
    ("compensation field on the last byte of a late field", Template(body(512, 15), [(100, 3)], 102, 0)),
    ("message of 31 bytes", Template(body(31, 9), [(0, 4)], 29, 0)),
    ("message of 513 bytes", Template(body(513, 10), [(0, 4)], 511, 0)),
    ("compensation field past the end", Template(body(512, 11), [(0, 4)], 511, 0)),
)
REFUSED_SLOT = 15


def cover_late_fields(tb, template):
    offsets = [offset for offset, _ in template.late]
    if 0 in offsets:
        tb.cover("late field at byte 0")
    # the compensation field ends on the last byte and a late field ends right ahead of it
    if template.comp_offset + 2 == template.length and \
            any(offset + size == template.comp_offset for offset, size in template.late):
        tb.cover("late field ending as late as the compensation field allows")
    if len(offsets) == 1:
        tb.cover("one late field")
    elif len(offsets) == 4:
        tb.cover("four late fields")


async def run(dut, speed_25g, phase):
    templates = message_templates()
    tb = await range_setup(dut, f"range_messages_{'25g' if speed_25g else '10g'}", speed_25g=speed_25g,
                           sessions=range(4), templates=templates, tx_phase=phase, rx_phase=(phase + 2) % 5,
                           session_config=lambda s: dict(layout_config(s), quota=64), seed=41 + phase,
                           watchdog=150_000)
    cover_phase(tb)
    tb.peer.round_trip = 300

    # descriptors outside the ranges are refused at commit and leave the slot invalid
    for what, template in REFUSED:
        if template.valid():
            tb.error(f"model takes the template with a {what} as valid")
        await tb.load_template(REFUSED_SLOT, template, expect_valid=False)
    valid = await tb.read(rm.TMPL_VALID)
    if valid & 0xFFFF != (1 << len(templates)) - 1:
        tb.error(f"TMPL_VALID {valid:#06x} after the refused commits")
    await expect_refusal(tb, 0, REFUSED_SLOT, rm.TEMPLATE, "arm on the refused template")

    lanes = set()
    counts = {}
    for session, (vlan, timestamps) in enumerate(LAYOUTS):
        header = tb.model.sessions[session].header_length
        for index, template in templates.items():
            if tb.model.templates[index] is None:
                # its refused commit is already an error
                continue
            lanes.add((index, template.start_lane(header)))
            sizes = [size for _, size in template.late]
            # all-ones and zero late values push the compensation sum to both ends
            choices = ({i: (1 << 64) - 1 for i in range(len(sizes))}, {i: 0 for i in range(len(sizes))}, None)
            for values in choices:
                errors = len(tb.errors)
                order = await order_values(tb, session, index, values=values)
                if order.outcome != rm.COMMITTED:
                    tb.error(f"{layout_name(vlan, timestamps)} template {index}: outcome "
                             f"{rm.outcome_name(order.outcome)}")
                    continue
                await tb.until(lambda: order.frame is not None, 3000, f"frame of order tag {order.tag}")
                check_error_block(tb, order)
                if len(tb.errors) == errors:
                    cover_late_fields(tb, template)
                key = f"{layout_name(vlan, timestamps)}"
                counts[key] = counts.get(key, 0) + 1
    if {lane for _, lane in lanes} != {0, 4}:
        tb.error(f"start lanes covered: {sorted(lanes)}")
    await tb.quiesce()
    await tb.cycles(1500)
    tb.check_streams()
    for session in range(4):
        await tb.check_snapshot(session, cells=False)
    commits = await tb.counter("order_commit")
    expected = 4 * len(templates) * 3
    if commits != expected:
        tb.error(f"order_commit counts {commits}, expected {expected}")
    tb.record(orders_per_layout=counts, lanes=sorted(lanes))
    tb.finish(tshark=True)


@cocotb.test()
async def test_range_messages_25g(dut):
    await run(dut, True, 0)


@cocotb.test()
async def test_range_messages_10g(dut):
    await run(dut, False, 3)
