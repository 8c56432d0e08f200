"""RTO_MAX at its reset value of 2,000,000 us and below it, and a base RTO of 2,000,000 us."""

import cocotb

from env import regmap as rm
from env.model import Template
from scenarios.control import settings
from scenarios.ranges import check_gaps, cover_phase, data_starts, drop_next, lost_order, order_values, range_setup
from scenarios.wire import WireLog

RTO_MIN_US = 20
RTO_TOP_US = 2_000_000


def templates():
    return {0: Template(bytes((i * 5 + 3) & 0xFF for i in range(64)), [(8, 4)], 40, 0x0F0F)}


async def run(dut, speed_25g, phase):
    tick = 256  # the shortest the specification allows, 32 cycles a microsecond
    cycles_per_us = tick // 8
    rtos = {0: RTO_MIN_US, 1: RTO_MIN_US, 2: RTO_TOP_US}
    tb = await range_setup(dut, "range_rto_max" if speed_25g else "range_rto_max_10g", speed_25g=speed_25g,
                           tx_phase=phase, rx_phase=(phase + 2) % 5, sessions=(0, 1, 2), templates=templates(),
                           seed=64 + phase, tick_period=tick, session_config=lambda s: {"rto": rtos[s]},
                           watchdog=200_000)
    cover_phase(tb)
    wire = WireLog(tb)
    staged = await tb.read(rm.STG_RTO)
    if staged & 0x1FFFFF != RTO_TOP_US:
        tb.error(f"STG_RTO reads {staged} after staging {RTO_TOP_US}")
    rto_max = await tb.read(rm.RTO_MAX)
    if rto_max & 0x1FFFFF != RTO_TOP_US:
        tb.error(f"RTO_MAX reads {rto_max}, reset value {RTO_TOP_US}")

    # RTO_MAX at its reset value lets the RTO double on, 20 to 320 us
    doubling = [RTO_MIN_US << k for k in range(5)]
    errors = len(tb.errors)
    commit, starts = await lost_order(tb, wire, 0, 5, (sum(doubling) + 50) * cycles_per_us)
    unclamped = check_gaps(tb, "RTO_MAX 2,000,000", commit, starts, doubling, cycles_per_us)
    if len(tb.errors) == errors and rto_max & 0x1FFFFF == RTO_TOP_US:
        tb.cover("RTO_MAX 2000000")

    # RTO_MAX of 100 us clamps the backoff, and the next loss starts again from the base
    await settings(tb, rto_max=100)
    if await tb.read(rm.RTO_MAX) & 0x1FFFFF != 100:
        tb.error("RTO_MAX does not read back 100")
    clamped_rtos = [20, 40, 80, 100, 100]
    errors = len(tb.errors)
    commit, starts = await lost_order(tb, wire, 1, 5, (sum(clamped_rtos) + 50) * cycles_per_us)
    clamped = check_gaps(tb, "RTO_MAX 100", commit, starts, clamped_rtos, cycles_per_us)
    if len(tb.errors) == errors:
        tb.cover("RTO_MAX 100")
    commit, starts = await lost_order(tb, wire, 1, 1, 60 * cycles_per_us)
    reset = check_gaps(tb, "RTO_MAX 100 after the ACK", commit, starts, [RTO_MIN_US], cycles_per_us)

    # A base RTO of 2,000,000 us is taken whole: no expiry in 700 us, past any RTO seen above.
    # Three duplicate ACKs then recover the lost order.
    await settings(tb, rto_max=RTO_TOP_US)
    session = tb.model.sessions[2]
    errors = len(tb.errors)
    expiries = await tb.counter("rto_expiry")
    drop_next(tb, [2], 1)
    lost = await order_values(tb, 2, 0)
    await tb.cycles(700 * cycles_per_us)
    quiet = data_starts(wire, session, lost.seq)
    if len(quiet) != 1:
        tb.error(f"session with a 2,000,000 us RTO sent its lost order {len(quiet)} times in 700 us")
    if await tb.counter("rto_expiry") != expiries:
        tb.error("rto_expiry counted with a 2,000,000 us RTO inside 700 us")
    for _ in range(3):
        await order_values(tb, 2, 0)
        await tb.cycles(300)
    await tb.until(lambda: tb.peer.sessions[2].rcv_nxt == session.snd_nxt, 5000,
                   "fast retransmission on the 2,000,000 us session")
    if len(tb.errors) == errors and session.rto == RTO_TOP_US:
        tb.cover("base RTO 2000000")
    tb.record(unclamped_gaps_us=unclamped, clamped_gaps_us=clamped, gaps_after_ack_us=reset)
    await tb.quiesce()
    await tb.cycles(600)
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_range_rto_max(dut):
    await run(dut, True, 0)


@cocotb.test()
async def test_range_rto_max_10g(dut):
    await run(dut, False, 1)


@cocotb.test()
async def test_range_rto_base_above_max(dut):
    # RTO_MAX is the largest RTO, so a base RTO of 2,000,000 us is taken at RTO_MAX, here 100 us.
    tick = 256
    cycles_per_us = tick // 8
    tb = await range_setup(dut, "range_rto_base_above_max", templates=templates(), seed=65, tick_period=tick,
                           session_config=lambda s: {"rto": RTO_TOP_US}, watchdog=60_000)
    wire = WireLog(tb)
    await settings(tb, rto_max=100)
    errors = len(tb.errors)
    commit, starts = await lost_order(tb, wire, 0, 2, 400 * cycles_per_us)
    gaps = check_gaps(tb, "base 2,000,000 under RTO_MAX 100", commit, starts, [100, 100], cycles_per_us)
    if len(tb.errors) == errors:
        tb.cover("base RTO above RTO_MAX")
    tb.record(gaps_us=gaps)
    await tb.quiesce()
    tb.check_streams()
    tb.finish()
