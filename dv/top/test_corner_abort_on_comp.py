"""Abort landing on the block that carries the compensation field."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import check_error_block, wait_done, wait_reply, wait_start
from scenarios.corner import bench_setup, check_quiet_state, each_speed, load_of

# 10G strobe phases whose bench saw its own order frames
PHASES_SEEN = set()


def cover_phases(tb, phases, name):
    if not tb.speed_25g and tb.cover_hits["order frame 10G"]:
        PHASES_SEEN.add(tb.tx_phase)
        if PHASES_SEEN >= set(phases):
            tb.cover(name)


# (cycles between the two loads, abort cycle after the first) seen at 10G
GAP_CYCLES = {(2, 0), (2, 1), (3, 0), (3, 1), (3, 2)}
GAP_CYCLES_SEEN = set()


def templates():
    body = bytes((9 * i + 4) & 0xFF for i in range(512))
    return {
        # last late field and compensation field share block 15
        0: Template(body[:128], [(20, 4), (60, 4)], 64, 0x1357),
        # compensation field split over blocks 17 and 18
        1: Template(body[:128], [(20, 4)], 81, 0x2468),
        # no late field, compensation field at an odd offset
        2: Template(body[:96], [], 47, 0x0F0F),
        # compensation field in the block before the terminate
        3: Template(body[:512], [(1, 8), (300, 8)], 509, 0),
    }


def comp_blocks(template, lane, header):
    first = template.comp_block(lane, header)
    last = (lane + 8 + header + template.comp_offset + 1) // 8
    return sorted({first, last})


async def aborted_order(tb, template_index, block, shift, late_with_abort):
    """Arm, give every late word, then abort so that the first block loaded after it is block + shift."""
    template = tb.model.templates[template_index]
    header = tb.model.sessions[0].header_length
    order = tb.arm(0, template_index)
    t = order.arm_cycle
    count = len(template.late)
    held_back = count - 1 if late_with_abort and count else None
    for index in range(count):
        if index != held_back:
            tb.late(order, index, tb.rng.getrandbits(64), at=t + 2 + index)
    if await wait_reply(tb, order) != rm.ACCEPT:
        tb.error(f"arm refused {rm.REPLY_NAMES[order.reply]}")
        return None
    await wait_start(tb, order)
    target = block + shift
    # Any cycle from the load of the block before the target up to the one before the
    # target's load puts the error block on the target, gap cycles at 10G included.
    latest = load_of(tb, order, target) - 1
    earliest = load_of(tb, order, target - 1)
    abort_at = tb.rng.randint(max(earliest, tb.cycle + 1), latest)
    if abort_at <= tb.cycle:
        tb.error(f"block {target} comes too early to place the abort")
        return None
    tb.abort(order, at=abort_at)
    if held_back is not None:
        field_block = template.field_block(held_back, order.lane, header)
        if load_of(tb, order, field_block) - 1 >= abort_at:
            tb.late(order, held_back, tb.rng.getrandbits(64), at=abort_at)
        else:
            tb.late(order, held_back, tb.rng.getrandbits(64), at=tb.cycle + 1)
    order.target_block = target
    order.gap_cycle = (latest - earliest + 1, abort_at - earliest)
    return order


async def bench(dut, speed_25g, phase, label):
    tb = await bench_setup(dut, f"corner_abort_on_comp_{label}", speed_25g=speed_25g, tx_phase=phase,
                              templates=templates(), seed=40 + phase + 10 * speed_25g)
    session = tb.model.sessions[0]
    header = session.header_length
    strays_before = await tb.counter("stray_command")
    on_comp = 0
    for template_index, template in enumerate(tb.model.templates):
        if template is None:
            continue
        lane = template.start_lane(header)
        for block in comp_blocks(template, lane, header):
            for shift, late_with_abort in ((0, False), (0, True), (-1, False), (1, False)):
                if block + shift >= template.terminate_block(lane, header) + (0 if shift < 1 else 1):
                    continue
                frames_before = tb.peer.sessions[0].data_frames
                order = await aborted_order(tb, template_index, block, shift, late_with_abort)
                if order is None:
                    continue
                if await wait_done(tb, order) != rm.ABORTED:
                    tb.error(f"template {template_index}, block {block + shift}: done "
                             f"{rm.outcome_name(order.outcome)}, expected ABORTED")
                await tb.until(lambda: order.frame is not None, 2000, "end of the aborted frame")
                check_error_block(tb, order)
                seen = order.frame.end_block - order.frame.start_block
                if seen != order.target_block:
                    tb.error(f"template {template_index}: error block is block {seen}, expected "
                             f"{order.target_block}")
                on_comp += int(shift == 0)
                if not speed_25g and seen == order.target_block and order.outcome == rm.ABORTED:
                    complete = GAP_CYCLES_SEEN >= GAP_CYCLES
                    GAP_CYCLES_SEEN.add(order.gap_cycle)
                    if not complete and GAP_CYCLES_SEEN >= GAP_CYCLES:
                        tb.cover("abort in every cycle of a take gap")
                await tb.cycles(60)
                if tb.peer.sessions[0].data_frames != frames_before:
                    tb.error(f"template {template_index}: the peer accepted a frame of an aborted order")

                # The next order of the same template goes out with its own compensation value.
                follow = tb.arm(0, template_index)
                for index in range(len(template.late)):
                    tb.late(follow, index, tb.rng.getrandbits(64), at=follow.arm_cycle + 2 + index)
                tb.commit(follow, at=follow.arm_cycle + 2)
                if await wait_done(tb, follow) != rm.COMMITTED:
                    tb.error(f"order after the abort: {rm.outcome_name(follow.outcome)}")
                await tb.quiesce()
    await tb.cycles(1500)
    await check_quiet_state(tb, 0, label)
    strays = await tb.counter("stray_command") - strays_before
    if strays:
        tb.error(f"stray_command counted {strays}, no command was stray")
    tb.record(aborts_on_comp_block=on_comp)
    cover_phases(tb, (0, 1, 2, 3, 4), "all five 10G phases")
    tb.check_streams()
    tb.finish(tshark=True)


@cocotb.test()
async def test_corner_abort_on_comp(dut):
    await each_speed(dut, bench)
