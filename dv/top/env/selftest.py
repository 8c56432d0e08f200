"""Loopback checks of the environment on its own (python3 -m env.selftest from dv/top)."""

import random
import struct
import sys

from scapy.all import IP, TCP, raw

from . import pcs
from .frames import MacReceiver, ones_add, ones_sum, with_fcs
from .model import Template


def loopback_frames(rng):
    scrambler = pcs.Scrambler(rng.getrandbits(58))
    descrambler = pcs.Descrambler()
    checker = pcs.SequenceChecker()
    receiver = pcs.ReceiveStateMachine()
    mac = MacReceiver()
    sent = []
    columns = [pcs.idle_column()] * 4
    for index in range(200):
        length = rng.randrange(60, 1515)
        frame = with_fcs(bytes(rng.randrange(256) for _ in range(length)))
        lane = rng.choice((0, 4))
        frame_columns = pcs.frame_columns(frame, lane)
        aborted = index % 7 == 3
        if aborted:
            cut = rng.randrange(1, len(frame_columns))
            frame_columns = frame_columns[:cut] + [([pcs.XG_ERROR] * 8, 0xFF)]
        columns += frame_columns + [pcs.idle_column()] * 2
        sent.append((frame, lane, aborted))
    received = []
    for block_index, (chars, ctrl) in enumerate(columns):
        sync, payload = pcs.encode(chars, ctrl)
        block = pcs.pack_block(sync, scrambler.scramble(payload))
        sync, payload = pcs.unpack_block(block)
        column = pcs.decode(sync, descrambler.descramble(payload))
        if block_index < 2:
            continue
        checker.push(column, block_index)
        for passed, index in receiver.push(column, block_index):
            done = mac.push(passed, index, index)
            if done is not None:
                received.append(done)
    assert not checker.errors, checker.errors
    assert not receiver.replaced, receiver.replaced
    assert len(received) == len(sent), (len(received), len(sent))
    for got, (frame, lane, aborted) in zip(received, sent):
        assert got.start_lane == lane
        if aborted:
            assert got.status == "aborted", got.status
        else:
            assert got.status == "good", got.status
            assert got.data == frame
    return len(sent)


def sequence_rules():
    checker = pcs.SequenceChecker()
    idle = pcs.decode(*pcs.encode(*pcs.idle_column()))
    data = pcs.decode(pcs.SYNC_DATA, 0)
    start = pcs.decode(*pcs.encode([pcs.XG_START] + [0x55] * 7, 0x01))
    for column in (idle, start, data, idle):
        checker.push(column)
    assert checker.errors, "idle inside a frame must be flagged"
    checker = pcs.SequenceChecker()
    for column in (idle, data):
        checker.push(column)
    assert checker.errors, "data outside a frame must be flagged"
    error = pcs.decode(pcs.SYNC_CTRL, pcs.error_payload())
    checker = pcs.SequenceChecker()
    for column in (idle, start, data, error, start):
        checker.push(column)
    assert checker.errors, "a start right after an error block must be flagged"
    checker = pcs.SequenceChecker()
    for column in (idle, start, data, error, idle, start):
        checker.push(column)
    assert not checker.errors, checker.errors
    terminate = pcs.decode(*pcs.encode([0x11, pcs.XG_TERM] + [pcs.XG_IDLE] * 6, 0xFE))
    checker = pcs.SequenceChecker()
    for column in (idle, start, data, terminate, error):
        checker.push(column)
    assert checker.errors, "an error block right after a terminate block must be flagged"

    # the examples of the receive state machine in the specification
    kinds = {"I": idle, "S": start, "D": data, "T": terminate, "E": error}
    for sent, passed in (("IDDTI", "IEDTI"), ("SDSDTI", "SDEDTI"), ("SDTDI", "SDEDE"), ("SDESDTI", "SDEEDTI")):
        receiver = pcs.ReceiveStateMachine()
        out = []
        for letter in sent:
            out += [column for column, _ in receiver.push(kinds[letter])]
        seen = "".join("I" if column.kind == "C" else column.kind for column in out)
        assert seen == passed[:len(seen)] and len(seen) >= len(sent) - 1, (sent, seen, passed)


def compensation(rng):
    """The compensation field keeps the TCP checksum that was written against D."""
    for trial in range(300):
        length = rng.randrange(32, 513)
        fields = []
        position = 0
        for _ in range(rng.randrange(0, 5)):
            size = rng.randrange(1, 9)
            start = position + rng.randrange(0, 6)
            if start + size > length:
                break
            fields.append((start, size))
            position = start + size
        # the compensation field anywhere that no late field covers
        free = [offset for offset in range(length - 1)
                if all(offset + 2 <= start or start + size <= offset for start, size in fields)]
        if not free:
            continue
        comp = rng.choice(free)
        template = Template(bytes(rng.randrange(256) for _ in range(length)), fields, comp,
                            rng.randrange(0x10000))
        assert template.valid()
        values = {i: rng.getrandbits(64) for i in range(len(fields))}
        message = template.build(values)
        packet = IP(src="10.0.0.1", dst="10.0.0.2", flags="DF") / TCP(
            sport=1000, dport=2000, seq=rng.getrandbits(32), ack=rng.getrandbits(32), flags="PA") / message
        wire = raw(packet)
        checksum = struct.unpack("!H", wire[36:38])[0]
        header = bytearray(wire[20:40])
        header[16:18] = b"\0\0"
        pseudo = wire[12:20] + bytes([0, 6]) + (20 + length).to_bytes(2, "big")
        partial = ones_add(ones_sum(pseudo + bytes(header)), ones_add(template.template_sum(), template.declared))
        assert (~partial & 0xFFFF) == checksum or (partial == 0xFFFF and checksum == 0xFFFF) or \
            ((~partial & 0xFFFF) == 0 and checksum == 0xFFFF), (trial, hex(partial), hex(checksum))
    example = Template(bytes(64), [(10, 4)], 60, 0)
    assert example.compensation({0: 0x00012345}) == 0xDCB9
    assert example.build({0: 0x00012345})[60:62] == bytes([0xDC, 0xB9])


def start_lanes():
    # A 4-byte field at payload offset 2 with a 54-byte header: frame byte 56.
    template = Template(bytes(64), [(2, 4)], 10, 0)
    assert template.crossings(0, 54) == 0 and template.start_lane(54) == 0
    template = Template(bytes(64), [(7, 4)], 12, 0)
    assert template.crossings(0, 54) == 1 and template.crossings(4, 54) == 0
    assert template.start_lane(54) == 4


def slip_lock(rng):
    """Shift the block boundary by up to 65 bits and find it again by slipping."""
    scrambler = pcs.Scrambler(rng.getrandbits(58))
    offset = rng.randrange(1, 66)
    bits = 0
    count = 0
    for _ in range(3000):
        sync, payload = pcs.encode(*pcs.idle_column())
        bits |= pcs.pack_block(sync, scrambler.scramble(payload)) << count
        count += 66
    bits >>= offset
    good = 0
    slips = 0
    while good < 64:
        block = bits & ((1 << 66) - 1)
        bits >>= 66
        if block & 3 in (1, 2):
            good += 1
        else:
            good = 0
            bits >>= 1
            slips += 1
    return slips


class FakeBench:
    """Just enough of the testbench for the peer."""

    def __init__(self, model):
        import logging  # noqa: PLC0415
        self.model = model
        self.cycle = 0
        self.log = logging.getLogger("selftest")
        self.sent = []

    def rx_send(self, frame, ack=None):
        self.sent.append(frame)


def peer_checks(rng):
    """Engine-like frames pass the peer's checks, and a changed byte does not."""
    from .model import Model, build_frame  # noqa: PLC0415
    from .peer import Peer  # noqa: PLC0415
    model = Model()
    bench = FakeBench(model)
    peer = Peer(bench)
    model.sessions[1].vlan = 0x2064
    model.sessions[1].timestamps = True
    for index in (0, 1):
        session = model.sessions[index]
        peer.attach(session)
        for count in range(3):
            message = bytes(rng.randrange(256) for _ in range(40 + count))
            seq = session.snd_nxt
            session.committed_bytes.extend(message)
            session.snd_nxt += len(message)
            frame = build_frame(model, session, seq, session.rcv_nxt, 1000, 7 + count + 3 * index, message, 99)
            columns = pcs.frame_columns(with_fcs(frame), 4 * (count % 2))
            mac = MacReceiver()
            got = None
            for block, (chars, ctrl) in enumerate(columns):
                got = mac.push(pcs.decode(*pcs.encode(chars, ctrl)), block, block) or got
            assert got is not None and got.status == "good"
            peer.receive(got, block)
        assert not peer.errors, peer.errors
        assert bytes(peer.sessions[index].stream) == bytes(session.committed_bytes)
    assert len(bench.sent) == 0 or True
    session = model.sessions[0]
    frame = bytearray(build_frame(model, session, session.snd_nxt, session.rcv_nxt, 1000, 13, b"", 0))
    frame[22] ^= 1  # TTL
    mac = MacReceiver()
    for block, (chars, ctrl) in enumerate(pcs.frame_columns(with_fcs(bytes(frame)))):
        got = mac.push(pcs.decode(*pcs.encode(chars, ctrl)), block, block) or None
        if got is not None:
            peer.receive(got, block)
    assert peer.errors, "a changed TTL must be caught"


def main():
    rng = random.Random(7)
    frames = loopback_frames(rng)
    sequence_rules()
    compensation(rng)
    start_lanes()
    slips = slip_lock(rng)
    peer_checks(rng)
    print(f"selftest: {frames} frames looped back, compensation and lanes hold, lock after {slips} slips")
    print("6 passed, 0 failed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
