"""A remote fault that rises next to an order's commit: outcome, error block, delivery and the arms around the fall."""

import cocotb

from env import pcs
from env import regmap as rm
from env.model import Template
from env.tb import standard_setup, wait_done, wait_reply
from scenarios.link import fault_column
from scenarios.wire import WireLog

IDLE = pcs.idle_column()
# idle blocks ahead of the fault sets, so that the arm can come before the rise
LEAD = 80
OFFSETS = range(-4, 5)
# cycles from the commit to the load of the terminate block: just in time, and two cycles to spare
GAPS = (1, 3)
# at 10G, whether a block was loaded in the cycle of a rise that met a commit
LOAD_PHASES_SEEN = set()


def fault_pattern():
    """Remote fault sets: four declare the fault, later ones keep it, and 128 columns without one clear it.

    Returns the columns and the indices of the deciding block and of the block that clears the fault.
    """
    columns = [IDLE] * LEAD
    for _ in range(4):
        columns.append(fault_column("remote"))
    declare = len(columns) - 1
    for _ in range(12):
        columns.extend([IDLE] * 3)
        columns.append(fault_column("remote"))
    clear = len(columns) - 1 + 64
    columns.extend([IDLE] * 120)
    return columns, declare, clear


def nth_load(tb, cycle, count):
    """The count-th load cycle after the first load cycle at or after cycle."""
    while not tb.request(cycle):
        cycle += 1
    for _ in range(count):
        cycle += 1
        while not tb.request(cycle):
            cycle += 1
    return cycle


async def queue_pattern(tb):
    """Queue the fault pattern on an empty line in a fixed phase; returns the cycle and the block-log base."""
    await tb.until(lambda: not tb.rx_columns and tb.cycle % 10 == 0, 20000, "empty receive queue")
    return tb.cycle, len(tb.rx_block_log)


async def status_cycle(tb, index):
    """Cycle in which the fault decided in receive block index changes in STATUS: u+3 after that block."""
    await tb.until(lambda: len(tb.rx_block_log) > index + 1, 20000, f"receive block {index + 1}")
    return tb.rx_block_log[index + 1][0] + 3


async def calibrate(tb):
    """Cycles from queueing the pattern to the rise and the fall of the fault in STATUS."""
    _, declare, clear = fault_pattern()
    start, base = await queue_pattern(tb)
    tb.rx_columns.extend(fault_pattern()[0])
    rise = await status_cycle(tb, base + declare)
    fall = await status_cycle(tb, base + clear)
    await tb.until(lambda: tb.cycle > fall + 1, 100, "calibration: fall")
    seen = await tb.read(rm.STATUS) & rm.REMOTE_FAULT
    if seen:
        tb.error("calibration: remote fault still in STATUS after its fall")
    await tb.quiesce()
    return rise - start, fall - start


async def case(tb, wire, rise_delay, fall_delay, offset, gap, label):
    """Commit presented offset cycles after the rise, terminate block due gap cycles after the commit."""
    session = tb.model.sessions[0]
    template = tb.model.templates[0]
    header = session.header_length
    lane = template.start_lane(header)
    term = template.terminate_block(lane, header)
    # An earlier message still unacknowledged would be the one sent again after the cut.
    await tb.until(lambda: session.snd_una == session.snd_nxt, 20000, f"{label}: ACK of the earlier orders")
    await tb.quiesce()
    columns, declare, clear = fault_pattern()
    start, base = await queue_pattern(tb)

    # schedule from the predicted rise
    rise = start + rise_delay
    fall = start + fall_delay
    commit = rise + offset
    load = nth_load(tb, commit + gap, 0)
    arm = next(t for t in range(load - 4 * term - 20, load) if nth_load(tb, t + 1, term) == load)
    order = tb.arm(0, 0, at=arm)
    tb.late(order, 0, 0x7A11 + offset, at=arm + 2)
    tb.commit(order, at=commit)
    committed = commit <= rise - 1
    order.forced_outcome = rm.COMMITTED if committed else rm.OUT_LINK_FAULT
    early = tb.arm(0, 1, at=fall - 1)
    late_arm = tb.arm(0, 1, at=fall)
    tb.late(late_arm, 0, 0x5150, at=fall + 2)
    tb.commit(late_arm, at=fall + 2)

    tb.rx_columns.extend(columns)
    seen_rise = await status_cycle(tb, base + declare)
    if seen_rise != rise:
        tb.error(f"{label}: fault rose in STATUS in cycle {seen_rise}, the schedule assumed {rise}")
    tb.model.link_fault = True
    tb.reply_override = {rm.LINK_FAULT}
    outcome = await wait_done(tb, order)
    seen_fall = await status_cycle(tb, base + clear)
    if seen_fall != fall:
        tb.error(f"{label}: fault fell in STATUS in cycle {seen_fall}, the schedule assumed {fall}")
    await tb.until(lambda: tb.cycle >= fall, 2000, f"{label}: fall")
    tb.model.link_fault = False
    if await wait_reply(tb, early) != rm.LINK_FAULT:
        tb.error(f"{label}: arm one cycle before the fall replied {rm.REPLY_NAMES[early.reply]}")
    tb.reply_override = None
    if await wait_reply(tb, late_arm) != rm.ACCEPT:
        tb.error(f"{label}: arm in the cycle of the fall replied {rm.REPLY_NAMES[late_arm.reply]}")

    # outcome and the frame's end
    expected = rm.COMMITTED if committed else rm.OUT_LINK_FAULT
    if outcome != expected:
        tb.error(f"{label}: commit {commit - rise:+d} cycles from the rise ended {rm.outcome_name(outcome)}, "
                 f"expected {rm.outcome_name(expected)}")
    elif seen_rise == rise:
        tb.cover(f"commit {'before' if committed else 'after'} the rise")
        if not tb.speed_25g:
            phases_before = len(LOAD_PHASES_SEEN)
            LOAD_PHASES_SEEN.add(bool(tb.request(rise)))
            if phases_before < 2 and len(LOAD_PHASES_SEEN) == 2:
                tb.cover("both 10G load phases")
    complete = load <= rise - 1
    cut_load = nth_load(tb, rise, 0)
    if complete:
        if order.frame is None or order.frame.status != "good":
            tb.error(f"{label}: terminate block due in cycle {load}, before the rise in {rise}, but the frame "
                     f"ended {order.frame.status}")
        elif seen_rise == rise:
            tb.cover("terminate before the rise")
    elif order.frame is None or order.frame.status != "aborted":
        tb.error(f"{label}: frame with its terminate block due in cycle {load} was not cut by the fault")
    else:
        error_load = tb.take_cycles[order.frame.end_block] - 1
        if error_load != cut_load:
            tb.error(f"{label}: error block loaded in cycle {error_load}, expected the first load at or after the "
                     f"rise ({cut_load})")
        elif seen_rise == rise:
            tb.cover("terminate after the rise")

    # delivery: a committed message reaches the peer once, a cut one after the fall
    def copies():
        return [f for f in wire.data(session, since=order.arm_cycle)
                if f.seq == order.seq and len(f.payload) == template.length]

    await tb.until(lambda: copies() or tb.cycle > fall + 3000, 6000, f"{label}: retransmission")
    await tb.quiesce()
    copies = copies()
    wanted = 1 if committed else 0
    if len(copies) != wanted:
        tb.log.info("frames since the arm: %s (order seq %s, late arm seq %s)",
                    wire.of(session, since=order.arm_cycle), order.seq, late_arm.seq)
        tb.error(f"{label}: message of the {rm.outcome_name(outcome)} order reached the peer {len(copies)} times")
    elif copies and not complete and copies[0].start - 1 < fall:
        tb.error(f"{label}: cut message sent again in cycle {copies[0].start}, before the fall in {fall}")
    if not committed and late_arm.start_take != tb.take_cycle_at_or_after(fall + 2):
        tb.error(f"{label}: order armed in the cycle of the fall ({fall}) was taken in cycle "
                 f"{late_arm.start_take}, expected {tb.take_cycle_at_or_after(fall + 2)} as on an idle line")
    after = [f for f in wire.data(session, since=fall) if f.seq == late_arm.seq]
    if late_arm.outcome == rm.COMMITTED and len(after) != 1:
        tb.error(f"{label}: order armed in the cycle of the fall reached the peer {len(after)} times")
    return {"outcome": rm.outcome_name(outcome), "terminate_sent": complete,
            "cut_load_after_rise": None if complete else cut_load - rise}


async def meeting(tb, rise_delay, kind, shift, label):
    """Other causes in the cycles around the rise: an arm just before it, a strategy abort, a missing commit.

    kind "arm" arms in cycle rise+shift, kind "abort" aborts in that cycle, and kind "no commit" never
    commits an order whose terminate block is due in the first load at or after rise+shift.
    """
    session = tb.model.sessions[0]
    template = tb.model.templates[0]
    header = session.header_length
    term = template.terminate_block(template.start_lane(header), header)
    await tb.until(lambda: session.snd_una == session.snd_nxt, 20000, f"{label}: ACK of the earlier orders")
    await tb.quiesce()
    columns, _, _ = fault_pattern()
    start, _ = await queue_pattern(tb)
    rise = start + rise_delay
    cycle = rise + shift
    if kind == "arm":
        arm = cycle
    elif kind == "abort":
        arm = rise - 10
    else:
        load = nth_load(tb, cycle, 0)
        arm = next(t for t in range(load - 4 * term - 20, load) if nth_load(tb, t + 1, term) == load)
    order = tb.arm(0, 0, at=arm)
    tb.late(order, 0, 0x3333, at=arm + 2)
    if kind == "arm":
        expected = rm.OUT_LINK_FAULT
        started = nth_load(tb, arm + 1, 0) < rise
    elif kind == "abort":
        tb.abort(order, at=cycle)
        expected = rm.ABORTED if cycle <= rise else rm.OUT_LINK_FAULT
        started = True
    else:
        expected = rm.NO_COMMIT if load <= rise else rm.OUT_LINK_FAULT
        started = True
    order.forced_outcome = expected
    tb.rx_columns.extend(columns)
    await tb.until(lambda: tb.cycle > max(rise, arm) + 2, 4000, f"{label}: rise")
    outcome = await wait_done(tb, order)
    if outcome != expected:
        tb.error(f"{label}: ended {rm.outcome_name(outcome)}, expected {rm.outcome_name(expected)}")
    await tb.quiesce()
    if started != (order.frame_start is not None):
        tb.error(f"{label}: start block {'not ' if started else ''}expected before the rise in cycle {rise}, "
                 f"seen {order.start_take}")
    elif started and (order.frame is None or order.frame.status != "aborted"):
        tb.error(f"{label}: frame not ended by an error block")
    return rm.outcome_name(outcome)


async def waiting(tb, wire, rise_delay, fall_delay, label):
    """A committed order waiting behind the cut frame starts in the first block loaded from the fall on."""
    session = tb.model.sessions[0]
    await tb.until(lambda: session.snd_una == session.snd_nxt, 20000, f"{label}: ACK of the earlier orders")
    await tb.quiesce()
    columns, _, clear = fault_pattern()
    start, base = await queue_pattern(tb)
    rise = start + rise_delay
    fall = start + fall_delay
    ahead = tb.arm(0, 0, at=rise - 14)
    tb.late(ahead, 0, 0x1111, at=rise - 12)
    tb.commit(ahead, at=rise - 12)
    behind = tb.arm(0, 1, at=rise - 7)
    tb.late(behind, 0, 0x2222, at=rise - 5)
    tb.commit(behind, at=rise - 5)
    tb.rx_columns.extend(columns)
    await tb.until(lambda: tb.cycle > rise, 2000, f"{label}: rise")
    for order, name in ((ahead, "order on the wire"), (behind, "waiting order")):
        if await wait_done(tb, order) != rm.COMMITTED:
            tb.error(f"{label}: {name} ended {rm.outcome_name(order.outcome)}")
    seen_fall = await status_cycle(tb, base + clear)
    if seen_fall != fall:
        tb.error(f"{label}: fault fell in STATUS in cycle {seen_fall}, the schedule assumed {fall}")
    await tb.until(lambda: behind.start_take is not None, 4000, f"{label}: start of the waiting order")
    if ahead.frame is None or ahead.frame.status != "aborted":
        tb.error(f"{label}: the order on the wire was not cut by the fault")
    expected = nth_load(tb, fall, 0)
    if behind.start_take - 1 != expected:
        tb.error(f"{label}: waiting order's start block loaded in cycle {behind.start_take - 1}, expected the "
                 f"first load at or after the fall ({expected})")
    template = tb.model.templates[0]
    await tb.until(lambda: [f for f in wire.data(session, since=fall) if f.seq == ahead.seq]
                   or tb.cycle > fall + 3000, 6000, f"{label}: retransmission")
    await tb.quiesce()
    for order, length, name in ((ahead, template.length, "cut order"), (behind, 48, "waiting order")):
        copies = [f for f in wire.data(session, since=ahead.arm_cycle)
                  if f.seq == order.seq and len(f.payload) == length]
        if len(copies) != 1:
            tb.error(f"{label}: {name} reached the peer {len(copies)} times")
    return {"waiting_start_after_fall": behind.start_take - 1 - fall}


async def run(dut, speed_25g, tx_phase=0):
    name = f"fault_meets_commit_{'25g' if speed_25g else '10g'}" + (f"_phase{tx_phase}" if tx_phase else "")
    templates = {0: Template(bytes((k * 7) & 0xFF for k in range(64)), [(8, 4)], 40, 0x6161),
                 1: Template(bytes((k * 5) & 0xFF for k in range(48)), [(12, 4)], 30, 0x6262)}
    tb = await standard_setup(dut, name, speed_25g=speed_25g, seed=91 if speed_25g else 92, rx_offset=0,
                              tick_period=256, templates=templates, watchdog=150_000, tx_phase=tx_phase)
    tb.rx_block_log = []
    wire = WireLog(tb)
    rise_delay, fall_delay = await calibrate(tb)
    results = {"rise_delay": rise_delay, "fall_delay": fall_delay}
    for gap in GAPS:
        for offset in OFFSETS:
            label = f"commit {offset:+d}, terminate {gap} after it"
            results[label] = await case(tb, wire, rise_delay, fall_delay, offset, gap, label)
    for kind, shift in (("arm", -2), ("arm", -1), ("abort", 0), ("abort", 1), ("no commit", 0),
                        ("no commit", 1), ("no commit", -1)):
        label = f"{kind} {shift:+d} from the rise"
        results[label] = await meeting(tb, rise_delay, kind, shift, label)
    results["waiting"] = await waiting(tb, wire, rise_delay, fall_delay, "committed order waiting")
    await tb.quiesce()
    tb.record(**results)
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_fault_meets_commit_25g(dut):
    await run(dut, True)


@cocotb.test()
async def test_fault_meets_commit_10g(dut):
    await run(dut, False)


@cocotb.test()
async def test_fault_meets_commit_10g_phase1(dut):
    """Transmit loads one cycle off, so every rise in STATUS falls between two loads."""
    await run(dut, False, tx_phase=1)
