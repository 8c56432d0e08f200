"""Local and remote fault ordered sets from the peer: counting windows, status, interrupt and what is sent back."""

import cocotb

from env import pcs
from env import regmap as rm
from env.model import Template
from env.tb import simple_order, standard_setup, wait_done, wait_start
from scenarios.link import (REACTION, RX_LOCAL_FAULT, TxWatch, column_status_cycle, counter_deltas, counters,
                            fault_column)

IDLE = pcs.idle_column()
FAULTS = rm.LOCAL_FAULT | rm.REMOTE_FAULT | RX_LOCAL_FAULT


def fault_in_lane4(kind):
    """A block whose second column (lanes 4 to 7) holds the fault set: type 0x2D."""
    data = {"local": 1, "remote": 2}[kind]
    return "raw", (pcs.SYNC_CTRL, 0x2D | data << 56)


class Pattern:
    """Columns for the receive line, one block each, with the block index of chosen columns."""

    def __init__(self):
        self.columns = []
        self.marks = {}

    def add(self, column, count=1, mark=None):
        if mark is not None:
            self.marks[mark] = len(self.columns)
        self.columns.extend([column] * count)

    def sets(self, kind, count, spacing=0, mark=None):
        for number in range(count):
            self.add(fault_column(kind), mark=mark if number == count - 1 else None)
            self.add(IDLE, spacing)


async def enqueue(tb, pattern):
    """Put the pattern on an empty line; returns the block-log index of its first block."""
    await tb.until(lambda: not tb.rx_columns, 20000, "empty receive queue")
    base = len(tb.rx_block_log)
    tb.rx_columns.extend(pattern.columns)
    return {name: base + offset for name, offset in pattern.marks.items()} | {"base": base,
                                                                             "end": base + len(pattern.columns)}


async def block_cycle(tb, index, limit=20000):
    await tb.until(lambda: len(tb.rx_block_log) > index, limit, f"receive block {index}")
    return tb.rx_block_log[index][0]


async def status(tb):
    return (await tb.read(rm.STATUS)) & FAULTS


def kinds(watch, first, last):
    """Blocks sent between two cycles, as idle, remote-fault set, local-fault set or other."""
    out = []
    for _, kind, fault in watch.between(first, last):
        if kind == "C":
            out.append(fault or "idle")
        else:
            out.append(kind)
    return out


async def count_windows(tb, watch, label):
    """Three sets do not declare; a fourth one column past the window does not either; inside, it does."""
    pattern = Pattern()
    pattern.sets("local", 3)
    pattern.add(IDLE, 120)
    pattern.sets("local", 3)
    pattern.add(IDLE, 61)
    pattern.sets("local", 1, mark="outside")  # column 128 of the count
    pattern.add(IDLE, 120)
    pattern.sets("local", 3)
    pattern.add(IDLE, 60)
    pattern.add(fault_in_lane4("local"), mark="inside")  # column 127 of the count
    pattern.add(IDLE, 20)
    marks = await enqueue(tb, pattern)
    await block_cycle(tb, marks["inside"] - 2)
    seen = await status(tb)
    if seen:
        tb.error(f"{label}: STATUS fault bits {seen:#x} before the fourth set inside a window")
    else:
        tb.cover("window edge at column 128")
    deciding = await block_cycle(tb, marks["inside"])
    changed = await column_status_cycle(tb, marks["inside"])
    await tb.until(lambda: tb.cycle > changed + REACTION + 1, 100, f"{label}: reaction time")
    seen = await status(tb)
    if seen != rm.LOCAL_FAULT | RX_LOCAL_FAULT:
        tb.error(f"{label}: STATUS fault bits {seen:#x} after the fourth set at column 127, expected "
                 f"{rm.LOCAL_FAULT | RX_LOCAL_FAULT:#x}")
    else:
        tb.cover("window edge at column 127")
        tb.cover("ordered set in lane 4")
    first_set = watch.fault_sets("remote", since=deciding - 160)
    if first_set and first_set[0] < deciding:
        tb.error(f"{label}: remote fault sets sent from cycle {first_set[0]}, before the deciding column in "
                 f"cycle {deciding}")
    elif not first_set or first_set[0] - 1 > changed + REACTION:
        tb.error(f"{label}: first remote fault set loaded in cycle {first_set[0] - 1 if first_set else None}, "
                 f"the fault rose in STATUS in cycle {changed} (limit {REACTION} cycles)")
    await tb.poll(rm.STATUS, FAULTS, 0, limit=3000)
    return {"declared_to_first_set": first_set[0] - deciding if first_set else None}


async def local_fault(tb, watch, label, rise):
    """Local fault sets from the peer cut an order and are answered with remote fault sets until they stop."""
    tb.model.link_fault = False
    before = await counters(tb, ["pcs_rx_local_fault", "pcs_lock_lost", "pcs_hi_ber"])
    await tb.write(rm.IRQ_STATUS, 0xFFFFFFFF)
    order = tb.arm(0, 0)
    order.forced_outcome = rm.OUT_LINK_FAULT
    tb.late(order, 0, 0x10C41, at=order.arm_cycle + 2)
    await wait_start(tb, order)
    await tb.cycles(6)
    pattern = Pattern()
    pattern.sets("local", 4, mark="declare")
    pattern.sets("local", 30, spacing=40, mark="last")
    pattern.add(IDLE, 100)
    marks = await enqueue(tb, pattern)
    declared = await block_cycle(tb, marks["declare"])
    rose = await column_status_cycle(tb, marks["declare"])
    if await wait_done(tb, order) != rm.OUT_LINK_FAULT:
        tb.error(f"{label}: order on the wire ended {rm.outcome_name(order.outcome)}")
    elif order.done_cycle > rose + REACTION:
        tb.error(f"{label}: done of the cut order in cycle {order.done_cycle}, the fault rose in STATUS in cycle "
                 f"{rose} (limit {REACTION} cycles)")
    await tb.until(lambda: order.frame is not None, 2000, f"{label}: end of the cut frame")
    if order.frame.status != "aborted":
        tb.error(f"{label}: order frame ended {order.frame.status}, expected an error block")
    elif order.frame.end_cycle - 1 > rose + REACTION:
        tb.error(f"{label}: error block of the cut frame loaded in cycle {order.frame.end_cycle - 1}, the fault "
                 f"rose in STATUS in cycle {rose} (limit {REACTION} cycles)")
    seen = await status(tb)
    if seen != rm.LOCAL_FAULT | RX_LOCAL_FAULT:
        tb.error(f"{label}: STATUS fault bits {seen:#x} during the fault")
    else:
        tb.cover("ordered set in lane 0")
    irq = await tb.read(rm.IRQ_STATUS)
    if not irq & 2:
        tb.error(f"{label}: IRQ_STATUS {irq:#x} lacks the fault change")
    if not int(dut_irq(tb)):
        tb.error(f"{label}: toe_host_irq low with the fault cause enabled and set")
    tb.model.link_fault = True
    refused = tb.arm(0, 1)
    await tb.until(lambda: refused.reply is not None, 50, "reply")
    if refused.reply != rm.LINK_FAULT:
        tb.error(f"{label}: arm during the fault replied {rm.REPLY_NAMES[refused.reply]}")
    await tb.write(rm.IRQ_STATUS, 2)

    # 128 columns after the last set the fault clears, and the line goes back to idle
    last = await block_cycle(tb, marks["last"])
    clear = await block_cycle(tb, marks["last"] + 64)
    fell = await column_status_cycle(tb, marks["last"] + 64)
    await tb.until(lambda: tb.cycle > fell + REACTION + 1, 100, f"{label}: reaction time")
    tb.model.link_fault = False
    # every block loaded from REACTION cycles after the rise is a remote fault set
    sent = kinds(watch, max(order.frame.end_cycle + 1, rose + REACTION + 1), last)
    if set(sent) != {"remote"}:
        tb.error(f"{label}: blocks sent during the fault were {sorted(set(sent))}, expected remote fault sets only")
    remote = watch.fault_sets("remote", since=last)
    if not remote or remote[-1] < clear:
        tb.error(f"{label}: remote fault sets stopped in cycle {remote[-1] if remote else None}, the fault must "
                 f"last to the 128th column without a set (cycle {clear})")
    elif remote[-1] > fell + REACTION:
        tb.error(f"{label}: remote fault sets went on to cycle {remote[-1]}, the fault fell in STATUS in cycle "
                 f"{fell} (limit {REACTION} cycles)")
    elif rise is not None:
        # Rise and fall both come u+3 after their deciding block, so on an idle line the transmitter
        # follows them alike. The last set goes one block before the change, and at 10G the take slots
        # add up to 4 cycles.
        fall = remote[-1] - clear
        low, high = (rise - 1, rise - 1) if tb.speed_25g else (rise - 5, rise)
        if not low <= fall <= high:
            tb.error(f"{label}: last remote fault set {fall} cycles after the deciding block of the clear, "
                     f"the first came {rise} cycles after the deciding block of the rise")
        else:
            tb.cover("time of the clear")
    seen = await status(tb)
    if seen:
        tb.error(f"{label}: STATUS fault bits {seen:#x} after the fault cleared")
    irq = await tb.read(rm.IRQ_STATUS)
    if not irq & 2:
        tb.error(f"{label}: IRQ_STATUS {irq:#x} lacks the change when the fault cleared")
    deltas = await counter_deltas(tb, before)
    if deltas != {"pcs_rx_local_fault": 1, "pcs_lock_lost": 0, "pcs_hi_ber": 0}:
        tb.error(f"{label}: counters {deltas}, expected one received local fault only")
    after = await simple_order(tb, 0, 1)
    if await wait_done(tb, after) != rm.COMMITTED:
        tb.error(f"{label}: order after the fault ended {rm.outcome_name(after.outcome)}")
    await tb.quiesce()
    return {"cut_after_declared": order.frame.end_cycle - declared,
            "error_block_after_status": order.frame.end_cycle - 1 - rose,
            "last_remote_set_after_clear": remote[-1] - clear if remote else None,
            "last_remote_set_after_status": remote[-1] - fell if remote else None}


def dut_irq(tb):
    return tb.h["toe_host_irq"].value


async def remote_then_local(tb, watch, label):
    """Remote fault sets get idle back; four local fault sets replace the remote fault, and four remote ones
    replace the local fault again."""
    before = await counters(tb, ["pcs_rx_local_fault"])
    pattern = Pattern()
    pattern.sets("remote", 4, mark="remote")
    pattern.sets("remote", 20, spacing=15)
    pattern.sets("local", 4, mark="local")
    pattern.sets("local", 20, spacing=15)
    pattern.sets("remote", 4, mark="remote_again")
    pattern.sets("remote", 20, spacing=15, mark="remote_last")
    pattern.add(IDLE, 100)
    marks = await enqueue(tb, pattern)
    phases = [("remote", "remote", rm.REMOTE_FAULT, "idle"),
              ("local", "local", rm.LOCAL_FAULT | RX_LOCAL_FAULT, "remote"),
              ("remote again", "remote_again", rm.REMOTE_FAULT, "idle")]
    ends = {"remote": "local", "local": "remote_again", "remote_again": "remote_last"}
    tb.model.link_fault = True
    replaced = []
    for name, mark, bits, answer in phases:
        changed = await column_status_cycle(tb, marks[mark])
        await tb.until(lambda: tb.cycle > changed + REACTION + 1, 100, f"{label}: reaction time")
        seen = await status(tb)
        if seen != bits:
            tb.error(f"{label}: STATUS fault bits {seen:#x} in the {name} phase, expected {bits:#x}")
        elif name != "remote":
            replaced.append(name)
        refused = tb.arm(0, 1)
        await tb.until(lambda: refused.reply is not None, 50, "reply")
        if refused.reply != rm.LINK_FAULT:
            tb.error(f"{label}: arm in the {name} phase replied {rm.REPLY_NAMES[refused.reply]}")
        end = await block_cycle(tb, marks[ends[mark]])
        sent = kinds(watch, changed + REACTION + 1, end)
        if set(sent) != {answer}:
            tb.error(f"{label}: blocks sent in the {name} phase were {sorted(set(sent))}, expected {answer} only")
    await tb.poll(rm.STATUS, FAULTS, 0, limit=3000)
    tb.model.link_fault = False
    deltas = await counter_deltas(tb, before)
    if deltas["pcs_rx_local_fault"] != 1:
        tb.error(f"{label}: pcs_rx_local_fault counted {deltas['pcs_rx_local_fault']} for a local fault that "
                 "replaced a remote one")
    elif replaced == ["local", "remote again"]:
        tb.cover("each fault replacing the other")
    return {}


async def lost_lock(tb, label):
    """Loss of lock ends a received local fault; sets that then come too sparsely do not raise it again."""
    before = await counters(tb, ["pcs_rx_local_fault", "pcs_lock_lost"])
    tb.rx_follow_slip = False
    pattern = Pattern()
    pattern.sets("local", 4, mark="declare")
    pattern.sets("local", 24, spacing=40)
    marks = await enqueue(tb, pattern)
    await block_cycle(tb, marks["declare"] + 100)
    seen = await status(tb)
    declared = seen == rm.LOCAL_FAULT | RX_LOCAL_FAULT
    if not declared:
        tb.error(f"{label}: STATUS fault bits {seen:#x} after four local fault sets")
    tb.model.link_fault = True
    tb.rx_inject("sync", 40)
    await tb.poll(rm.STATUS, rm.BLOCK_LOCK, 0, limit=2000)
    await tb.poll(rm.STATUS, rm.BLOCK_LOCK | rm.HI_BER, rm.BLOCK_LOCK, limit=4000)
    relocked = tb.cycle
    reached = declared and bool(tb.rx_columns)
    if not tb.rx_columns:
        tb.error(f"{label}: the sparse local fault sets ended before lock came back, so the case was not reached")
    for _ in range(3):
        seen = await status(tb)
        if seen:
            reached = False
            tb.error(f"{label}: STATUS fault bits {seen:#x} after lock came back, with local fault sets every "
                     f"82 columns only")
            break
        await tb.cycles(150)
    await enqueue(tb, Pattern())
    await tb.cycles(400)
    tb.model.link_fault = False
    deltas = await counter_deltas(tb, before)
    if deltas != {"pcs_rx_local_fault": 1, "pcs_lock_lost": 1}:
        tb.error(f"{label}: counters {deltas}, expected one received local fault and one loss of lock")
    elif reached:
        tb.cover("loss of lock")
    tb.rx_follow_slip = True
    return {"relocked": relocked}


async def run(dut, speed_25g):
    name = f"fault_local_{'25g' if speed_25g else '10g'}"
    templates = {0: Template(bytes((k * 17) & 0xFF for k in range(512)), [(40, 4)], 500, 0x5151),
                 1: Template(bytes((k * 3) & 0xFF for k in range(64)), [(8, 4)], 40, 0x5252)}
    tb = await standard_setup(dut, name, speed_25g=speed_25g, seed=81 if speed_25g else 82, rx_offset=0,
                              tick_period=256, templates=templates, watchdog=60_000)
    tb.rx_block_log = []
    await tb.write(rm.IRQ_MASK, 2)
    watch = TxWatch(tb)
    results = {"windows": await count_windows(tb, watch, "counting windows")}
    await tb.cycles(200)
    results["local"] = await local_fault(tb, watch, "local fault", results["windows"]["declared_to_first_set"])
    await tb.cycles(200)
    results["remote and local"] = await remote_then_local(tb, watch, "remote and local faults in turn")
    await tb.cycles(200)
    results["lock lost"] = await lost_lock(tb, "loss of lock during a received local fault")
    await tb.quiesce()
    tb.record(**results)
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_fault_local_25g(dut):
    await run(dut, True)


@cocotb.test()
async def test_fault_local_10g(dut):
    await run(dut, False)
