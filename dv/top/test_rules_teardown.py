"""DRAIN and FREEZE written around an order's commit point: before it the order is aborted, after it it is sent."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import standard_setup, wait_done, wait_reply
from scenarios.exact import ExactWrite

COMMIT_AFTER_ARM = 8
OFFSETS = (-2, -1, 0, 1, 2)
OPS = ((rm.CMD_DRAIN, "drain", rm.STATE_DRAINING), (rm.CMD_FREEZE, "freeze", rm.STATE_FROZEN))


async def case(tb, index, op, name, state, offset, results, reached):
    """offset is the order's commit point less the cycle in which the command takes effect."""
    order = tb.arm(index, 0, at=tb.cycle + 5)
    t = order.arm_cycle
    tb.late(order, 0, 0x0F0E0D0C0B0A0908 + t, at=t + 2)
    commit = t + COMMIT_AFTER_ARM
    tb.commit(order, at=commit)
    write = ExactWrite(tb, rm.SESSION_CMD, op | index << 8, commit - offset - 1)
    # The done can come before the write's response shows the handshake cycle, so the
    # outcome is judged here rather than by the testbench.
    order.also_allowed = {rm.OUT_SESSION}
    await tb.until(lambda: write.response is not None, 200, f"{name} write response")
    effect = write.handshake + 1
    offset = commit - effect
    tb.model.sessions[index].state = state
    if await wait_reply(tb, order) != rm.ACCEPT:
        tb.error(f"{name} {offset:+d}: arm refused {rm.REPLY_NAMES[order.reply]}")
        return
    outcome = await wait_done(tb, order)
    await tb.until(lambda: order.frame is not None, 400, f"{name} {offset:+d}: end of the order's frame")
    label = f"{name}, commit point {offset:+d}"
    results[label] = {"outcome": rm.outcome_name(outcome), "frame": order.frame.status,
                      "done_after_command": order.done_cycle - effect}
    if offset < 0 and outcome != rm.COMMITTED or offset > 0 and outcome != rm.OUT_SESSION:
        tb.error(f"{label}: outcome {rm.outcome_name(outcome)}")
    if outcome == rm.OUT_SESSION:
        if order.frame.status != "aborted":
            tb.error(f"{label}: order ended SESSION but its frame ended {order.frame.status}")
        if order.done_cycle - effect > 4:
            tb.error(f"{label}: done {order.done_cycle - effect} cycles after the command took effect (limit 4)")
    elif outcome == rm.COMMITTED and order.frame.status != "good":
        tb.error(f"{label}: committed order's frame ended {order.frame.status}")
    reached.add(offset)
    await tb.quiesce()


@cocotb.test()
async def test_rules_teardown_at_commit(dut):
    sessions = range(len(OPS) * len(OFFSETS))
    tb = await standard_setup(dut, "rules_teardown_at_commit", sessions=sessions, seed=43,
                              templates={0: Template(bytes((5 * k + 1) & 0xFF for k in range(256)), [(8, 4)], 200, 0)})
    results = {}
    index = 0
    for op, name, state in OPS:
        reached = set()
        for offset in OFFSETS:
            await case(tb, index, op, name, state, offset, results, reached)
            index += 1
        # every commit point of the sweep, measured from the write's own handshake
        if reached >= set(OFFSETS):
            tb.cover(f"commit point against {name}")
    await tb.cycles(1000)
    for index in sessions:
        value = await tb.read(rm.session_state(index)) & 7
        expected = {rm.STATE_DRAINING: rm.STATE_DRAINED}.get(tb.model.sessions[index].state,
                                                              tb.model.sessions[index].state)
        if value != expected:
            tb.error(f"session {index}: state {value} at the end, expected {expected}")
    tb.record(cases=results)
    tb.check_streams()
    tb.finish()
