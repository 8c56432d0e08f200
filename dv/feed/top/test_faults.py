"""Link faults on either line in mid-traffic: the other line carries every feed without a gap."""

import cocotb

from env import regs
from env.scenario import close_feeds, expect, finish, publish_mix, setup


async def run_fault(dut, speed_25g, line, kind):
    bench, board = await setup(dut, f"faults_{kind}_{'ab'[line]}", speed_25g, skew_us=2.0 if line == 0 else -2.0)
    await bench.write(regs.IRQ_MASK, regs.IRQ_LINK_A | regs.IRQ_LINK_B)
    await bench.write(regs.IRQ_STATUS, 0xFF)
    bench.publisher.load = 0.6
    start = bench.publisher.time
    publish_mix(bench, 120, 20, 300)
    close_feeds(bench)
    driver = bench.drivers[line]
    await bench.until(lambda: bench.cycle > (start + bench.publisher.time) // 3, 10**6, "traffic")
    shift = regs.status_line_shift(line)
    if kind == "lock":
        driver.garbage = 10**9
        bit = regs.STATUS_LOCAL_FAULT
    elif kind == "ber":
        driver.sync_errors = 10**9 if speed_25g else 10**9
        bit = regs.STATUS_LOCAL_FAULT
    elif kind == "local":
        driver.fault = "local"
        bit = regs.STATUS_RX_LOCAL_FAULT
    else:
        driver.fault = "remote"
        bit = regs.STATUS_REMOTE_FAULT
    await bench.poll(regs.STATUS, bit << shift, bit << shift, limit=20000)
    await bench.cycles(3000)
    driver.garbage = driver.sync_errors = 0
    driver.fault = None
    lock = regs.STATUS_BLOCK_LOCK
    faults = regs.STATUS_LOCAL_FAULT | regs.STATUS_REMOTE_FAULT
    await bench.poll(regs.STATUS, (lock | faults) << shift, lock << shift, limit=40000)
    summary, counters = await finish(bench, board)
    expect(bench, summary["gap_markers"] == 0, f"{summary['gap_markers']} gap markers with the other line clean")
    expect(bench, not bench.requests, f"{len(bench.requests)} requests with the other line clean")
    status = await bench.read(regs.IRQ_STATUS)
    link = regs.IRQ_LINK_A if line == 0 else regs.IRQ_LINK_B
    expect(bench, status & link, f"IRQ_STATUS {status:#x} without the link bit of line {line}")
    line_counters = await bench.line_counters(line)
    if kind == "lock":
        expect(bench, line_counters["PCS_LOCK_LOST"] >= 1, "PCS_LOCK_LOST stays 0")
    if kind == "local":
        expect(bench, line_counters["PCS_RX_LOCAL_FAULT"] >= 1, "PCS_RX_LOCAL_FAULT stays 0")
    if kind in ("lock", "ber", "local"):
        expect(bench, bench.monitors[line].fault_sets["remote"] > 0, "no remote-fault sets sent during a local fault")
    bench.finish()


@cocotb.test()
async def test_lock_a_25g(dut):
    await run_fault(dut, True, 0, "lock")


@cocotb.test()
async def test_lock_b_10g(dut):
    await run_fault(dut, False, 1, "lock")


@cocotb.test()
async def test_ber_b_25g(dut):
    await run_fault(dut, True, 1, "ber")


@cocotb.test()
async def test_ber_a_10g(dut):
    await run_fault(dut, False, 0, "ber")


@cocotb.test()
async def test_local_b_25g(dut):
    await run_fault(dut, True, 1, "local")


@cocotb.test()
async def test_local_a_10g(dut):
    await run_fault(dut, False, 0, "local")


@cocotb.test()
async def test_remote_a_25g(dut):
    await run_fault(dut, True, 0, "remote")


@cocotb.test()
async def test_remote_b_10g(dut):
    await run_fault(dut, False, 1, "remote")
