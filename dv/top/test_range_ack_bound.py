"""The throughput run with the peer also sending data on every session: no ACK waits past its bound."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import scale
from scenarios.control import settings
from scenarios.ranges import cover_phase, covers, range_setup
from scenarios.strategy import frame_blocks
from scenarios.wire import RxWatch, WireLog

ROUND_TRIP = 3906  # 10 us of 2.56 ns cycles
ACK_BOUND = 256
ACK_DELAY_US = 4
CYCLES_PER_US = 3125 / 8
WIRE_BYTES = 8 + 54 + 128 + 4 + 12  # preamble, headers, message, FCS, minimum gap
SEGMENT = 64
ORDER_FRAME = 54 + 128
# An ACK that is due at once becomes due at most 32 cycles after its segment's last block.
RX_DECISION_SLACK = 32
START_SLACK = 4


async def run(dut, speed_25g, phase, measure, pair_spacing):
    tb = await range_setup(dut, f"range_ack_bound_{'25g' if speed_25g else '10g'}", speed_25g=speed_25g,
                           sessions=range(32), seed=91 + phase, tx_phase=phase, rx_phase=(phase + 2) % 5,
                           rx_offset=0, templates={0: Template(bytes(range(128)), [], None, 0)},
                           session_config=lambda s: {"quota": 16, "snd_wnd": 1 << 20, "send_scale": 4},
                           watchdog=measure + 60000)
    cover_phase(tb)
    await settings(tb, ack_bound=ACK_BOUND, ack_delay_us=ACK_DELAY_US)
    tb.peer.round_trip = ROUND_TRIP
    wire = WireLog(tb)
    rx = RxWatch(tb)
    block_cycles = 1 if speed_25g else 2.5
    counts = {"frames": 0}
    window = {}
    pairs = []

    def on_frame(frame, order):
        # Order frames are told apart by length, because a pure ACK that starts while an order waits
        # is first taken for that order's frame.
        if frame.status == "good" and len(frame.frame) == ORDER_FRAME and "start" in window and "end" not in window:
            counts["frames"] += 1

    tb.on_tx_frame.append(on_frame)

    # orders on every cycle, round-robin over the sessions, with a pair of segments from the peer
    # every pair_spacing cycles on the next session in turn
    # Pure ACKs that start while an order waits make later arms BUSY in ways the reply check
    # cannot follow, so replies are not judged here (the busy rule has tests of its own).
    tb.reply_override = {rm.ACCEPT, rm.BUSY}
    session = 0
    data_session = 0
    warmup = ROUND_TRIP + 4000
    start = tb.cycle
    while tb.cycle - start < warmup + measure:
        now = tb.cycle - start
        if now == warmup:
            window["start"] = tb.cycle
        order = tb.arm(session, 0)
        tb.commit(order, at=order.arm_cycle + 2)
        session = (session + 1) % 32
        if now % pair_spacing == 0 and now >= 2000:
            peer = tb.peer.sessions[data_session]
            first = rx.send(tb.peer.send_data(data_session, bytes((now + k) & 0xFF for k in range(SEGMENT))))
            second = rx.send(tb.peer.send_data(data_session, bytes((now + 3 * k) & 0xFF for k in range(SEGMENT))))
            pairs.append((data_session, first, second, (peer.snd_nxt - SEGMENT) & 0xFFFFFFFF, peer.snd_nxt))
            data_session = (data_session + 1) % 32
        await tb.cycles(1)
    window["end"] = tb.cycle
    await tb.cycles(4)
    tb.reply_override = None
    await tb.quiesce(limit=40000)
    await tb.cycles(ROUND_TRIP + 2000)

    # every pair's ACK against its bound
    frame_cycles = frame_blocks(128) * block_cycles
    delays = []
    late = delayed = 0
    pure = carried = 0
    for index, first, second, first_end, second_end in pairs:
        session = tb.model.sessions[index]
        frames = [f for f in wire.of(session) if f.good]
        arrival = second["cycle"]
        if arrival is None or first["cycle"] is None:
            tb.error(f"session {index}: a data segment never reached the engine")
            continue
        # If the first segment was acknowledged before the second arrived, the second is the only
        # unacknowledged one and waits for the delayed-ACK timer.
        early = any(covers(f.ack, first_end) and f.end < arrival for f in frames)
        due = arrival + (ACK_DELAY_US + 1) * CYCLES_PER_US if early else arrival
        delayed += early
        bound = due + RX_DECISION_SLACK + ACK_BOUND + frame_cycles + START_SLACK
        acks = [f for f in frames if covers(f.ack, second_end) and f.start >= arrival]
        if not acks:
            tb.error(f"session {index}: no frame acknowledged the segments that arrived in cycle {arrival}")
            continue
        ack = acks[0]
        delays.append(ack.start - arrival)
        if ack.payload:
            carried += 1
        else:
            pure += 1
        if ack.start > bound:
            late += 1
            tb.error(f"session {index}: ACK of the segment that arrived in cycle {arrival} started in cycle "
                     f"{ack.start}, bound {bound:.0f} (due {due:.0f}, ACK_BOUND {ACK_BOUND}, one frame "
                     f"{frame_cycles:.0f} cycles)")
        elif window["start"] <= arrival < window["end"] and counts["frames"]:
            tb.cover("ACK bound under full order load")

    cycles = window["end"] - window["start"]
    fill = counts["frames"] * WIRE_BYTES / (8 * cycles / block_cycles)
    tb.record(fill=round(fill, 4), order_frames=counts["frames"], window_cycles=cycles, pairs=len(pairs),
              ack_delay_max=max(delays) if delays else None,
              ack_delay_mean=round(sum(delays) / len(delays), 1) if delays else None,
              acks_on_orders=carried, pure_acks=pure, late_acks=late, pairs_on_delayed_ack=delayed,
              retransmissions=sum(p.retransmissions for p in tb.peer.sessions.values()))
    tb.log.info("order fill %.4f over %d cycles with %d segment pairs from the peer, ACK delay max %s",
                fill, cycles, len(pairs), max(delays) if delays else None)
    if len(delays) < 0.9 * len(pairs) or not pairs:
        tb.error(f"{len(delays)} ACK delays measured for {len(pairs)} pairs")
    tb.check_streams()
    for index in range(32):
        received = b"".join(d for u, d, _ in tb.payload_packets if u == index)
        expected = 2 * SEGMENT * sum(1 for p in pairs if p[0] == index)
        if len(received) != expected:
            tb.error(f"session {index}: {len(received)} payload bytes at the strategy, peer sent {expected}")
    tb.finish(tshark=True)


@cocotb.test()
async def test_range_ack_bound_25g(dut):
    await run(dut, True, 0, max(6000, int(20000 * scale())), 125)
