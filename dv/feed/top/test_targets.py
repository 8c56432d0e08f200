"""The block's measured targets at 25G: latency, throughput and skew."""

import cocotb

from env import mold
from env.scenario import close_feeds, expect, finish, publish_mix, report_target, setup


@cocotb.test()
async def test_latency_25g(dut):
    bench, board = await setup(dut, "target_latency", True, skew_us=4.0)
    bench.publisher.load = 0.25
    publish_mix(bench, 100, 1, 512)
    close_feeds(bench)
    summary, counters = await finish(bench, board)
    measured, message_worst, packet_worst = board.latency()
    bench.record(messages_measured=measured, message_latency_worst=message_worst, packet_latency_worst=packet_worst)
    report_target(bench, "latency", f"worst message {message_worst} cycles, worst packet end {packet_worst} cycles "
                                    f"(target 16 each), over {measured} messages, "
                                    f"worst message before a packet's last {board.inner_latency_worst} cycles")
    expect(bench, measured >= summary["messages"] * 0.9, f"latency measured on {measured} messages only")
    expect(bench, message_worst <= 16, f"message latency {message_worst} cycles, target 16")
    expect(bench, packet_worst <= 16, f"packet-end latency {packet_worst} cycles, target 16")
    bench.finish()


@cocotb.test()
async def test_throughput_25g(dut):
    bench, board = await setup(dut, "target_throughput", True)
    bench.publisher.offsets = [0, 0]
    exchange = bench.exchange
    for size in (12, 17, 25):
        for index in range(16):
            count = (mold.PAYLOAD_MAX - mold.HEADER_BYTES) // (size + 2)
            bench.publisher.publish(exchange.packet(index % 8, [size] * count), fates=("good", "good"))
    publish_mix(bench, 120, 12, 512, fates=lambda index, packet: ("good", "good"))
    close_feeds(bench)
    start = bench.publisher.time
    summary, counters = await finish(bench, board)
    wire = sum(len(record.frame) + 24 for record in bench.drivers[0].sent)
    bench.record(messages=summary["messages"], line_bytes=wire, stored=counters["DECIDE_STORE"],
                 no_cells=counters["DECIDE_NO_CELLS"], requests=len(bench.requests))
    report_target(bench, "throughput", f"{summary['messages']} messages in {counters['DECIDE_CUT']} packets cut "
                                       f"through, {counters['DECIDE_STORE']} copies stored, "
                                       f"{counters['DECIDE_DUPLICATE']} dropped as duplicates, "
                                       f"{summary['gap_markers']} gap markers, {len(bench.requests)} requests, "
                                       f"{counters['DECIDE_NO_CELLS']} refused")
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    expect(bench, not bench.requests, f"{len(bench.requests)} requests")
    expect(bench, counters["DECIDE_NO_CELLS"] == 0, f"DECIDE_NO_CELLS {counters['DECIDE_NO_CELLS']}")
    bench.finish()


@cocotb.test()
async def test_skew_25g(dut):
    bench, board = await setup(dut, "target_skew", True, skew_us=10.0)
    bench.publisher.loss[0] = 0.01
    publish_mix(bench, 600, 12, 512)
    close_feeds(bench)
    summary, counters = await finish(bench, board)
    lost_on_a = sum(1 for packet, sent in bench.publisher.records if sent[0] is None and sent[1] is not None)
    report_target(bench, "skew", f"{lost_on_a} packets lost on A, {len(bench.requests)} requests, "
                                 f"{summary['gap_markers']} gap markers, {counters['DECIDE_STORE']} copies stored, "
                                 f"{counters['DECIDE_CHAIN_JOIN']} chain joins")
    bench.record(lost_on_a=lost_on_a, requests=len(bench.requests), stored=counters["DECIDE_STORE"])
    expect(bench, lost_on_a > 0, "no packet was lost on A")
    expect(bench, not bench.requests, f"{len(bench.requests)} requests with B 10 us behind")
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    bench.finish()
