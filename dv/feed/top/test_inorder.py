"""In-order path: every packet cut through from the leading line, latency of the cut-through path."""

import cocotb

from env.scenario import close_feeds, expect, finish, publish_mix, report_target, setup


async def run_inorder(dut, speed_25g):
    bench, board = await setup(dut, "inorder", speed_25g, skew_us=3.0)
    bench.publisher.load = 0.5
    publish_mix(bench, 120, 1, 300)
    close_feeds(bench)
    summary, counters = await finish(bench, board)
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers on a loss-free run")
    expect(bench, not bench.requests, f"{len(bench.requests)} requests on a loss-free run")
    expect(bench, summary["cancelled_packets"] == 0, "a packet was cancelled on a loss-free run")
    expect(bench, counters["DECIDE_CUT"] >= 120, f"only {counters['DECIDE_CUT']} packets cut through")
    measured, message_worst, packet_worst = board.latency()
    bench.record(latency_messages=measured, message_latency_worst=message_worst, packet_latency_worst=packet_worst)
    report_target(bench, "latency", f"worst message {message_worst} cycles, worst packet end {packet_worst} cycles, "
                                    f"over {measured} messages, "
                                    f"worst message before a packet's last {board.inner_latency_worst} cycles")
    if speed_25g:
        expect(bench, message_worst <= 16, f"message latency {message_worst} cycles, target 16")
        expect(bench, packet_worst <= 16, f"packet-end latency {packet_worst} cycles, target 16")
    bench.finish()


@cocotb.test()
async def test_inorder_25g(dut):
    await run_inorder(dut, True)


@cocotb.test()
async def test_inorder_10g(dut):
    await run_inorder(dut, False)
