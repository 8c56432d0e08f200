"""RTO of 20 us on the 1 us tick of the reset TICK_PERIOD, with backoff, at both speeds."""

import cocotb

from env import regmap as rm
from env.model import Template
from scenarios.ranges import check_gaps, lost_order, order_values, range_setup, tshark_so_far
from scenarios.wire import WireLog

RTO_MIN_US = 20


def templates():
    return {0: Template(bytes((i * 5 + 3) & 0xFF for i in range(64)), [(8, 4)], 40, 0x0F0F)}


async def run_min(dut, speed_25g, phase):
    tb = await range_setup(dut, f"range_rto_20us_{'25g' if speed_25g else '10g'}", speed_25g=speed_25g,
                           templates=templates(), tx_phase=phase, rx_phase=phase, seed=61 + phase,
                           session_config=lambda s: {"rto": RTO_MIN_US}, watchdog=120_000)
    wire = WireLog(tb)
    tick = await tb.read(rm.TICK_PERIOD)
    if tick != 3125:
        tb.error(f"TICK_PERIOD reads {tick}, reset value 3125")
    cycles_per_us = tick / 8
    base = {name: await tb.counter(name) for name in ("rto_expiry", "retransmit_frame")}
    us_start = (tb.cycle, await tb.read(rm.US_COUNT))

    # a loss-free order first, for the capture check
    await order_values(tb, 0, 0)
    await tb.quiesce()
    await tb.cycles(600)
    tshark_so_far(tb, "loss_free")

    # the order and its first retransmission are lost: 20 us, then 40 us
    errors = len(tb.errors)
    commit, starts = await lost_order(tb, wire, 0, 2, int(70 * cycles_per_us))
    first = check_gaps(tb, "two losses", commit, starts, [RTO_MIN_US, 2 * RTO_MIN_US], cycles_per_us)
    if len(tb.errors) == errors and tick == 3125:
        tb.cover("RTO 20 us on the 1 us tick")
        tb.cover("RTO backoff")

    # the ACK of new data returns the RTO to its base
    errors = len(tb.errors)
    commit, starts = await lost_order(tb, wire, 0, 1, int(30 * cycles_per_us))
    second = check_gaps(tb, "after the ACK", commit, starts, [RTO_MIN_US], cycles_per_us)
    if len(tb.errors) == errors and tick == 3125:
        tb.cover("RTO back to its base")

    us_end = (tb.cycle, await tb.read(rm.US_COUNT))
    elapsed = (us_end[0] - us_start[0]) / cycles_per_us
    counted = (us_end[1] - us_start[1]) & 0xFFFFFFFF
    if abs(counted - elapsed) > 2:
        tb.error(f"US_COUNT advanced {counted} in {elapsed:.1f} us of clock at the reset TICK_PERIOD")
    counts = {name: await tb.counter(name) - base[name] for name in base}
    if counts != {"rto_expiry": 3, "retransmit_frame": 3}:
        tb.error(f"counters {counts}, expected 3 expiries and 3 retransmissions")
    tb.record(gaps_us=first, gaps_after_ack_us=second, counters=counts, cycles_per_us=cycles_per_us,
              us_count=counted, us_elapsed=round(elapsed, 1))
    await tb.quiesce()
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_range_rto_20us_25g(dut):
    await run_min(dut, True, 0)


@cocotb.test()
async def test_range_rto_20us_10g(dut):
    await run_min(dut, False, 2)
