"""Link cases from the design review: a committed frame cut by a link fault, and a host frame meeting orders."""

import cocotb
from scapy.all import Ether, raw

from env import regmap as rm
from env.model import Template
from env.peer import mac_text
from env.tb import standard_setup, wait_done, wait_start
from scenarios.wire import WireLog

FAULTS = rm.LOCAL_FAULT | rm.REMOTE_FAULT
HOST_ETHERTYPE = 0x88B5


@cocotb.test()
async def test_link_fault_committed(dut):
    template = Template(bytes((i * 13) & 0xFF for i in range(512)), [(300, 8)], 480, 0x3C3C)
    tb = await standard_setup(dut, "link_fault_committed", seed=6, rx_offset=0, tick_period=256, templates={0: template},
                              session_config=lambda s: {"rto": 20}, watchdog=120_000)
    wire = WireLog(tb)
    session = tb.model.sessions[0]

    # the order reaches its commit point just after its start, then the receiver loses lock
    order = tb.arm(0, 0)
    t = order.arm_cycle
    tb.late(order, 0, 0x1122334455667788, at=t + 2)
    tb.commit(order, at=t + 2)
    await wait_start(tb, order)
    await tb.cycles(8)
    tb.rx_inject("sync", 40)
    if await wait_done(tb, order) != rm.COMMITTED:
        tb.error(f"order committed before the fault ended {rm.outcome_name(order.outcome)}")
    await tb.poll(rm.STATUS, rm.LOCAL_FAULT, rm.LOCAL_FAULT, limit=2000)
    tb.model.link_fault = True
    await tb.until(lambda: order.frame is not None, 2000, "end of the cut frame")
    if order.frame.status != "aborted":
        tb.error(f"frame cut by the loss of lock ended {order.frame.status}, expected an error block")
    cut_at = order.frame.end_cycle

    # the link comes back and the message reaches the peer once
    await tb.poll(rm.STATUS, FAULTS | rm.BLOCK_LOCK, rm.BLOCK_LOCK, limit=80000)
    recovered = tb.cycle
    tb.model.link_fault = False
    await tb.until(lambda: len(tb.peer.sessions[0].stream) == len(session.committed_bytes), 30000,
                   "the committed message at the peer")
    await tb.cycles(1000)
    copies = [f for f in wire.data(session) if f.seq == order.seq]
    if len(copies) != 1:
        tb.error(f"the peer received the committed message {len(copies)} times")
    elif copies[0].start < recovered - 200:
        tb.error(f"the message went out in cycle {copies[0].start}, before the link was back ({recovered})")
    if tb.peer.sessions[0].retransmissions:
        tb.error(f"the peer saw {tb.peer.sessions[0].retransmissions} duplicate segments")

    # orders flow again
    after = tb.arm(0, 0)
    tb.late(after, 0, 0x99, at=after.arm_cycle + 2)
    tb.commit(after, at=after.arm_cycle + 3)
    if await wait_done(tb, after) != rm.COMMITTED:
        tb.error(f"order after recovery: {rm.outcome_name(after.outcome)}")
    await tb.quiesce()
    await tb.cycles(600)
    tb.record(cut_cycle=cut_at, recovered_cycle=recovered, resent_cycle=copies[0].start if copies else None)
    tb.check_streams()
    tb.finish(tshark=True)


async def host_frame_sweep(dut, speed_25g, offsets):
    name = f"host_frame_yield_{'25g' if speed_25g else '10g'}"
    tb = await standard_setup(dut, name, speed_25g=speed_25g, seed=9, rx_offset=0,
                              templates={0: Template(bytes(range(64)), [(8, 4)], 40, 0x0F0F)}, watchdog=60_000)
    wire = WireLog(tb)
    sent_before = await tb.counter("host_tx_frame")
    order_first = host_first = 0

    # One host frame, then an order armed at a different cycle around its grant each time
    for offset in offsets:
        body = bytes([offset & 0xFF]) + bytes((offset * 29 + k) & 0xFF for k in range(135))
        host = raw(Ether(dst="02:00:00:00:99:01", src=mac_text(tb.model.local_mac), type=HOST_ETHERTYPE) / body)
        words = (len(host) + 7) // 8
        queued = tb.cycle
        tb.host_send(host)
        order = tb.arm(0, 0, at=max(tb.cycle + 1, queued + words + offset))
        tb.late(order, 0, 0x5000 + offset, at=order.arm_cycle + 2)
        tb.commit(order, at=order.arm_cycle + 3)
        await tb.until(lambda: tb.cycle >= order.arm_cycle, 200, "arm cycle")
        if await wait_done(tb, order) != rm.COMMITTED:
            tb.error(f"offset {offset}: order ended {rm.outcome_name(order.outcome)}")

        def copies():
            return [f for f in wire.frames if f.ethertype == HOST_ETHERTYPE]

        await tb.until(lambda: copies() and order.frame is not None, 3000, f"offset {offset}: host frame and order")
        await tb.until(lambda: tb.tx_mac.current is None and not tb.host_tx_words, 1000, "quiet line")
        await tb.cycles(30)
        seen = copies()
        if len(seen) != 1 or not seen[0].good or seen[0].data != host:
            tb.error(f"offset {offset}: host frame seen {[(f.status, len(f.data)) for f in seen]}, "
                     f"sent {len(host)} bytes")
        elif seen[0].start < order.frame.start_cycle:
            host_first += 1
        else:
            order_first += 1
        wire.frames.clear()

    sent = await tb.counter("host_tx_frame") - sent_before
    if sent != len(offsets):
        tb.error(f"host_tx_frame counted {sent}, {len(offsets)} host frames sent")
    if not host_first or not order_first:
        tb.error(f"the sweep did not cross the grant: host frame first {host_first} times, order first {order_first}")
    tb.record(host_first=host_first, order_first=order_first)
    await tb.quiesce()
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_host_frame_yield(dut):
    failures = []
    for speed_25g, offsets in ((True, range(-2, 26)), (False, range(-4, 64, 2))):
        try:
            await host_frame_sweep(dut, speed_25g, offsets)
        except AssertionError as failure:
            failures.append(f"{'25G' if speed_25g else '10G'}: {failure}")
    if failures:
        raise AssertionError("; ".join(failures))
