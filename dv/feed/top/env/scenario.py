"""Traffic plans and end checks shared by the top-level tests."""

from . import regs
from .scoreboard import Scoreboard
from .tb import CYCLES_PER_US, CheckError, FeedBench

FAST_TICK = 8 * 40          # a 40-cycle "microsecond" for tests that wait on the gap timers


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


def expect(bench, condition, text):
    if not condition:
        bench.error(text)


async def irq_status(bench):
    return await bench.read(regs.IRQ_STATUS)


def report_target(bench, name, text):
    """One line per measured target, in the form the README quotes."""
    bench.log.info("target %s, %s: %s", name, bench.name, text)
