"""Cut orders behind unacknowledged data: the cut committed message goes again at once, an uncommitted one sends nothing."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import simple_order, standard_setup, wait_done, wait_start
from scenarios.control import settings
from scenarios.link import REACTION, TxWatch, counter_deltas, counters, max_frame_cycles, remote_fault
from scenarios.wire import WireLog

RETRANS_BOUND = 256
CUT, SHORT = 0, 1


def templates():
    return {CUT: Template(bytes((k * 13 + 5) & 0xFF for k in range(384)), [(24, 4)], 300, 0x5151),
            SHORT: Template(bytes((k * 7 + 1) & 0xFF for k in range(96)), [(8, 4)], 60, 0x5252)}


def resend_limit(tb):
    """Cycles from the fall of the fault in STATUS to the retransmission's start block: the reaction, then at
    most RETRANS_BOUND and one longest frame."""
    return REACTION + RETRANS_BOUND + max_frame_cycles(tb)


def copies(wire, session, seq):
    return [f for f in wire.data(session) if f.seq == seq]


async def cut_order(tb, label, committed):
    """Arm the long order, commit it or not, and cut it with a remote fault some blocks into its frame."""
    order = tb.arm(0, CUT)
    tb.late(order, 0, tb.rng.getrandbits(32), at=order.arm_cycle + 2)
    if committed:
        tb.commit(order, at=order.arm_cycle + 2)
    else:
        order.forced_outcome = rm.OUT_LINK_FAULT
    await wait_start(tb, order)
    await tb.cycles(8)
    fault = cocotb.start_soon(remote_fault(tb, label))
    expected = rm.COMMITTED if committed else rm.OUT_LINK_FAULT
    if await wait_done(tb, order) != expected:
        tb.error(f"{label}: ended {rm.outcome_name(order.outcome)}, expected {rm.outcome_name(expected)}")
    await tb.until(lambda: order.frame is not None, 3000, f"{label}: end of the cut frame")
    if order.frame.status != "aborted":
        tb.error(f"{label}: frame ended {order.frame.status}, expected an error block")
    last_fault, fell = await fault
    return order, last_fault, fell


async def run(dut, speed_25g):
    name = f"fault_cut_recovery_{'25g' if speed_25g else '10g'}"
    tb = await standard_setup(dut, name, speed_25g=speed_25g, sessions=(0,), seed=61 if speed_25g else 62,
                              rx_offset=0, tick_period=256, templates=templates(), watchdog=120_000)
    await settings(tb, retrans_bound=RETRANS_BOUND)
    tb.rx_block_log = []
    wire = WireLog(tb)
    TxWatch(tb)
    session = tb.model.sessions[0]
    before = await counters(tb, ["rto_expiry", "retransmit_frame"])

    # Two messages reach the peer, which holds back its ACKs.
    tb.peer.ack_policy = "none"
    earlier = []
    for _ in range(2):
        order = await simple_order(tb, 0, SHORT)
        if await wait_done(tb, order) != rm.COMMITTED:
            tb.error(f"earlier order ended {rm.outcome_name(order.outcome)}")
        await tb.until(lambda: order.frame is not None, 2000, "earlier message on the wire")
        earlier.append(order)
    outstanding = session.snd_una != session.snd_nxt
    if not outstanding:
        tb.error("the earlier messages were acknowledged, the case needs them outstanding")

    # A committed order cut by a fault goes again as soon as the link is back, ahead of the RTO.
    committed, last_fault, fell = await cut_order(tb, "committed order", committed=True)
    await tb.until(lambda: copies(wire, session, committed.seq) or tb.cycle > fell + resend_limit(tb) + 2000,
                   resend_limit(tb) + 3000, "retransmission of the cut message")
    sent = copies(wire, session, committed.seq)
    resend_delay = None
    if not sent:
        tb.error(f"the cut committed message was not sent within {resend_limit(tb) + 2000} cycles of the fall")
    else:
        resend_delay = sent[0].start - 1 - fell
        if resend_delay > resend_limit(tb):
            tb.error(f"the cut message's start block loaded {resend_delay} cycles after the fall "
                     f"(limit {resend_limit(tb)})")
        if sent[0].start < last_fault:
            tb.error(f"the cut message went out in cycle {sent[0].start}, during the fault")
        elif (outstanding and resend_delay <= resend_limit(tb) and committed.outcome == rm.COMMITTED
              and committed.frame.status == "aborted"):
            tb.cover("committed cut behind unacknowledged data")

    # An uncommitted order cut by a fault sends nothing again.
    outstanding = session.snd_una != session.snd_nxt
    undecided, _, fell = await cut_order(tb, "uncommitted order", committed=False)
    await tb.until(lambda: tb.cycle > fell + resend_limit(tb) + 2000, resend_limit(tb) + 3000,
                   "time for a retransmission")

    once = True
    for order in earlier + [committed]:
        count = len(copies(wire, session, order.seq))
        if count != 1:
            once = False
            tb.error(f"message at sequence {order.seq:#x} reached the peer {count} times")
    if once and outstanding and undecided.outcome == rm.OUT_LINK_FAULT and undecided.frame.status == "aborted":
        tb.cover("undecided cut with data outstanding")

    # The peer acknowledges everything and the pool empties.
    tb.peer.ack_policy = "every"
    tb.peer.send_ack(0)
    await tb.until(lambda: session.snd_una == session.snd_nxt, 20000, "ACK of every message")
    await tb.quiesce()
    await tb.cycles(400)
    deltas = await counter_deltas(tb, before)
    if deltas["rto_expiry"]:
        tb.error(f"rto_expiry counted {deltas['rto_expiry']} with a 2 s RTO")
    if deltas["retransmit_frame"] != 1:
        tb.error(f"retransmit_frame counted {deltas['retransmit_frame']}, expected the one cut message")
    tb.record(resend_delay=resend_delay, counters=deltas)
    tb.check_streams()
    await tb.check_snapshot(0)
    tb.finish(tshark=True)


@cocotb.test()
async def test_fault_cut_recovery_25g(dut):
    await run(dut, True)


@cocotb.test()
async def test_fault_cut_recovery_10g(dut):
    await run(dut, False)
