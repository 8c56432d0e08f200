"""Line-rate packets of short messages on both lines at 25G: the output keeps up."""

import cocotb

from env import mold
from env.scenario import close_feeds, expect, finish, publish_mix, report_target, setup


def packet_sizes(size):
    return [size] * ((mold.PAYLOAD_MAX - mold.HEADER_BYTES) // (size + 2))


async def run_rate(dut, sizes, name, packets=48):
    bench, board = await setup(dut, f"fd02_{name}", True)
    bench.publisher.offsets = [0, 0]
    exchange = bench.exchange
    if sizes is None:
        publish_mix(bench, packets * 3, 12, 512)
    else:
        for index in range(packets):
            bench.publisher.publish(exchange.packet(index % 8, packet_sizes(sizes)), fates=("good", "good"))
    close_feeds(bench)
    summary, counters = await finish(bench, board)
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    expect(bench, not bench.requests, f"{len(bench.requests)} requests")
    expect(bench, counters["DECIDE_NO_CELLS"] == 0, f"DECIDE_NO_CELLS {counters['DECIDE_NO_CELLS']}")
    bench.record(messages=summary["messages"], stored=counters["DECIDE_STORE"], cut=counters["DECIDE_CUT"])
    report_target(bench, "throughput", f"{summary['messages']} messages in {counters['DECIDE_CUT']} packets cut "
                                       f"through, {counters['DECIDE_STORE']} copies stored, "
                                       f"{summary['gap_markers']} gap markers, {len(bench.requests)} requests, "
                                       f"{counters['DECIDE_NO_CELLS']} refused")
    bench.finish()


@cocotb.test()
async def test_12_bytes_25g(dut):
    await run_rate(dut, 12, "12")


@cocotb.test()
async def test_17_bytes_25g(dut):
    await run_rate(dut, 17, "17")


@cocotb.test()
async def test_25_bytes_25g(dut):
    await run_rate(dut, 25, "25")


@cocotb.test()
async def test_mix_25g(dut):
    await run_rate(dut, None, "mix")
