"""Host frames and requests on both lines at 25G and 10G, padding, and source alternation."""

import cocotb

from tx_bench import Bench, Settings, random_host_frame


async def mixed_traffic(dut, seed, speed_25g, vlan):
    bench = Bench(dut, seed, speed_25g)
    bench.settings = Settings.random(bench.rng, vlan_enable=vlan)
    await bench.start()
    rng = bench.rng
    for _ in range(12):
        for line in bench.lines:
            for _ in range(rng.randint(0, 4)):
                line.host_queue.append(random_host_frame(rng))
        for _ in range(rng.randint(0, 6)):
            bench.add_request(rng.randrange(8), rng.getrandbits(64), rng.getrandbits(16),
                              rng.randrange(16))
        await bench.run(rng.randint(50, 600))
    await bench.drain()
    sent = sum(len(line.wire) for line in bench.lines)
    assert sent > 60, f"only {sent} frames sent"
    assert all(line.flushed == 0 for line in bench.lines)
    bench.done()


@cocotb.test()
async def test_mixed_25g(dut):
    """Random host frames and requests on both lines at 25G, no VLAN tag."""
    await mixed_traffic(dut, 201, speed_25g=True, vlan=0)


@cocotb.test()
async def test_mixed_25g_vlan(dut):
    """The same with the 802.1Q tag on the requests."""
    await mixed_traffic(dut, 202, speed_25g=True, vlan=1)


@cocotb.test()
async def test_mixed_10g(dut):
    """Random host frames and requests on both lines at 10G, no VLAN tag."""
    await mixed_traffic(dut, 203, speed_25g=False, vlan=0)


@cocotb.test()
async def test_mixed_10g_vlan(dut):
    """The same at 10G with the 802.1Q tag."""
    await mixed_traffic(dut, 204, speed_25g=False, vlan=1)


@cocotb.test()
async def test_every_short_length(dut):
    """Host frames of every length from 1 to 72 bytes, back to back, padded to 60 bytes."""
    for speed_25g in (True, False):
        bench = Bench(dut, 205, speed_25g)
        await bench.start()
        for length in range(1, 73):
            for line in bench.lines:
                line.host_queue.append(bytes((length + i) & 0xFF for i in range(length)))
        await bench.drain()
        assert all(len(line.wire) == 72 for line in bench.lines)
        bench.done()


@cocotb.test()
async def test_back_to_back_gap(dut):
    """Back-to-back frames of every last-word length meet the 12-byte gap exactly or above."""
    for speed_25g in (True, False):
        bench = Bench(dut, 206, speed_25g)
        await bench.start()
        for length in range(60, 60 + 8 * 6):
            bench.lines[0].host_queue.append(bytes(length))
        await bench.drain()
        if speed_25g:
            # At 25G every frame after the first follows the shortest gap lane 0 allows
            assert min(bench.gaps) in (12, 13, 14, 15), dict(bench.gaps)
            assert max(bench.gaps) <= 19, dict(bench.gaps)
        bench.done()


@cocotb.test()
async def test_idle_latency_25g(dut):
    """A host frame offered to an idle 25G line has its start block taken three cycles later."""
    bench = Bench(dut, 209, True)
    await bench.start(init_delay=20)
    line = bench.lines[0]
    for length in (60, 64, 100, 1514):
        line.host_queue.append(bytes(length))
        await bench.drain(settle=30)
    latencies = [start - offered for offered, start in zip(line.offered, line.starts)]
    assert latencies == [3] * 4, latencies
    bench.done()


async def contention(dut, seed, speed_25g):
    bench = Bench(dut, seed, speed_25g)
    bench.settings.request_line = 0
    await bench.start()
    rng = bench.rng
    line = bench.lines[0]
    for _ in range(40):
        line.host_queue.append(bytes(rng.getrandbits(8) for _ in range(rng.randint(200, 400))))
    for index in range(20):
        bench.add_request(index % 8, rng.getrandbits(64), rng.getrandbits(16), 2 * index % 16)
    await bench.drain()
    sources = [source for source, _ in line.wire]
    assert sources.count("request") == 20
    # The host always waits, so two requests never follow each other, and a
    # request is always ready by the end of a long host frame
    requests_done = 0
    for position, source in enumerate(sources[:-1]):
        if source == "request":
            requests_done += 1
            assert sources[position + 1] == "host", sources
        elif requests_done < 20 and position > 0:
            assert sources[position + 1] == "request", sources
    bench.done()


@cocotb.test()
async def test_contention_25g(dut):
    """Both sources waiting all the time on line A at 25G: frames alternate."""
    await contention(dut, 207, speed_25g=True)


@cocotb.test()
async def test_contention_10g(dut):
    """Both sources waiting all the time on line A at 10G: frames alternate."""
    await contention(dut, 208, speed_25g=False)
