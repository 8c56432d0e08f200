"""Window updates judged against the right edge that the session's last sent frame carried."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import simple_order, standard_setup, wait_done
from scenarios.control import settings
from scenarios.link import PayloadWords, send_fault_sets
from scenarios.wire import RxWatch, WireLog

RX_WINDOW = 8192
ACK_BOUND = 1024
ACK_DELAY_US = 200
TICK_PERIOD = 256
CONFIG = {0: {"receive_scale": 0, "mss": 1460}, 1: {"receive_scale": 4, "mss": 536}}
# a due update waits at most 16 cycles to become due, then its bound, on a line with no long frame
UPDATE_LIMIT = 16 + ACK_BOUND + 64
QUIET = 1500


class Edges:
    """Right edges of one session: carried by its frames, and held by the engine from the words taken."""

    def __init__(self, tb, wire, words, index):
        self.tb = tb
        self.wire = wire
        self.words = words
        self.index = index
        self.session = tb.model.sessions[index]
        self.base = self.session.rcv_nxt
        self.threshold = min(self.session.mss, RX_WINDOW // 2)

    def carried(self, frame):
        return ((frame.ack - self.base) & 0xFFFFFFFF) + (frame.window << self.session.receive_scale)

    def reference(self, before):
        """Edge of the last good frame of the session that ended before cycle before."""
        frames = [f for f in self.wire.of(self.session) if f.good and f.end < before]
        return self.carried(frames[-1]) if frames else RX_WINDOW

    def held(self, until=None):
        """The engine's edge once every received byte is in order: the window plus what was taken."""
        return RX_WINDOW + self.words.taken(self.index, until)

    def crossing(self, reference, since):
        """Cycle of the word with which the held edge reaches reference plus the threshold."""
        need = reference + self.threshold - RX_WINDOW
        if self.words.taken(self.index, since - 1) >= need:
            return since
        return self.words.crossing(self.index, need)

    def pure_acks(self, first, last):
        return [f for f in self.wire.pure_acks(self.session, since=first) if f.start <= last]


async def expect_update(tb, edges, since, label):
    """The next pure ACK of the session is the update: after the crossing word and within the limit.

    since is a cycle before the strategy started taking the words, so the reference is the edge of
    the last frame that ended before it.
    """
    reference = edges.reference(since)
    tb.log.info("%s: reference edge %d, taken %d, threshold %d", label, reference, edges.words.taken(edges.index),
                edges.threshold)
    crossing = edges.crossing(reference, since)
    if crossing is None:
        tb.error(f"{label}: the words taken never moved the edge {edges.threshold} bytes past the reference "
                 f"{reference}, which an earlier frame set")
        return None
    await tb.cycles(UPDATE_LIMIT + 200)
    early = edges.pure_acks(since, crossing - 1)
    if early:
        tb.error(f"{label}: pure ACK in cycle {early[0].start} before the word of cycle {crossing} made the update "
                 f"due (reference edge {reference}, threshold {edges.threshold})")
    updates = edges.pure_acks(crossing, crossing + UPDATE_LIMIT)
    if not updates:
        later = edges.pure_acks(crossing, tb.cycle)
        tb.error(f"{label}: no window update within {UPDATE_LIMIT} cycles of the word of cycle {crossing} that "
                 f"moved the edge {edges.threshold} bytes past {reference}; "
                 f"next pure ACK {later[0].start - crossing if later else None} cycles after it")
        return None
    update = updates[0]
    if edges.carried(update) < reference + edges.threshold - (1 << edges.session.receive_scale) + 1:
        tb.error(f"{label}: update carries edge {edges.carried(update)}, reference {reference}")
    return {"reference": reference, "crossing": crossing, "delay": update.start - crossing,
            "edge": edges.carried(update)}


def expect_none(tb, edges, first, last, label):
    acks = edges.pure_acks(first, last)
    if acks:
        reference = edges.reference(acks[0].start)
        tb.error(f"{label}: needless pure ACK in cycle {acks[0].start} carrying edge {edges.carried(acks[0])}, "
                 f"reference edge {reference}, held edge {edges.held(acks[0].start)}, threshold {edges.threshold}")


async def send(tb, rx, index, sizes, tag):
    handles = []
    for number, size in enumerate(sizes):
        payload = bytes((tag * 31 + number * 7 + k) & 0xFF for k in range(size))
        handles.append(rx.send(tb.peer.send_data(index, payload)))
    for handle in handles:
        await rx.arrived(handle)
    return handles[-1]["cycle"]


async def scenario(tb, wire, rx, words, index):
    edges = Edges(tb, wire, words, index)
    threshold = edges.threshold
    most = threshold * 68 // 100
    some = threshold * 41 // 100
    little = threshold * 14 // 100
    results = {}

    # before the session's first frame the reference is STG_RCV_NXT + RX_WINDOW
    tb.payload_ready = 0.0
    since = tb.cycle
    await send(tb, rx, index, [min(threshold + 100, 1460)], 1)
    await words.drain_packets(1)
    earlier = [f for f in wire.of(edges.session) if f.good and f.end < since]
    results["first"] = await expect_update(tb, edges, since, f"session {index}, first frame")
    if results["first"] is not None and not earlier:
        tb.cover("first-frame reference")
    judged = [results["first"]]

    # an order frame moves the reference too, so taking less than the threshold after it sends nothing
    await send(tb, rx, index, [most, most], 2)
    await tb.cycles(600)
    await send(tb, rx, index, [most], 3)
    await words.drain_packets(1)
    await tb.cycles(100)
    order = await simple_order(tb, index, 0)
    if await wait_done(tb, order) != rm.COMMITTED:
        tb.error(f"session {index}: order ended {rm.outcome_name(order.outcome)}")
    await tb.until(lambda: order.frame is not None, 2000, "order frame")
    after_order = order.frame.end_cycle
    reference = edges.reference(after_order + 1)
    await words.drain_packets(1)
    await tb.cycles(QUIET)
    expect_none(tb, edges, after_order, tb.cycle, f"session {index}, after the order")
    results["order_reference"] = reference
    since = tb.cycle
    await words.drain_packets(1)
    results["after order"] = await expect_update(tb, edges, since, f"session {index}, after the order")
    last = [f for f in wire.of(edges.session) if f.good and f.end < since]
    if results["after order"] is not None and last and last[-1].end == order.frame.end_cycle and last[-1].payload:
        tb.cover("order frame as reference")
    judged.append(results["after order"])

    # data arriving after the last sent frame does not lower the reference
    await send(tb, rx, index, [most, some], 4)
    await tb.cycles(600)
    quiet_from = tb.cycle
    await words.drain_packets(1)
    await tb.cycles(QUIET // 2)
    expect_none(tb, edges, quiet_from, tb.cycle, f"session {index}, part taken")
    await send(tb, rx, index, [little], 5)
    since = tb.cycle
    await words.drain_packets(1)
    results["after arrival"] = await expect_update(tb, edges, since, f"session {index}, after a new arrival")
    judged.append(results["after arrival"])
    if edges.session.receive_scale == 4:
        tb.cover("receive scale 4", len([update for update in judged if update is not None]))

    # what is left to take stays under the threshold, and the update settled the delayed ACK too
    quiet_from = tb.cycle
    await words.drain_packets(1)
    await tb.cycles(ACK_DELAY_US * TICK_PERIOD // 8 + 600)
    expect_none(tb, edges, quiet_from, tb.cycle, f"session {index}, rest taken")
    return results


async def cut_frame(tb, rx, words, edges, most, some, label):
    """An order frame that a link fault ends in an error block leaves the reference where it was."""
    index = edges.index
    await send(tb, rx, index, [most, some], 6)
    await tb.cycles(600)
    await words.drain_packets(1)
    await tb.cycles(200)
    order = tb.arm(index, 1)
    order.forced_outcome = rm.OUT_LINK_FAULT
    tb.late(order, 0, 0xC07, at=order.arm_cycle + 2)
    await tb.until(lambda: order.start_take is not None, 200, f"{label}: start of the order")
    await tb.cycles(6)
    send_fault_sets(tb, "remote", 300)
    if await wait_done(tb, order) != rm.OUT_LINK_FAULT:
        tb.error(f"{label}: order cut by the fault ended {rm.outcome_name(order.outcome)}")
    await tb.until(lambda: order.frame is not None, 2000, f"{label}: end of the cut frame")
    if order.frame.status != "aborted":
        tb.error(f"{label}: the order frame ended {order.frame.status}, so the case was not reached")
    await tb.poll(rm.STATUS, rm.REMOTE_FAULT, 0, limit=6000)
    await tb.cycles(100)
    since = tb.cycle
    await words.drain_packets(1)
    update = await expect_update(tb, edges, since, label)
    if update is not None and order.frame.status == "aborted":
        tb.cover("cut frame")
    return update


@cocotb.test()
async def test_rx_window_update(dut):
    tb = await standard_setup(dut, "rx_window_update", sessions=(0, 1), seed=47, rx_offset=0, tick_period=TICK_PERIOD,
                              templates={0: Template(bytes(range(64)), [(8, 4)], 40, 0x2121),
                                         1: Template(bytes((k * 9) & 0xFF for k in range(512)), [(8, 4)], 500, 0)},
                              session_config=lambda s: CONFIG[s], watchdog=120_000)
    await settings(tb, ack_delay_us=ACK_DELAY_US, rx_window=RX_WINDOW, ack_bound=ACK_BOUND)
    wire = WireLog(tb)
    rx = RxWatch(tb)
    words = PayloadWords(tb)
    results = {}
    for index in CONFIG:
        results[index] = await scenario(tb, wire, rx, words, index)
    edges = Edges(tb, wire, words, 0)
    threshold = edges.threshold
    results["cut frame"] = await cut_frame(tb, rx, words, edges, threshold * 68 // 100, threshold * 41 // 100,
                                           "session 0, after a cut order frame")
    tb.payload_ready = 1.0
    await tb.quiesce()
    await tb.cycles(400)
    for index in CONFIG:
        peer = tb.peer.sessions[index]
        if peer.last_engine_ack != peer.snd_nxt:
            tb.error(f"session {index}: last ACK {peer.last_engine_ack:#x}, peer sent up to {peer.snd_nxt:#x}")
    tb.record(sessions=results)
    tb.check_streams()
    tb.finish()
