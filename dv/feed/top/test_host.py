"""Host frames both ways, beside feed traffic: received frames that are not feed packets, and frames to send."""

import cocotb
from scapy.all import ARP, IP, UDP, Ether, raw

from env import exchange as ex
from env import regs
from env.scenario import close_feeds, expect, finish, publish_mix, setup


def other_frames(line):
    arp = raw(Ether(dst="ff:ff:ff:ff:ff:ff", src="02:00:00:00:00:0%d" % (line + 1)) /
              ARP(op=1, psrc="10.0.0.9", pdst="10.0.0.2"))
    udp = raw(Ether(dst="02:11:22:33:44:0a", src="02:a0:b0:c0:d0:01") /
              IP(src="10.1.1.1", dst="10.0.0.2") / UDP(sport=5, dport=7) / bytes(range(200)))
    return [arp.ljust(60, b"\0"), udp]


async def run_host(dut, speed_25g):
    bench, board = await setup(dut, "host", speed_25g, skew_us=1.0)
    bench.publisher.load = 0.5
    publish_mix(bench, 40, 20, 300)
    expected_rx = []
    for line in (0, 1):
        for frame in other_frames(line):
            bench.drivers[line].send(frame, due=bench.publisher.time // 2, source="other")
            expected_rx.append((line, frame))
        bench.drivers[line].send(other_frames(line)[1], due=bench.publisher.time // 2, source="other", fate="fcs")
    sent = {0: [bytes(range(42)), bytes((7 * i) & 0xFF for i in range(100)), bytes(1518)],
            1: [bytes((3 * i + 1) & 0xFF for i in range(61)), bytes(1519), b""]}
    for line, frames in sent.items():
        for frame in frames:
            bench.host_tx.send(frame, line)
    close_feeds(bench)
    summary, counters = await finish(bench, board)
    got = sorted((line, frame) for line, frame, _ in bench.host_rx.frames)
    expect(bench, got == sorted(expected_rx),
           f"host received {[(line, len(frame)) for line, frame in got]}, "
           f"expected {[(line, len(frame)) for line, frame in expected_rx]}")
    for line in (0, 1):
        frames = [frame for tx_line, _, frame in bench.tx_frames if tx_line == line]
        wanted = [frame.ljust(60, b"\0") for frame in sent[line] if 0 < len(frame) <= 1518]
        expect(bench, frames == wanted, f"line {line} sent {[len(f) for f in frames]}, expected "
                                        f"{[len(f) for f in wanted]}")
        counters_line = await bench.line_counters(line)
        expect(bench, counters_line["TX_HOST_FRAME"] == len(wanted),
               f"line {line} TX_HOST_FRAME {counters_line['TX_HOST_FRAME']}")
        expect(bench, counters_line["PARSE_TO_HOST"] == 2, f"line {line} PARSE_TO_HOST {counters_line['PARSE_TO_HOST']}")
    expect(bench, counters["HOST_TX_DROP"] == 1, f"HOST_TX_DROP {counters['HOST_TX_DROP']}")
    bench.finish()


async def run_host_backpressure(dut, speed_25g):
    """A host that stops reading: frames past the 2 KiB FIFO are dropped whole and counted."""
    bench, board = await setup(dut, "host_drop", speed_25g)
    await bench.write(regs.IRQ_MASK, regs.IRQ_HOST_RX_DROP)
    bench.host_ready.set(0.0)
    frame = other_frames(0)[1]
    for index in range(14):
        bench.drivers[0].send(frame, due=bench.cycle + 10, source="other")
    await bench.until(lambda: not bench.lines_busy(), 100000, "host frames sent")
    await bench.cycles(200)
    bench.host_ready.set(0.3)
    await bench.cycles(3000)
    counters_line = await bench.line_counters(0)
    kept = len(bench.host_rx.frames)
    expect(bench, kept + counters_line["HOST_RX_DROP"] == 14,
           f"{kept} frames kept and {counters_line['HOST_RX_DROP']} dropped of 14")
    expect(bench, counters_line["HOST_RX_DROP"] > 0, "a 2 KiB FIFO kept 14 frames of 246 bytes")
    expect(bench, all(got == frame for _, got, _ in bench.host_rx.frames), "a host frame changed")
    status = await bench.read(regs.IRQ_STATUS)
    expect(bench, status & regs.IRQ_HOST_RX_DROP, f"IRQ_STATUS {status:#x} without HOST_RX_DROP")
    bench.finish()


@cocotb.test()
async def test_host_25g(dut):
    await run_host(dut, True)


@cocotb.test()
async def test_host_10g(dut):
    await run_host(dut, False)


@cocotb.test()
async def test_host_drop_25g(dut):
    await run_host_backpressure(dut, True)


@cocotb.test()
async def test_host_drop_10g(dut):
    await run_host_backpressure(dut, False)
