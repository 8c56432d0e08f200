"""Line fill with 32 sessions of 128-byte messages and the peer acknowledging at 10 us round trip."""

import collections

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import scale, standard_setup

ROUND_TRIP = 3906  # 10 us of 2.56 ns cycles
TARGET = 0.95
WIRE_BYTES = 8 + 54 + 128 + 4 + 12  # preamble, headers, message, FCS, minimum gap
SESSIONS = 32


@cocotb.test()
async def test_throughput(dut):
    measure = max(4000, int(30000 * scale()))
    tb = await standard_setup(dut, "throughput", sessions=range(SESSIONS), seed=32,
                              templates={0: Template(bytes(range(128)), [], None, 0)},
                              session_config=lambda s: {"quota": 16, "snd_wnd": 1 << 20, "send_scale": 4},
                              watchdog=measure + 40000)
    tb.peer.round_trip = ROUND_TRIP
    counts = {"frames": 0}
    window = {}

    per_session = collections.Counter()

    def on_frame(frame, order):
        if frame.status == "good" and order is not None and "start" in window and "end" not in window:
            counts["frames"] += 1
            per_session[order.session] += 1

    tb.on_tx_frame.append(on_frame)
    accepted = [0] * SESSIONS
    last_arm = [-1] * SESSIONS
    waiting = []
    warmup = ROUND_TRIP + 4000
    start = tb.cycle
    while tb.cycle - start < warmup + measure:
        if tb.cycle - start == warmup:
            window["start"] = tb.cycle
        for order in [o for o in waiting if o.reply is not None]:
            waiting.remove(order)
            accepted[order.session] += order.reply == rm.ACCEPT
        # Arm the session with the fewest accepted orders, counting arms still waiting for
        # their reply. Taking sessions in turn lets the accepts fall into step with the
        # frame period, so that some sessions never get an order out.
        in_flight = collections.Counter(o.session for o in waiting)
        session = min(range(SESSIONS), key=lambda s: (accepted[s] + in_flight[s], last_arm[s]))
        order = tb.arm(session, 0)
        last_arm[session] = order.arm_cycle
        waiting.append(order)
        tb.commit(order, at=order.arm_cycle + 2)
        await tb.cycles(1)
    window["end"] = tb.cycle
    await tb.cycles(4)
    await tb.quiesce(limit=40000)
    cycles = window["end"] - window["start"]
    fill = counts["frames"] * WIRE_BYTES / (8 * cycles)
    retransmissions = await tb.counter("retransmit_frame")
    peer_retransmissions = sum(p.retransmissions for p in tb.peer.sessions.values())
    idle = [s for s in range(SESSIONS) if not per_session[s]]
    tb.record(fill=round(fill, 4), frames=counts["frames"], window_cycles=cycles, target=TARGET,
              retransmit_frame=retransmissions, peer_retransmissions=peer_retransmissions,
              sessions_with_orders=SESSIONS - len(idle),
              orders_per_session=[min(per_session.values(), default=0), max(per_session.values(), default=0)])
    tb.log.info("line fill %.4f over %d cycles (%d order frames), target %.2f", fill, cycles, counts["frames"], TARGET)
    if fill < TARGET:
        tb.error(f"order frames fill {fill:.4f} of the line, target {TARGET}")
    if idle:
        tb.error(f"sessions {idle} sent no order frame during the measurement")
    if retransmissions or peer_retransmissions:
        tb.error(f"{retransmissions} retransmissions counted, {peer_retransmissions} seen by the peer")
    await tb.cycles(ROUND_TRIP + 2000)
    tb.check_streams()
    tb.finish(tshark=True)
