"""Orders and link faults: a cut order retransmitted once the link is back, and a waiting order sent after it."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import simple_order, standard_setup, wait_done, wait_start
from scenarios.control import settings
from scenarios.link import REACTION, TxWatch, counter_deltas, counters, max_frame_cycles, remote_fault
from scenarios.wire import WireLog

RETRANS_BOUND = 256


def resend_limit(tb):
    """Cycles from the fall of the fault in STATUS to the load of the retransmission's start block: the
    reaction, then at most RETRANS_BOUND and one longest frame."""
    return REACTION + RETRANS_BOUND + max_frame_cycles(tb)


def templates():
    return {0: Template(bytes((k * 11) & 0xFF for k in range(512)), [(30, 4)], 480, 0x4141),
            1: Template(bytes((k * 3) & 0xFF for k in range(64)), [(8, 4)], 40, 0x4242)}


def copies(wire, session, seq):
    return [f for f in wire.data(session) if f.seq == seq]


async def case_cut_committed(tb, wire, label):
    session = tb.model.sessions[0]
    order = tb.arm(0, 0)
    t = order.arm_cycle
    tb.late(order, 0, 0x5EED0001, at=t + 2)
    tb.commit(order, at=t + 2)
    await wait_start(tb, order)
    await tb.cycles(8)
    fault = cocotb.start_soon(remote_fault(tb, label))
    if await wait_done(tb, order) != rm.COMMITTED:
        tb.error(f"{label}: order committed before the fault ended {rm.outcome_name(order.outcome)}")
    await tb.until(lambda: order.frame is not None, 3000, f"{label}: end of the cut frame")
    cut = order.outcome == rm.COMMITTED and order.frame.status == "aborted"
    if order.frame.status != "aborted":
        tb.error(f"{label}: frame cut by the fault ended {order.frame.status}, expected an error block")
    last_fault, fell = await fault
    await tb.until(lambda: copies(wire, session, order.seq) or tb.cycle > fell + resend_limit(tb) + 2000,
                   resend_limit(tb) + 3000, f"{label}: retransmission")
    sent = copies(wire, session, order.seq)
    if not sent:
        tb.error(f"{label}: the cut order was not retransmitted within {resend_limit(tb) + 2000} cycles of the link "
                 f"coming back (session RTO is 2 s)")
        return None
    delay = sent[0].start - 1 - fell
    if delay > resend_limit(tb):
        tb.error(f"{label}: the cut order's start block loaded {delay} cycles after the fault fell in STATUS "
                 f"(limit {resend_limit(tb)})")
    if sent[0].start < last_fault:
        tb.error(f"{label}: the cut order went out in cycle {sent[0].start}, during the fault")
    elif cut and delay <= resend_limit(tb):
        tb.cover("committed cut")
    return delay


async def case_cut_uncommitted(tb, wire, label):
    """An uncommitted order is cut while an earlier message waits for its ACK: nothing goes again."""
    session = tb.model.sessions[0]
    await tb.until(lambda: session.snd_una == session.snd_nxt, 4000, f"{label}: ACK of the earlier orders")
    await tb.cycles(100)
    tb.peer.ack_policy = "none"
    earlier = await simple_order(tb, 0, 1)
    await wait_done(tb, earlier)
    await tb.until(lambda: earlier.frame is not None, 2000, f"{label}: earlier message on the wire")
    order = tb.arm(0, 0)
    order.forced_outcome = rm.OUT_LINK_FAULT
    tb.late(order, 0, 0x5EED0002, at=order.arm_cycle + 2)
    await wait_start(tb, order)
    await tb.cycles(8)
    fault = cocotb.start_soon(remote_fault(tb, label))
    cut = await wait_done(tb, order) == rm.OUT_LINK_FAULT
    if not cut:
        tb.error(f"{label}: uncommitted order cut by the fault ended {rm.outcome_name(order.outcome)}")
    _, fell = await fault
    await tb.until(lambda: tb.cycle > fell + resend_limit(tb) + 2000, resend_limit(tb) + 3000,
                   f"{label}: time for a retransmission")
    sent = copies(wire, session, earlier.seq)
    delay = None
    if len(sent) > 1:
        delay = sent[1].start - 1 - fell
        tb.error(f"{label}: the earlier message was sent again {delay} cycles after the fault fell, although the "
                 f"cut order never reached its commit point")
    elif cut and sent:
        tb.cover("undecided cut")
    tb.peer.ack_policy = "every"
    tb.peer.send_ack(0)
    await tb.quiesce()
    return delay


async def case_waiting(tb, wire, label):
    """Order B waits behind order A of another session when the fault cuts A."""
    first = tb.model.sessions[1]
    second = tb.model.sessions[0]
    ahead = tb.arm(1, 0)
    tb.late(ahead, 0, 0x5EED0003, at=ahead.arm_cycle + 2)
    tb.commit(ahead, at=ahead.arm_cycle + 2)
    await wait_start(tb, ahead)
    waiting = tb.arm(0, 1)
    tb.late(waiting, 0, 0x5EED0004, at=waiting.arm_cycle + 2)
    tb.commit(waiting, at=waiting.arm_cycle + 2)
    await tb.until(lambda: tb.cycle > waiting.arm_cycle + 4, 100, f"{label}: commit of the waiting order")
    fault = cocotb.start_soon(remote_fault(tb, label))
    for order, name in ((ahead, "order on the wire"), (waiting, "waiting order")):
        if await wait_done(tb, order) != rm.COMMITTED:
            tb.error(f"{label}: {name} ended {rm.outcome_name(order.outcome)}")
    last_fault, fell = await fault
    await tb.until(lambda: copies(wire, second, waiting.seq) and copies(wire, first, ahead.seq)
                   or tb.cycle > fell + resend_limit(tb) + 2000, resend_limit(tb) + 3000, f"{label}: both orders")
    await tb.cycles(200)
    mine = copies(wire, second, waiting.seq)
    cut = [f for f in wire.of(first, since=ahead.start_take) if not f.good]
    if not cut:
        tb.error(f"{label}: the order on the wire was not cut by the fault")
    if len(mine) != 1:
        tb.error(f"{label}: the waiting order reached the peer {len(mine)} times")
    if len(copies(wire, first, ahead.seq)) != 1:
        tb.error(f"{label}: the cut order reached the peer {len(copies(wire, first, ahead.seq))} times")
    result = {}
    if mine:
        result["waiting_start"] = mine[0].start - fell
        after = [f for f in wire.frames if f.start >= last_fault and f.good]
        if after and after[0] is not mine[0]:
            tb.error(f"{label}: the first frame after the fault was {after[0]}, not the waiting order")
        # The 300 fault sets outlast the cut frame's muted run, so the clear decides the start.
        if mine[0].start < last_fault:
            tb.error(f"{label}: the waiting order went out in cycle {mine[0].start}, with the fault still seen in "
                     f"cycle {last_fault}")
        elif mine[0].start - 1 - fell > REACTION:
            tb.error(f"{label}: the waiting order's start block loaded {mine[0].start - 1 - fell} cycles after "
                     f"the fault fell in STATUS (limit {REACTION})")
        elif cut and len(mine) == 1 and after and after[0] is mine[0]:
            tb.cover("waiting committed order")
    await tb.quiesce()
    return result


async def run(dut, speed_25g):
    name = f"fault_retransmit_{'25g' if speed_25g else '10g'}"
    tb = await standard_setup(dut, name, speed_25g=speed_25g, sessions=(0, 1), seed=51 if speed_25g else 52,
                              rx_offset=0, tick_period=256, templates=templates(), watchdog=120_000)
    await settings(tb, retrans_bound=RETRANS_BOUND)
    tb.rx_block_log = []
    wire = WireLog(tb)
    TxWatch(tb)
    before = await counters(tb, ["rto_expiry", "retransmit_frame"])
    results = {"cut committed": await case_cut_committed(tb, wire, "cut committed order")}
    await tb.quiesce()
    results["cut uncommitted"] = await case_cut_uncommitted(tb, wire, "cut uncommitted order")
    results["waiting"] = await case_waiting(tb, wire, "committed order waiting")
    await tb.cycles(400)
    deltas = await counter_deltas(tb, before)
    if deltas["rto_expiry"]:
        tb.error(f"rto_expiry counted {deltas['rto_expiry']} with a 2 s RTO")
    tb.record(cases=results, counters=deltas)
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_fault_retransmit_25g(dut):
    await run(dut, True)


@cocotb.test()
async def test_fault_retransmit_10g(dut):
    await run(dut, False)
