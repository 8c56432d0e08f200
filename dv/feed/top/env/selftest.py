"""Checks of the environment on its own, without the block (python3 -m env.selftest from dv/feed/top)."""

import random
import sys

from top.env import pcs
from top.env.frames import MacReceiver

from . import exchange as ex
from . import mold, regs
from .line import LineDriver, LineMonitor, Sent
from .model import StreamAssembler, learned_seq, maybe_not_adjacent
from .scoreboard import Scoreboard
from .stream import KIND_GAP, KIND_MESSAGE, StreamMonitor, Transfer


class SoftReceiver:
    """Block lock by slipping, descrambling and MAC framing in software."""

    def __init__(self, driver):
        self.driver = driver
        self.descrambler = pcs.Descrambler()
        self.state = pcs.ReceiveStateMachine()
        self.mac = MacReceiver()
        self.good_headers = 0
        self.locked = False
        self.frames = []

    def push(self, block, cycle):
        sync, payload = pcs.unpack_block(block)
        if sync not in (1, 2):
            self.good_headers = 0
            if not self.locked:
                self.driver.slip()
            return
        self.good_headers += 1
        if self.good_headers >= 64:
            self.locked = True
        column = pcs.decode(sync, self.descrambler.descramble(payload))
        if not self.locked:
            return
        for decoded, _ in self.state.push(column):
            frame = self.mac.push(decoded, 0, cycle)
            if frame is not None:
                self.frames.append((cycle, frame))


def user(kind, feed, seq, start=0, end=0, bad=0):
    return seq | feed << 64 | kind << 67 | start << 69 | end << 70 | bad << 71


def message_transfers(feed, seq, data, cycle, start, end, bad=0):
    out = []
    chunks = [data[i:i + 16] for i in range(0, len(data), 16)] or [b""]
    for index, chunk in enumerate(chunks):
        last = index == len(chunks) - 1
        out.append(Transfer(cycle + index, int.from_bytes(chunk, "little"), (1 << len(chunk)) - 1, int(last),
                            user(KIND_MESSAGE, feed, seq, int(start and index == 0), int(end and last),
                                 int(bad and end and last))))
    return out


class IdealHandler:
    """A software feed handler that delivers the first good copy of every message, for the scoreboard's check."""

    def __init__(self, feeds):
        self.expected = {feed: 1 for feed in feeds}
        self.held = {feed: {} for feed in feeds}
        self.transfers = []

    def packet(self, packet, cycle):
        feed = packet.feed
        if packet.end or not packet.messages:
            return
        self.held[feed][packet.seq] = packet
        progress = True
        while progress:
            progress = False
            for seq, held in sorted(self.held[feed].items()):
                if seq <= self.expected[feed] < held.last:
                    del self.held[feed][seq]
                    new = [(s, m) for s, m in zip(range(held.seq, held.last), held.messages)
                           if s >= self.expected[feed]]
                    for position, (s, m) in enumerate(new):
                        self.transfers += message_transfers(feed, s, m, cycle, position == 0,
                                                            position == len(new) - 1)
                        cycle += 3
                    self.expected[feed] = held.last
                    progress = True
                elif held.last <= self.expected[feed]:
                    del self.held[feed][seq]


def packet_spans(transfers):
    spans = []
    for index, transfer in enumerate(transfers):
        if transfer.packet_start:
            first = index
        if transfer.packet_end:
            spans.append((first, index))
    return spans


class FakeBench:
    """The parts of FeedBench that the scoreboard reads."""

    def __init__(self, exchange, drivers):
        self.errors = []
        self.exchange = exchange
        self.drivers = drivers
        self.stream = StreamMonitor(self.errors)
        self.requests = []
        self.server = ex.Server(exchange, drivers, random.Random(1))
        self.request_max = 1000
        self.cycle = 0


def run_lines(rng, speed_25g, packets=300):
    exchange = ex.Exchange(random.Random(rng.random()), vlan=rng.choice((None, 5)))
    drivers = [LineDriver(line, random.Random(line + 5), speed_25g, phase=line, offset=7 + 20 * line)
               for line in range(2)]
    publisher = ex.Publisher(exchange, drivers, speed_25g)
    receivers = [SoftReceiver(driver) for driver in drivers]
    cycle = 0
    while not all(receiver.locked for receiver in receivers):
        for driver, receiver in zip(drivers, receivers):
            block = driver.next_block(cycle)
            if block is not None:
                receiver.push(block, cycle)
        cycle += 1
    publisher.start_at(cycle + 10)
    publisher.offsets = [0, 300]
    publisher.loss = [0.05, 0.05]
    publisher.fcs_errors = [0.03, 0.03]
    publisher.truncations = [0.02, 0.0]
    publisher.aborts = [0.0, 0.02]
    for _ in range(packets):
        feed = rng.randrange(8)
        publisher.publish(exchange.packet(feed, exchange.fit(0 if rng.random() < 0.02 else 1, 300)))
    for feed in range(8):
        publisher.publish(exchange.heartbeat(feed))
    drivers[0].bit_errors = 0
    while any(driver.busy() for driver in drivers) or cycle < publisher.time + 400:
        for driver, receiver in zip(drivers, receivers):
            block = driver.next_block(cycle)
            if block is not None:
                receiver.push(block, cycle)
        cycle += 1
    return exchange, drivers, receivers, publisher


def check_lines(rng, speed_25g):
    failures = []
    exchange, drivers, receivers, publisher = run_lines(rng, speed_25g)
    for driver, receiver in zip(drivers, receivers):
        sent = [record for record in driver.sent if record.fate != "lost"]
        good_sent = [record for record in sent if record.good]
        got = [frame for _, frame in receiver.frames if frame.status == "good"]
        good_frames = [frame.frame for frame in got]
        wanted = [record.frame for record in good_sent]
        # truncated frames have a good FCS over the shortened frame
        truncated = [record for record in sent if record.fate == "truncate"]
        if len(good_frames) != len(wanted) + len(truncated):
            failures.append(f"line {driver.line}: {len(good_frames)} good frames, {len(wanted)} sent good and "
                            f"{len(truncated)} truncated")
        if [f for f in good_frames if f in set(wanted)] != wanted:
            failures.append(f"line {driver.line}: good frames differ from those sent")
        for record, frame in zip(good_sent[:50], [f for f in got if f.frame in set(wanted)][:50]):
            # The receive state machine holds a terminate block until the next block comes.
            if not 0 <= frame.end_cycle - record.end_cycle <= 3:
                failures.append(f"line {driver.line}: end cycle {record.end_cycle}, receiver saw {frame.end_cycle}")
                break
        statuses = {}
        for _, frame in receiver.frames:
            statuses[frame.status] = statuses.get(frame.status, 0) + 1
        bad = sum(1 for record in sent if record.fate in ("fcs", "abort"))
        if statuses.get("crc", 0) + statuses.get("aborted", 0) + statuses.get("code", 0) != bad:
            failures.append(f"line {driver.line}: {statuses} for {bad} corrupted frames")
    # Gap between frames and the 10G slot pattern
    for driver in drivers:
        starts = [record.start_cycle for record in driver.sent if record.start_cycle is not None]
        if starts != sorted(starts):
            failures.append(f"line {driver.line}: frames left out of order")
    return failures, exchange, drivers, receivers


def check_scoreboard(rng):
    failures = []
    for mutation in (None, "duplicate", "drop", "corrupt", "swap", "bad gap", "uncancelled"):
        exchange, drivers, receivers, publisher = run_lines(random.Random(5), True, packets=120)
        handler = IdealHandler(range(8))
        arrivals = sorted((frame.end_cycle, line, frame) for line, receiver in enumerate(receivers)
                          for _, frame in receiver.frames if frame.status == "good")
        by_frame = {}
        for driver in drivers:
            for record in driver.sent:
                by_frame.setdefault(record.frame, record)
        for cycle, _, frame in arrivals:
            record = by_frame.get(frame.frame)
            if record is None or not record.good:
                continue
            handler.packet(record.packet, cycle + 5)
        # Lost on both lines: the ideal handler is stuck there, so give it the
        # exchange's copy as a server answer would.
        for feed in range(8):
            for seq in range(1, exchange.feeds[feed].next_seq):
                if handler.expected[feed] <= seq:
                    handler.packet(mold.Packet(feed, exchange.feeds[feed].session, seq,
                                               [exchange.feeds[feed].messages[seq]]), 10**7 + seq)
        transfers = handler.transfers
        if mutation == "duplicate":
            transfers = transfers + message_transfers(3, 1, exchange.feeds[3].messages[1], 10**8, True, True)
        elif mutation == "corrupt":
            transfers = list(transfers)
            index = next(i for i, t in enumerate(transfers) if t.keep & 1 and i > 10)
            t = transfers[index]
            transfers[index] = Transfer(t.cycle, t.data ^ 1, t.keep, t.last, t.user)
        elif mutation in ("drop", "swap", "bad gap"):
            spans = packet_spans(transfers)
            first, last = spans[7]
            if mutation == "drop":
                transfers = transfers[:first] + transfers[last + 1:]
            elif mutation == "swap":
                other = next(span for span in spans[8:] if transfers[span[0]].feed == transfers[first].feed)
                transfers = (transfers[:first] + transfers[other[0]:other[1] + 1] + transfers[last + 1:other[0]]
                             + transfers[first:last + 1] + transfers[other[1] + 1:])
            else:
                head = transfers[first]
                count = sum(t.last for t in transfers[first:last + 1])
                marker = Transfer(transfers[last].cycle + 10**6, count, 0xFF, 1, user(KIND_GAP, head.feed, head.seq))
                transfers = transfers[:first] + [marker] + transfers[last + 1:]
        elif mutation == "uncancelled":
            transfers = list(transfers)
            index = next(i for i, t in enumerate(transfers) if t.packet_end)
            t = transfers[index]
            transfers[index] = Transfer(t.cycle, t.data, t.keep, t.last, t.user | 1 << 71)
        bench = FakeBench(exchange, drivers)
        board = Scoreboard(bench)
        for transfer in transfers:
            board.assembler.push(transfer)
        summary = board.check()
        if mutation is None and bench.errors:
            failures.append(f"clean stream: {bench.errors[:3]}")
        if mutation is not None and not bench.errors:
            failures.append(f"mutation {mutation} was not caught")
        if mutation is None and summary["messages"] != sum(f.next_seq - 1 for f in exchange.feeds):
            failures.append(f"clean stream: {summary}")
    return failures


def check_request_parse():
    failures = []
    payload = mold.request_payload(ex.feed_session(3), 1234, 17)
    frame = mold.udp_frame(ex.SERVER_MAC, ex.LOCAL_MAC, ex.LOCAL_IP, ex.SERVER_IP, ex.LOCAL_PORT, ex.SERVER_PORT,
                           payload, vlan=9, ttl=64)
    request = mold.parse_request(frame)
    if request is None or request["seq"] != 1234 or request["count"] != 17 or not request["checksums_ok"] \
            or request["vlan"] != 9 or request["session"] != ex.feed_session(3):
        failures.append(f"request parse: {request}")
    broken = bytearray(frame)
    broken[-30] ^= 0xFF
    request = mold.parse_request(bytes(broken))
    if request is not None and request["checksums_ok"]:
        failures.append("a request with a broken checksum passed")
    # The exchange's frames as scapy reads them
    from scapy.all import IP, UDP, raw  # noqa: PLC0415
    exchange = ex.Exchange(random.Random(3))
    packet = exchange.packet(2, [12, 17, 25])
    parsed = mold.dissect(exchange.frame(packet, 1))
    check = parsed[IP].copy()
    del check.chksum
    del check[UDP].chksum
    rebuilt = IP(raw(check))
    if rebuilt.chksum != parsed[IP].chksum or rebuilt[UDP].chksum != parsed[UDP].chksum:
        failures.append("exchange frame checksums differ from scapy's")
    if mold.parse_mold(bytes(parsed[UDP].payload)) != (packet.session, packet.seq, 3, packet.messages):
        failures.append("MoldUDP64 payload does not parse back")

    # A spoiled UDP checksum is wrong and not zero, and leaves the IPv4 header good
    for vlan in (None, 5):
        exchange.vlan = vlan
        spoiled = mold.dissect(exchange.frame(packet, 0, bad_udp_checksum=True))
        check = spoiled[IP].copy()
        del check.chksum
        del check[UDP].chksum
        rebuilt = IP(raw(check))
        if rebuilt.chksum != spoiled[IP].chksum or spoiled[UDP].chksum in (0, rebuilt[UDP].chksum):
            failures.append(f"spoiled UDP checksum {spoiled[UDP].chksum:#06x} with VLAN {vlan}")
    return failures


def check_learned():
    """The learned sequence number is the first good data copy to arrive after the command."""
    failures = []
    exchange = ex.Exchange(random.Random(4))
    packets = [exchange.packet(0, [20]) for _ in range(4)]
    heartbeat = exchange.heartbeat(0)

    def sent(line, packet, first_block, fate="good"):
        record = Sent(line, b"", packet, fate=fate, end_cycle=first_block + 10)
        record.block_cycles.append(first_block)
        return record

    records = [sent(0, packets[0], 90), sent(0, heartbeat, 105), sent(1, packets[1], 110, fate="fcs"),
               sent(0, packets[3], 130), sent(1, packets[2], 120), sent(0, exchange.packet(1, [20]), 101)]
    for applied, wanted in ((80, packets[0].seq), (100, packets[2].seq), (125, packets[3].seq), (200, None)):
        found = learned_seq(records, 0, applied)
        if found != wanted:
            failures.append(f"LEARN applied by cycle {applied}: learned {found}, {wanted} wanted")
    return failures


def check_adjacency():
    """Copies the chain rules may free: above a held chain they miss, or beside a copy being cut through."""
    failures = []
    cases = (
        ("in order", [(100, 1, 3, "a"), (200, 3, 5, "b"), (300, 5, 7, "c")], [], [], set()),
        ("held chain above a hole",
         [(100, 1, 3, "a"), (300, 5, 7, "c"), (500, 7, 9, "d"), (700, 10, 12, "e"), (900, 3, 5, "b"),
          (1100, 12, 14, "f")], [], [], {"e", "f"}),
        ("two copies above a hole at once", [(100, 1, 3, "a"), (300, 5, 7, "c"), (350, 9, 11, "e")], [], [],
         {"c", "e"}),
        ("damaged copy in flight", [(200, 1, 3, "a"), (600, 3, 5, "b")], [(150, 250)], [], {"a"}),
        ("gap marker below", [(100, 1, 3, "a"), (400, 5, 7, "c"), (600, 9, 11, "e"), (800, 12, 14, "f")], [],
         [(3, 2, 250)], {"f"}),
    )
    for name, copies, damaged, markers, wanted in cases:
        found = maybe_not_adjacent(copies, damaged, markers, 1, 100)
        if found != wanted:
            failures.append(f"adjacency, {name}: {sorted(found)} freed, {sorted(wanted)} wanted")
    return failures


def check_assembler():
    failures = []
    errors = []
    assembler = StreamAssembler(errors)
    for transfer in message_transfers(0, 1, bytes(40), 0, True, False) + \
            message_transfers(0, 2, bytes(3), 5, False, True, bad=1):
        assembler.push(transfer)
    assembler.push(Transfer(20, 0, 0, 1, user(KIND_MESSAGE, 0, 3, 1, 0)))
    assembler.push(Transfer(21, 0, 0, 1, user(KIND_MESSAGE, 0, 3, 0, 1, 1)))
    if errors or assembler.kept() or len(assembler.packets) != 2:
        failures.append(f"cancelled packets: {errors}, {assembler.kept()}")
    assembler.push(Transfer(30, 0, 0x0F0F, 1, user(KIND_MESSAGE, 0, 4, 1, 1)))
    if not errors:
        failures.append("tkeep with a hole passed")
    return failures


def main():
    rng = random.Random(1)
    failures = []
    failures += [f"header: {name}" for name in regs.check_header()]
    for speed_25g in (True, False):
        found, *_ = check_lines(rng, speed_25g)
        failures += [f"{'25G' if speed_25g else '10G'}: {text}" for text in found]
    failures += check_request_parse()
    failures += check_assembler()
    failures += check_learned()
    failures += check_adjacency()
    failures += check_scoreboard(rng)
    for text in failures:
        print("FAIL", text)
    print(f"selftest: {'passed' if not failures else f'{len(failures)} failures'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
