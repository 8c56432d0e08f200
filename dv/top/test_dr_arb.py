"""Transmit arbiter cases from the design review: aged ACKs, ACKs ahead of a waiting order, refused arms."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import standard_setup, wait_done, wait_reply
from scenarios.control import read_latency, settings
from scenarios.strategy import frame_blocks, long_frame, order_stream
from scenarios.wire import RxWatch, WireLog

# The specification bounds ACK processing at 24 cycles after a frame's last block, but not the
# time until a received segment makes a pure ACK due, so the bounds allow 32 cycles for it.
RX_DECISION_SLACK = 32


# A nonzero declared sum keeps the compensation field of these templates away from zero,
# which may be sent in either of its two encodings.
def long_template(seed=0):
    return Template(bytes((i * 11 + seed) & 0xFF for i in range(512)), [], None, 0x1234)


def short_template():
    return Template(bytes(range(64)), [], None, 0x1234)


@cocotb.test()
async def test_arb_bounded_never_yields(dut):
    ack_bound = 100
    tb = await standard_setup(dut, "arb_bounded_never_yields", sessions=(0, 1), seed=31, rx_offset=0,
                              templates={0: long_template()}, session_config=lambda s: {"quota": 256},
                              watchdog=60_000)
    wire = WireLog(tb)
    rx = RxWatch(tb)
    await settings(tb, ack_bound=ack_bound)
    receiver = tb.model.sessions[0]
    sender = tb.model.sessions[1]
    # The quota of 256 cells lasts the whole stream even if cells come back late, so that
    # only the arbiter is judged here.

    # Orders on session 1 fill the line, then session 0 receives two segments. The stream
    # arms in every cycle only to keep orders coming, so its replies are not judged here
    # (the busy rule has tests of its own) and only the orders that went out are counted.
    tb.reply_override = {rm.ACCEPT, rm.BUSY}
    stream = order_stream(tb, 1, 0, 4000)
    await tb.cycles(600)
    handles = [rx.send(tb.peer.send_data(0, bytes(range(i, i + 100)))) for i in (0, 1)]
    due = await rx.arrived(handles[1])
    bound = ack_bound + frame_blocks(512) + RX_DECISION_SLACK
    await tb.until(lambda: wire.pure_acks(receiver, since=due), bound + 400, "pure ACK of session 0")
    ack = wire.pure_acks(receiver, since=due)[0]
    waited = ack.start - due
    if waited > bound:
        tb.error(f"pure ACK started {waited} cycles after it became due, bound {bound}")
    if ack.ack != tb.peer.sessions[0].snd_nxt:
        tb.error(f"pure ACK carries ACK {ack.ack:#x}, peer sent up to {tb.peer.sessions[0].snd_nxt:#x}")

    # the line went on carrying orders on both sides of the ACK
    before = [f for f in wire.data(sender) if due <= f.start < ack.start]
    await tb.cycles(1500)
    after = [f for f in wire.data(sender) if ack.start < f.start <= ack.start + 1500]
    stream["running"] = False
    await tb.cycles(4)
    tb.reply_override = None
    minimum = 1500 // frame_blocks(512) - 2
    if len(after) < minimum:
        tb.error(f"{len(after)} orders in 1500 cycles after the ACK, expected at least {minimum}")
    tb.record(ack_wait=waited, ack_bound_checked=bound, orders_while_waiting=len(before),
              orders_after=len(after))
    await tb.quiesce()
    await tb.cycles(600)
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_ack_ahead_of_waiting_order(dut):
    tb = await standard_setup(dut, "ack_ahead_of_waiting_order", sessions=(0, 1), seed=19, rx_offset=0,
                              templates={0: long_template(), 1: short_template()}, watchdog=40_000)
    wire = WireLog(tb)
    rx = RxWatch(tb)
    await settings(tb, ack_bound=8)
    session = tb.model.sessions[0]

    # As reviewed, order B waits behind order A of session 1. A host frame ahead of B is a
    # second route to the same state.
    for kind in ("order", "host"):
        since = tb.cycle
        if kind == "order":
            # The segments arrive just after A has started, so their ACK ages past its bound
            # while A is on the wire and B waits behind it.
            frames = [tb.peer.send_data(0, bytes([i]) * 40) for i in (1, 2)]
            handles = [rx.send(frame) for frame in frames]
            order_a = tb.arm(1, 0, at=since + 2 * frame_blocks(40) - 8)
            tb.commit(order_a, at=order_a.arm_cycle + 2)
            arm_at = order_a.arm_cycle + 12
        else:
            arm_at = await long_frame(tb, "host")
            frames = [tb.peer.send_data(0, bytes([i]) * 40) for i in (3, 4)]
            handles = [rx.send(frame) for frame in frames]
        order_b = tb.arm(0, 1, at=arm_at)
        tb.commit(order_b, at=order_b.arm_cycle + 2)
        while await wait_reply(tb, order_b) != rm.ACCEPT:
            # A refusal is already reported by the reply check. Arm again so that the rest
            # of the case still runs.
            order_b = tb.arm(0, 1)
            tb.commit(order_b, at=order_b.arm_cycle + 2)
        await rx.arrived(handles[1])
        await wait_done(tb, order_b)
        await tb.until(lambda: [f for f in wire.data(session, since=since) if f.seq == order_b.seq], 3000,
                       f"{kind}: order B on the wire")
        await tb.cycles(400)

        b_frame = [f for f in wire.data(session, since=since) if f.seq == order_b.seq][0]
        ahead = [f for f in wire.frames if f.good and since <= f.start < b_frame.start and f.ports != (
            session.local_port, session.peer_port)]
        acks = [f for f in wire.pure_acks(session, since=since) if f.start < b_frame.start]
        if not ahead:
            tb.error(f"{kind}: no frame went out ahead of order B")
        elif not acks:
            seen = [(f.start, f.ports[0] if f.ports else f.ethertype, len(f.payload)) for f in wire.frames
                    if f.start >= since]
            tb.error(f"{kind}: no pure ACK went out ahead of the waiting order B, segments in by cycle "
                     f"{handles[1]['cycle']}, B committed in cycle {order_b.commit_cycle}, frames (start, port, "
                     f"length) {seen}")
        else:
            ack = acks[-1]
            if ack.start < ahead[-1].end:
                tb.error(f"{kind}: pure ACK started in cycle {ack.start}, before the frame ahead ended "
                         f"({ahead[-1].end}), so the case was not reached")
            if order_b.commit_cycle is None or order_b.commit_cycle >= ack.start - 1:
                tb.error(f"{kind}: order B was committed in cycle {order_b.commit_cycle}, not before the pure "
                         f"ACK started in cycle {ack.start}, so the case was not reached")
            if ack.seq != order_b.seq:
                tb.error(f"{kind}: pure ACK ahead of order B carries seq {ack.seq:#x}, order B has {order_b.seq:#x}")
            if ack.ack != tb.peer.sessions[0].snd_nxt:
                tb.error(f"{kind}: pure ACK carries ACK {ack.ack:#x}, peer sent up to {tb.peer.sessions[0].snd_nxt:#x}")
            tb.record(**{f"{kind} ack start": ack.start, f"{kind} order B start": b_frame.start})
        for ack in wire.pure_acks(session, since=since):
            if ack.seq != ack.peer_rcv_nxt:
                tb.error(f"{kind}: pure ACK in cycle {ack.start} carries seq {ack.seq:#x}, "
                         f"the peer expects {ack.peer_rcv_nxt:#x}")
        await tb.quiesce()
    await tb.cycles(600)
    tb.check_streams()
    tb.finish(tshark=True)


@cocotb.test()
async def test_refused_arm_storm(dut):
    ack_bound = 64
    storm = 1500
    tb = await standard_setup(dut, "refused_arm_storm", sessions=(0, 2), seed=12, rx_offset=0,
                              templates={0: long_template()},
                              session_config=lambda s: {"quota": 2} if s == 2 else {}, watchdog=40_000)
    wire = WireLog(tb)
    rx = RxWatch(tb)
    await settings(tb, ack_bound=ack_bound)
    refused_before = await tb.counter("arm_refuse")

    # 512-byte orders on a session with a quota of 2 cells are refused QUOTA, the last check
    first = tb.cycle + 2
    orders = [tb.arm(2, 0, at=first + k) for k in range(storm)]
    await tb.cycles(100)

    handles = [rx.send(tb.peer.send_data(0, bytes(range(i, i + 64)))) for i in (0, 1)]
    identifier, read_cycles = await read_latency(tb, rm.ID)
    if identifier != rm.ID_VALUE:
        tb.error(f"ID read {identifier:#x} during the arm storm")
    due = await rx.arrived(handles[1])
    command_start = tb.cycle
    await tb.load_template(1, short_template())
    template_cycles = tb.cycle - command_start
    command_start = tb.cycle
    await tb.activate(3)
    activate_cycles = tb.cycle - command_start
    if tb.cycle >= first + storm:
        tb.error("the register accesses outlasted the arm storm")
    await tb.until(lambda: wire.pure_acks(tb.model.sessions[0], since=due), 2000, "pure ACK of session 0")
    ack = wire.pure_acks(tb.model.sessions[0], since=due)[0]
    waited = ack.start - due
    bound = ack_bound + RX_DECISION_SLACK
    if waited > bound:
        tb.error(f"pure ACK started {waited} cycles after it became due during the arm storm, bound {bound}")
    if ack.ack != tb.peer.sessions[0].snd_nxt:
        tb.error(f"pure ACK carries ACK {ack.ack:#x}, peer sent up to {tb.peer.sessions[0].snd_nxt:#x}")

    # The specification bounds no register access, so these limits only catch starvation.
    if read_cycles > 32:
        tb.error(f"ID read took {read_cycles} cycles during the arm storm")
    for name, cycles in (("template load", template_cycles), ("activation", activate_cycles)):
        if cycles > 2000:
            tb.error(f"{name} took {cycles} cycles during the arm storm")
    await tb.until(lambda: tb.cycle > first + storm + 4, storm + 200, "end of the arm storm")
    refused = await tb.counter("arm_refuse") - refused_before
    quota = sum(1 for o in orders if o.reply == rm.QUOTA)
    if quota != storm or refused != storm:
        tb.error(f"{quota} of {storm} arms replied QUOTA, arm_refuse counted {refused}")
    tb.record(ack_wait=waited, read_cycles=read_cycles, template_cycles=template_cycles,
              activate_cycles=activate_cycles, refused=refused)

    # the session still sends once its quota allows
    order = tb.arm(0, 1)
    tb.commit(order, at=order.arm_cycle + 2)
    if await wait_done(tb, order) != rm.COMMITTED:
        tb.error(f"order after the storm: {rm.outcome_name(order.outcome)}")
    await tb.quiesce()
    tb.check_streams()
    tb.finish()
