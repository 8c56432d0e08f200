"""Traffic plans and end checks shared by the top-level tests."""

from . import regs
from .scoreboard import Scoreboard
from .stream import KIND_MESSAGE
from .tb import CYCLES_PER_US, CheckError, FeedBench

FAST_TICK = 8 * 40          # a 40-cycle "microsecond" for tests that wait on the gap timers
HEARTBEAT_SLACK = 200       # cycles from a heartbeat's end within which the message below it counts as due


async def setup(dut, name, speed_25g=True, seed=1, skew_us=0.0, bring_up=None, **bench_args):
    bench = FeedBench(dut, f"{name}_{'25g' if speed_25g else '10g'}", seed=seed, speed_25g=speed_25g,
                      **bench_args)
    board = Scoreboard(bench)
    await bench.bring_up(**(bring_up or {}))
    bench.publisher.start_at(bench.cycle + 50)
    bench.publisher.offsets = [0, int(skew_us * CYCLES_PER_US)] if skew_us >= 0 else \
        [int(-skew_us * CYCLES_PER_US), 0]
    return bench, board


def publish_mix(bench, packets, low=12, high=512, feeds=range(8), heartbeat_every=0, fates=None, most=None):
    """Random packets over the feeds, with a heartbeat of a random feed every heartbeat_every packets.

    most limits the messages of a packet; without it packets fill up to the
    UDP payload limit.
    """
    exchange = bench.exchange
    rng = exchange.rng
    feeds = list(feeds)
    sent = []
    for index in range(packets):
        feed = rng.choice(feeds)
        sizes = exchange.sizes(rng.randint(1, most), low, high) if most else exchange.fit(low, high)
        packet = exchange.packet(feed, sizes)
        sent.append((packet, bench.publisher.publish(packet, fates=fates(index, packet) if fates else (None, None))))
        if heartbeat_every and index % heartbeat_every == heartbeat_every - 1:
            bench.publisher.publish(exchange.heartbeat(rng.choice(feeds)), fates=("good", "good"))
    return sent


def publish_sizes(bench, feed, sizes_per_packet, fates=(None, None)):
    packet = bench.exchange.packet(feed, sizes_per_packet)
    return packet, bench.publisher.publish(packet, fates=fates)


def close_feeds(bench, feeds=range(8)):
    """A good heartbeat on both lines for every feed, so that a loss at the tail shows as a gap."""
    for feed in feeds:
        bench.publisher.publish(bench.exchange.heartbeat(feed), fates=("good", "good"))


def recovery_cycles(bench):
    """Cycles from a gap opening to its declaration as lost, at the programmed settings."""
    total = bench.gap_wait + bench.request_tries * bench.request_wait
    return bench.timer_cycles(total) + 2000


async def finish(bench, board, feeds=range(8), quiet=None, store_empty=True, allow_refused_gaps=False,
                 gap_slack=2000, end_open=False, strict_requests=True):
    # With the timers at their reset values a whole recovery takes about 125,000 cycles, so tests that
    # expect no gap only wait a short while and let the walk report a stream that stops early.
    if quiet is None:
        quiet = recovery_cycles(bench) if bench.tick_period < regs.TICK_PERIOD_RESET else 3000
    await bench.drain(quiet=quiet)
    counters = await bench.counters()
    # A good copy refused by the store or freed as not adjacent is asked for again, so a request for a
    # message that came good is only wrong while neither happened.
    dropped_good = counters["DECIDE_NO_CELLS"] + counters["DECIDE_NOT_ADJACENT"]
    summary = board.check(feeds=feeds, gap_slack=gap_slack, allow_refused_gaps=allow_refused_gaps,
                          end_open=end_open, strict_requests=strict_requests and not dropped_good)
    summary["counters"] = {name: value for name, value in counters.items() if value}
    cover_outcomes(bench, board, counters)
    summary["feed_state"] = {}
    for feed in feeds:
        state, expected = await bench.feed_state(feed)
        summary["feed_state"][feed] = (hex(state), expected)
    # A store that does not empty is reported with the stream's errors rather than in their place.
    if store_empty:
        try:
            await bench.store_empty()
        except CheckError as error:
            bench.error(str(error))
    if allow_refused_gaps and summary["gap_over_delivered"] and not dropped_good:
        bench.error(f"{summary['gap_over_delivered']} gapped messages came good, and the store neither refused "
                    f"nor freed a good copy")
    bench.record(summary=summary, cycles=bench.cycle)
    return summary, counters


# Cover points shown by a block counter, each with the counters that must all have moved
COUNTER_POINTS = {
    "cut-through copy cancelled and standby copy used": ("DECIDE_BAD_PACKET", "DECIDE_STANDBY_USED"),
    "held chain joined by the front chain": ("DECIDE_CHAIN_JOIN",),
    "stored packet fitting no chain": ("DECIDE_NOT_ADJACENT",),
    "gap declared lost": ("DECIDE_GAP_LOST",),
    "session mismatch": ("DECIDE_SESSION_MISMATCH",),
    "session end": ("DECIDE_SESSION_END",),
    "malformed packet": ("OUT_MALFORMED",),
}


def cover_outcomes(bench, board, counters):
    """Cover points of the test plan that the counters and the stream show at the end of a test."""
    for name, needed in COUNTER_POINTS.items():
        if all(counters[counter] for counter in needed):
            bench.cover(name, min(counters[counter] for counter in needed))
    if board.assembler.cancel_transfers:
        bench.cover("cancel transfer with no open message", board.assembler.cancel_transfers)

    # A heartbeat was above expected when the message just below it was delivered or marked lost
    # well after the heartbeat's first good copy ended.
    delivered = {}
    gaps = []
    for item in board.assembler.kept():
        if item.kind == KIND_MESSAGE:
            delivered.setdefault((item.feed, item.seq), item.cycle)
        elif item.count:
            gaps.append(item)

    def settled(feed, seq):
        cycles = [item.cycle for item in gaps if item.feed == feed and item.seq <= seq < item.seq + item.count]
        if (feed, seq) in delivered:
            cycles.append(delivered[(feed, seq)])
        return min(cycles, default=None)

    for packet, sent in bench.publisher.records:
        if not packet.heartbeat:
            continue
        ends = [record.end_cycle for record in sent if record is not None and record.good]
        below = settled(packet.feed, packet.seq - 1) if ends else None
        if below is not None and below > min(ends) + HEARTBEAT_SLACK:
            bench.cover("heartbeat above expected")


def expect(bench, condition, text):
    if not condition:
        bench.error(text)


async def irq_status(bench):
    return await bench.read(regs.IRQ_STATUS)


def report_target(bench, name, text):
    """One line per measured target, in the form the README quotes."""
    bench.log.info("target %s, %s: %s", name, bench.name, text)
