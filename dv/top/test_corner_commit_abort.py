"""Commit and abort in one cycle, in every cycle of the frame, and against the last late word."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import check_error_block, wait_done, wait_reply
from scenarios.corner import bench_setup, check_quiet_state, each_speed

# 10G strobe phases whose bench saw its own order frames
PHASES_SEEN = set()


def cover_phases(tb, phases, name):
    if not tb.speed_25g and tb.cover_hits["order frame 10G"]:
        PHASES_SEEN.add(tb.tx_phase)
        if PHASES_SEEN >= set(phases):
            tb.cover(name)



def templates():
    body = bytes((13 * i + 7) & 0xFF for i in range(160))
    return {0: Template(body[:96], [(12, 4), (40, 2)], 70, 0x4444),
            1: Template(body[:48], [], 31, 0x5555)}


def frame_cycles(tb, template_index):
    template = tb.model.templates[template_index]
    blocks = template.terminate_block(0, tb.model.sessions[0].header_length) + 3
    return blocks * (1 if tb.speed_25g else 3)


async def one(tb, template_index, at, last_word_at=None, commit_early=False):
    """Commit and abort together at t+at; the last late word at t+last_word_at if given."""
    template = tb.model.templates[template_index]
    order = tb.arm(0, template_index)
    t = order.arm_cycle
    count = len(template.late)
    for index in range(count):
        word_at = t + 2 + index
        if index == count - 1 and last_word_at is not None:
            word_at = t + last_word_at
        tb.late(order, index, tb.rng.getrandbits(64), at=word_at)
    if commit_early:
        tb.commit(order, at=t + 2)
    tb.commit(order, at=t + at)
    tb.abort(order, at=t + at)
    if await wait_reply(tb, order) != rm.ACCEPT:
        tb.error(f"arm refused {rm.REPLY_NAMES[order.reply]}")
        return None, 0
    outcome = await wait_done(tb, order, limit=3000)
    await tb.quiesce()
    check_error_block(tb, order)
    return order, outcome


async def bench(dut, speed_25g, phase, label):
    tb = await bench_setup(dut, f"corner_commit_abort_{label}", speed_25g=speed_25g, tx_phase=phase,
                           templates=templates(), seed=80 + phase + 10 * speed_25g)
    strays_before = await tb.counter("stray_command")
    pairs = 0
    counts = {}

    # commit and abort together in every cycle from t+2 to past the terminate
    for template_index in (0, 1):
        for at in range(2, frame_cycles(tb, template_index)):
            order, outcome = await one(tb, template_index, at)
            if order is None:
                continue
            expected = order.expected_outcome
            # Before every field is in, a late miss or a missing commit can come first.
            if outcome != rm.ABORTED and outcome != expected:
                tb.error(f"template {template_index}, commit and abort at t+{at}: {rm.outcome_name(outcome)}")
            if outcome == rm.COMMITTED:
                tb.error(f"template {template_index}, commit and abort at t+{at}: COMMITTED")
            if outcome != rm.ABORTED:
                pairs += 1
            counts[rm.outcome_name(outcome)] = counts.get(rm.outcome_name(outcome), 0) + 1

    # the commit came first and the last late word arrives with the abort: the abort wins
    for at in range(3, 9):
        order, outcome = await one(tb, 0, at, last_word_at=at, commit_early=True)
        if order is not None and outcome not in (rm.ABORTED, order.expected_outcome) or outcome == rm.COMMITTED:
            tb.error(f"commit at t+2, last word and abort at t+{at}: {rm.outcome_name(outcome)}, expected ABORTED")
        # The second commit of the pair is a command for the undecided order, not a stray one.

    # after the commit point both are ignored and counted
    for at in range(4, 9):
        order, outcome = await one(tb, 0, at, commit_early=True)
        if order is None:
            continue
        if outcome != rm.COMMITTED:
            tb.error(f"commit at t+2, commit and abort at t+{at} after the commit point: {rm.outcome_name(outcome)}")
        pairs += 1

    await tb.cycles(1500)
    counted = await tb.counter("stray_command") - strays_before
    # A stray commit and abort in one cycle may count as one event or as two.
    if counted not in (pairs, 2 * pairs):
        tb.error(f"stray_command counted {counted} for {pairs} stray commit and abort pairs")
    await check_quiet_state(tb, 0, label)
    tb.record(outcomes=counts, stray_pairs=pairs, stray_command=counted)
    cover_phases(tb, (0, 1, 3), "three 10G phases")
    tb.check_streams()
    tb.finish(tshark=True)


@cocotb.test()
async def test_corner_commit_abort(dut):
    await each_speed(dut, bench, phases=(0, 1, 3))
