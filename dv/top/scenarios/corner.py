"""Benches at both speeds and block timing for the corner tests."""

import bisect

from env import regmap as rm
from env.tb import nth_take, standard_setup

TEN_G_PHASES = (0, 1, 2, 3, 4)


def speeds(phases=TEN_G_PHASES):
    """(speed_25g, phase, label) for one 25G bench and one 10G bench per strobe phase."""
    yield True, 0, "25g"
    for phase in phases:
        yield False, phase, f"10g_p{phase}"


BENCHES = []


async def bench_setup(dut, name, **options):
    """standard_setup, with the bench noted so that a failed bench can be stopped."""
    tb = await standard_setup(dut, name, **options)
    BENCHES.append(tb)
    return tb


async def each_speed(dut, body, phases=TEN_G_PHASES):
    """Run body(dut, speed_25g, phase, label) per bench; every bench runs even if one fails."""
    failures = []
    for speed_25g, phase, label in speeds(phases):
        try:
            await body(dut, speed_25g, phase, label)
        except AssertionError as failure:
            failures.append(f"{label}: {failure}")
        # A bench that stopped on an exception still has its clock and cycle loop running.
        while BENCHES:
            BENCHES.pop().stop()
    assert not failures, "; ".join(failures)


def load_of(tb, order, block):
    """Load cycle of a block of the order's frame, from its start take and the request pattern."""
    return nth_take(tb, order.start_take, block) - 1


def pattern_position(tb, cycle):
    """Cycles from cycle to the next two takes seen at the gearbox.

    At 10G the pair tells the five positions of the request pattern apart: (1, 3), (2, 5),
    (1, 4), (3, 5) and (2, 4). Only takes already seen count, so call it once the line has
    run on some cycles past cycle."""
    later = bisect.bisect_right(tb.take_cycles, cycle)
    return tuple(take - cycle for take in tb.take_cycles[later:later + 2])


def strobe(tb, cycle):
    """True if a block is loaded in cycle (the gearbox requests in it)."""
    return bool(tb.request(cycle))


async def check_quiet_state(tb, session_index, label):
    """snd_nxt and cells by snapshot, and every pool cell back, on a quiet line."""
    await tb.check_snapshot(session_index)
    free = (await tb.read(rm.POOL_FREE)) & 0x3FF
    if free != tb.model.pool_free:
        tb.error(f"{label}: POOL_FREE {free}, model {tb.model.pool_free}")
    return free
