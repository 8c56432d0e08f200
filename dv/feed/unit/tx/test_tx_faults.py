"""Clause 46 fault signaling, flushes of frames offered to a faulted line, and the request line."""

import cocotb

from tx_bench import Bench, random_host_frame

LINE_A = 0
LINE_B = 1


async def settle(bench, cycles=60):
    await bench.run(cycles)


@cocotb.test()
async def test_local_fault_flush(dut):
    """Local fault on line A: remote fault sent, A's frames flushed, requests go out on B."""
    for speed_25g in (True, False):
        bench = Bench(dut, 301, speed_25g)
        bench.settings.request_line = LINE_A
        await bench.start()
        rng = bench.rng
        line_a, line_b = bench.lines

        bench.set_fault(LINE_A, local_fault=1)
        await settle(bench)
        for _ in range(10):
            line_a.host_queue.append(random_host_frame(rng))
            line_b.host_queue.append(random_host_frame(rng))
        for index in range(8):
            bench.add_request(index, rng.getrandbits(64), rng.getrandbits(16), 2 * index)
        await bench.drain()
        assert not line_a.wire, "frames sent on a line with a local fault"
        assert len(line_a.handled) == 10
        assert [source for source, _ in line_b.wire].count("request") == 8

        # Fault gone: line A sends again
        bench.set_fault(LINE_A)
        await settle(bench)
        for _ in range(5):
            line_a.host_queue.append(random_host_frame(rng))
        bench.add_request(0, 1, 1, 0)
        await bench.drain()
        assert len(line_a.wire) == 6
        line_a.finish()
        assert line_a.flushed == 10 and line_a.events["flush"] == 10
        line_a.events["flush"] -= 10
        line_a.flushed = 0
        bench.done()


@cocotb.test()
async def test_remote_fault_flush(dut):
    """Received remote fault on line B: idle sent, B's frames flushed, requests go out on A."""
    for speed_25g in (True, False):
        bench = Bench(dut, 302, speed_25g)
        bench.settings.request_line = LINE_B
        await bench.start()
        rng = bench.rng
        line_a, line_b = bench.lines

        bench.set_fault(LINE_B, remote_fault=1)
        await settle(bench)
        for _ in range(6):
            line_b.host_queue.append(random_host_frame(rng))
        for index in range(6):
            bench.add_request(index, rng.getrandbits(64), rng.getrandbits(16), 2 * index)
        await bench.drain()
        assert not line_b.wire
        assert len(line_b.handled) == 6
        assert [source for source, _ in line_a.wire].count("request") == 6
        bench.done()
        assert line_b.events["flush"] == 6


@cocotb.test()
async def test_both_lines_in_fault(dut):
    """Both lines in fault: requests follow the attempt's parity and are flushed there."""
    bench = Bench(dut, 303, True)
    bench.settings.request_line = LINE_A
    await bench.start()
    rng = bench.rng
    bench.set_fault(LINE_A, local_fault=1)
    bench.set_fault(LINE_B, remote_fault=1)
    await settle(bench)
    for index in range(8):
        bench.add_request(index, rng.getrandbits(64), rng.getrandbits(16), index)
    await bench.drain()
    for line in bench.lines:
        assert not line.wire
        assert [source for source, _ in line.handled].count("request") == 4
    bench.done()
    assert all(line.events["flush"] == 4 for line in bench.lines)


@cocotb.test()
async def test_fault_mid_frame(dut):
    """A fault that rises inside a frame lets it finish, then acts before the next frame."""
    for speed_25g in (True, False):
        for local_fault in (1, 0):
            bench = Bench(dut, 304, speed_25g)
            await bench.start()
            rng = bench.rng
            line_a = bench.lines[LINE_A]
            for _ in range(3):
                line_a.host_queue.append(bytes(rng.getrandbits(8) for _ in range(600)))
            for _ in range(2000):
                await bench.step()
                if line_a.collecting is not None and len(line_a.collecting) > 64:
                    break
            bench.set_fault(LINE_A, local_fault=local_fault, remote_fault=1 - local_fault)
            await bench.drain()
            assert len(line_a.wire) == 1, f"{len(line_a.wire)} frames sent"
            assert len(line_a.handled) == 3
            bench.done()
            assert line_a.events["flush"] == 2


@cocotb.test()
async def test_random_faults(dut):
    """Faults rising and falling at random on both lines under traffic at both speeds."""
    for speed_25g in (True, False):
        bench = Bench(dut, 305 + speed_25g, speed_25g)
        await bench.start()
        rng = bench.rng
        for _ in range(40):
            for line in bench.lines:
                if rng.random() < 0.4:
                    kind = rng.choice(["none", "none", "local", "remote", "both"])
                    bench.set_fault(line.index, local_fault=int(kind in ("local", "both")),
                                    remote_fault=int(kind in ("remote", "both")))
                for _ in range(rng.randint(0, 2)):
                    line.host_queue.append(random_host_frame(rng))
            for _ in range(rng.randint(0, 2)):
                bench.add_request(rng.randrange(8), rng.getrandbits(64), rng.getrandbits(16),
                                  rng.randrange(16))
            await bench.run(rng.randint(5, 300))
        for line in bench.lines:
            bench.set_fault(line.index)
        await bench.drain()
        assert sum(line.flushed for line in bench.lines) + \
            sum(len(line.handled) - line.matched for line in bench.lines) > 0
        assert sum(len(line.wire) for line in bench.lines) > 20
        bench.done()
