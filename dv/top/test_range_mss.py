"""MSS of 64 and 1460: refusal past the MSS, a message exactly at it, and retransmissions within it."""

import cocotb

from env import regmap as rm
from env.model import Template
from scenarios.ranges import (cover_phase, drop_next, expect_refusal, frame_kinds, order_values, range_setup,
                              tshark_so_far)
from scenarios.wire import WireLog

TICK_PERIOD = 256
RTO_US = 60
AT_64 = 0
OVER_64 = 1
LONGEST = 2
SHORTEST = 3
MSS = {0: 64, 1: 1460, 2: 64}


def templates():
    return {AT_64: Template(bytes((i * 3 + 1) & 0xFF for i in range(64)), [(0, 8)], 62, 0x0064),
            OVER_64: Template(bytes((i * 5 + 2) & 0xFF for i in range(65)), [(56, 4)], 63, 0x0065),
            LONGEST: Template(bytes((i * 7 + 3) & 0xFF for i in range(512)), [(500, 8)], 510, 0x0200),
            SHORTEST: Template(bytes((i * 9 + 4) & 0xFF for i in range(32)), [(0, 2)], 30, 0x0020)}


def session_config(index):
    config = {"mss": MSS[index], "rto": RTO_US, "quota": 64}
    if index == 2:
        config["snd_wnd"] = 32  # too small for any message, so the MSS check is seen ahead of WINDOW
    return config


def check_segments(tb, wire, index):
    """Every data segment is within the MSS and holds exactly one committed message."""
    session = tb.model.sessions[index]
    kinds = frame_kinds(wire, session)
    errors = len(tb.errors)
    for kind in ("order", "retransmission"):
        for frame in kinds[kind]:
            order = session.orders_by_seq.get(frame.seq)
            if len(frame.payload) > session.mss:
                tb.error(f"session {index}: {kind} of {len(frame.payload)} bytes, MSS {session.mss} ({frame})")
            if order is None or len(frame.payload) != order.template.length:
                tb.error(f"session {index}: {kind} at seq {frame.seq:#x} is not one committed message ({frame})")
            elif len(frame.payload) == session.mss:
                tb.cover("message exactly at the MSS")
    if kinds["order"] and len(tb.errors) == errors:
        tb.cover(f"MSS {session.mss}")
    return kinds


async def run(dut, speed_25g, phase):
    tb = await range_setup(dut, f"range_mss_{'25g' if speed_25g else '10g'}", speed_25g=speed_25g,
                           sessions=(0, 1, 2), templates=templates(), tx_phase=phase, rx_phase=phase,
                           tick_period=TICK_PERIOD, session_config=session_config, seed=101 + phase,
                           watchdog=150_000)
    cover_phase(tb)
    wire = WireLog(tb)

    # refused past the MSS, ahead of the window check
    await expect_refusal(tb, 0, OVER_64, rm.MSS, "65 bytes at MSS 64")
    await expect_refusal(tb, 0, LONGEST, rm.MSS, "512 bytes at MSS 64")
    await expect_refusal(tb, 2, OVER_64, rm.MSS, "65 bytes at MSS 64 with a 32-byte window")
    await expect_refusal(tb, 2, AT_64, rm.WINDOW, "64 bytes at MSS 64 with a 32-byte window")

    # exactly at the MSS, and the shortest message, are sent
    for index, template in ((0, AT_64), (0, SHORTEST), (0, AT_64), (1, LONGEST), (1, OVER_64), (1, AT_64)):
        order = await order_values(tb, index, template)
        if order.outcome != rm.COMMITTED:
            tb.error(f"session {index} template {template}: outcome {rm.outcome_name(order.outcome)}")
    await tb.quiesce()
    await tb.cycles(1000)
    tshark_so_far(tb, "loss_free")

    # The first two of four 64-byte messages are lost. The RTO sends the first again, and the
    # ACK that stops short of the recovery point sends the second, each one message of 64 bytes.
    drop_next(tb, [0], 2)
    for _ in range(4):
        await order_values(tb, 0, AT_64)
    session = tb.model.sessions[0]
    await tb.until(lambda: tb.peer.sessions[0].rcv_nxt == session.snd_nxt, 8 * RTO_US * TICK_PERIOD // 8,
                   "recovery of the two lost 64-byte messages")

    # a lost 512-byte message at MSS 1460
    drop_next(tb, [1], 1)
    await order_values(tb, 1, LONGEST)
    await tb.until(lambda: tb.peer.sessions[1].rcv_nxt == tb.model.sessions[1].snd_nxt,
                   4 * RTO_US * TICK_PERIOD // 8, "recovery of the lost 512-byte message")
    await tb.quiesce()
    await tb.cycles(1000)

    summary = {}
    for index in (0, 1):
        kinds = check_segments(tb, wire, index)
        summary[index] = {kind: len(frames) for kind, frames in kinds.items()}
    if summary[0]["retransmission"] < 2 or summary[1]["retransmission"] < 1:
        tb.error(f"retransmissions seen: {summary}")
    for index in (0, 1, 2):
        await tb.check_snapshot(index)
    tb.check_streams()
    tb.record(frames=summary)
    tb.finish()


@cocotb.test()
async def test_range_mss_25g(dut):
    await run(dut, True, 0)


@cocotb.test()
async def test_range_mss_10g(dut):
    await run(dut, False, 0)
