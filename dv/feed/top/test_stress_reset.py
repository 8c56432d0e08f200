"""The random stress with host commands, cut by a reset in mid-traffic and again in the store's sweep, then run again."""

import cocotb

from env import regs
from env.scenario import expect
from env.stress import Stress, StressCheck, finish_stress, new_board, scaled, stress_seed, stress_setup
from env.tb import FEEDS

REQUEST_MAX = 8


async def run_reset(dut, speed_25g, seed, segments, sweep_reset=False):
    seed = stress_seed(seed)
    bench, board = await stress_setup(dut, "stress_reset", speed_25g, seed, watchdog=200_000,
                                      request_max=REQUEST_MAX)
    stress = Stress(bench, board, seed)
    stress.plan(scaled(segments))
    stress.start(commands=True, command_until=1.0)
    rng = stress.rng
    first = stress.segments[0].start
    span = stress.segments[-1].end - first
    reset_at = first + int(span * rng.uniform(0.4, 0.8))
    await bench.until(lambda: bench.cycle >= reset_at, 10**8, "the reset point")

    # What came out before the reset must already follow the model. The packet that the reset cuts is
    # never ended, so it counts as cancelled.
    counters = await bench.counters()
    stress.stop()
    bench.stream_ready.set(1.0)
    assembler = board.assembler
    assembler.current = []
    if assembler.open_packet is not None:
        assembler.open_packet.bad = True
        stress.cut_packet = assembler.open_packet.index
        assembler.open_packet = None
    cut_at = bench.cycle
    before = StressCheck(stress).check([feed.index for feed in bench.exchange.feeds], counters, end_open=True)
    bench.record(before_reset=dict(cycle=cut_at, messages=before["messages"], gap_markers=before["gap_markers"],
                                   commands=len(stress.commands)))

    # The exchange stops sending what it had not started, and the reset comes
    for driver in bench.drivers:
        driver.queue.clear()
    hold = rng.randint(2, 40)
    access = rng.choice(("id", "state", "free"))

    async def first_access():
        if access == "id":
            return await bench.read(regs.ID)
        if access == "state":
            return await bench.read(regs.feed_register("STATE", rng.randrange(FEEDS)))
        return await bench.read(regs.STORE_FREE)

    value = await bench.reset(cycles=hold, access=first_access)
    wanted = {"id": regs.ID_VALUE, "state": 0, "free": 0}[access]
    expect(bench, value == wanted, f"{access} read {value:#x} in the first cycle after a reset of {hold} cycles")
    bench.record(reset=dict(cycle=cut_at, hold=hold, first_access=access))

    # Reset state
    for feed in range(FEEDS):
        state, expected = await bench.feed_state(feed)
        cells = await bench.read(regs.feed_register("CELLS", feed))
        expect(bench, (state, expected, cells) == (0, 1, 0),
               f"feed {feed}: FEED_STATE {state:#x}, FEED_EXPECTED {expected}, FEED_CELLS {cells} after reset")

    # A second reset while the store still sweeps, with a register write to undo
    if sweep_reset:
        await bench.write(regs.TICK_PERIOD, 1234)
        sweeping = not (await bench.read(regs.STATUS)) & regs.STATUS_INIT_DONE
        again = rng.randint(2, 40)
        value = await bench.reset(cycles=again, access=lambda: bench.read(regs.TICK_PERIOD))
        expect(bench, value == regs.TICK_PERIOD_RESET,
               f"TICK_PERIOD read {value} in the first cycle after a second reset of {again} cycles")
        bench.record(second_reset=dict(hold=again, during_sweep=sweeping))
        free = await bench.read(regs.STORE_FREE)
        expect(bench, free == 0, f"STORE_FREE {free} before INIT_DONE")
    await bench.poll(regs.STATUS, regs.STATUS_INIT_DONE, regs.STATUS_INIT_DONE, limit=5000)
    free = await bench.read(regs.STORE_FREE)
    expect(bench, free == 512, f"STORE_FREE {free} after INIT_DONE")
    counters = await bench.counters()
    expect(bench, not any(counters.values()), f"counters after reset: { {k: v for k, v in counters.items() if v} }")
    for line in range(2):
        line_counters = await bench.line_counters(line)
        counted = {name: value for name, value in line_counters.items() if value and not name.startswith("PCS")}
        expect(bench, not counted, f"line {line} counters after reset: {counted}")
    status = await bench.read(regs.IRQ_STATUS)
    expect(bench, status & ~(regs.IRQ_LINK_A | regs.IRQ_LINK_B) == 0, f"IRQ_STATUS {status:#x} after reset")
    await bench.write(regs.IRQ_STATUS, 0xFF)

    # A second run from the reset state, checked in full
    board = new_board(bench)
    await bench.configure(tick_period=bench.tick_period, gap_wait=bench.gap_wait, request_wait=bench.request_wait,
                          tries=bench.request_tries, request_max=REQUEST_MAX)
    for feed in range(FEEDS):
        await bench.start_feed(feed)
    bench.publisher.start_at(bench.cycle + 50)
    stress = Stress(bench, board, seed + 1000)
    stress.plan(scaled(segments) // 2 + 1, ends=1)
    stress.close()
    stress.start(commands=True)
    await stress.run()
    summary, counters = await finish_stress(stress)
    expect(bench, counters["DECIDE_NO_CELLS"] == 0, f"DECIDE_NO_CELLS {counters['DECIDE_NO_CELLS']}")
    bench.finish()


@cocotb.test()
async def test_stress_reset_25g(dut):
    await run_reset(dut, True, 51, segments=10)


@cocotb.test()
async def test_stress_reset_10g(dut):
    await run_reset(dut, False, 52, segments=6, sweep_reset=True)
