"""The long random run: both lines lossy, skewed, heartbeats, a server with other boundaries and lost answers."""

import os

import cocotb

from env.scenario import FAST_TICK, close_feeds, expect, finish, publish_mix, report_target, setup


def packets_per_line():
    return int(20000 * float(os.environ.get("GFT_TEST_SCALE", "1.0")))


async def run_random(dut, speed_25g, seed, share=1.0):
    packets = int(packets_per_line() * share)
    bench, board = await setup(dut, "random", speed_25g, seed=seed, skew_us=2.0, watchdog=50_000_000,
                               bring_up=dict(tick_period=FAST_TICK, gap_wait=10, request_wait=60, tries=3,
                                             quota=40))
    publisher = bench.publisher
    publisher.load = 0.85
    publisher.loss = [0.02, 0.02]
    publisher.fcs_errors = [0.01, 0.01]
    publisher.truncations = [0.002, 0.0]
    publisher.aborts = [0.0, 0.002]
    bench.server.mode = "split"
    bench.server.drop = 0.2
    bench.server.delay = 600
    bench.stream_ready.set(0.9)
    publish_mix(bench, packets, 4, 64, heartbeat_every=50, most=4)
    close_feeds(bench)
    summary, counters = await finish(bench, board, allow_refused_gaps=True, gap_slack=4000)
    per_line = [sum(1 for record in driver.sent if record.source == "feed") for driver in bench.drivers]
    report_target(bench, "random run", f"{per_line[0]} and {per_line[1]} packets on lines A and B, "
                                       f"{summary['messages']} messages, {summary['gap_markers']} gap markers over "
                                       f"{summary['gap_messages']} messages, {summary['cancelled_packets']} packets "
                                       f"cancelled, {summary['requests']} requests, {summary['answers']} answers, "
                                       f"{counters['DECIDE_NO_CELLS']} store refusals, {bench.cycle} cycles")
    bench.record(packets_per_line=per_line)
    expect(bench, min(per_line) >= packets * 0.9, f"only {per_line} packets sent per line")
    bench.finish()


@cocotb.test()
async def test_random_25g(dut):
    await run_random(dut, True, 11)
