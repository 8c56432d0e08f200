"""A good packet whose message blocks do not match its length and count: cancelled, then a gap marker."""

import cocotb

from env import exchange as ex
from env import mold, regs
from env.scenario import close_feeds, expect, finish, setup

FEED = 4


def malformed_payload(packet, kind):
    payload = packet.payload()
    if kind == "overrun":
        # the last block claims 9 bytes more than the payload holds
        last = mold.HEADER_BYTES + sum(2 + len(m) for m in packet.messages[:-1])
        length = len(packet.messages[-1]) + 9
        return payload[:last] + length.to_bytes(2, "big") + payload[last + 2:]
    if kind == "short":
        return payload[:-(len(packet.messages[-1]) + 2)]
    return payload + bytes(5)


async def run_malformed(dut, speed_25g, kind):
    bench, board = await setup(dut, f"malformed_{kind}", speed_25g, skew_us=1.0)
    await bench.write(regs.IRQ_MASK, regs.IRQ_MALFORMED)
    exchange = bench.exchange
    publish = bench.publisher.publish
    publish(exchange.packet(FEED, [40] * 3), fates=("good", "good"))
    broken = exchange.packet(FEED, [40] * 3)
    payload = malformed_payload(broken, kind)
    for line in (0, 1):
        feed = exchange.feeds[FEED]
        frame = mold.udp_frame(mold.multicast_mac(feed.groups[line]), ex.EXCHANGE_MAC, ex.EXCHANGE_IP,
                               feed.groups[line], ex.EXCHANGE_PORT, feed.ports[line], payload)
        bench.drivers[line].send(frame, due=bench.publisher.time + bench.publisher.offsets[line], packet=broken,
                                 source="malformed")
    bench.publisher.wait(300)
    publish(exchange.packet(FEED, [40] * 3), fates=("good", "good"))
    close_feeds(bench, feeds=[FEED])
    summary, counters = await finish(bench, board, feeds=[FEED])
    expect(bench, board.gaps[FEED] and board.gaps[FEED][0][:2] == (broken.seq, 3),
           f"gap markers {board.gaps[FEED]} for the malformed [{broken.seq}, {broken.last})")
    expect(bench, counters["OUT_MALFORMED"] >= 1, f"OUT_MALFORMED {counters['OUT_MALFORMED']}")
    status = await bench.read(regs.IRQ_STATUS)
    expect(bench, status & regs.IRQ_MALFORMED, f"IRQ_STATUS {status:#x} without MALFORMED")
    bench.finish()


@cocotb.test()
async def test_overrun_25g(dut):
    await run_malformed(dut, True, "overrun")


@cocotb.test()
async def test_short_10g(dut):
    await run_malformed(dut, False, "short")


@cocotb.test()
async def test_extra_bytes_25g(dut):
    await run_malformed(dut, True, "extra")
