"""High BER at the top level: the threshold in a window, a cut order, refused arms and the clear after a clean window."""

import os

import cocotb

from env import pcs
from env import regmap as rm
from env.model import Template
from env.tb import simple_order, standard_setup, wait_done, wait_start
from scenarios.link import REACTION, RX_LOCAL_FAULT, TxWatch, counter_deltas, counters, data_column
from scenarios.lock import compare, run_model, slip_headers

WINDOW_CYCLES = {True: 781_250, False: 48_828}
LIMIT = {True: 97, False: 16}
SPACING = 8  # blocks between invalid headers, so that no lock window sees 16
# high BER changes in STATUS two cycles after the deciding header's block or the window's last cycle
STATUS_DELAY = 2
IDLE = pcs.idle_column()
MARGIN = 300  # cycles kept clear of a window boundary
# The clear at 25G needs two windows of 781,250 cycles, about 12 minutes on the simulator, so that
# run is registered on request only.
LONG_RUNS = os.environ.get("GFT_LONG_RUNS") == "1"


async def invalid_headers(tb, count):
    """count invalid headers, one every SPACING blocks; returns the cycle of the last one's block."""
    cycle = None
    for _ in range(count):
        index = len(tb.rx_block_log)
        tb.rx_inject("sync")
        await tb.until(lambda: len(tb.rx_block_log) >= index + SPACING, 100, "spacing of invalid headers")
        cycle = tb.rx_block_log[index][0]
    return cycle


async def relock(tb):
    """Lose lock with a burst of invalid headers and lock again; returns the cycle of the header that locked."""
    tb.rx_follow_slip = False
    slips = len(tb.rx_slip_cycles)
    tb.rx_inject("sync")
    await tb.cycles(300)
    tb.rx_inject("sync", 40)
    await tb.until(lambda: not tb.rx_faults, 2000, "burst")
    await tb.poll(rm.STATUS, rm.BLOCK_LOCK | rm.HI_BER, rm.BLOCK_LOCK, limit=4000)
    first = slip_headers(tb)[slips]
    model = run_model(tb.rx_block_log, first)
    compare(tb, "relock", since_index=first)
    if not model.locks:
        raise AssertionError("the lock model did not lock after the burst")
    return tb.rx_block_log[model.locks[-1]][0]


async def cut_order(tb, label, inject):
    """An uncommitted order is on the wire when inject() raises high BER; returns the deciding header's cycle."""
    order = tb.arm(0, 0)
    order.forced_outcome = rm.OUT_LINK_FAULT
    tb.late(order, 0, 0xBE7, at=order.arm_cycle + 2)
    await wait_start(tb, order)
    await tb.cycles(6)
    deciding = await inject()
    rose = deciding + STATUS_DELAY
    if await wait_done(tb, order) != rm.OUT_LINK_FAULT:
        tb.error(f"{label}: order on the wire ended {rm.outcome_name(order.outcome)}")
    elif order.done_cycle > rose + REACTION:
        tb.error(f"{label}: done of the cut order in cycle {order.done_cycle}, high BER rose in STATUS in cycle "
                 f"{rose} (limit {REACTION} cycles)")
    await tb.until(lambda: order.frame is not None, 2000, f"{label}: end of the cut frame")
    if order.frame.status != "aborted":
        tb.error(f"{label}: order frame ended {order.frame.status}, expected an error block")
    elif order.frame.end_cycle - 1 > rose + REACTION:
        tb.error(f"{label}: error block of the cut order loaded in cycle {order.frame.end_cycle - 1}, high BER rose "
                 f"in STATUS in cycle {rose} (limit {REACTION} cycles)")
    return deciding


async def expect_status(tb, wanted, mask, label):
    seen = (await tb.read(rm.STATUS)) & mask
    if seen != wanted:
        tb.error(f"{label}: STATUS {seen:#x} under mask {mask:#x}, expected {wanted:#x}")
    return seen == wanted


async def refused_arm(tb, label):
    tb.model.link_fault = True
    arm = tb.arm(0, 1)
    await tb.until(lambda: arm.reply is not None, 50, "reply")
    if arm.reply != rm.LINK_FAULT:
        tb.error(f"{label}: arm during high BER replied {rm.REPLY_NAMES[arm.reply]}")


async def blocks_during_hi_ber(tb):
    """During high BER a stray data block is not counted, a malformed block is, and a good segment is lost."""
    before = await counters(tb, ["pcs_illegal_sequence", "pcs_errored_block", "mac_rx_good"])
    taken = len(tb.payload_packets)
    tb.rx_columns.extend([IDLE, data_column(5), IDLE, IDLE])
    tb.rx_raw(pcs.SYNC_CTRL, 0x00)
    peer = tb.peer.sessions[0]
    tb.rx_send(tb.peer.segment(0, flags="PA", payload=bytes(range(64)), seq=peer.snd_nxt))
    await tb.until(lambda: not tb.rx_columns, 2000, "blocks during high BER")
    await tb.cycles(300)
    deltas = await counter_deltas(tb, before)
    if deltas != {"pcs_illegal_sequence": 0, "pcs_errored_block": 1, "mac_rx_good": 0}:
        tb.error(f"counters {deltas} for a stray data block, a malformed block and a good frame during high BER, "
                 "expected one errored block only")
    if len(tb.payload_packets) != taken:
        tb.error("a segment received during high BER reached the payload stream")
    return deltas


async def run(dut, speed_25g, full_clear=False):
    name = f"fault_hi_ber_{'25g' if speed_25g else '10g'}{'_clear' if speed_25g and full_clear else ''}"
    full_clear = full_clear or not speed_25g
    window = WINDOW_CYCLES[speed_25g]
    limit = LIMIT[speed_25g]
    templates = {0: Template(bytes((k * 19) & 0xFF for k in range(512)), [(40, 4)], 500, 0x6161),
                 1: Template(bytes((k * 3) & 0xFF for k in range(64)), [(8, 4)], 40, 0x6262)}
    tb = await standard_setup(dut, name, speed_25g=speed_25g, seed=91 if speed_25g else 92, rx_offset=0,
                              tick_period=256, templates=templates, watchdog=3 * window + 60_000)
    tb.rx_block_log = []
    watch = TxWatch(tb)
    results = {}
    locked = await relock(tb)
    before = await counters(tb, ["pcs_hi_ber", "pcs_lock_lost"])

    # one short of the limit in the first window
    await tb.until(lambda: tb.cycle > locked + MARGIN, MARGIN + 10, "window start")
    await invalid_headers(tb, limit - 1)
    await tb.cycles(100)
    if await expect_status(tb, 0, rm.HI_BER | rm.LOCAL_FAULT, f"{limit - 1} invalid headers in a window"):
        tb.cover("BER count at the limit minus one")
    results["first_window_end"] = locked + window

    # the limit while an order is on the wire: at 25G in the first window, because the full 2 ms window
    # would take far too long, and at 10G in the next window after one short of it again
    if not speed_25g:
        await tb.until(lambda: tb.cycle > locked + window + MARGIN, window + MARGIN, "second window")
        await invalid_headers(tb, limit - 1)

    async def deciding_header():
        return await invalid_headers(tb, 1)

    declared = await cut_order(tb, "high BER", deciding_header)
    await tb.cycles(REACTION)
    raised = await expect_status(tb, rm.HI_BER | rm.LOCAL_FAULT | rm.BLOCK_LOCK,
                                 rm.HI_BER | rm.LOCAL_FAULT | rm.BLOCK_LOCK | rm.REMOTE_FAULT | RX_LOCAL_FAULT,
                                 "after the limit")
    await refused_arm(tb, "high BER")
    deltas = await counter_deltas(tb, before)
    if deltas != {"pcs_hi_ber": 1, "pcs_lock_lost": 0}:
        tb.error(f"counters {deltas} after the limit, expected one high BER and no loss of lock")
    elif raised:
        tb.cover("BER count at the limit")
    results["declared"] = declared
    await tb.cycles(REACTION)
    first_sets = watch.fault_sets("remote", since=declared)
    if not first_sets or first_sets[0] - 1 > declared + STATUS_DELAY + REACTION:
        tb.error(f"first remote fault set loaded in cycle {first_sets[0] - 1 if first_sets else None}, high BER rose "
                 f"in STATUS in cycle {declared + STATUS_DELAY} (limit {REACTION} cycles)")

    if not full_clear:
        # high BER holds, and goes with lock: without lock it is not declared
        await tb.cycles(5000)
        await expect_status(tb, rm.HI_BER, rm.HI_BER, "5,000 cycles later")
        sets = watch.fault_sets("remote", since=declared + REACTION)
        if not sets or sets[-1] < tb.cycle - 100:
            tb.error("remote fault sets are not being sent during high BER")
        await relock(tb)
        await expect_status(tb, rm.BLOCK_LOCK, rm.BLOCK_LOCK | rm.HI_BER | rm.LOCAL_FAULT, "after lock came back")
    else:
        # the window of the declaration ends without clearing it, the next clean window clears it
        declaring = 1 if speed_25g else 2
        declared_window_end = locked + declaring * window
        clear = locked + (declaring + 1) * window + STATUS_DELAY
        await tb.until(lambda: tb.cycle > declared_window_end + MARGIN, 2 * window, "end of the declaring window")
        await expect_status(tb, rm.HI_BER, rm.HI_BER | RX_LOCAL_FAULT,
                            "after the end of the window that declared high BER")
        results["during"] = await blocks_during_hi_ber(tb)
        await tb.until(lambda: tb.cycle > clear + REACTION, 2 * window, "end of the clean window")
        cleared = await expect_status(tb, 0, rm.HI_BER | rm.LOCAL_FAULT, "after a clean window")
        sets = watch.fault_sets("remote", since=declared)
        if not sets or sets[-1] < clear - MARGIN:
            tb.error(f"remote fault sets stopped in cycle {sets[-1] if sets else None}, high BER clears in cycle {clear}")
        elif sets[-1] > clear + REACTION:
            tb.error(f"remote fault sets went on to cycle {sets[-1]}, high BER fell in STATUS in cycle {clear} "
                     f"(limit {REACTION} cycles)")
        elif cleared and not speed_25g:
            tb.cover("high BER clear at 10G")
        results["last_remote_set_after_clear"] = sets[-1] - clear if sets else None
    tb.model.link_fault = False
    order = await simple_order(tb, 0, 1)
    if await wait_done(tb, order) != rm.COMMITTED:
        tb.error(f"order after high BER ended {rm.outcome_name(order.outcome)}")
    await tb.quiesce()
    tb.record(**results)
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_fault_hi_ber_10g(dut):
    await run(dut, False)


@cocotb.test()
async def test_fault_hi_ber_25g(dut):
    await run(dut, True)


async def fault_hi_ber_25g_clear(dut):
    """The 25G run with the clear at full length: the declaring window ends, and a clean one clears it."""
    await run(dut, True, full_clear=True)


# Registered only for a long run, so that a plain run never starts it by name.
if LONG_RUNS:
    test_fault_hi_ber_25g_clear = cocotb.test(fault_hi_ber_25g_clear)
