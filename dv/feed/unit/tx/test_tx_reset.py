"""Reset in mid-frame, the first cycles after reset, and the initialization sweep."""

import cocotb

from tx_bench import Bench, random_host_frame


@cocotb.test()
async def test_idle_until_init(dut):
    """Before the initialization sweep ends nothing is taken and both lines send idle."""
    bench = Bench(dut, 401, True)
    for line in bench.lines:
        line.host_queue.append(bytes(100))
    bench.add_request(1, 2, 3, 0)
    await bench.start(init_delay=300)
    await bench.drain()
    assert all(len(line.wire) >= 1 for line in bench.lines)
    bench.done()


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset at many points inside frames at both speeds, with traffic waiting as it ends."""
    for speed_25g in (True, False):
        bench = Bench(dut, 402 + speed_25g, speed_25g)
        await bench.start()
        rng = bench.rng
        for round_ in range(12):
            for line in bench.lines:
                for _ in range(3):
                    line.host_queue.append(random_host_frame(rng))
            for _ in range(3):
                bench.add_request(rng.randrange(8), rng.getrandbits(64), rng.getrandbits(16),
                                  rng.randrange(16))
            await bench.run(rng.randint(20, 400))
            # The first cycle after reset already has traffic waiting, and the
            # sweep ends at once in half of the rounds
            await bench.reset(cycles=rng.randint(1, 4), init_delay=rng.choice([0, 0, 5, 40]))
        await bench.drain()
        assert sum(len(line.wire) for line in bench.lines) > 20
        bench.done()
