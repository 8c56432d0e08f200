"""Retransmission expiries: the freeze at EXPIRY_LIMIT, a limit of 0, and the RTO back at its base after an ACK."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import simple_order, standard_setup, wait_done, wait_reply
from scenarios.control import settings, state
from scenarios.wire import WireLog

TICK_PERIOD = 256  # 32 cycles a microsecond
CYCLES_PER_US = TICK_PERIOD // 8
RTO_US = 20
RTO_MAX_US = 80
EXPIRY_LIMIT = 3
PROBE_LIMIT = 15
# One tick of rounding at each end of every interval, and the frame's own time
SLACK_US = 4


def expiry_times(count):
    """Microseconds from the commit to each expiry, the RTO doubling up to RTO_MAX."""
    times, total, rto = [], 0, RTO_US
    for _ in range(count):
        total += rto
        times.append(total)
        rto = min(2 * rto, RTO_MAX_US)
    return times


def retransmissions(wire, order):
    """Frames after the order's own that carry its sequence number."""
    session = wire.tb.model.sessions[order.session]
    return [f for f in wire.data(session, since=order.start_take + 1) if f.seq == order.seq]


async def committed_order(tb, session):
    order = await simple_order(tb, session, 0)
    if await wait_done(tb, order) != rm.COMMITTED:
        tb.error(f"order of session {session}: {rm.outcome_name(order.outcome)}")
    return order


async def freeze_at_limit(tb, wire):
    session = tb.model.sessions[0]
    before = {name: await tb.counter(name) for name in ("tcp_tx_freeze", "rto_expiry", "retransmit_frame")}
    order = await committed_order(tb, 0)
    committed = order.commit_cycle
    await tb.until(lambda: order.start_take is not None, 400, "start of the order")
    deadline = committed + (expiry_times(EXPIRY_LIMIT)[-1] + 2 * SLACK_US) * CYCLES_PER_US + 2000
    frozen_at = None
    while tb.cycle < deadline:
        current, _ = await state(tb, 0)
        if current == rm.STATE_FROZEN:
            frozen_at = tb.cycle
            break
    if frozen_at is None:
        tb.error(f"session 0 not FROZEN {deadline - committed} cycles after its commit with no ACK")
        return {}
    tb.model.sessions[0].state = rm.STATE_FROZEN
    counts = {name: await tb.counter(name) - value for name, value in before.items()}
    resent = retransmissions(wire, order)
    if len(resent) != EXPIRY_LIMIT - 1 or counts["retransmit_frame"] != EXPIRY_LIMIT - 1:
        tb.error(f"{len(resent)} retransmissions on the wire and retransmit_frame {counts['retransmit_frame']} "
                 f"before the freeze, expected {EXPIRY_LIMIT - 1}")
    if counts["tcp_tx_freeze"] != 1 or counts["rto_expiry"] != EXPIRY_LIMIT:
        tb.error(f"tcp_tx_freeze {counts['tcp_tx_freeze']} and rto_expiry {counts['rto_expiry']}, "
                 f"expected 1 and {EXPIRY_LIMIT}")
    else:
        tb.cover("freeze at the expiry limit")
    expected = expiry_times(EXPIRY_LIMIT)
    seen = [(f.start - committed) / CYCLES_PER_US for f in resent]
    for number, (at, due) in enumerate(zip(seen, expected), start=1):
        if not due - SLACK_US <= at <= due + SLACK_US:
            tb.error(f"retransmission {number} {at:.1f} us after the commit, expected {due} us")
    frozen_us = (frozen_at - committed) / CYCLES_PER_US
    if frozen_us < expected[-1] - SLACK_US:
        tb.error(f"frozen {frozen_us:.1f} us after the commit, before expiry {EXPIRY_LIMIT} at {expected[-1]} us")
    flags = await tb.read(rm.FROZEN)
    status = await tb.read(rm.IRQ_STATUS)
    if not flags & 1 or not status & 1:
        tb.error(f"FROZEN {flags:#x} and IRQ_STATUS {status:#x} after the expiry freeze")
    await tb.write(rm.FROZEN, flags)
    await tb.write(rm.IRQ_STATUS, status)

    # nothing more of the session goes out, and its arms are refused
    await tb.cycles(4 * RTO_MAX_US * CYCLES_PER_US)
    late = wire.of(session, since=frozen_at)
    if late:
        tb.error(f"session 0 sent {len(late)} frames after its freeze: {late[:3]}")
    refused = tb.arm(0, 0)
    await wait_reply(tb, refused)
    return {"retransmissions_us": seen, "frozen_us": frozen_us, "counts": counts}


async def no_limit(tb, wire):
    """With EXPIRY_LIMIT 0 the session keeps sending, at RTO_MAX once it is reached."""
    await settings(tb, limits=0 | PROBE_LIMIT << 8)
    order = await committed_order(tb, 1)
    committed = order.commit_cycle
    await tb.until(lambda: order.start_take is not None, 400, "start of the order")
    count = EXPIRY_LIMIT + 3
    expected = expiry_times(count)
    await tb.until(lambda: len(retransmissions(wire, order)) >= count,
                   (expected[-1] + 2 * SLACK_US) * CYCLES_PER_US + 2000, f"{count} retransmissions")
    current, _ = await state(tb, 1)
    if current != rm.STATE_ACTIVE:
        tb.error(f"session 1 in state {current} with EXPIRY_LIMIT 0")
    else:
        tb.cover("expiry limit 0")
    seen = [(f.start - committed) / CYCLES_PER_US for f in retransmissions(wire, order)][:count]
    in_time = 0
    for number, (at, due) in enumerate(zip(seen, expected), start=1):
        if not due - SLACK_US <= at <= due + SLACK_US:
            tb.error(f"limit 0: retransmission {number} {at:.1f} us after the commit, expected {due} us")
        else:
            in_time += 1
    # the intervals double from RTO_US and reach RTO_MAX_US before the last one
    if in_time == count and expected[-1] - expected[-2] == RTO_MAX_US:
        tb.cover("RTO doubling to RTO_MAX")

    # the ACK returns the RTO to its base, so the next message goes again RTO_US after its commit
    tb.peer.send_ack(1)
    await tb.until(lambda: tb.model.sessions[1].snd_una == tb.model.sessions[1].snd_nxt, 2000,
                   "ACK of session 1 in the model")
    await tb.cycles(200)
    second = await committed_order(tb, 1)
    await tb.until(lambda: second.start_take is not None, 400, "start of the order after the ACK")
    await tb.until(lambda: retransmissions(wire, second), (RTO_US + 2 * SLACK_US) * CYCLES_PER_US + 2000,
                   "first retransmission after the ACK")
    again = retransmissions(wire, second)[0]
    after_ack = (again.start - second.commit_cycle) / CYCLES_PER_US
    if not RTO_US - SLACK_US <= after_ack <= RTO_US + SLACK_US:
        tb.error(f"after an ACK of new data the next expiry came {after_ack:.1f} us after the commit, "
                 f"expected the base RTO of {RTO_US} us")
    else:
        tb.cover("RTO back to its base")
    tb.peer.send_ack(1)
    return {"retransmissions_us": seen, "after_ack_us": after_ack}


@cocotb.test()
async def test_rules_expiry_limit(dut):
    tb = await standard_setup(dut, "rules_expiry_limit", sessions=(0, 1), seed=23, tick_period=TICK_PERIOD,
                              session_config=lambda s: {"rto": RTO_US},
                              templates={0: Template(bytes(range(64)), [(8, 4)], 40, 0x0F0F)}, watchdog=120_000)
    await settings(tb, limits=EXPIRY_LIMIT | PROBE_LIMIT << 8, rto_max=RTO_MAX_US)
    wire = WireLog(tb)
    tb.peer.ack_policy = "none"
    results = {"limit": await freeze_at_limit(tb, wire), "no limit": await no_limit(tb, wire)}
    tb.peer.ack_policy = "every"
    tb.peer.send_ack(1)
    await tb.quiesce()
    await tb.cycles(400)
    tb.record(**results)
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_rules_retransmit_bound(dut):
    """An RTO retransmission while orders fill the line goes out within RETRANS_BOUND and one order frame."""
    retrans_bound = 256
    order_frame_cycles = 27
    tb = await standard_setup(dut, "rules_retransmit_bound", sessions=range(8), seed=24, tick_period=TICK_PERIOD,
                              session_config=lambda s: {"rto": RTO_US if s == 0 else 2_000_000, "quota": 64,
                                                        "snd_wnd": 1 << 20, "send_scale": 4},
                              templates={0: Template(bytes(range(64)), [(8, 4)], 40, 0x0F0F),
                                         1: Template(bytes((3 * k) & 0xFF for k in range(128)), [], None, 0)},
                              watchdog=60_000)
    await settings(tb, retrans_bound=retrans_bound)
    wire = WireLog(tb)
    results = {}
    for round_number in range(3):
        tb.peer.drop_data_frames = 1
        tb.peer.drop_filter = lambda peer, tcp: peer.session.index == 0
        lost = await committed_order(tb, 0)
        await tb.until(lambda: lost.start_take is not None, 400, "start of the order to be lost")
        due = lost.commit_cycle + RTO_US * CYCLES_PER_US

        # orders of the other sessions in every cycle until well past the expiry
        tb.reply_override = {rm.ACCEPT, rm.BUSY}
        session = 1
        while tb.cycle < due + retrans_bound + 600:
            order = tb.arm(session, 1)
            tb.commit(order, at=order.arm_cycle + 2)
            session = session % 7 + 1
            await tb.cycles(1)
        await tb.cycles(4)
        tb.reply_override = None
        await tb.quiesce(limit=20000)
        resent = retransmissions(wire, lost)
        if not resent:
            tb.error(f"round {round_number}: the lost order was not sent again")
            continue
        wait = resent[0].start - due
        results[f"round {round_number}"] = wait
        limit = retrans_bound + order_frame_cycles + SLACK_US * CYCLES_PER_US
        if wait > limit:
            tb.error(f"round {round_number}: retransmission started {wait} cycles after the RTO, "
                     f"limit RETRANS_BOUND + one order frame + {SLACK_US} us = {limit}")
        between = [f for f in wire.frames if f.good and due < f.start < resent[0].start and f.payload]
        results[f"round {round_number} frames ahead"] = len(between)
        if len(between) < 4:
            tb.error(f"round {round_number}: only {len(between)} frames between the RTO and the retransmission, "
                     f"so the orders did not hold it back")
        elif retrans_bound <= wait <= limit:
            tb.cover("retransmission past its bound under full order load")
        await tb.cycles(400)
    tb.record(retransmission_waits=results)
    tb.check_streams()
    tb.finish()
