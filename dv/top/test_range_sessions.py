"""One session holding the whole pool, and all 32 sessions active with orders on the last one."""

import cocotb

from env import regmap as rm
from env.model import Template
from scenarios.ranges import cover_phase, expect_refusal, order_values, range_setup
from scenarios.wire import RxWatch, WireLog

LAST = 31
LONG = 15  # the last template slot, 512 bytes
SHORT = 0


def templates():
    return {SHORT: Template(bytes((i * 3) & 0xFF for i in range(32)), [(0, 2)], 30, 0x1111),
            LONG: Template(bytes((i * 11 + 5) & 0xFF for i in range(512)), [(200, 8), (502, 8)], 510, 0x2222)}


def cover_order(tb, order):
    if order.outcome != rm.COMMITTED:
        return
    if order.session == LAST:
        tb.cover("order on session 31")
    if order.template_index == LONG:
        tb.cover("order of template 15")


async def pool_free(tb):
    return (await tb.read(rm.POOL_FREE)) & 0x3FF


async def run_one(dut, speed_25g, phase):
    tb = await range_setup(dut, f"range_one_session_{'25g' if speed_25g else '10g'}", speed_25g=speed_25g,
                           sessions=(0,), templates=templates(), tx_phase=phase, rx_phase=phase, seed=71 + phase,
                           session_config=lambda s: {"quota": 512, "snd_wnd": 1 << 20, "send_scale": 4},
                           watchdog=200_000)
    cover_phase(tb)
    for index in range(1, 32):
        state = await tb.read(rm.session_state(index))
        if state & 7 != rm.STATE_FREE:
            tb.error(f"session {index} state {state & 7} with one session active")
    await expect_refusal(tb, 1, SHORT, rm.SESSION, "arm on a free session")
    await expect_refusal(tb, LAST, LONG, rm.SESSION, "arm on free session 31")

    # with the peer's ACKs held, the one session takes every cell of the pool
    tb.peer.ack_policy = "none"
    accepted = 0
    while tb.model.arm_code(0, LONG) == rm.ACCEPT and accepted < 200:
        order = await order_values(tb, 0, LONG)
        if order.reply != rm.ACCEPT:
            break
        cover_order(tb, order)
        accepted += 1
    await tb.quiesce()
    free = await pool_free(tb)
    if accepted != 128 or free != 0:
        tb.error(f"{accepted} orders of 4 cells accepted, POOL_FREE {free}; expected 128 and 0")
    else:
        tb.cover("quota 512")
        tb.cover("POOL_FREE 0")
    await expect_refusal(tb, 0, LONG, rm.POOL, "512-byte arm on an empty pool")
    await expect_refusal(tb, 0, SHORT, rm.POOL, "32-byte arm on an empty pool")
    snap = await tb.check_snapshot(0)

    # one ACK returns the whole pool
    tb.peer.ack_policy = "every"
    tb.peer.send_ack(0)
    await tb.cycles(2000)
    free = await pool_free(tb)
    if free != 512:
        tb.error(f"POOL_FREE {free} after the ACK of the whole pool")
    else:
        tb.cover("POOL_FREE 512")
    await order_values(tb, 0, SHORT)
    await tb.quiesce()
    await tb.cycles(600)
    await tb.check_snapshot(0)
    tb.check_streams()
    tb.record(orders_filling_pool=accepted, cells_held=snap["cells"] & 0x3FF)
    tb.finish(tshark=True)


async def run_all(dut, speed_25g, phase):
    def config(index):
        return {"quota": 16, "snd_wnd": 1 << 18, "send_scale": 2,
                "timestamps": index % 2 == 1}

    tb = await range_setup(dut, f"range_32_sessions_{'25g' if speed_25g else '10g'}", speed_25g=speed_25g,
                           sessions=range(32), templates=templates(), tx_phase=phase, rx_phase=(phase + 1) % 5,
                           session_config=config, seed=75 + phase, rx_offset=0, watchdog=200_000)
    cover_phase(tb)
    wire = WireLog(tb)
    rx = RxWatch(tb)
    generations = set()
    for index in range(32):
        state = await tb.read(rm.session_state(index))
        generations.add((state >> 8) & 0xF)
        if state & 7 != rm.STATE_ACTIVE:
            tb.error(f"session {index} state {state & 7} after activation of all 32")
    for index in (0, 17, LAST):
        await tb.check_snapshot(index)
    await expect_refusal(tb, 0, 7, rm.TEMPLATE, "arm on an invalid template")

    # an order on every session, then a run on the last one
    for index in range(32):
        cover_order(tb, await order_values(tb, index, SHORT if index % 2 else LONG))
    for number in range(6):
        cover_order(tb, await order_values(tb, LAST, LONG if number % 2 else SHORT))

    # data for the last session reaches the stream with its number, and is acknowledged
    payload = bytes((k * 7) & 0xFF for k in range(700))
    handles = [rx.send(tb.peer.send_data(LAST, payload[:300])), rx.send(tb.peer.send_data(LAST, payload[300:]))]
    await rx.arrived(handles[1])
    session = tb.model.sessions[LAST]
    end = tb.peer.sessions[LAST].snd_nxt
    await tb.until(lambda: any(f.ack == end for f in wire.of(session)), 3000, "ACK of the data on session 31")
    await tb.until(lambda: sum(len(d) for u, d, _ in tb.payload_packets if u == LAST) >= len(payload), 2000,
                   "payload of session 31 at the strategy")
    received = b"".join(d for u, d, _ in tb.payload_packets if u == LAST)
    if received != payload:
        tb.error(f"session 31: {len(received)} payload bytes with tuser 31, sent {len(payload)}")
    others = {u for u, _, _ in tb.payload_packets} - {LAST}
    if others:
        tb.error(f"payload with tuser {sorted(others)}, only session 31 received data")

    # the quota of the last session: four 4-cell messages, then QUOTA while the peer holds its ACKs
    await tb.quiesce()
    await tb.cycles(1000)
    tb.peer.ack_policy = "none"
    for _ in range(4):
        await order_values(tb, LAST, LONG)
    await tb.quiesce()
    await expect_refusal(tb, LAST, LONG, rm.QUOTA, "session 31 past its quota")
    await tb.check_snapshot(LAST)
    tb.peer.ack_policy = "every"
    tb.peer.send_ack(LAST)
    await tb.cycles(1000)
    await order_values(tb, LAST, LONG)
    await tb.quiesce()
    await tb.cycles(1000)
    free = await pool_free(tb)
    if free != 512:
        tb.error(f"POOL_FREE {free} at the end")
    for index in (0, LAST):
        await tb.check_snapshot(index)
    tb.check_streams()
    tb.record(generations=sorted(generations), orders_on_31=sum(1 for o in tb.all_orders if o.session == LAST))
    tb.finish(tshark=True)


@cocotb.test()
async def test_range_one_session_25g(dut):
    await run_one(dut, True, 0)


@cocotb.test()
async def test_range_one_session_10g(dut):
    await run_one(dut, False, 4)


@cocotb.test()
async def test_range_32_sessions_25g(dut):
    await run_all(dut, True, 0)


@cocotb.test()
async def test_range_32_sessions_10g(dut):
    await run_all(dut, False, 3)
