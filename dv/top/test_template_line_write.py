"""A line written into a valid template: invalid until the next commit, then orders with the new message."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.peer import ip_checksum_ok, tcp_checksum_ok
from env.tb import standard_setup, wait_done, wait_reply

INDEX = 1
OTHER = 2
SESSION = 0
LATER_ARM = 300

# (label, line written, byte offset in the line, bytes placed there)
CASES = (
    ("line 0 over the bytes before the late field", 0, 0, bytes.fromhex("d4c3b2a1")),
    ("line 1 beside the compensation field", 1, 20, bytes.fromhex("5a5a0102")),
    ("line 1 written again with its own bytes", 1, 0, b""),
    ("line 2, past the end of the message", 2, 0, bytes.fromhex("ffeeddcc")),
)


def templates():
    return {INDEX: Template(bytes((17 + 13 * k) & 0xFF for k in range(64)), [(10, 4)], 62, 0x3C3C),
            OTHER: Template(bytes((3 + 7 * k) & 0xFF for k in range(96)), [], None, 0)}


async def write_line(tb, line, data):
    for k in range(8):
        await tb.write(rm.tmpl_line(k), int.from_bytes(data[4 * k:4 * k + 4], "little"))
    await tb.write(rm.TMPL_CMD, rm.TMPL_WRITE_LINE | INDEX << 4 | line << 8)
    await tb.command_wait(rm.TMPL_STATUS)


async def order(tb, label, template, value=None, stale=None):
    """Arm, late word and commit; returns the order once it is settled and the line is quiet.

    With stale, the model's template is invalid and the arm must be refused. The order still
    carries the template of the last commit, so that an arm the engine accepts all the same is
    reported by the reply check and its frame by the peer, not lost in the model."""
    if stale is not None:
        tb.model.templates[template] = stale
    armed = tb.arm(SESSION, template)
    if stale is not None:
        tb.model.templates[template] = None
    t = armed.arm_cycle
    if value is not None:
        tb.late(armed, 0, value, at=t + 2)
    tb.commit(armed, at=t + 3)
    if await wait_reply(tb, armed) == rm.ACCEPT:
        outcome = await wait_done(tb, armed)
        if outcome != rm.COMMITTED:
            tb.error(f"{label}: order of template {template} ended {rm.outcome_name(outcome)}")
        else:
            await tb.until(lambda: armed.frame is not None, 2000, f"{label}: frame of template {template}")
    await tb.quiesce()
    return armed


def frame_checksums(armed):
    """IPv4 and TCP checksums of the order's frame as the peer checks them."""
    data = armed.frame.frame
    ip_bytes = data[14:]
    return ip_checksum_ok(ip_bytes), tcp_checksum_ok(ip_bytes)


async def counters(tb):
    return {name: await tb.counter(name) for name in ("arm_refuse", "stray_command", "late_duplicate")}


async def case(tb, number, label, line, offset, new_bytes, results):
    old = tb.model.templates[INDEX]
    stored = bytearray(old.message.ljust(512, b"\0"))
    start = 32 * line
    stored[start + offset:start + offset + len(new_bytes)] = new_bytes
    message = bytes(stored[:old.length])
    new = Template(message, old.late, old.comp_offset, old.declared)
    entry = {"line": line, "message_changed": message != old.message}

    # The peer's ACKs return every cell first, so POOL_FREE moves only for the arms below.
    await tb.until(lambda: tb.model.sessions[SESSION].cells == 0 and not tb.rx_columns, 4000, "ACK of the orders")
    await tb.cycles(64)
    sum_before = (await tb.read(rm.TMPL_STATUS)) >> 16
    before = await counters(tb)
    free_before = (await tb.read(rm.POOL_FREE)) & 0x3FF
    await write_line(tb, line, bytes(stored[start:start + 32]))

    # The written line leaves the template invalid until the next commit.
    tb.model.templates[INDEX] = None
    valid = await tb.read(rm.TMPL_VALID)
    entry["tmpl_valid_after_write"] = valid
    if valid & 1 << INDEX:
        tb.error(f"{label}: TMPL_VALID {valid:#06x} after the write line, bit {INDEX} must be clear")
    if not valid & 1 << OTHER:
        tb.error(f"{label}: TMPL_VALID {valid:#06x}, the write line cleared the bit of template {OTHER}")
    status = await tb.read(rm.TMPL_STATUS)
    if status >> 16 != sum_before:
        tb.error(f"{label}: TMPL_STATUS sum {status >> 16:#06x} after the write line, "
                 f"{sum_before:#06x} before it (the sum changes only on a commit)")

    # Arms right after the write and some cycles later are refused, and change nothing.
    replies = []
    for wait in (0, LATER_ARM):
        await tb.cycles(wait)
        refused = await order(tb, f"{label}, arm {wait} cycles after the write", INDEX, 0x0102030400 + number,
                              stale=old)
        replies.append(rm.REPLY_NAMES[refused.reply])
        if refused.reply != rm.TEMPLATE:
            tb.error(f"{label}: arm {wait} cycles after the write replied {rm.REPLY_NAMES[refused.reply]}, "
                     f"expected TEMPLATE")
    entry["replies_before_commit"] = replies
    after = await counters(tb)
    delta = {name: after[name] - before[name] for name in after}
    entry["counted"] = delta
    for name, expected in (("arm_refuse", 2), ("stray_command", 2), ("late_duplicate", 2)):
        if delta[name] != expected:
            tb.error(f"{label}: {name} counted {delta[name]} for two refused arms with a late word and a "
                     f"commit each, expected {expected}")
    free = (await tb.read(rm.POOL_FREE)) & 0x3FF
    if free != free_before:
        tb.error(f"{label}: POOL_FREE {free} after the refused arms, {free_before} before")
    await tb.check_snapshot(SESSION)

    # Another template is untouched by the write.
    other = await order(tb, f"{label}, other template", OTHER)
    if other.reply != rm.ACCEPT:
        tb.error(f"{label}: arm of template {OTHER} replied {rm.REPLY_NAMES[other.reply]}")

    # The commit sums the stored message and makes the template valid again.
    await tb.write(rm.TMPL_CMD, rm.TMPL_COMMIT | INDEX << 4)
    status = await tb.command_wait(rm.TMPL_STATUS)
    entry["sum_after_commit"] = status >> 16
    if status & 2 or status >> 16 != new.template_sum():
        tb.error(f"{label}: commit gives TMPL_STATUS {status:#x}, model sum {new.template_sum():#06x}")
    tb.model.templates[INDEX] = new
    valid = await tb.read(rm.TMPL_VALID)
    if not valid & 1 << INDEX:
        tb.error(f"{label}: TMPL_VALID {valid:#06x} after the commit, bit {INDEX} must be set")

    # The next order carries the new message, and the peer finds both checksums good.
    sent = await order(tb, f"{label}, after the commit", INDEX, 0x0A0B0C0D00 + number)
    entry["reply_after_commit"] = rm.REPLY_NAMES[sent.reply]
    if sent.reply != rm.ACCEPT:
        tb.error(f"{label}: arm after the commit replied {rm.REPLY_NAMES[sent.reply]}")
    elif sent.frame is not None:
        ip_good, tcp_good = frame_checksums(sent)
        header = tb.model.sessions[SESSION].header_length
        payload = sent.frame.frame[header:header + new.length]
        entry.update(ip_checksum_good=ip_good, tcp_checksum_good=tcp_good,
                     payload_bytes_0_to_3=payload[:4].hex())
        if not (ip_good and tcp_good):
            tb.error(f"{label}: order after the commit has a bad {'TCP' if ip_good else 'IPv4'} checksum")
        matches = payload == sent.message() or new.zero_alias(payload, sent.message())
        if not matches:
            tb.error(f"{label}: order after the commit carries {payload[:16].hex()}..., "
                     f"model {sent.message()[:16].hex()}...")
        if ip_good and tcp_good and matches:
            tb.cover("order after a line write and a commit")
    results[label] = entry


@cocotb.test()
async def test_template_line_write(dut):
    tb = await standard_setup(dut, "template_line_write", seed=77, templates=templates())
    results = {}
    first = await order(tb, "before any write", INDEX, 0x0506070800)
    if first.reply != rm.ACCEPT:
        tb.error(f"order before any write replied {rm.REPLY_NAMES[first.reply]}")
    for number, (label, line, offset, new_bytes) in enumerate(CASES):
        await case(tb, number, label, line, offset, new_bytes, results)
    await tb.cycles(1000)
    # The peer checked the checksums of every frame, and its stream must be the committed messages.
    tb.check_streams()
    tb.record(cases=results)
    await tb.check_snapshot(SESSION)
    tb.finish(tshark=True)
