"""A snapshot around an order's commit point holds snd_nxt from before any change in its own cycle."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import standard_setup, wait_done, wait_reply
from scenarios.exact import ExactWrite

COMMIT_AFTER_ARM = 10
# commit point minus the cycle of the snapshot write's handshake
OFFSETS = (-2, -1, 0, 1, 2, 3)


async def snapshot_at(tb, offset, results):
    session = tb.model.sessions[0]
    before = session.snd_nxt
    order = tb.arm(0, 0, at=tb.cycle + 5)
    t = order.arm_cycle
    tb.late(order, 0, 0x0102030405060708 + t, at=t + 2)
    commit = t + COMMIT_AFTER_ARM
    tb.commit(order, at=commit)
    write = ExactWrite(tb, rm.SESSION_CMD, rm.CMD_SNAPSHOT, commit - offset - 1)
    await tb.until(lambda: write.response is not None, 200, "snapshot write response")
    if await wait_reply(tb, order) != rm.ACCEPT:
        tb.error(f"arm refused {rm.REPLY_NAMES[order.reply]}")
        return
    await tb.command_wait(rm.SESSION_CMD_STATUS)
    seen = await tb.read(rm.SNAP_SND_NXT)
    # The write takes effect, and the snapshot is taken, in the cycle after the handshake.
    taken = write.handshake + 1
    after = (before + order.template.length) & 0xFFFFFFFF
    expected = after if commit < taken else before
    results[f"commit point at snapshot {commit - taken:+d}"] = "after" if seen == after else (
        "before" if seen == before else hex(seen))
    if seen != expected:
        tb.error(f"commit point {commit - taken:+d} cycles from the snapshot cycle: SNAP_SND_NXT {seen:#x}, "
                 f"expected {expected:#x} ({'after' if expected == after else 'before'} the commit)")
    elif commit == taken:
        tb.cover("snapshot in the cycle snd_nxt changes")
    if await wait_done(tb, order) != rm.COMMITTED:
        tb.error(f"order ended {rm.outcome_name(order.outcome)}")
    await tb.quiesce()


@cocotb.test()
async def test_rules_snapshot_at_commit(dut):
    tb = await standard_setup(dut, "rules_snapshot_at_commit", seed=37,
                              templates={0: Template(bytes((7 * k) & 0xFF for k in range(64)), [(8, 4)], 40, 0)})
    results = {}
    for offset in OFFSETS:
        await snapshot_at(tb, offset, results)
    await tb.cycles(600)
    tb.record(snapshots=results)
    tb.check_streams()
    tb.finish()
