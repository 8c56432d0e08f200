"""Received segments that freeze a session, and the order of the receive checks."""

import cocotb
from scapy.all import IP, TCP, IPOption_EOL, IPOption_NOP, Ether, raw

from env import regmap as rm
from env.model import Template
from env.tb import standard_setup, wait_reply
from scenarios.control import command, wait_state
from scenarios.wire import WireLog

DATA_SESSION = 6
SUM_SESSION = 7
DRAINED_SESSION = 8

# label, TCP flags, ACK number past the engine's snd_nxt, slow-path reason
FREEZES = [
    ("RST", "RA", 0, rm.REASON_CONTROL),
    ("SYN", "SA", 0, rm.REASON_CONTROL),
    ("FIN", "FA", 0, rm.REASON_CONTROL),
    ("URG", "UA", 0, rm.REASON_UNEXPECTED),
    ("no ACK", "", 0, rm.REASON_UNEXPECTED),
    ("ACK beyond snd_nxt", "A", 1000, rm.REASON_UNEXPECTED),
]


def delivered(tb, index):
    return b"".join(data for user, data, _ in tb.payload_packets if user == index)


async def host_frame(tb, sent, label, limit=4000):
    """The frame as it reached the host (padded to 60 bytes, no FCS), with its tuser."""
    expected = sent.ljust(60, b"\0")
    await tb.until(lambda: any(data == expected for _, data, _ in tb.host_packets), limit,
                   f"{label}: frame at the host")
    return next(user for user, data, _ in tb.host_packets if data == expected)


async def irq_bits(tb, mask):
    """Read and clear IRQ_STATUS and FROZEN; return both and the level of toe_host_irq before the clear."""
    status = await tb.read(rm.IRQ_STATUS)
    frozen = await tb.read(rm.FROZEN)
    line = int(tb.dut.toe_host_irq.value)
    await tb.write(rm.FROZEN, frozen)
    await tb.write(rm.IRQ_STATUS, status & mask)
    return status, frozen, line


async def freeze_case(tb, wire, index, label, flags, beyond, reason, frozen):
    peer = tb.peer.sessions[index]
    before = await tb.counter("tcp_rx_freeze")
    frame = tb.peer.segment(index, flags=flags, ack=(peer.rcv_nxt + beyond) & 0xFFFFFFFF)
    sent_at = tb.cycle
    tb.rx_send(frame)
    user = await host_frame(tb, frame, label)
    if user >> 5 != reason or user & 0x1F != index:
        tb.error(f"{label}: host tuser reason {user >> 5} session {user & 0x1F}, expected {reason} and {index}")
    else:
        tb.cover(f"freeze reason {reason}")
    await tb.cycles(20)
    state = await tb.read(rm.session_state(index)) & 7
    if state != rm.STATE_FROZEN:
        tb.error(f"{label}: session {index} state {state} after the segment, expected FROZEN")
    else:
        frozen.add(label)
    tb.model.sessions[index].state = rm.STATE_FROZEN
    if await tb.counter("tcp_rx_freeze") - before != 1:
        tb.error(f"{label}: tcp_rx_freeze counted {await tb.counter('tcp_rx_freeze') - before}, expected 1")
    status, frozen, line = await irq_bits(tb, 1)
    if not status & 1 or frozen != 1 << index or not line:
        tb.error(f"{label}: IRQ_STATUS {status:#x}, FROZEN {frozen:#x}, toe_host_irq {line}; "
                 f"expected bit 0, bit {index} and a high line")
    await tb.cycles(4)
    if int(tb.dut.toe_host_irq.value):
        tb.error(f"{label}: toe_host_irq still high 4 cycles after IRQ_STATUS was cleared")

    # arms refused, data to the host with reason 5, and no frame of the session
    order = tb.arm(index, 0)
    if await wait_reply(tb, order) != rm.SESSION:
        tb.error(f"{label}: arm on the frozen session replied {rm.REPLY_NAMES[order.reply]}")
    data = tb.peer.send_data(index, bytes(range(index, index + 40)))
    tb.rx_send(data)
    user = await host_frame(tb, data, f"{label}: data after the freeze")
    if user >> 5 != rm.REASON_FROZEN or user & 0x1F != index:
        tb.error(f"{label}: data after the freeze reached the host with reason {user >> 5} "
                 f"session {user & 0x1F}, expected {rm.REASON_FROZEN} and {index}")
    else:
        tb.cover(f"freeze reason {rm.REASON_FROZEN}")
    await tb.cycles(600)
    if delivered(tb, index):
        tb.error(f"{label}: {len(delivered(tb, index))} bytes of the frozen session reached the payload stream")
    sent = wire.of(tb.model.sessions[index], since=sent_at)
    if sent:
        tb.error(f"{label}: the frozen session sent {sent}")
    if await tb.counter("tcp_rx_freeze") - before != 1:
        tb.error(f"{label}: a segment to the frozen session was counted in tcp_rx_freeze")
    return {"reason": reason}


async def order_case(tb):
    """Checks that come before the flags: unknown tuple, bad checksum, IP options."""
    results = {}
    peer = tb.peer.sessions[DATA_SESSION]
    session = peer.session

    # an RST for no session goes to the host with reason 3 and freezes nothing
    packet = Ether(tb.peer.segment(DATA_SESSION, flags="RA"))
    packet[TCP].sport = session.peer_port + 1000
    del packet[TCP].chksum
    stranger = raw(packet)
    tb.rx_send(stranger)
    user = await host_frame(tb, stranger, "RST for an unknown tuple")
    results["unknown tuple"] = user >> 5
    if user >> 5 != rm.REASON_UNKNOWN_TUPLE or user & 0x1F:
        tb.error(f"RST for an unknown tuple: reason {user >> 5} session {user & 0x1F}, expected 3 and 0")
    else:
        tb.cover(f"freeze reason {rm.REASON_UNKNOWN_TUPLE}")

    # an RST with a bad TCP checksum is dropped and counted, not frozen, not at the host
    errors = await tb.counter("tcp_rx_checksum_error")
    bad = bytearray(tb.peer.segment(SUM_SESSION, flags="RA"))
    bad[50] ^= 0x5A
    host_before = len(tb.host_packets)
    tb.rx_send(bytes(bad))
    await tb.cycles(600)
    if await tb.counter("tcp_rx_checksum_error") - errors != 1:
        tb.error("an RST with a bad TCP checksum was not counted in tcp_rx_checksum_error")
    if len(tb.host_packets) != host_before:
        tb.error("an RST with a bad TCP checksum reached the host")
    if await tb.read(rm.session_state(SUM_SESSION)) & 7 != rm.STATE_ACTIVE:
        tb.error("an RST with a bad TCP checksum changed the session's state")

    # data with IP options goes to the host with reason 0 and is not delivered
    payload = bytes(range(100, 132))
    plain = Ether(tb.peer.segment(DATA_SESSION, flags="PA", payload=payload))
    options = plain.copy()
    options[IP].options = [IPOption_NOP(), IPOption_NOP(), IPOption_NOP(), IPOption_EOL()]
    for field in ("ihl", "len", "chksum"):
        delattr(options[IP], field)
    options = raw(options)
    tb.rx_send(options)
    user = await host_frame(tb, options, "data with IP options")
    results["IP options"] = user >> 5
    if user >> 5 != rm.REASON_OTHER:
        tb.error(f"data with IP options: reason {user >> 5}, expected {rm.REASON_OTHER}")
    else:
        tb.cover(f"freeze reason {rm.REASON_OTHER}")
    await tb.cycles(400)
    if delivered(tb, DATA_SESSION):
        tb.error("data with IP options reached the payload stream")

    # the same data without options is delivered and the session stays ACTIVE
    tb.rx_send(tb.peer.send_data(DATA_SESSION, payload))
    await tb.until(lambda: delivered(tb, DATA_SESSION) == payload, 4000, "plain data on the payload stream")
    for index in (DATA_SESSION, SUM_SESSION):
        if await tb.read(rm.session_state(index)) & 7 != rm.STATE_ACTIVE:
            tb.error(f"session {index} left ACTIVE")
    return results


@cocotb.test()
async def test_rules_rx_freeze(dut):
    tb = await standard_setup(dut, "rules_rx_freeze", sessions=range(9), seed=88,
                              templates={0: Template(bytes(range(64)), [(8, 4)], 40, 0x1234)})
    wire = WireLog(tb)
    await tb.write(rm.IRQ_MASK, 1)
    results = {}
    frozen = set()
    for index, (label, flags, beyond, reason) in enumerate(FREEZES):
        results[label] = await freeze_case(tb, wire, index, label, flags, beyond, reason, frozen)
    if frozen == {label for label, *_ in FREEZES}:
        tb.cover("every freezing segment")
    results["before the flags"] = await order_case(tb)

    # a DRAINED session freezes too
    await command(tb, rm.CMD_DRAIN, DRAINED_SESSION)
    drained = await wait_state(tb, DRAINED_SESSION, rm.STATE_DRAINED)
    tb.model.sessions[DRAINED_SESSION].state = rm.STATE_DRAINED
    results["SYN on a DRAINED session"] = await freeze_case(tb, wire, DRAINED_SESSION, "SYN on a DRAINED session",
                                                            "SA", 0, rm.REASON_CONTROL, frozen)
    if drained is not None and "SYN on a DRAINED session" in frozen:
        tb.cover("freeze from DRAINED")
    await tb.cycles(600)
    tb.record(cases=results)
    tb.finish()
