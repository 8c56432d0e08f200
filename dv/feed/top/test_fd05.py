"""The request line is in fault: requests go out on the other line and the gap fills."""

import cocotb

from env import regs
from env.scenario import FAST_TICK, close_feeds, expect, finish, publish_mix, setup


async def run_fault(dut, speed_25g, kind):
    bench, board = await setup(dut, f"fd05_{kind}", speed_25g, skew_us=1.0,
                               bring_up=dict(tick_period=FAST_TICK, gap_wait=5, request_wait=60, request_line=0))
    line_a = bench.drivers[0]
    sets_before = bench.monitors[0].fault_sets["remote"]
    if kind == "local":
        line_a.garbage = 10**9
    else:
        line_a.fault = "remote"
    bit = regs.STATUS_LOCAL_FAULT if kind == "local" else regs.STATUS_REMOTE_FAULT
    await bench.poll(regs.STATUS, bit << regs.status_line_shift(0), bit << regs.status_line_shift(0), limit=20000)
    bench.publisher.start_at(bench.cycle + 20)
    bench.publisher.loss[1] = 0.1
    publish_mix(bench, 80, 10, 300)
    close_feeds(bench)
    summary, counters = await finish(bench, board)
    expect(bench, bench.requests, "no request was sent")
    on_a = [request for request in bench.requests if request["line"] == 0]
    expect(bench, not on_a, f"{len(on_a)} requests went out on the faulted line A")
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers")
    # The line also sends remote fault before its first lock after reset, so only sets sent since the
    # fault began count.
    sent = bench.monitors[0].fault_sets["remote"] - sets_before
    if kind == "local":
        expect(bench, sent > 100, f"line A sent {sent} remote-fault sets during its local fault")
    else:
        expect(bench, sent == 0, f"line A sent {sent} remote-fault sets for a received remote fault")
    bench.record(requests=len(bench.requests), remote_fault_sets=sent)
    line_a.garbage = 0
    line_a.fault = None
    bench.finish()


@cocotb.test()
async def test_local_fault_25g(dut):
    await run_fault(dut, True, "local")


@cocotb.test()
async def test_local_fault_10g(dut):
    await run_fault(dut, False, "local")


@cocotb.test()
async def test_remote_fault_25g(dut):
    await run_fault(dut, True, "remote")


@cocotb.test()
async def test_remote_fault_10g(dut):
    await run_fault(dut, False, "remote")
