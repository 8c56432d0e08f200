"""An order that follows an aborted frame at once reaches a Clause 49 receiver without an RTO."""

import cocotb
from scapy.all import Ether, raw

from env import regmap as rm
from env.model import Template
from env.peer import mac_text
from env.tb import nth_take, standard_setup, wait_done, wait_reply, wait_start

TICK_PERIOD = 256
CYCLES_PER_US = TICK_PERIOD // 8
RTO_US = 100
HEADER = 54
ABORTED, LANE_4, LANE_0, ABORTED_LONG = 0, 1, 2, 3
# How the first frame ends: a strategy abort at its start block (the earliest cycle an abort is
# taken, between the load and the take at 25G) or some blocks into the frame, a late word that never
# comes, or no commit. The follower is armed in the cycle the outcome settles or just after.
ENDINGS = ("abort at the start block", "abort mid-frame", "late miss", "no commit")
MID_FRAME = 9
ARM_GAPS = (0, 1, 2)
# More blocks than the line needs to carry a 64-byte order, and far less than the RTO.
ARRIVAL_LIMIT = 1000
HOST_ETHERTYPE = 0x88B5
# A host frame queued as the long order starts is complete in its FIFO well before these aborts.
# They fall on different blocks and take phases of the long frame.
HOST_ABORT_DELAYS = (60, 61, 62, 63, 64)


def body(length, seed):
    return bytes((seed * 29 + 7 * i) & 0xFF for i in range(length))


def templates():
    # A 4-byte field at payload offset 8 crosses a block in lane 0 but not in lane 4, and one at
    # offset 12 the other way round, so each follower starts in the lane named.
    return {ABORTED: Template(body(128, 1), [(40, 4)], 120, 0x0F0F),
            LANE_4: Template(body(64, 2), [(8, 4)], 62, 0x1234),
            LANE_0: Template(body(64, 3), [(12, 4)], 62, 0xA5A5),
            ABORTED_LONG: Template(body(512, 4), [(40, 4)], 500, 0x5A5A)}


def gap_ok(error_block, start_block, lane, terminate_lane=7):
    """The gap rule, from the terminate character of the block that ends the frame. An error block
    counts as a terminate character in lane 7, after the last FCS byte in lane 6."""
    return 8 * start_block + lane - (8 * error_block + terminate_lane) >= 12


class StartWatch:
    """Every start block on the wire as sent, before the far-end receiver judges it."""

    def __init__(self, tb):
        self.starts = []  # (block index, take cycle, lane)
        self.terminate_lanes = {}  # block index -> lane of the terminate character
        tb.on_tx_block.append(self._block)

    def _block(self, index, column, cycle):
        if column.kind == "S":
            self.starts.append((index, cycle, column.lane))
        elif column.kind == "T":
            self.terminate_lanes[index] = column.lane

    def first_after(self, block):
        return next((entry for entry in self.starts if entry[0] > block), None)


async def case(tb, watch, ending, gap, follower, summary):
    label = f"{ending}, arm {gap} cycles later, follower in lane {4 if follower == LANE_4 else 0}"
    await tb.quiesce()
    session = tb.model.sessions[0]
    header = session.header_length
    template = tb.model.templates[ABORTED]
    aborted = tb.arm(0, ABORTED)
    t = aborted.arm_cycle
    # On an idle line the start block is taken in the first take cycle at or after t + 2. An abort
    # before t + 2 would be a stray command.
    start_take = tb.take_cycle_at_or_after(t + 2)
    if ending != "late miss":
        tb.late(aborted, 0, 0x11223344, at=t + 2)
    if ending.startswith("abort"):
        settle = max(t + 2, start_take - 1 + (MID_FRAME if ending == "abort mid-frame" else 0))
        tb.abort(aborted, at=settle)
        expected = rm.ABORTED
    elif ending == "late miss":
        settle = nth_take(tb, start_take, template.due_block(0, template.start_lane(header), header)) - 1
        expected = rm.LATE_MISS
    else:
        settle = nth_take(tb, start_take, template.terminate_block(template.start_lane(header), header)) - 1
        expected = rm.NO_COMMIT
    order = tb.arm(0, follower, at=settle + gap)
    value = tb.rng.getrandbits(32)
    tb.late(order, 0, value, at=order.arm_cycle + 2)
    tb.commit(order, at=order.arm_cycle + 3)

    if await wait_done(tb, aborted) != expected:
        tb.error(f"{label}: first order {rm.outcome_name(aborted.outcome)}, expected {rm.outcome_name(expected)}")
    if await wait_reply(tb, order, limit=100) != rm.ACCEPT:
        # an arm in the settle cycle of a late miss or missing commit may see the order undecided
        if not (order.reply == rm.BUSY and gap == 0 and not ending.startswith("abort")):
            tb.error(f"{label}: follower refused {rm.REPLY_NAMES[order.reply]}")
        summary["refused"].append(label)
        return
    if await wait_done(tb, order) != rm.COMMITTED:
        tb.error(f"{label}: follower {rm.outcome_name(order.outcome)}")
        return
    await tb.until(lambda: aborted.frame is not None, 2000, f"{label}: end of the aborted frame")
    if aborted.frame.status != "aborted":
        tb.error(f"{label}: aborted order's frame ended {aborted.frame.status}")
    error_block = aborted.frame.end_block
    committed_at = tb.cycle
    at_once = True
    try:
        await tb.until(lambda: order.frame is not None, ARRIVAL_LIMIT,
                       f"{label}: the follower at the peer")
        summary["delivered_at_once"] += 1
    except AssertionError as failure:
        at_once = False
        tb.error(f"{failure} (only an RTO sends it now)")
        await tb.until(lambda: tb.peer.sessions[0].rcv_nxt == session.snd_nxt, 40 * RTO_US * CYCLES_PER_US,
                       f"{label}: the follower after its RTO")
        summary["after_rto"] += 1
    first = watch.first_after(error_block)
    if first is None:
        tb.error(f"{label}: no start block after the error block")
        return
    start_block, start_take, lane = first
    if not gap_ok(error_block, start_block, lane):
        tb.error(f"{label}: start block {start_block - error_block} blocks after the error block in lane {lane}, "
                 f"inside the gap")
    # the first block that the gap rule and the start latency both allow
    earliest_take = tb.take_cycle_at_or_after(order.arm_cycle + 2)
    earliest = error_block + 1
    while earliest < start_block and (not gap_ok(error_block, earliest, lane)
                                      or tb.take_cycles[earliest] < earliest_take):
        earliest += 1
    late_by = start_block - earliest
    summary["blocks_later"][late_by] = summary["blocks_later"].get(late_by, 0) + 1
    if late_by > 0:
        tb.error(f"{label}: start block {start_block} (take {start_take}), the earliest allowed is {earliest}")
    elif gap_ok(error_block, start_block, lane) and aborted.frame.status == "aborted":
        tb.cover("start right after an error block")
    if at_once and order.frame.start_block != start_block:
        tb.error(f"{label}: the peer took the follower from block {order.frame.start_block}, "
                 f"its first start block is {start_block}")
    tb.log.info("%s: error block %d, start block %d, delivered %s", label, error_block, start_block,
                "at once" if at_once else f"after {tb.cycle - committed_at} cycles")


async def host_case(tb, watch, delay, summary, committed=False):
    """A host frame waits behind an order frame that is then aborted, or that ends normally."""
    label = (f"host frame behind an order {'committed' if committed else 'aborted'} {delay} cycles into "
             f"its frame")
    await tb.quiesce()
    before = len(tb.peer.host_frames)
    aborted = tb.arm(0, ABORTED_LONG)
    tb.late(aborted, 0, 0x55667788, at=aborted.arm_cycle + 2)
    await wait_start(tb, aborted)
    content = bytes((summary["host_frames"] * 31 + k) & 0xFF for k in range(120))
    host = raw(Ether(dst="02:00:00:00:99:02", src=mac_text(tb.model.local_mac), type=HOST_ETHERTYPE) / content)
    tb.host_send(host)
    summary["host_frames"] += 1
    if committed:
        tb.commit(aborted, at=tb.cycle + delay)
    else:
        tb.abort(aborted, at=tb.cycle + delay)
    if await wait_done(tb, aborted) != (rm.COMMITTED if committed else rm.ABORTED):
        tb.error(f"{label}: first order {rm.outcome_name(aborted.outcome)}")
    await tb.until(lambda: aborted.frame is not None, 2000, f"{label}: end of the first frame")
    error_block = aborted.frame.end_block
    terminate_lane = watch.terminate_lanes.get(error_block, 7)
    delivered = False
    try:
        await tb.until(lambda: len(tb.peer.host_frames) > before, ARRIVAL_LIMIT, f"{label}: host frame at the peer")
        if raw(tb.peer.host_frames[before]) != host:
            tb.error(f"{label}: the peer got another frame")
        else:
            delivered = True
    except AssertionError as failure:
        tb.error(f"{failure} (host frames are not sent again)")
        summary["host_frames_lost"] += 1
    first = watch.first_after(error_block)
    if first is None:
        tb.error(f"{label}: no start block after the error block")
        return
    start_block, _, lane = first
    if not gap_ok(error_block, start_block, lane, terminate_lane):
        tb.error(f"{label}: start block {start_block - error_block} blocks after the frame's last block in lane "
                 f"{lane}, inside the gap")
    elif lane == 4 and gap_ok(error_block, start_block, 0, terminate_lane):
        # a non-order frame starts in the earliest lane the gap rule allows
        tb.error(f"{label}: start in lane 4 of block {start_block - error_block} after the frame's last block, "
                 f"where lane 0 is allowed")
    elif delivered and aborted.frame.status == ("good" if committed else "aborted"):
        tb.cover(f"host frame after {'a terminate' if committed else 'an error block'}")
    ending = f"terminate in lane {terminate_lane}" if committed else "error block"
    key = f"{ending}, start block +{start_block - error_block} lane {lane}"
    summary["host_starts"][key] = summary["host_starts"].get(key, 0) + 1
    tb.log.info("%s: error block %d, start block %d in lane %d", label, error_block, start_block, lane)


async def bench(dut, speed_25g, phase, benches, host=False):
    name = f"link_after_abort{'_host' if host else ''}_{'25g' if speed_25g else f'10g_p{phase}'}"
    tb = await standard_setup(dut, name, speed_25g=speed_25g, tx_phase=phase, rx_phase=(phase + 2) % 5,
                              templates=templates(), tick_period=TICK_PERIOD, seed=71 + phase,
                              session_config=lambda s: {"rto": RTO_US}, watchdog=400_000)
    benches.append(tb)
    for index, lane in ((LANE_4, 4), (LANE_0, 0)):
        if tb.model.templates[index].start_lane(HEADER) != lane:
            tb.error(f"template {index} starts in lane {tb.model.templates[index].start_lane(HEADER)}, "
                     f"the test needs lane {lane}")
    watch = StartWatch(tb)
    rto_before = await tb.counter("rto_expiry")
    retransmit_before = await tb.counter("retransmit_frame")
    summary = {"delivered_at_once": 0, "after_rto": 0, "blocks_later": {}, "host_frames": 0,
               "host_frames_lost": 0, "host_starts": {}, "refused": []}
    if host:
        for delay in HOST_ABORT_DELAYS:
            await host_case(tb, watch, delay, summary)
        for delay in HOST_ABORT_DELAYS:
            await host_case(tb, watch, delay, summary, committed=True)
    else:
        for ending in ENDINGS:
            for gap in ARM_GAPS:
                for follower in (LANE_4, LANE_0):
                    await case(tb, watch, ending, gap, follower, summary)
    await tb.quiesce()
    await tb.cycles(500)
    tb.check_streams()
    await tb.check_snapshot(0)
    rto = await tb.counter("rto_expiry") - rto_before
    retransmitted = await tb.counter("retransmit_frame") - retransmit_before
    if rto or retransmitted:
        tb.error(f"{rto} RTO expiries and {retransmitted} retransmissions, expected none")
    replaced = sum(tb.tx_receiver.replaced.values())
    if replaced:
        tb.error(f"the far-end receiver replaced {replaced} blocks with error characters "
                 f"({dict(tb.tx_receiver.replaced)})")
    if not speed_25g and tb.cover_hits["order frame 10G"]:
        tb.cover(f"10G phase {phase}")
    summary["blocks_later"] = {str(key): value for key, value in sorted(summary["blocks_later"].items())}
    tb.record(**summary)
    tb.finish(tshark=True)


async def each_phase(dut, speed_25g, phases, host=False):
    """One bench per strobe phase; a bench that stops on a failure has its clock stopped too."""
    failures = []
    for phase in phases:
        benches = []
        try:
            await bench(dut, speed_25g, phase, benches, host)
        except AssertionError as failure:
            failures.append(f"phase {phase}: {failure}")
        for tb in benches:
            tb.stop()
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_link_after_abort_25g(dut):
    await each_phase(dut, True, (0,))


@cocotb.test()
async def test_link_after_abort_10g(dut):
    await each_phase(dut, False, (0, 3))


@cocotb.test()
async def test_link_after_abort_host_25g(dut):
    await each_phase(dut, True, (0,), host=True)


@cocotb.test()
async def test_link_after_abort_host_10g(dut):
    await each_phase(dut, False, (0, 3), host=True)
