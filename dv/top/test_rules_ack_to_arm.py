"""An ACK that opens the window or returns cells reaches the arm checks within 25 cycles of its last block."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import simple_order, standard_setup, wait_done
from scenarios.wire import RxWatch

ACK_TO_ARM = 25
MESSAGE = 128

# session, what holds the next arm back, session settings
CASES = [
    (0, rm.WINDOW, {"snd_wnd": MESSAGE, "quota": 64}),
    (1, rm.QUOTA, {"snd_wnd": 1 << 16, "quota": 1}),
]


async def opening(tb, rx, index, blocked, label):
    peer = tb.peer.sessions[index]
    session = tb.model.sessions[index]
    await tb.until(lambda: session.snd_una == session.snd_nxt, 4000, f"{label}: earlier orders acknowledged")
    await tb.cycles(100)
    tb.peer.ack_policy = "none"
    first = await simple_order(tb, index, 0)
    if await wait_done(tb, first) != rm.COMMITTED:
        tb.error(f"{label}: first order ended {rm.outcome_name(first.outcome)}")
    await tb.until(lambda: first.frame is not None and len(peer.stream) == len(peer.session.committed_bytes),
                   2000, f"{label}: first order at the peer")
    await tb.cycles(50)

    # arms in every cycle while the peer's ACK arrives
    # Arms placed before the accept shows in its reply are refused BUSY for it.
    tb.reply_override = {blocked, rm.ACCEPT, rm.BUSY}
    ack = rx.send(tb.peer.segment(index), ack=(index, peer.rcv_nxt))
    orders = []
    while not any(o.reply == rm.ACCEPT for o in orders) and len(orders) < 400:
        order = tb.arm(index, 0)
        tb.late(order, 0, 0x5555 + order.arm_cycle, at=order.arm_cycle + 2)
        tb.commit(order, at=order.arm_cycle + 2)
        orders.append(order)
        await tb.cycles(1)
    await tb.until(lambda: all(o.reply is not None for o in orders), 10, "replies")
    tb.reply_override = None
    tb.peer.ack_policy = "every"
    arrived = ack["cycle"]
    accepted = [o for o in orders if o.reply == rm.ACCEPT]
    if not accepted or arrived is None:
        tb.error(f"{label}: no arm accepted after the ACK (ACK arrived in {arrived})")
        return None
    wrong = [rm.REPLY_NAMES[o.reply] for o in orders if o.arm_cycle < accepted[0].arm_cycle and o.reply != blocked]
    if wrong:
        tb.error(f"{label}: replies {wrong} before the first accept, expected {rm.REPLY_NAMES[blocked]} only")
    delay = accepted[0].arm_cycle - arrived
    if delay > ACK_TO_ARM:
        tb.error(f"{label}: first arm accepted {delay} cycles after the ACK's last block, limit {ACK_TO_ARM}")
    if delay < 0:
        tb.error(f"{label}: an arm was accepted {-delay} cycles before the ACK's last block")
    if not wrong and 0 <= delay <= ACK_TO_ARM:
        tb.cover(f"ACK to arm latency for the {'window' if blocked == rm.WINDOW else 'quota'}")
    await wait_done(tb, accepted[0])
    await tb.quiesce()
    return delay


async def run(dut, speed_25g):
    name = f"rules_ack_to_arm_{'25g' if speed_25g else '10g'}"
    configs = {index: config for index, _, config in CASES}
    tb = await standard_setup(dut, name, speed_25g=speed_25g, sessions=list(configs), seed=61 if speed_25g else 62,
                              rx_offset=0, session_config=lambda s: configs[s],
                              templates={0: Template(bytes((9 * k) & 0xFF for k in range(MESSAGE)), [(8, 4)], 40, 0)})
    rx = RxWatch(tb)
    results = {}
    for index, blocked, _ in CASES:
        for round_number in range(3):
            label = f"{rm.REPLY_NAMES[blocked]} round {round_number}"
            results[label] = await opening(tb, rx, index, blocked, label)
    await tb.cycles(600)
    tb.record(ack_to_first_accept=results)
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_rules_ack_to_arm_25g(dut):
    await run(dut, True)


@cocotb.test()
async def test_rules_ack_to_arm_10g(dut):
    await run(dut, False)
