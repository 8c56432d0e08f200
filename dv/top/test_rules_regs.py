"""Register map rules: unmapped and read-only addresses, refused commands, template checks and arm refusals."""

import cocotb

from env import regmap as rm
from env.model import Session, Template
from env.tb import simple_order, standard_setup, wait_done, wait_reply
from scenarios.exact import ExactWrite

UNMAPPED = [0x0008, 0x000C, 0x0058, 0x005C, 0x006C, 0x0070, 0x0074, 0x0078, 0x007C, 0x0130, 0x013C, 0x0148,
            0x017C, 0x021C, 0x0220, 0x02FC, 0x034C, 0x0400, 0x1000, 0x8000, 0xFFFC]
READ_ONLY = ["ID", "STATUS", "US_COUNT", "POOL_FREE", "HOST_LEVEL", "SESSION_CMD_STATUS", "SNAP_SESSION",
             "SNAP_SND_NXT", "SNAP_CELLS", "TMPL_STATUS", "TMPL_VALID"]
BAD_SESSION_CODES = (0, 6, 7)
REFUSED = 1 << 1
FRESH = 5  # a template slot that is never valid in this test


def body(length, seed=0):
    return bytes((seed + 13 * k) & 0xFF for k in range(length))


# Templates the commit must refuse, each with the rule it breaks
BAD_TEMPLATES = [
    ("length 31", Template(body(31), [(2, 2)], 10, 0)),
    ("length 513", Template(body(513), [(2, 2)], 10, 0)),
    ("field of 0 bytes", Template(body(64), [(2, 0)], 10, 0)),
    ("field of 9 bytes", Template(body(64), [(2, 9)], 20, 0)),
    ("field past the end", Template(body(64), [(60, 8)], 10, 0)),
    ("fields overlap", Template(body(64), [(2, 4), (5, 2)], 20, 0)),
    ("compensation inside the last field", Template(body(64), [(2, 4), (20, 4)], 22, 0)),
    ("compensation over a field's first byte", Template(body(64), [(2, 4), (20, 4)], 19, 0)),
    ("compensation past the end", Template(body(64), [(2, 4)], 63, 0)),
]

# Templates at the edges of the rules, which the commit must take
EDGE_TEMPLATES = [
    ("length 32, compensation at the end", Template(body(32, 1), [(0, 8)], 30, 0x0101)),
    ("length 512, four fields", Template(body(512, 2), [(0, 1), (1, 8), (9, 8), (500, 8)], 508, 0x0202)),
    ("compensation right after the field", Template(body(64, 3), [(10, 4)], 14, 0x0303)),
    ("no late field", Template(body(48, 4), [], 0, 0x0404)),
    ("compensation before the fields", Template(body(64, 5), [(10, 4), (30, 4)], 2, 0x0505)),
    ("field on the last byte", Template(body(64, 6), [(56, 8)], 40, 0x0606)),
]


async def commit_descriptor(tb, index, template):
    """Write a template's lines (up to 512 bytes) and descriptor and commit it; return TMPL_STATUS."""
    message = template.message[:512].ljust(32 * -(-min(template.length, 512) // 32), b"\0")
    for line in range(len(message) // 32):
        for k in range(8):
            await tb.write(rm.tmpl_line(k), int.from_bytes(message[32 * line + 4 * k:32 * line + 4 * k + 4], "little"))
        await tb.write(rm.TMPL_CMD, rm.TMPL_WRITE_LINE | index << 4 | line << 8)
        await tb.command_wait(rm.TMPL_STATUS)
    await tb.write(rm.TMPL_LENGTH, template.length)
    await tb.write(rm.TMPL_LATE_EN, (1 << len(template.late)) - 1)
    for field in range(4):
        offset, size = template.late[field] if field < len(template.late) else (0, 0)
        await tb.write(rm.tmpl_late(field), offset | size << 16)
    await tb.write(rm.TMPL_COMP, template.comp_offset)
    await tb.write(rm.TMPL_DECLARED, template.declared)
    await tb.write(rm.TMPL_CMD, rm.TMPL_WRITE_DESCRIPTOR | index << 4)
    await tb.command_wait(rm.TMPL_STATUS)
    await tb.write(rm.TMPL_CMD, rm.TMPL_COMMIT | index << 4)
    return await tb.command_wait(rm.TMPL_STATUS)


async def address_rules(tb):
    results = {}
    nonzero = {}
    for address in UNMAPPED:
        await tb.write(address, 0xFFFFFFFF)
        value = await tb.read(address)
        if value:
            nonzero[hex(address)] = hex(value)
    if nonzero:
        tb.error(f"addresses not in the map read non-zero after a write: {nonzero}")
    results["unmapped"] = len(UNMAPPED)

    changed = {}
    for name in READ_ONLY:
        address = getattr(rm, name)
        before = await tb.read(address)
        await tb.write(address, ~before & 0xFFFFFFFF)
        after = await tb.read(address)
        if name == "US_COUNT":
            if after - before > 2000 or after < before:
                changed[name] = (hex(before), hex(after))
        elif after != before:
            changed[name] = (hex(before), hex(after))
    if changed:
        tb.error(f"writes to read-only registers took effect: {changed}")
    if await tb.read(rm.ID) != rm.ID_VALUE:
        tb.error("ID changed")
    results["read_only"] = len(READ_ONLY)
    return results


async def command_rules(tb):
    results = {}
    for code in BAD_SESSION_CODES:
        await tb.write(rm.SESSION_CMD, code | 1 << 8)
        status = await tb.read(rm.SESSION_CMD_STATUS)
        results[f"code {code}"] = status
        if status & 3 != REFUSED:
            tb.error(f"session command code {code}: SESSION_CMD_STATUS {status:#x}, expected refused and not busy")
        else:
            tb.cover("refused command")
        state = await tb.read(rm.session_state(1))
        if state & 7 != rm.STATE_ACTIVE:
            tb.error(f"session command code {code} changed session 1 to state {state & 7}")

    # a snapshot clears the refusal, an activate of an ACTIVE session is refused and changes nothing
    await tb.write(rm.SESSION_CMD, rm.CMD_SNAPSHOT | 1 << 8)
    status = await tb.command_wait(rm.SESSION_CMD_STATUS)
    if status & REFUSED:
        tb.error(f"snapshot after a refused command: SESSION_CMD_STATUS {status:#x}")
    generation = (await tb.read(rm.session_state(1)) >> 8) & 0xF
    await tb.write(rm.SESSION_CMD, rm.CMD_ACTIVATE | 1 << 8)
    status = await tb.command_wait(rm.SESSION_CMD_STATUS)
    state = await tb.read(rm.session_state(1))
    if not status & REFUSED or state & 7 != rm.STATE_ACTIVE or (state >> 8) & 0xF != generation:
        tb.error(f"activate of an ACTIVE session: status {status:#x}, state {state:#x}, generation was {generation}")
    else:
        tb.cover("refused command")
    results["activate of an active session"] = status
    return results


async def template_rules(tb):
    results = {}
    good = tb.model.templates[0]
    before = await tb.read(rm.TMPL_STATUS) >> 16
    if before != good.template_sum():
        tb.error(f"TMPL_STATUS sum {before:#06x} after the last good commit, model {good.template_sum():#06x}")
    for label, template in BAD_TEMPLATES:
        if template.valid():
            tb.error(f"{label}: the model takes this template")
        status = await commit_descriptor(tb, FRESH, template)
        results[label] = "refused" if status & REFUSED else "taken"
        if not status & REFUSED:
            tb.error(f"{label}: the commit was taken")
        else:
            tb.cover("refused commit")
        if status >> 16 != before:
            tb.error(f"{label}: TMPL_STATUS sum moved to {status >> 16:#06x} on a refused commit")
        if await tb.read(rm.TMPL_VALID) & 1 << FRESH:
            tb.error(f"{label}: TMPL_VALID bit {FRESH} set after a refused commit")
    order = tb.arm(0, FRESH)
    await wait_reply(tb, order)

    edges = 0
    for index, (label, template) in enumerate(EDGE_TEMPLATES, start=8):
        status = await tb.load_template(index, template)
        results[label] = "refused" if status & REFUSED else "taken"
        order = await simple_order(tb, 0, index)
        if await wait_done(tb, order) != rm.COMMITTED:
            tb.error(f"{label}: order ended {rm.outcome_name(order.outcome)}")
        elif not status & REFUSED:
            edges += 1
        await tb.quiesce()
    if edges == len(EDGE_TEMPLATES):
        tb.cover("edge descriptors")

    # invalidate: the bit falls and arms are refused TEMPLATE
    await tb.write(rm.TMPL_CMD, rm.TMPL_INVALIDATE | 8 << 4)
    await tb.command_wait(rm.TMPL_STATUS)
    tb.model.templates[8] = None
    valid = await tb.read(rm.TMPL_VALID)
    if valid & 1 << 8:
        tb.error(f"TMPL_VALID {valid:#x} after template 8 was invalidated")
    order = tb.arm(0, 8)
    results["arm after invalidate"] = rm.REPLY_NAMES[await wait_reply(tb, order)]
    return results


async def arm_rules(tb):
    """MSS and QUOTA refusals against the model."""
    results = {}
    long = Template(body(100, 9), [(4, 4)], 50, 0)
    await tb.load_template(2, long)
    order = tb.arm(2, 2)
    results["message over the MSS"] = rm.REPLY_NAMES[await wait_reply(tb, order)]
    tb.peer.ack_policy = "none"
    first = await simple_order(tb, 3, 0)
    await wait_done(tb, first)
    await tb.until(lambda: first.frame is not None, 2000, "the first order's frame")
    order = tb.arm(3, 0)
    results["second message over a quota of 1"] = rm.REPLY_NAMES[await wait_reply(tb, order)]
    tb.peer.ack_policy = "every"
    tb.peer.send_ack(3)
    await tb.quiesce()
    await tb.cycles(400)
    order = await simple_order(tb, 3, 0)
    results["after the ACK"] = rm.outcome_name(await wait_done(tb, order))
    await tb.quiesce()
    # every cell back, so that POOL_FREE holds still for the read-only check
    await tb.until(lambda: tb.model.pool_free == 512, 4000, "every cell back in the model")
    await tb.cycles(400)
    return results


async def irq_and_ttl(tb):
    """W1C and mask of IRQ_STATUS on the bits the link's rise left set, and IP_TTL on the wire."""
    results = {}
    status = await tb.read(rm.IRQ_STATUS)
    results["irq_status_after_bring_up"] = status
    if not status:
        tb.error("IRQ_STATUS reads 0 after the link came up, so the write-one-to-clear check has no bit")
    else:
        await tb.write(rm.IRQ_MASK, 0)
        await tb.write(rm.IRQ_STATUS, 0)
        await tb.cycles(4)
        if await tb.read(rm.IRQ_STATUS) != status or int(tb.dut.toe_host_irq.value):
            tb.error("a write of 0 to IRQ_STATUS changed it, or toe_host_irq is high with IRQ_MASK 0")
        await tb.write(rm.IRQ_MASK, status)
        await tb.cycles(4)
        if not int(tb.dut.toe_host_irq.value):
            tb.error(f"toe_host_irq low with IRQ_STATUS {status:#x} enabled")
        await tb.write(rm.IRQ_STATUS, status)
        await tb.cycles(4)
        after = await tb.read(rm.IRQ_STATUS)
        if after or int(tb.dut.toe_host_irq.value):
            tb.error(f"IRQ_STATUS {after:#x} and toe_host_irq {int(tb.dut.toe_host_irq.value)} after writing ones")
        await tb.write(rm.IRQ_MASK, 0)

    await tb.write(rm.IP_TTL, 5)
    tb.model.ttl = 5
    order = await simple_order(tb, 0, 0)
    results["order with TTL 5"] = rm.outcome_name(await wait_done(tb, order))
    await tb.quiesce()
    await tb.cycles(400)
    await tb.write(rm.IP_TTL, 64)
    tb.model.ttl = 64
    return results


@cocotb.test()
async def test_rules_regs(dut):
    tb = await standard_setup(dut, "rules_regs", sessions=(0, 1, 2, 3), seed=17,
                              session_config=lambda s: {2: {"mss": 64}, 3: {"quota": 1}}.get(s, {}),
                              templates={0: Template(body(64, 5), [(8, 4)], 40, 0x4321)})
    results = {"interrupt and TTL": await irq_and_ttl(tb), "commands": await command_rules(tb),
               "templates": await template_rules(tb),
               "arms": await arm_rules(tb), "addresses": await address_rules(tb)}
    await tb.cycles(600)
    tb.record(**results)
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_rules_arm_at_activation(dut):
    """Arms in every cycle around the write that activates a session: refused SESSION up to the
    cycle after the activation, which is the cycle after the write's handshake."""
    tb = await standard_setup(dut, "rules_arm_at_activation", sessions=(), seed=29,
                              templates={0: Template(body(64, 6), [(8, 4)], 40, 0x5555)})
    results = {}
    for index in (4, 5):
        session = Session(index, rto=2_000_000, quota=64)
        for address, value in session.staging():
            await tb.write(address, value)
        tb.model.sessions[index] = session
        tb.peer.attach(session)
        at = tb.cycle + 10
        write = ExactWrite(tb, rm.SESSION_CMD, rm.CMD_ACTIVATE | index << 8, at)
        tb.reply_override = {rm.SESSION, rm.ACCEPT, rm.BUSY}
        orders = []
        for cycle in range(at - 2, at + 10):
            order = tb.arm(index, 0, at=cycle)
            tb.late(order, 0, 0x0A0B0C0D + cycle, at=cycle + 2)
            tb.commit(order, at=cycle + 2)
            orders.append(order)
        await tb.until(lambda: write.response is not None and orders[-1].reply is not None, 200,
                       "write response and replies")
        tb.reply_override = None
        session.state = rm.STATE_ACTIVE
        replies = {order.arm_cycle - write.handshake: rm.REPLY_NAMES[order.reply] for order in orders}
        results[f"session {index}"] = {"handshake_after_valid": write.handshake - at, "replies": replies}
        for offset, reply in replies.items():
            if offset <= 2 and reply != "SESSION":
                tb.error(f"session {index}: arm {offset} cycles after the activating write was taken "
                         f"replied {reply}, expected SESSION")
        if replies.get(3) != "ACCEPT":
            tb.error(f"session {index}: arm 3 cycles after the activating write was taken replied "
                     f"{replies.get(3)}, expected ACCEPT")
        elif all(reply == "SESSION" for offset, reply in replies.items() if offset <= 2):
            tb.cover("first cycle an arm of a new session is accepted")
        status = await tb.command_wait(rm.SESSION_CMD_STATUS)
        state = await tb.read(rm.session_state(index))
        if status & REFUSED or state & 7 != rm.STATE_ACTIVE:
            tb.error(f"session {index}: activate status {status:#x}, state {state:#x}")
        session.generation = (state >> 8) & 0xF
        await tb.quiesce()
        await tb.cycles(400)
    tb.record(**results)
    tb.check_streams()
    tb.finish()
