"""A line written into a valid template with no commit after it, then orders of that template."""

import re
from pathlib import Path

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import standard_setup, wait_done, wait_reply

INDEX = 1
SESSION = 0
SPEC = Path(__file__).resolve().parents[2] / "doc" / "interface.rst"

# (line written, byte offset in the line, new bytes) per case
CASES = (
    (0, 0, bytes.fromhex("d4c3b2a1")),
    (1, 20, bytes.fromhex("5a5a0102")),
)


def original():
    return Template(bytes((17 + 13 * k) & 0xFF for k in range(64)), [(10, 4)], 62, 0x3C3C)


def section(text, title):
    """Body of the subsection with this title, up to the next heading."""
    lines = text.splitlines()
    for number, line in enumerate(lines[:-1]):
        if line.strip() == title and set(lines[number + 1].strip()) <= set("~-^=") and lines[number + 1].strip():
            body = []
            for later, following in zip(lines[number + 2:], lines[number + 3:] + [""]):
                if following.strip() and set(following.strip()) <= set("~-^=") and len(following.strip()) >= 3:
                    break
                body.append(later)
            return " ".join(body)
    return None


def spec_rule():
    """The rule for a line written into a valid template, as Template commands states it.

    Returns ("staged" | "invalid" | None, the sentences read). None means that no sentence
    about a written line gives either rule, so the test accepts both."""
    body = section(SPEC.read_text(encoding="utf-8"), "Template commands")
    if body is None:
        raise AssertionError("the interface specification has no Template commands section")
    sentences = [s.strip() for s in re.split(r"(?<=\.)\s+", " ".join(body.split()))]
    about = [s for s in sentences if re.search(r"write line|written line|line write|line that is written", s, re.I)]
    invalid = [s for s in about if re.search(r"\binvalid\b|\bTEMPLATE\b", s)
               and not re.search(r"not (made |left )?invalid|stays valid|remains valid|keeps? (it )?valid", s, re.I)]
    staged = [s for s in about if re.search(r"\bstag(ed|es|ing)\b|next commit|until .*commit", s, re.I)]
    if invalid and staged and set(invalid) != set(staged):
        raise AssertionError(f"Template commands states both rules for a written line: {invalid + staged}")
    if invalid:
        return "invalid", invalid
    if staged:
        return "staged", staged
    return None, about


async def write_line(tb, line, data):
    for k in range(8):
        await tb.write(rm.tmpl_line(k), int.from_bytes(data[4 * k:4 * k + 4], "little"))
    await tb.write(rm.TMPL_CMD, rm.TMPL_WRITE_LINE | INDEX << 4 | line << 8)
    await tb.command_wait(rm.TMPL_STATUS)


async def order(tb, label, value):
    """Arm, late word and commit on the template; returns the order."""
    armed = tb.arm(SESSION, INDEX)
    t = armed.arm_cycle
    tb.late(armed, 0, value, at=t + 2)
    tb.commit(armed, at=t + 3)
    code = await wait_reply(tb, armed)
    if code == rm.ACCEPT:
        outcome = await wait_done(tb, armed)
        if outcome != rm.COMMITTED:
            tb.error(f"{label}: order ended {rm.outcome_name(outcome)}")
        else:
            await tb.until(lambda: armed.frame is not None, 2000, f"{label}: order frame")
    await tb.quiesce()
    return armed


async def case(tb, number, line, offset, new_bytes, rule, results):
    label = f"line {line} written"
    old = tb.model.templates[INDEX]
    message = bytearray(old.message)
    message[32 * line + offset:32 * line + offset + len(new_bytes)] = new_bytes
    new = Template(bytes(message), old.late, old.comp_offset, old.declared)
    await write_line(tb, line, new.message[32 * line:32 * line + 32])

    # Which rule the engine follows shows in TMPL_VALID; the specification's rule, if stated, decides.
    valid = bool(await tb.read(rm.TMPL_VALID) & 1 << INDEX)
    seen = "staged" if valid else "invalid"
    if rule is not None and seen != rule:
        tb.error(f"{label}: TMPL_VALID bit {INDEX} reads {int(valid)}, the rule of Template commands is {rule}")
    followed = rule or seen
    if followed == "invalid":
        tb.model.templates[INDEX] = None
    sums_before = (await tb.read(rm.TMPL_STATUS)) >> 16

    first = await order(tb, label, 0x0102030400 + number)
    entry = {"tmpl_valid_after_write": int(valid), "rule": followed,
             "reply": rm.REPLY_NAMES[first.reply] if first.reply is not None and first.reply < 10 else first.reply}
    if followed == "invalid" and first.reply != rm.TEMPLATE:
        tb.error(f"{label}: arm replied {entry['reply']}, expected TEMPLATE while the template is invalid")
    if followed == "staged" and first.reply == rm.ACCEPT and first.frame is not None:
        entry["payload_first_bytes"] = first.frame.frame[54:58].hex()
    if sums_before != old.template_sum():
        tb.error(f"{label}: TMPL_STATUS sum {sums_before:#06x} changed without a commit, "
                 f"last commit {old.template_sum():#06x}")

    # The next commit takes the written line, and orders then carry it.
    await tb.write(rm.TMPL_CMD, rm.TMPL_COMMIT | INDEX << 4)
    status = await tb.command_wait(rm.TMPL_STATUS)
    entry["sum_after_commit"] = status >> 16
    if status & 2 or status >> 16 != new.template_sum():
        tb.error(f"{label}: commit after the write gives TMPL_STATUS {status:#x}, model sum {new.template_sum():#06x}")
    tb.model.templates[INDEX] = new
    if not await tb.read(rm.TMPL_VALID) & 1 << INDEX:
        tb.error(f"{label}: template invalid after its commit")
    second = await order(tb, f"{label}, committed again", 0x0A0B0C0D00 + number)
    entry["reply_after_commit"] = second.reply
    if second.reply == rm.ACCEPT:
        tb.cover(f"order after a line write and a commit, rule {followed}")
    results[label] = entry


@cocotb.test()
async def test_template_line_write(dut):
    rule, sentences = spec_rule()
    tb = await standard_setup(dut, "template_line_write", seed=77, templates={INDEX: original()})
    tb.log.info("rule of Template commands for a written line: %s (%s)", rule or "not stated, either accepted",
                " ".join(sentences) or "no sentence")
    results = {}
    for number, (line, offset, new_bytes) in enumerate(CASES):
        await case(tb, number, line, offset, new_bytes, rule, results)
    await tb.cycles(1000)
    # Every frame at the peer had its checksums checked there, and the stream must be the committed messages.
    tb.check_streams()
    tb.record(spec_rule=rule, cases=results)
    await tb.check_snapshot(SESSION)
    tb.finish(tshark=True)
