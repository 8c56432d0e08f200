"""Block lock: slip timing, the four untested headers, lock on 64 valid headers and loss in fixed windows."""

import cocotb

from env import regmap as rm
from env.tb import Testbench
from scenarios.link import counter_address
from scenarios.lock import LOCK, LOSS, WINDOW, LockModel, compare, header_valid, run_model, slip_headers
from scenarios.wire import RxWatch

SHIFT = 5


def window_pattern(positions):
    return ["sync" if k in positions else None for k in range(WINDOW)]


def patterns(window_done):
    """Invalid headers placed against the current window, as a list of per-block faults."""
    faults = [None] * (WINDOW - window_done)
    faults += window_pattern(set(range(3, 63, 4)))          # 15 spread over a window
    faults += window_pattern(set(range(49, 64)))            # 15 at the end of one window
    faults += window_pattern(set(range(0, 15)))             # and 15 at the start of the next
    faults += window_pattern(set(range(0, 64, 4)))          # 16 in one window: loss on the last
    faults = faults[:-3]
    faults += ["sync"] * 4                                  # untested after the slip
    faults += [None] * 63 + ["sync"]                        # 63 valid do not lock, so this one slips
    faults += ["sync"] * 4
    faults += [None] * 64                                   # lock
    faults += [None] * 200 + ["sync"] + [None] * 100        # one invalid header with lock
    return faults


def cover_headers(tb):
    """Run the lock model over every header from the first slip and count the cases it met."""
    first = slip_headers(tb)[0]
    model = LockModel()
    model.index = first + 1
    model.after_slip()
    windows = []
    invalid = set()
    for _, sync in tb.rx_block_log[first + 1:]:
        untested, lock, run, position = model.untested, model.lock, model.run, model.window
        valid = header_valid(sync)
        model.push(sync)
        if untested:
            if not valid:
                tb.cover("untested headers")
        elif not lock:
            if not valid:
                tb.cover("slip at once without lock")
                if run == LOCK - 1:
                    tb.cover("63 valid headers")
            elif model.lock:
                tb.cover("64 valid headers")
        elif not model.lock:
            windows.append(None)
            invalid = set()
        else:
            if not valid:
                invalid.add(position)
            if model.window == 0:
                windows.append(invalid)
                invalid = set()

    # 15 invalid headers closing one window and 15 opening the next, with lock held
    for ending, opening in zip(windows, windows[1:]):
        if ending and opening and len(ending) == len(opening) == LOSS - 1 and WINDOW - 1 in ending \
                and 0 in opening:
            tb.cover("window boundary")


async def wait_faults(tb, limit=20000):
    await tb.until(lambda: not tb.rx_faults, limit, "injected headers")


async def run(dut, speed_25g):
    name = f"rxpcs_lock_{'25g' if speed_25g else '10g'}"
    tb = Testbench(dut, name, seed=61 if speed_25g else 62, speed_25g=speed_25g, rx_offset=3, watchdog=60_000)
    tb.rx_block_log = []
    await tb.bring_up(tick_period=256)
    results = {}

    # from a boundary three bits late: one slip for each of the 63 positions ahead
    if tb.rx_slips != 63:
        tb.error(f"{tb.rx_slips} slips to find lock from a boundary 3 bits late, expected 63")
    model = compare(tb, "search after reset")
    if model is not None and not model.lock:
        tb.error("the model does not hold lock after the search")
    results["search_slips"] = tb.rx_slips
    for name in ("pcs_errored_block", "pcs_illegal_sequence"):
        value = await tb.read(counter_address(name))
        if value:
            tb.error(f"{name} counted {value} during the search, and it does not run without lock")
    lost_before = await tb.counter("pcs_lock_lost")

    # the boundary moves by 5 bits with lock held: loss, then 61 slips back round
    slips = tb.rx_slips
    tb.rx_offset += SHIFT
    await tb.poll(rm.STATUS, rm.BLOCK_LOCK, 0, limit=4000)
    await tb.poll(rm.STATUS, rm.BLOCK_LOCK, rm.BLOCK_LOCK, limit=20000)
    if tb.rx_slips - slips != 66 - SHIFT:
        tb.error(f"{tb.rx_slips - slips} slips after the boundary moved {SHIFT} bits, expected {66 - SHIFT}")
    results["shift_slips"] = tb.rx_slips - slips
    lost = await tb.counter("pcs_lock_lost") - lost_before
    if lost != 1:
        tb.error(f"pcs_lock_lost counted {lost} for one loss of lock after the boundary moved")
    await tb.cycles(200)

    # exact patterns against the window, with the boundary held where it is
    tb.rx_follow_slip = False
    lost_before = await tb.counter("pcs_lock_lost")
    errored_before = await tb.counter("pcs_errored_block")
    state = run_model(tb.rx_block_log, slip_headers(tb)[0])
    base = len(tb.rx_block_log)
    tb.rx_faults = patterns(state.window)
    await wait_faults(tb)
    await tb.cycles(200)
    errors = len(tb.errors)
    model = compare(tb, "patterns")
    status = await tb.read(rm.STATUS)
    if model is not None and len(tb.errors) == errors and bool(status & rm.BLOCK_LOCK) == model.lock:
        cover_headers(tb)
    lost = await tb.counter("pcs_lock_lost") - lost_before
    errored = await tb.counter("pcs_errored_block") - errored_before
    if model is not None:
        slips = [i for i in model.slips if i >= base]
        losses = [i for i in model.losses if i >= base]
        if len(slips) != 2 or len(losses) != 1:
            tb.error(f"the patterns gave {len(slips)} slips and {len(losses)} losses in the model, expected 2 and 1, "
                     "so the windows were not where they were planned")
        if bool(status & rm.BLOCK_LOCK) != model.lock:
            tb.error(f"STATUS {status:#x} after the patterns, model lock {model.lock}")
        if lost != len(losses):
            tb.error(f"pcs_lock_lost counted {lost} in the patterns, the model lost lock {len(losses)} times")
        tested = len([i for i in model.errored if i >= base])
        unsure = len([i for i in model.unsure if i >= base])
        if not tested - unsure <= errored <= tested:
            tb.error(f"pcs_errored_block counted {errored} for {tested} invalid headers tested with lock held "
                     f"({unsure} of them lost lock)")
        results["model_losses"] = len(model.losses)
    results["pattern_lock_lost"] = lost
    results["pattern_errored"] = errored

    # frames pass once lock is back (at 10G the patterns also raise high BER, which outlasts this test)
    if speed_25g:
        rx = RxWatch(tb)
        await tb.activate(0, rto=2_000_000, quota=64)
        payload = bytes(range(100))
        await rx.arrived(rx.send(tb.peer.send_data(0, payload)))
        await tb.until(lambda: b"".join(d for u, d, _ in tb.payload_packets if u == 0) == payload, 2000,
                       "payload after relock")
    tb.record(**results)
    tb.finish()


@cocotb.test()
async def test_rxpcs_lock_25g(dut):
    await run(dut, True)


@cocotb.test()
async def test_rxpcs_lock_10g(dut):
    await run(dut, False)
