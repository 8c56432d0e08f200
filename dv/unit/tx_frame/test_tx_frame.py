"""Frame builder tests: every frame kind in the four layouts, late fields,
compensation, aborts, deadlines, pool words, host frames and templates."""

import random

import cocotb

from txf_env import (ACK, HOST, ORDER, RETRANS, TEMPLATE_REQ, TMPL_COMMIT, TMPL_WRITE_DESC,
                     TMPL_WRITE_LINE, Env, Template, compare_frame, header_length, ones_sum_bytes)

LAYOUTS = [(0, 0), (0, 1), (1, 0), (1, 1)]


def make_templates(seed):
    """Late fields at the start, middle, end and odd offsets of the payload,
    and one template with its compensation field ahead of every field."""
    body = lambda n, k: bytes((i * 7 + k * 13 + seed) & 0xFF for i in range(n))
    return [
        Template(body(64, 1), [(0, 4), (13, 3)], 40, 0x1234),
        Template(body(200, 2), [(1, 8), (100, 2), (181, 5)], 190, 0x0000),
        Template(body(32, 3), [(0, 8), (20, 7)], 28, 0xFFFF),
        Template(body(512, 4), [(3, 1), (250, 4), (501, 8), (509, 1)], 510, 0x8001),
        Template(body(96, 5), [], 94, 0x4321),
        Template(body(77, 6), [(10, 2), (33, 6), (60, 3), (70, 4)], 75, 0x00FF),
        Template(body(48, 7), [(20, 4), (41, 7)], 2, 0x7E57),
    ]


def finish(env, frames_sent=True):
    """Checks every test ends with: the MAC beside the model agreed on every
    load, and its terminated frames match the model's with a good FCS."""
    assert not env.mac.errors, env.mac.errors[:5]
    assert env.wire_frames or not frames_sent, "no frame seen on the MAC output"
    env.check_wire()


def late_values(rng, template):
    return [rng.getrandbits(64) for _ in template.fields]


class Order:
    """An order as the strategy port would hand it over."""

    def __init__(self, env, session, index, template, seq, values, cells=(5, 6, 7, 8)):
        self.env = env
        self.session = session
        self.index = index
        self.template = template
        self.seq = seq
        self.values = values
        self.cells = list(cells)
        state = env.sessions[session]["cfg"]
        self.ts, self.vlan = state["ts_en"], state["vlan_en"]
        info = env.template_info(index)
        self.lane4 = info["lane4"] >> (2 * self.ts + self.vlan) & 1
        assert self.lane4 == int(template.lane4(self.ts, self.vlan)), "start lane choice"
        assert info["payload_sum"] == ones_sum_bytes_add(template), "payload sum in the summary"
        self.bank = env.next_bank()
        packed_cells = 0
        for i, cell in enumerate(self.cells):
            packed_cells |= cell << (9 * i)
        self.cmd = dict(kind=ORDER, session=session, template_id=index, tag=seq & 0xFF,
                        start_lane4=self.lane4, bank=self.bank, seq=seq,
                        length=template.length, payload_sum=info["payload_sum"],
                        cells=packed_cells)

    def message(self):
        return self.template.message(self.values)

    def expected(self, ip_id):
        return self.env.expected_tcp(self.session, self.seq, self.message(), ip_id)

    def field_block(self, i):
        offset = self.template.fields[i][0]
        return (4 * self.lane4 + 8 + header_length(self.ts, self.vlan) + offset) // 8

    def comp_block(self):
        return (4 * self.lane4 + 8 + header_length(self.ts, self.vlan) + self.template.comp) // 8

    def due_block(self, i):
        """The compensation block is due for every field as well."""
        return min(self.field_block(i), self.comp_block())

    def last_block(self):
        return (4 * self.lane4 + 7 + header_length(self.ts, self.vlan) + self.template.length) // 8


def ones_sum_bytes_add(template):
    total = template.template_sum() + template.declared
    return (total & 0xFFFF) + (total >> 16)


async def setup(dut, seed=1, speed_25g=True, phase=0, layouts=LAYOUTS, budget=60000):
    env = Env(dut, seed=seed, speed_25g=speed_25g, phase=phase)
    await env.start()
    env.budget = budget
    for session, (ts, vlan) in enumerate(layouts):
        await env.add_session(session, vlan=vlan, ts=ts, rcv_nxt=0x1000 + 77 * session,
                              window=0x2000 - session, rcv_scale=session % 3)
    templates = make_templates(seed)
    for index, template in enumerate(templates):
        status = await env.load_template(index, template)
        assert not status["error"], f"template {index} refused"
        assert status["sum"] == template.template_sum(), (
            f"template {index} sum {status['sum']:04x} expected {template.template_sum():04x}")
    await env.cycles(4)
    return env, templates


async def wait_frames(env, count, limit=3000):
    for _ in range(limit):
        if len(env.mac.frames) >= count and env.mac.current is None:
            return
        await env.cycle()
    raise AssertionError(f"watchdog: {count} frames expected, {len(env.mac.frames)} seen")


async def send_order(env, order, late_at=2, commit_at=None, abort_at=None, late_gap=1):
    """Arm now, give the late words from late_at on and commit after them."""
    schedule = {0: dict(cmd=order.cmd)}
    cycle = late_at
    for i, value in enumerate(order.values):
        schedule.setdefault(cycle, {})["late"] = (i, value)
        cycle += late_gap
    if commit_at is None:
        commit_at = cycle
    if commit_at >= 0:
        schedule.setdefault(commit_at, {})["commit"] = order.bank
    if abort_at is not None:
        schedule.setdefault(abort_at, {})["abort"] = order.bank
    last = max(schedule)
    for step in range(last + 1):
        if step in schedule:
            env.set(**schedule[step])
        await env.cycle()


def check_pool_words(env, order, writes):
    message = order.message()
    got = bytearray(len(message) + 32)
    seen = set()
    for write in writes:
        cell = order.cells.index(write["cell_index"])
        offset = 128 * cell + 32 * write["word"]
        assert offset not in seen, "pool word written twice"
        seen.add(offset)
        got[offset:offset + 32] = write["data"].to_bytes(32, "little")
        assert write["last"] == int(offset + 32 >= len(message)), "pool last flag"
    words = (len(message) + 31) // 32
    assert len(seen) == words, f"{len(seen)} pool words, expected {words}"
    padded = message + bytes(-len(message) % 32)
    assert bytes(got[:len(padded)]) == padded, "pool words differ from the sent message"


async def run_orders(env, templates, rng, ip_id, both_lanes=True):
    """One committed order per template and layout; returns the next IP id."""
    lanes = set()
    seq = 0xFFFFFF00
    for session in range(len(env.sessions)):
        for index, template in enumerate(templates):
            order = Order(env, session, index, template, seq, late_values(rng, template))
            lanes.add(order.lane4)
            frames = len(env.mac.frames)
            writes = len(env.pool_writes)
            await send_order(env, order)
            await wait_frames(env, frames + 1)
            await env.cycles(6)
            frame = env.mac.frames[frames]
            assert frame["end"] == "term", f"order ended with {frame['end']}"
            compare_frame(frame["bytes"], order.expected(ip_id))
            check_pool_words(env, order, env.pool_writes[writes:])
            report = env.reports[-1]
            assert report["kind"] == ORDER and report["session"] == session
            assert not report["errored"] and not report["flushed"]
            state = env.sessions[session]
            assert report["ack"] == state["rcv_nxt"]
            edge = state["rcv_nxt"] + (state["window"] << state["cfg"]["rcv_scale"])
            assert report["right_edge"] == edge & 0xFFFFFFFF
            ip_id += 1
            seq = (seq + template.length) & 0xFFFFFFFF
    if both_lanes:
        assert lanes == {0, 1}, "both start lanes"
    return ip_id


@cocotb.test()
async def test_orders_25g(dut):
    """Orders of every template in all four layouts at 25G, with pool words."""
    env, templates = await setup(dut, seed=11)
    await run_orders(env, templates, random.Random(11), 0)
    assert not env.mac.errors, env.mac.errors
    assert not env.late_misses and not env.no_commits
    finish(env)


@cocotb.test()
async def test_orders_10g(dut):
    """Orders at 10G in every phase of the load pattern."""
    for phase in range(5):
        env, templates = await setup(dut, seed=20 + phase, speed_25g=False, phase=phase,
                                     layouts=[LAYOUTS[phase % 4]])
        await run_orders(env, templates[:3], random.Random(phase), 0, both_lanes=False)
        finish(env)
    finish(env)


@cocotb.test()
async def test_start_latency(dut):
    """On an idle line the start block is loaded in the cycle the order arrives."""
    env, templates = await setup(dut, seed=3)
    rng = random.Random(3)
    order = Order(env, 0, 0, templates[0], 100, late_values(rng, templates[0]))
    arm_cycle = env.cycle_count + 1
    await send_order(env, order)
    await wait_frames(env, 1)
    assert env.mac.frames[0]["start_cycle"] == arm_cycle, "start block not loaded on arrival"
    finish(env)


async def order_with_deadline(env, order, field, slack):
    """Late word for one field given slack cycles before its block is loaded."""
    env.set(cmd=order.cmd)
    await env.cycle()
    start = env.mac.current["start_cycle"] if env.mac.current else None
    assert start is not None, "start block not loaded"
    due = start + order.field_block(field)
    others = [i for i in range(len(order.values)) if i != field]
    for i in others:
        env.set(late=(i, order.values[i]))
        await env.cycle()
    while env.cycle_count + 1 < due - slack:
        await env.cycle()
    env.set(late=(field, order.values[field]))
    await env.cycle()
    env.set(commit=order.bank)
    await env.cycle()


@cocotb.test()
async def test_late_deadline(dut):
    """A word one cycle before its block makes it; at the block's load it misses."""
    env, templates = await setup(dut, seed=4, layouts=[(0, 0)])
    rng = random.Random(4)
    ip_id = 0
    for field in range(3):
        order = Order(env, 0, 1, templates[1], 0x1000, late_values(rng, templates[1]))
        frames = len(env.mac.frames)
        await order_with_deadline(env, order, field, slack=1)
        await wait_frames(env, frames + 1)
        frame = env.mac.frames[frames]
        assert frame["end"] == "term", f"field {field} in time but frame ended in error"
        compare_frame(frame["bytes"], order.expected(ip_id))
        ip_id += 1
        await env.cycles(4)

        order = Order(env, 0, 1, templates[1], 0x2000, late_values(rng, templates[1]))
        frames = len(env.mac.frames)
        misses = len(env.late_misses)
        await order_with_deadline(env, order, field, slack=0)
        await wait_frames(env, frames + 1)
        frame = env.mac.frames[frames]
        assert frame["end"] == "error", f"field {field} late but frame not cut"
        assert len(env.late_misses) == misses + 1, "late miss not reported"
        assert env.late_misses[-1] == (frame["end_cycle"], order.bank)
        start = frame["start_cycle"]
        assert frame["end_cycle"] == start + order.field_block(field), "error block position"
        report = env.reports[-1]
        assert report["errored"] and not report["flushed"]
        ip_id += 1
        await env.cycles(4)
    finish(env)


@cocotb.test()
async def test_abort_every_block(dut):
    """An abort event at every cycle of an order ends it in an error block."""
    env, templates = await setup(dut, seed=5, layouts=[(1, 1)])
    rng = random.Random(5)
    template = templates[0]
    probe = Order(env, 0, 0, template, 1, late_values(rng, template))
    blocks = probe.last_block() + 2
    env.bank = probe.bank
    for when in range(1, blocks + 2):
        order = Order(env, 0, 0, template, 1, late_values(rng, template))
        frames = len(env.mac.frames)
        await send_order(env, order, late_at=1, commit_at=-1, abort_at=when)
        await wait_frames(env, frames + 1)
        frame = env.mac.frames[frames]
        assert frame["end"] == "error", f"abort at {when}: frame ended with {frame['end']}"
        arm = frame["start_cycle"]
        last_lane = (4 * order.lane4 + 7 + header_length(order.ts, order.vlan)
                     + template.length) % 8
        term_block = order.last_block() + (1 if last_lane > 2 else 0)
        expected_end = min(arm + when, arm + term_block)
        assert frame["end_cycle"] == expected_end, (
            f"abort at {when}: error at {frame['end_cycle'] - arm}, expected {expected_end - arm}")
        await env.cycles(6)
        report = env.reports[-1]
        assert report["errored"] and not report["flushed"]
    assert not env.mac.errors, env.mac.errors
    finish(env)


@cocotb.test()
async def test_abort_before_start(dut):
    """An order waiting behind a frame is dropped by an abort with no wire activity."""
    env, templates = await setup(dut, seed=6, layouts=[(0, 0)])
    rng = random.Random(6)
    first = Order(env, 0, 3, templates[3], 0x10, late_values(rng, templates[3]))
    await send_order(env, first)
    second = Order(env, 0, 0, templates[0], 0x20, late_values(rng, templates[0]))
    env.set(cmd=second.cmd)
    await env.cycle()
    await env.cycles(3)
    env.set(abort=second.bank)
    await env.cycle()
    await wait_frames(env, 1)
    await env.cycles(20)
    assert len(env.mac.frames) == 1, "aborted order reached the wire"
    flushed = [r for r in env.reports if r["flushed"]]
    assert len(flushed) == 1 and flushed[0]["kind"] == ORDER
    third = Order(env, 0, 0, templates[0], 0x30, late_values(rng, templates[0]))
    await send_order(env, third)
    await wait_frames(env, 2)
    compare_frame(env.mac.frames[1]["bytes"], third.expected(0), ignore_id=True)
    finish(env)


async def order_replaces_dropped(env, templates, rng, drop_at):
    """Order H of 512 bytes on the wire and order A waiting behind it. With
    drop_at given, A is aborted in that cycle and order C, on A's bank and
    template, arrives in the same cycle. Returns the start of the run, the
    end cycle of H and the order that went out behind H with its frame."""
    while (env.cycle_count + 1) % 5:
        await env.cycle()
    frames = len(env.mac.frames)
    reports = len(env.reports)
    base = env.cycle_count + 1
    ahead = Order(env, 0, 3, templates[3], 0x100, late_values(rng, templates[3]))
    waiting = Order(env, 0, 0, templates[0], 0x300, late_values(rng, templates[0]))
    plan = {0: dict(cmd=ahead.cmd), 10: dict(cmd=waiting.cmd)}
    for i, value in enumerate(ahead.values):
        plan.setdefault(2 + i, {})["late"] = (i, value)
    plan.setdefault(2 + len(ahead.values), {})["commit"] = ahead.bank
    behind = waiting
    if drop_at is not None:
        behind = Order(env, 0, 0, templates[0], 0x500, late_values(rng, templates[0]))
        behind.bank = waiting.bank
        behind.cmd["bank"] = waiting.bank
        plan.setdefault(drop_at, {}).update(abort=waiting.bank, cmd=behind.cmd)
    last = max(plan)
    for i, value in enumerate(behind.values):
        plan.setdefault(last + 1 + i, {})["late"] = (i, value)
    plan.setdefault(last + 1 + len(behind.values), {})["commit"] = behind.bank
    for step in range(max(plan) + 1):
        if step in plan:
            env.set(**plan[step])
        await env.cycle()
    await wait_frames(env, frames + 2)
    await env.cycles(10)
    ours = env.mac.frames[frames:]
    assert len(ours) == 2, f"drop at {drop_at}: {len(ours)} frames"
    assert ours[1]["end"] == "term", f"drop at {drop_at}: order behind ended {ours[1]['end']}"
    compare_frame(ours[1]["bytes"], behind.expected(0), ignore_id=True)
    if drop_at is not None:
        flushed = [r for r in env.reports[reports:] if r["flushed"] and r["kind"] == ORDER]
        assert len(flushed) == 1, f"drop at {drop_at}: flush reports {flushed}"
    return base, ours[0]["end_cycle"] - base, ours[1]["start_cycle"] - base


@cocotb.test()
async def test_order_on_drop(dut):
    """An order that arrives in the cycle the waiting order is aborted takes
    the start that the aborted order would have had, whether that order still
    waits behind the frame on the wire, is due to start in this cycle or has
    its start block in the FIFO, at 25G and in every phase of the 10G loads."""
    late = []
    for speed_25g, phase in ((True, 0), (False, 0), (False, 1), (False, 2), (False, 3), (False, 4)):
        env, templates = await setup(dut, seed=42 + phase, speed_25g=speed_25g, phase=phase,
                                     layouts=[(0, 0)])
        rng = random.Random(42 + phase)
        _, ahead_end, start = await order_replaces_dropped(env, templates, rng, None)
        assert start > ahead_end, "reference run"
        for drop_at in range(ahead_end - 1, start + 1):
            _, _, seen = await order_replaces_dropped(env, templates, rng, drop_at)
            if seen != start:
                late.append(f"{'25G' if speed_25g else f'10G phase {phase}'}: drop at {drop_at} "
                            f"(frame ahead ends at {ahead_end}), start at {seen}, expected {start}")
        finish(env)
    assert not late, "; ".join(late)


@cocotb.test()
async def test_no_commit(dut):
    """Without a commit the block holding the terminate becomes an error block."""
    env, templates = await setup(dut, seed=7, layouts=LAYOUTS)
    rng = random.Random(7)
    kinds = set()
    for session in range(4):
        for index in (0, 2, 5):
            order = Order(env, session, index, templates[index], 0x40,
                          late_values(rng, templates[index]))
            frames = len(env.mac.frames)
            await send_order(env, order, commit_at=-1)
            await wait_frames(env, frames + 1)
            frame = env.mac.frames[frames]
            assert frame["end"] == "error"
            last_lane = (4 * order.lane4 + 7 + header_length(order.ts, order.vlan)
                         + order.template.length) % 8
            term_block = order.last_block() + (1 if last_lane > 2 else 0)
            kinds.add(last_lane > 2)
            assert frame["end_cycle"] == frame["start_cycle"] + term_block, "error position"
            assert env.no_commits and env.no_commits[-1] == (frame["end_cycle"], order.bank)
            await env.cycles(6)
    assert kinds == {False, True}, "terminate in the last block and in the block after it"
    finish(env)


@cocotb.test()
async def test_commit_at_terminate(dut):
    """A commit that arrives for the terminate block's load is in time."""
    env, templates = await setup(dut, seed=8, layouts=[(0, 0), (1, 1)])
    rng = random.Random(8)
    for session, index in ((0, 0), (1, 0), (0, 5), (1, 2)):
        order = Order(env, session, index, templates[index], 0x50,
                      late_values(rng, templates[index]))
        last_lane = (4 * order.lane4 + 7 + header_length(order.ts, order.vlan)
                     + order.template.length) % 8
        term_block = order.last_block() + (1 if last_lane > 2 else 0)
        frames = len(env.mac.frames)
        await send_order(env, order, commit_at=term_block)
        await wait_frames(env, frames + 1)
        frame = env.mac.frames[frames]
        assert frame["end"] == "term", f"template {index} session {session}: commit missed"
        await env.cycles(6)
    finish(env)


@cocotb.test()
async def test_two_banks_back_to_back(dut):
    """A committed order with late bytes still ahead and the next order armed
    behind it keep their own late values (two banks)."""
    env, templates = await setup(dut, seed=9, layouts=[(0, 0), (1, 0)])
    rng = random.Random(9)
    template = templates[3]
    first = Order(env, 0, 3, template, 0x100, late_values(rng, template))
    second = Order(env, 1, 3, template, 0x300, late_values(rng, template))
    schedule = {0: dict(cmd=first.cmd)}
    for i, value in enumerate(first.values):
        schedule.setdefault(2 + i, {})["late"] = (i, value)
    schedule[7] = dict(commit=first.bank)
    schedule[9] = dict(cmd=second.cmd)
    for i, value in enumerate(second.values):
        schedule[11 + i] = dict(late=(i, value))
    schedule[16] = dict(commit=second.bank)
    for step in range(17):
        if step in schedule:
            env.set(**schedule[step])
        await env.cycle()
    await wait_frames(env, 2)
    compare_frame(env.mac.frames[0]["bytes"], first.expected(0))
    compare_frame(env.mac.frames[1]["bytes"], second.expected(1))
    gap = env.mac.frames[1]["start_cycle"] - env.mac.frames[0]["end_cycle"]
    assert gap <= 3, f"second order started {gap} cycles after the first ended"
    finish(env)


async def committed_then_aborted(env, template_index, template, rng, abort_step):
    """A committed order with the next order armed behind it, which is
    aborted abort_step cycles after the first arm. Returns the committed
    order, the cycle of its frame end counted from the arm, and its pool
    writes."""
    first = Order(env, 0, template_index, template, 0x100, late_values(rng, template),
                  cells=(5, 6, 7, 8))
    second = Order(env, 0, template_index, template, 0x140, late_values(rng, template),
                   cells=(9, 10, 11, 12))
    frames = len(env.mac.frames)
    writes = len(env.pool_writes)
    # Same place in the 10G load pattern every time, so the frame end is
    # the same cycle after the arm.
    while env.cycle_count % 5:
        await env.cycle()
    arm_cycle = env.cycle_count
    schedule = {0: dict(cmd=first.cmd)}
    for i, value in enumerate(first.values):
        schedule.setdefault(2 + i, {})["late"] = (i, value)
    commit_step = 2 + len(first.values)
    schedule[commit_step] = dict(commit=first.bank)
    schedule[commit_step + 2] = dict(cmd=second.cmd)
    for i, value in enumerate(second.values):
        schedule[commit_step + 3 + i] = dict(late=(i, value))
    schedule.setdefault(abort_step, {})["abort"] = second.bank
    for step in range(max(schedule) + 1):
        if step in schedule:
            env.set(**schedule[step])
        await env.cycle()
    await wait_frames(env, frames + 1)
    await env.cycles(40)
    frame = env.mac.frames[frames]
    assert frame["end"] == "term", (
        f"template {template_index}, abort at {abort_step}: committed order ended with {frame['end']}")
    first_writes = [w for w in env.pool_writes[writes:] if w["cell_index"] in first.cells]
    return first, frame["end_cycle"] - arm_cycle, first_writes


@cocotb.test()
async def test_abort_behind_committed_order(dut):
    """An abort of the order armed behind a committed one, in every cycle
    around the end of the committed frame, leaves the committed order's pool
    words complete. Its last word can still be on its way to the pool then."""
    env, templates = await setup(dut, seed=12, speed_25g=False, layouts=[(0, 0)])
    rng = random.Random(12)
    for index, template in enumerate(templates):
        _, end, _ = await committed_then_aborted(env, index, template, rng, 1000)
        for abort_step in range(end - 8, end + 6):
            first, _, writes = await committed_then_aborted(env, index, template, rng, abort_step)
            try:
                check_pool_words(env, first, writes)
            except AssertionError as error:
                raise AssertionError(f"template {index}, abort of the next order {abort_step - end} "
                                     f"cycles after the frame end: {error}") from None
    finish(env)


@cocotb.test()
async def test_compensation_with_last_field(dut):
    """The compensation field shares a block with the last late field, whose
    word arrives one cycle before that block, at both start lanes."""
    env, templates = await setup(dut, seed=10, layouts=LAYOUTS)
    rng = random.Random(10)
    lanes = set()
    for session in range(4):
        head = header_length(*LAYOUTS[session])
        for residue in (0, 2, 5, 6):
            offset = (residue - head) % 8 + 24
            template = Template(bytes(range(offset + 10)), [(offset, 4)], offset + 4, 0x0101)
            status = await env.load_template(7, template)
            assert not status["error"]
            order = Order(env, session, 7, template, 0x77, late_values(rng, template))
            assert order.field_block(0) == order.comp_block(), "bench template layout"
            lanes.add(order.lane4)
            frames = len(env.mac.frames)
            await order_with_deadline(env, order, 0, slack=1)
            await wait_frames(env, frames + 1)
            frame = env.mac.frames[frames]
            assert frame["end"] == "term"
            compare_frame(frame["bytes"], order.expected(0), ignore_id=True)
            await env.cycles(4)
    assert lanes == {0, 1}
    finish(env)


async def order_with_due(env, order, field, slack):
    """Late word for one field given slack cycles before the load of the block
    it is due for, the other words at once, then the commit. At 10G the start
    waits for a load. Returns the cycle of that load."""
    env.set(cmd=order.cmd)
    await env.cycle()
    while env.mac.current is None:
        await env.cycle()
    start = env.mac.current["start_cycle"]
    loads = [c for c in range(start, start + 4000) if env.load_now(c)]
    due = loads[order.due_block(field)]
    for i in range(len(order.values)):
        if i != field:
            env.set(late=(i, order.values[i]))
            await env.cycle()
    assert env.cycle_count + 1 <= due - slack, "bench: other words too late"
    while env.cycle_count + 1 < due - slack:
        await env.cycle()
    env.set(late=(field, order.values[field]))
    await env.cycle()
    env.set(commit=order.bank)
    await env.cycle()
    return due


async def field_due_case(env, order, field, ip_id):
    """The word one cycle before the due load makes the frame, and at the
    load it cuts the frame there with a late miss."""
    frames = len(env.mac.frames)
    await order_with_due(env, order, field, slack=1)
    await wait_frames(env, frames + 1)
    frame = env.mac.frames[frames]
    assert frame["end"] == "term", "word one cycle before its due block missed"
    compare_frame(frame["bytes"], order.expected(ip_id), ignore_id=True)
    await env.cycles(4)

    order.bank = env.next_bank()
    order.cmd["bank"] = order.bank
    frames = len(env.mac.frames)
    misses = len(env.late_misses)
    due = await order_with_due(env, order, field, slack=0)
    await wait_frames(env, frames + 1)
    frame = env.mac.frames[frames]
    assert frame["end"] == "error", "word at the load of its due block was taken"
    assert frame["end_cycle"] == due, (
        f"error block at {frame['end_cycle'] - frame['start_cycle']}, "
        f"due at {due - frame['start_cycle']}")
    assert len(env.late_misses) == misses + 1
    assert env.late_misses[-1] == (due, order.bank)
    await env.cycles(4)


@cocotb.test()
async def test_late_field_on_last_byte(dut):
    """A field that ends on the last message byte, at both start lanes and
    both speeds, with the compensation field in an earlier block and in its
    own block before it. The compensation block is the deadline of the field."""
    for speed_25g, phase in ((True, 0), (False, 2)):
        env, _ = await setup(dut, seed=40, speed_25g=speed_25g, phase=phase,
                             layouts=[(0, 0), (1, 1)])
        rng = random.Random(40)
        seen = set()
        for session in range(2):
            head = header_length(*LAYOUTS[3 * session])
            for residue in range(8):
                offset = 40 + residue
                for comp_before in (False, True):
                    comp = offset - 2 if comp_before else 3
                    body = bytes(rng.getrandbits(8) for _ in range(offset + 4))
                    template = Template(body, [(0, 2), (offset, 4)], comp, 0x1357)
                    if comp_before:
                        lane4 = template.lane4(*LAYOUTS[3 * session])
                        place = 4 * lane4 + 8 + head
                        if (place + comp) // 8 != (place + offset) // 8:
                            continue
                    status = await env.load_template(8, template)
                    assert not status["error"], f"template with comp at {comp} refused"
                    order = Order(env, session, 8, template, 0x3000 + offset,
                                  late_values(rng, template))
                    if comp_before:
                        assert order.comp_block() == order.field_block(1)
                    else:
                        assert order.comp_block() < order.field_block(1)
                    seen.add((order.lane4, comp_before))
                    await field_due_case(env, order, 1, 0)
        assert seen == {(0, False), (1, False), (0, True), (1, True)}, seen
        finish(env)


@cocotb.test()
async def test_field_after_compensation(dut):
    """Fields behind the compensation field are served when their words
    arrive before the compensation block, and all of them miss there
    otherwise. Late bytes in later blocks come from the bank."""
    for speed_25g in (True, False):
        env, templates = await setup(dut, seed=41, speed_25g=speed_25g, layouts=[(0, 0), (1, 0)])
        rng = random.Random(41)
        template = templates[6]
        for session in range(2):
            for field in range(len(template.fields)):
                order = Order(env, session, 6, template, 0x4100 + field,
                              late_values(rng, template))
                assert order.due_block(field) == order.comp_block() < order.field_block(field)
                await field_due_case(env, order, field, 0)
        finish(env)


@cocotb.test()
async def test_duplicate_late_words(dut):
    """Repeated, unknown and stray late words are ignored and counted."""
    env, templates = await setup(dut, seed=12, layouts=[(0, 0)])
    rng = random.Random(12)
    order = Order(env, 0, 0, templates[0], 0x90, late_values(rng, templates[0]))
    env.set(late=(0, 5))
    await env.cycle()
    env.set(cmd=order.cmd)
    await env.cycle()
    await env.cycle()
    env.set(late=(0, order.values[0]))
    await env.cycle()
    env.set(late=(0, 0xDEAD))
    await env.cycle()
    env.set(late=(3, 0xBEEF))
    await env.cycle()
    env.set(late=(1, order.values[1]))
    await env.cycle()
    env.set(commit=order.bank)
    await env.cycle()
    await wait_frames(env, 1)
    compare_frame(env.mac.frames[0]["bytes"], order.expected(0))
    assert env.late_duplicates == 3, f"{env.late_duplicates} ignored words counted"
    finish(env)


@cocotb.test()
async def test_pure_ack_and_probe(dut):
    """Pure ACKs and window probes in all layouts, padded to 60 bytes."""
    env, _ = await setup(dut, seed=13)
    ip_id = 0
    for session in range(4):
        for probe in (0, 1):
            seq = 0x5000 + session
            frames = len(env.mac.frames)
            env.set(cmd=dict(kind=ACK, session=session, seq=seq, probe=probe))
            await env.cycle()
            await wait_frames(env, frames + 1)
            compare_frame(env.mac.frames[frames]["bytes"],
                          env.expected_tcp(session, seq, b"", ip_id))
            ip_id += 1
            await env.cycles(4)
            assert env.reports[-1]["kind"] == ACK and not env.reports[-1]["errored"]
    finish(env)


@cocotb.test()
async def test_host_frames(dut):
    """Host frames of several lengths, padded to 60 bytes, in both start lanes."""
    env, _ = await setup(dut, seed=14, layouts=[(0, 0)])
    rng = random.Random(14)
    lengths = [14, 59, 60, 61, 64, 67, 100, 333, 1000, 1518]
    frames = []
    for length in lengths:
        frames.append(bytes(rng.getrandbits(8) for _ in range(length)))
    lanes = set()
    for frame in frames:
        env.host_frames.append(frame)
        count = len(env.mac.frames)
        while not int(env.dut.arb_ready.value):
            await env.cycle()
        env.set(cmd=dict(kind=HOST))
        await env.cycle()
        await wait_frames(env, count + 1)
        got = env.mac.frames[count]
        lanes.add(got["lane4"])
        assert got["end"] == "term"
        assert bytes(got["bytes"]) == frame + bytes(max(0, 60 - len(frame))), "host frame bytes"
        await env.cycles(3)
    assert len([e for e in env.host_events if e[0] == "release"]) == len(lengths)
    finish(env)


@cocotb.test()
async def test_short_host_frames(dut):
    """Host frames of one to three words, granted in every cycle of the 10G
    load pattern on an idle line and behind an order, and at 25G. The whole
    frame can be in the block builder before its start block is loaded, and
    each must still go out padded, with the next one behind it."""
    lengths = [1, 2, 8, 9, 16, 17, 24]
    for speed_25g in (False, True):
        env, templates = await setup(dut, seed=41, speed_25g=speed_25g, layouts=[(0, 0)])
        rng = random.Random(41)
        sent = 0
        for behind in (False, True):
            for length in lengths:
                for delay in range(5 if not speed_25g else 1):
                    frame = bytes(rng.getrandbits(8) for _ in range(length))
                    env.host_frames.append(frame)
                    count = len(env.mac.frames)
                    if behind:
                        order = Order(env, 0, 0, templates[0], 0x300, late_values(rng, templates[0]))
                        await send_order(env, order)
                    await env.cycles(delay)
                    while not int(env.dut.arb_ready.value):
                        await env.cycle()
                    env.set(cmd=dict(kind=HOST))
                    await env.cycle()
                    await wait_frames(env, count + 1 + behind, limit=600)
                    got = env.mac.frames[count + behind]
                    label = f"{length} bytes, delay {delay}, behind an order {behind}"
                    assert got["end"] == "term", label
                    assert bytes(got["bytes"]) == frame + bytes(60 - length), label
                    sent += 1
                    await env.cycles(3)
        releases = [e for e in env.host_events if e[0] == "release"]
        assert len(releases) == sent, "host frames released"
        finish(env)


@cocotb.test()
async def test_yield_to_order(dut):
    """A granted ACK that has not started yields to an order; a bounded one does not."""
    env, templates = await setup(dut, seed=15, layouts=[(0, 0)])
    rng = random.Random(15)
    for bounded in (0, 1):
        before = Order(env, 0, 1, templates[1], 0x600, late_values(rng, templates[1]))
        frames = len(env.mac.frames)
        await send_order(env, before)
        env.set(cmd=dict(kind=ACK, session=0, seq=0x700, bounded=bounded))
        await env.cycle()
        order = Order(env, 0, 0, templates[0], 0x800, late_values(rng, templates[0]))
        await send_order(env, order)
        await wait_frames(env, frames + 3 if bounded else frames + 2)
        await env.cycles(30)
        kinds = [r["kind"] for r in env.reports[-3:]]
        if bounded:
            assert len(env.mac.frames) == frames + 3
            assert len(env.mac.frames[frames + 1]["bytes"]) == 60, "ACK before the order"
        else:
            assert len(env.mac.frames) == frames + 2
            flushed = [r for r in env.reports if r["flushed"] and r["kind"] == ACK]
            assert len(flushed) == 1, kinds
        compare_frame(env.mac.frames[-1]["bytes"], order.expected(0), ignore_id=True)
        await env.cycles(10)
    finish(env)


@cocotb.test()
async def test_retransmission(dut):
    """A retransmission reads its message from the pool with read latency."""
    env, _ = await setup(dut, seed=16, layouts=LAYOUTS)
    rng = random.Random(16)
    for session in range(4):
        for length, latency in ((32, 1), (200, 6), (512, 3), (96, 9)):
            env.pool_latency = latency
            message = bytes(rng.getrandbits(8) for _ in range(length))
            cells = [100 + session, 200, 300 + length % 7, 411]
            padded = message + bytes(-length % 32)
            for offset in range(0, len(padded), 32):
                env.pool_memory[(cells[offset // 128], (offset // 32) % 4)] = \
                    int.from_bytes(padded[offset:offset + 32], "little")
            packed = 0
            for i, cell in enumerate(cells):
                packed |= cell << (9 * i)
            seq = 0x9000 + length
            frames = len(env.mac.frames)
            env.set(cmd=dict(kind=RETRANS, session=session, seq=seq, length=length,
                             payload_sum=ones_sum_bytes(message), cells=packed))
            await env.cycle()
            await wait_frames(env, frames + 1)
            compare_frame(env.mac.frames[frames]["bytes"],
                          env.expected_tcp(session, seq, message, 0), ignore_id=True)
            await env.cycles(6)
    assert not env.mac.errors, env.mac.errors
    finish(env)


@cocotb.test()
async def test_template_checks(dut):
    """Descriptor refusals and the start lane of every layout."""
    env, templates = await setup(dut, seed=17, layouts=[(0, 0)])
    for index, template in enumerate(templates):
        info = env.template_info(index)
        assert info["valid"] and info["length"] == template.length
        for ts in (0, 1):
            for vlan in (0, 1):
                lane = info["lane4"] >> (2 * ts + vlan) & 1
                assert lane == int(template.lane4(ts, vlan)), (index, ts, vlan)
    bad = [
        dict(length=31, late_en=0, comp_offset=0),
        dict(length=513, late_en=0, comp_offset=0),
        dict(length=64, late_en=1, late_offset=0, late_size=9, comp_offset=20),
        dict(length=64, late_en=1, late_offset=0, late_size=0, comp_offset=20),
        dict(length=64, late_en=3, late_offset=(4 << 9) | 0, late_size=(4 << 4) | 5,
             comp_offset=20),
        dict(length=64, late_en=1, late_offset=10, late_size=4, comp_offset=12),
        dict(length=64, late_en=1, late_offset=60, late_size=4, comp_offset=62),
        dict(length=64, late_en=1, late_offset=10, late_size=4, comp_offset=63),
        dict(length=64, late_en=1, late_offset=10, late_size=4, comp_offset=9),
        dict(length=64, late_en=2, late_offset=40 << 9, late_size=4 << 4, comp_offset=43),
    ]
    for desc in bad:
        await env.template_request(op=TMPL_WRITE_DESC, template_id=9, **desc)
        status = await env.template_request(op=TMPL_COMMIT, template_id=9)
        assert status["error"], f"descriptor {desc} accepted"
        assert not env.template_info(9)["valid"]
    finish(env, frames_sent=False)


@cocotb.test()
async def test_link_fault(dut):
    """A fault cuts the frame on the wire; a committed order runs on muted and
    completes its pool copy, other frames stop."""
    env, templates = await setup(dut, seed=18, layouts=[(0, 0), (1, 1)])
    rng = random.Random(18)
    for session in (0, 1):
        for committed in (1, 0):
            order = Order(env, session, 3, templates[3], 0xA00, late_values(rng, templates[3]))
            frames = len(env.mac.frames)
            writes = len(env.pool_writes)
            await send_order(env, order, commit_at=None if committed else -1)
            await env.cycles(10)
            env.fault = True
            if not committed:
                await env.cycle()
                env.set(abort=order.bank)
            await env.cycles(120)
            frame = env.mac.frames[frames]
            assert frame["end"] == "error", "fault did not cut the frame"
            report = [r for r in env.reports if r["kind"] == ORDER][-1]
            assert report["errored"] and not report["flushed"]
            assert report["committed"] == committed, report
            if committed:
                assert report["first_cell"] == order.cells[0], (report, order.cells)
            if committed:
                check_pool_words(env, order, env.pool_writes[writes:])
            presented = [b for c, b in env.presented if c > frame["end_cycle"]]
            assert all(b["mute"] for b in presented) == bool(committed) or not presented
            env.fault = False
            await env.cycles(4)
            after = Order(env, session, 0, templates[0], 0xB00, late_values(rng, templates[0]))
            frames = len(env.mac.frames)
            await send_order(env, after)
            await wait_frames(env, frames + 1)
            compare_frame(env.mac.frames[frames]["bytes"], after.expected(0), ignore_id=True)
            await env.cycles(4)
    for kind in (ACK, HOST):
        if kind == HOST:
            env.host_frames.append(bytes(range(200)))
        frames = len(env.mac.frames)
        env.set(cmd=dict(kind=kind, session=0, seq=0x44))
        await env.cycle()
        await env.cycles(4)
        env.fault = True
        await env.cycles(40)
        assert env.mac.frames[frames]["end"] == "error"
        assert env.reports[-1]["errored"] and env.reports[-1]["kind"] == kind
        env.fault = False
        await env.cycles(10)
    assert env.host_events[-1][0] == "rewind"
    finish(env)


async def fault_with_order_waiting(dut, fault_cycles):
    """A committed order waits behind an order frame when a fault appears and
    the fault lasts fault_cycles. The waiting order must stay waiting through
    the fault and start whole at the first load after both the clear and the
    end of the cut frame's muted run, which takes the loads its blocks would
    have taken up to its last message byte. The gap has long passed by then."""
    for speed_25g in (True, False):
        env, templates = await setup(dut, seed=42, speed_25g=speed_25g, layouts=[(0, 0), (1, 1)])
        rng = random.Random(42)
        for session in (0, 1):
            first = Order(env, session, 3, templates[3], 0xC10, late_values(rng, templates[3]))
            second = Order(env, session, 0, templates[0], 0xE10, late_values(rng, templates[0]))
            frames = len(env.mac.frames)
            reports = len(env.reports)
            misses, no_commits = len(env.late_misses), len(env.no_commits)
            await send_order(env, first)
            await send_order(env, second)
            await env.cycles(4)
            assert env.mac.current is not None and len(env.mac.frames) == frames, (
                "bench: first order not on the wire")
            env.fault = True
            fault_start = env.cycle_count
            await env.cycles(fault_cycles)
            started = env.mac.frames[frames:] + ([env.mac.current] if env.mac.current else [])
            assert len(started) == 1, "waiting order started during the fault"
            assert not [r for r in env.reports[reports:] if r["flushed"]], "waiting order dropped"
            env.fault = False
            fault_end = env.cycle_count
            await wait_frames(env, frames + 2)
            await env.cycles(6)
            cut, sent = env.mac.frames[frames], env.mac.frames[frames + 1]
            cut_loads = [c for c in range(cut["start_cycle"], cut["start_cycle"] + 4000)
                         if env.load_now(c)]
            muted_end = cut_loads[first.last_block()]
            ready = max(fault_end, muted_end)
            first_load = next(c for c in range(ready + 1, ready + 10) if env.load_now(c))
            env.dut._log.info(
                f"{'25G' if speed_25g else '10G'} session {session} fault of {fault_cycles} "
                f"cycles: clear +{fault_end - fault_start}, muted run end "
                f"+{muted_end - fault_start}, order start +{sent['start_cycle'] - fault_start}")
            assert cut["end"] == "error" and cut["end_cycle"] > fault_start
            assert sent["end"] == "term", f"waiting order ended with {sent['end']}"
            compare_frame(sent["bytes"], second.expected(0), ignore_id=True)
            orders = [r for r in env.reports[reports:] if r["kind"] == ORDER]
            assert len(orders) == 2 and not orders[1]["errored"] and not orders[1]["flushed"]
            assert len(env.late_misses) == misses and len(env.no_commits) == no_commits
            assert sent["start_cycle"] == first_load, (
                f"{'25G' if speed_25g else '10G'}: waiting order started "
                f"{sent['start_cycle'] - ready} cycles after the clear and the muted run, "
                f"expected at the first load, {first_load - ready} cycles after them")
            await env.cycles(4)
        finish(env)


@cocotb.test()
async def test_link_fault_with_order_waiting(dut):
    """The fault outlasts the muted run of the frame it cut."""
    await fault_with_order_waiting(dut, 300)


@cocotb.test()
async def test_link_fault_clears_in_muted_run(dut):
    """The fault clears while the frame it cut still runs on muted."""
    await fault_with_order_waiting(dut, 20)


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset in the middle of an order, then the first cycles after it."""
    env, templates = await setup(dut, seed=19, layouts=[(1, 0)])
    rng = random.Random(19)
    order = Order(env, 0, 3, templates[3], 0xC00, late_values(rng, templates[3]))
    await send_order(env, order)
    await env.cycles(12)
    await env.reset(3)
    assert env.template_info(3)["valid"] == 0, "template survived reset"
    status = await env.template_request(limit=1, op=0, template_id=3, word=0, line=5)
    assert status["ready"], "template write in the first cycle after reset"
    assert int(dut.arb_ready.value), "not ready after reset"
    await env.add_session(0, vlan=0, ts=1, rcv_nxt=0x1000, window=0x2000, rcv_scale=0)
    await env.cycles(20)
    status = await env.load_template(3, templates[3])
    assert not status["error"]
    frames = len(env.mac.frames)
    order = Order(env, 0, 3, templates[3], 0xD00, late_values(rng, templates[3]))
    await send_order(env, order)
    await wait_frames(env, frames + 1)
    compare_frame(env.mac.frames[frames]["bytes"], order.expected(0))
    assert not env.mac.errors, env.mac.errors
    finish(env)


@cocotb.test()
async def test_template_waits_for_order(dut):
    """A template write for a template an order still reads waits for it."""
    env, templates = await setup(dut, seed=21, layouts=[(0, 0)])
    rng = random.Random(21)
    order = Order(env, 0, 3, templates[3], 0xE00, late_values(rng, templates[3]))
    env.set(cmd=order.cmd)
    await env.cycle()
    request = dict(op=1, template_id=3, length=64, late_en=0, comp_offset=10)
    env.template_status = None
    env.set(late=(0, order.values[0]))
    for i in range(1, len(order.values)):
        env.set(template_req=TEMPLATE_REQ.pack(valid=1, **request))
        await env.cycle()
        assert env.template_status is None, "template request served while in use"
        env.set(late=(i, order.values[i]))
    await env.cycle()
    env.set(commit=order.bank)
    status = await env.template_request(limit=400, **request)
    waited = env.cycle_count
    await wait_frames(env, 1)
    assert env.mac.frames[0]["end_cycle"] <= waited + 2, "request served before the frame ended"
    compare_frame(env.mac.frames[0]["bytes"], order.expected(0))
    finish(env)


def rewritten(template, line, fill):
    """The template with one 32-byte line of its message replaced."""
    data = bytearray(template.data)
    end = min(32 * line + 32, template.length)
    data[32 * line:end] = bytes([fill]) * (end - 32 * line)
    return Template(data, template.fields, template.comp, template.declared)


def line_request(template, line):
    chunk = template.data.ljust(512, b"\0")[32 * line:32 * line + 32]
    return dict(op=TMPL_WRITE_LINE, template_id=0, word=line, line=int.from_bytes(chunk, "little"))


@cocotb.test()
async def test_line_write_invalidates(dut):
    """A line written into a valid template leaves it invalid until the next commit."""
    env, templates = await setup(dut, seed=23, layouts=[(0, 0)])
    rng = random.Random(23)
    assert env.template_info(0)["valid"]
    changed = rewritten(templates[0], 1, 0xA5)
    status = await env.template_request(**line_request(changed, 1))
    assert not status["error"]
    await env.cycles(2)
    assert not env.template_info(0)["valid"], "template still valid after a line write"
    status = await env.template_request(op=TMPL_COMMIT, template_id=0)
    assert not status["error"] and status["sum"] == changed.template_sum()
    await env.cycles(2)
    assert env.template_info(0)["valid"]
    order = Order(env, 0, 0, changed, 0x700, late_values(rng, changed))
    await send_order(env, order)
    await wait_frames(env, 1)
    compare_frame(env.mac.frames[0]["bytes"], order.expected(0))
    finish(env)


async def request_beside_order(env, templates, rng, requests):
    """Template requests for template 0 taken in the cycle before its order
    command, as for an arm that saw the template valid; the order must go out
    with the content it was armed with."""
    order = Order(env, 0, 0, templates[0], 0x900, late_values(rng, templates[0]))
    for request in requests[:-1]:
        await env.template_request(**request)
    env.template_status = None
    env.set(template_req=TEMPLATE_REQ.pack(valid=1, **requests[-1]))
    await env.cycle()
    schedule = {0: dict(cmd=order.cmd)}
    for i, value in enumerate(order.values):
        schedule[2 + i] = dict(late=(i, value))
    schedule[2 + len(order.values)] = dict(commit=order.bank)
    served = env.template_status is not None
    for step in range(max(schedule) + 1):
        env.set(**schedule.get(step, {}))
        if not served:
            env.set(template_req=TEMPLATE_REQ.pack(valid=1, **requests[-1]))
        await env.cycle()
        served = served or env.template_status is not None
    await wait_frames(env, 1)
    compare_frame(env.mac.frames[0]["bytes"], order.expected(0))
    if not served:
        await env.template_request(**requests[-1])
    finish(env)


@cocotb.test()
async def test_line_write_beside_order(dut):
    """A line write taken in the cycle before an order of its template reaches
    the frame builder waits until the order has read the template."""
    env, templates = await setup(dut, seed=24, layouts=[(0, 0)])
    await request_beside_order(env, templates, random.Random(24),
                               [line_request(rewritten(templates[0], 0, 0x5A), 0)])


@cocotb.test()
async def test_commit_beside_order(dut):
    """The same for a commit of a new descriptor, which would move the late
    and compensation fields under the order."""
    env, templates = await setup(dut, seed=25, layouts=[(0, 0)])
    desc = dict(op=TMPL_WRITE_DESC, template_id=0, length=64, late_en=1, late_offset=30,
                late_size=2, comp_offset=50, declared_sum=0)
    await request_beside_order(env, templates, random.Random(25),
                               [desc, dict(op=TMPL_COMMIT, template_id=0)])


def pure_ack(frame):
    """A complete frame whose TCP segment carries no payload."""
    if frame["end"] != "term":
        return False
    data = bytes(frame["bytes"])
    ip_at = 18 if data[12:14] == b"\x81\x00" else 14
    total = int.from_bytes(data[ip_at + 2:ip_at + 4], "big")
    offset = data[ip_at + 32] >> 4
    return total == 20 + 4 * offset


def predict_end(env, order, frame, late_cycles, commit_cycle, abort_cycle):
    """Cycle and kind of the block that ends an order that started on the wire."""
    start = frame["start_cycle"]
    loads = [c for c in range(start, start + 2000) if env.load_now(c)]
    load_of = lambda block: loads[block]
    last_lane = (4 * order.lane4 + 7 + header_length(order.ts, order.vlan)
                 + order.template.length) % 8
    term = load_of(order.last_block() + (1 if last_lane > 2 else 0))
    ends = [(term, "term")]
    if abort_cycle is not None:
        ends.append((min(c for c in loads if c >= abort_cycle), "abort"))
    for i in range(len(order.values)):
        due = load_of(order.due_block(i))
        if late_cycles[i] is None or late_cycles[i] >= due:
            ends.append((due, "late"))
    if commit_cycle is None or commit_cycle > term:
        ends.append((term, "nocommit"))
    order_rank = {"abort": 0, "late": 1, "nocommit": 2, "term": 3}
    return min(ends, key=lambda e: (e[0], order_rank[e[1]]))


async def random_orders(env, templates, rng, count, ack_share=0.15):
    sessions = list(env.sessions)
    checked = 0
    for n in range(count):
        if rng.random() < ack_share and int(env.dut.arb_ready.value):
            env.set(cmd=dict(kind=ACK, session=rng.choice(sessions), seq=n))
            await env.cycle()
        index = rng.randrange(len(templates))
        template = templates[index]
        session = rng.choice(sessions)
        order = Order(env, session, index, template, rng.getrandbits(32),
                      late_values(rng, template))
        frames_before = len(env.mac.frames)
        arm = env.cycle_count + 1
        plan = {0: dict(cmd=order.cmd)}
        late_cycles = []
        cycle = 1
        for i, value in enumerate(order.values):
            cycle += rng.choice((1, 1, 1, 2, 3, 5, 9))
            if rng.random() < 0.05:
                late_cycles.append(None)
                continue
            plan.setdefault(cycle, {})["late"] = (i, value)
            late_cycles.append(arm + cycle)
        roll = rng.random()
        commit_cycle = abort_cycle = None
        if roll < 0.3:
            abort_at = rng.randrange(2, cycle + 30)
            plan.setdefault(abort_at, {})["abort"] = order.bank
            abort_cycle = arm + abort_at
        elif roll < 0.95 and None not in late_cycles:
            commit_at = cycle + rng.choice((1, 1, 2, 5, 20, 60))
            plan.setdefault(commit_at, {})["commit"] = order.bank
            commit_cycle = arm + commit_at
        for step in range(max(plan) + 1):
            if step in plan:
                env.set(**plan[step])
            await env.cycle()
        for _ in range(400):
            if env.mac.current is None and any(
                    f["start_cycle"] >= arm and not pure_ack(f)
                    for f in env.mac.frames[frames_before:]):
                break
            if env.mac.current is None and any(r["flushed"] and r["kind"] == ORDER
                                               and r["cycle"] >= arm for r in env.reports):
                break
            await env.cycle()
        else:
            raise AssertionError(
                f"watchdog: order {n} never ended; arm {arm} plan {plan} "
                f"reports {[(r['kind'], r['flushed'], r['errored'], r['cycle']) for r in env.reports[-4:]]} "
                f"frames {[(len(f['bytes']), f['start_cycle'], f['end']) for f in env.mac.frames[-3:]]} "
                f"presented {env.presented[-3:]}")
        ours = [f for f in env.mac.frames[frames_before:] if f["start_cycle"] >= arm
                and not pure_ack(f)]
        if not ours:
            assert abort_cycle is not None, f"order {n} vanished without an abort"
            continue
        frame = ours[0]
        when, why = predict_end(env, order, frame, late_cycles, commit_cycle, abort_cycle)
        assert frame["end_cycle"] == when, (
            f"order {n}: ended {frame['end']} at {frame['end_cycle'] - frame['start_cycle']}, "
            f"expected {why} at {when - frame['start_cycle']}")
        if why == "term":
            assert frame["end"] == "term"
            compare_frame(frame["bytes"], order.expected(0), ignore_id=True)
            checked += 1
        else:
            assert frame["end"] == "error", f"order {n}: expected {why}"
            if why == "late":
                assert env.late_misses and env.late_misses[-1][0] == when
            if why == "nocommit":
                assert env.no_commits and env.no_commits[-1][0] == when
        await env.cycles(rng.choice((0, 1, 3, 10)))
    return checked


@cocotb.test()
async def test_random_orders_25g(dut):
    """Random late timing, commits and 30% aborts at 25G, checked against a
    cycle prediction of every order's end."""
    env, templates = await setup(dut, seed=31, budget=200000)
    checked = await random_orders(env, templates, random.Random(31), 250)
    assert checked > 80, f"only {checked} committed orders"
    assert not env.mac.errors, env.mac.errors
    finish(env)


@cocotb.test()
async def test_random_orders_10g(dut):
    """The same at 10G, where deadlines move with the load slots."""
    env, templates = await setup(dut, seed=32, speed_25g=False, phase=3, budget=200000)
    checked = await random_orders(env, templates, random.Random(32), 150)
    assert checked > 40, f"only {checked} committed orders"
    assert not env.mac.errors, env.mac.errors
    finish(env)


async def ack_behind_order(env, templates, rng, order_at):
    """Order A on the wire, a pure ACK granted behind it and order B at a
    cycle offset; returns the frames of the run and the ACK report."""
    while not env.load_now(env.cycle_count + 1) or (env.cycle_count + 1) % 5:
        await env.cycle()
    frames = len(env.mac.frames)
    reports = len(env.reports)
    base = env.cycle_count + 1
    first = Order(env, 0, 0, templates[0], 0x10, late_values(rng, templates[0]))
    second = Order(env, 0, 2, templates[2], 0x20, late_values(rng, templates[2]))
    plan = {0: dict(cmd=first.cmd), 1: dict(late=(0, first.values[0])),
            2: dict(late=(1, first.values[1])), 3: dict(commit=first.bank),
            5: dict(cmd=dict(kind=ACK, session=0, seq=0x99))}
    if order_at is not None:
        plan.setdefault(order_at, {})["cmd"] = second.cmd
        plan.setdefault(order_at + 1, {})["late"] = (0, second.values[0])
        plan.setdefault(order_at + 2, {})["late"] = (1, second.values[1])
        plan.setdefault(order_at + 3, {})["commit"] = second.bank
    for step in range(max(plan) + 1):
        if step in plan:
            env.set(**plan[step])
        await env.cycle()
    await env.cycles(60 if env.speed_25g else 150)
    assert not env.mac.errors, env.mac.errors
    return base, env.mac.frames[frames:], env.reports[reports:], second


@cocotb.test()
async def test_order_around_ack_start(dut):
    """An order arriving in every cycle around a granted ACK's start: the ACK
    yields until its start block is loaded, then goes out whole."""
    for speed in (True, False):
        env, templates = await setup(dut, seed=33, speed_25g=speed, layouts=[(0, 0)])
        rng = random.Random(33)
        base, frames, _, _ = await ack_behind_order(env, templates, rng, None)
        assert len(frames) == 2 and pure_ack(frames[1]), "reference run"
        ack_start = frames[1]["start_cycle"] - base
        for order_at in range(ack_start - 5, ack_start + 4):
            base, frames, reports, second = await ack_behind_order(env, templates, rng,
                                                                   order_at)
            acks = [f for f in frames if pure_ack(f)]
            flushed = [r for r in reports if r["flushed"] and r["kind"] == ACK]
            if order_at >= ack_start:
                assert len(acks) == 1 and not flushed, f"order at {order_at}: ACK should go"
                assert frames[1] is acks[0] and len(frames) == 3
            else:
                assert not acks and len(flushed) == 1, f"order at {order_at}: ACK should yield"
                assert len(frames) == 2
            compare_frame(frames[-1]["bytes"], second.expected(0), ignore_id=True)
    finish(env)


@cocotb.test()
async def test_order_right_after_activation(dut):
    """An order whose command comes two cycles after its session's activation,
    on an idle line and while another frame reads its header image."""
    env, templates = await setup(dut, seed=34, layouts=[(0, 0)])
    rng = random.Random(34)
    for session, (ts, vlan) in ((1, (1, 1)), (2, (0, 1)), (3, (1, 0))):
        await env.add_session(session, vlan=vlan, ts=ts, rcv_nxt=0x3000 + session,
                              window=0x1000, settle=2)
        order = Order(env, session, 0, templates[0], 0x500 + session,
                      late_values(rng, templates[0]))
        frames = len(env.mac.frames)
        await send_order(env, order)
        await wait_frames(env, frames + 1)
        compare_frame(env.mac.frames[frames]["bytes"], order.expected(0), ignore_id=True)
        await env.cycles(5)
    for session, (ts, vlan) in ((4, (0, 0)), (5, (1, 1))):
        busy = Order(env, 0, 3, templates[3], 0x700, late_values(rng, templates[3]))
        frames = len(env.mac.frames)
        env.set(cmd=dict(kind=ACK, session=0, seq=0x10))
        await env.cycle()
        await env.cycles(rng.randrange(0, 4))
        await env.add_session(session, vlan=vlan, ts=ts, rcv_nxt=0x4000, window=0x800, settle=2)
        await send_order(env, busy)
        order = Order(env, session, 0, templates[0], 0x900, late_values(rng, templates[0]))
        await send_order(env, order)
        await wait_frames(env, frames + 3)
        compare_frame(env.mac.frames[frames + 2]["bytes"], order.expected(0), ignore_id=True)
        await env.cycles(5)
    finish(env)


@cocotb.test()
async def test_host_and_retransmission_yield(dut):
    """A host frame and a retransmission granted behind a frame yield to an
    order, the host read is rewound and pool reads in flight are dropped, and
    both go out whole when granted again."""
    env, templates = await setup(dut, seed=35, layouts=[(1, 0)])
    rng = random.Random(35)
    env.pool_latency = 5
    message = bytes(rng.getrandbits(8) for _ in range(300))
    cells = [17, 18, 19, 20]
    padded = message + bytes(-len(message) % 32)
    for offset in range(0, len(padded), 32):
        env.pool_memory[(cells[offset // 128], (offset // 32) % 4)] = \
            int.from_bytes(padded[offset:offset + 32], "little")
    packed = sum(cell << (9 * i) for i, cell in enumerate(cells))
    retrans = dict(kind=RETRANS, session=0, seq=0xAAA, length=len(message),
                   payload_sum=ones_sum_bytes(message), cells=packed)
    host = bytes(rng.getrandbits(8) for _ in range(150))
    env.host_frames.append(host)
    for other, busy in ((dict(kind=HOST), True), (retrans, True), (retrans, False)):
        frames = len(env.mac.frames)
        if busy:
            first = Order(env, 0, 1, templates[1], 0x100, late_values(rng, templates[1]))
            await send_order(env, first)
        env.set(cmd=other)
        await env.cycle()
        await env.cycles(3)
        second = Order(env, 0, 0, templates[0], 0x200, late_values(rng, templates[0]))
        await send_order(env, second)
        ahead = 2 if busy else 1
        await wait_frames(env, frames + ahead)
        await env.cycles(30)
        assert len(env.mac.frames) == frames + ahead, "yielded frame went out"
        assert env.reports[-1]["kind"] == ORDER
        flushed = [r for r in env.reports[-3:] if r["flushed"] and r["kind"] == other["kind"]]
        assert len(flushed) == 1
        if other["kind"] == HOST:
            assert env.host_events[-1][0] == "rewind"
        while not int(dut.arb_ready.value):
            await env.cycle()
        env.set(cmd=other)
        await env.cycle()
        await wait_frames(env, frames + ahead + 1)
        got = bytes(env.mac.frames[frames + ahead]["bytes"])
        if other["kind"] == HOST:
            assert got == host, "host frame after the rewind"
            assert env.host_events[-1][0] == "release"
        else:
            compare_frame(got, env.expected_tcp(0, 0xAAA, message, 0), ignore_id=True)
        await env.cycles(5)
    finish(env)
