"""Reference model of the message output: what the strategy sees for each command.

Written from the splitter rules of the design description: the MoldUDP64
payload walk, the delivery threshold, cancels of bad packets, malformed
packets with their gap marker, and the GAP and END markers.
"""

from dataclasses import dataclass, field, replace

KIND_MESSAGE, KIND_GAP, KIND_END = 0, 1, 2
OP_CUT, OP_CHAIN, OP_GAP, OP_END = 0, 1, 2, 3
HEADER_BYTES = 20
TRANSFER_BYTES = 16
CELL_BYTES = 128
PAYLOAD_MAX = 1472
MASK64 = (1 << 64) - 1


@dataclass(frozen=True)
class Transfer:
    data: bytes
    keep: int
    last: bool
    feed: int
    seq: int
    kind: int = KIND_MESSAGE
    start: bool = False
    end: bool = False
    bad: bool = False
    # Where the transfer comes from, for latency checks only: (packet id, last payload byte)
    origin: tuple = field(default=None, compare=False)
    # An added cancel transfer, which ends no message
    extra: bool = field(default=False, compare=False)

    def describe(self):
        kind = {KIND_MESSAGE: "msg", KIND_GAP: "gap", KIND_END: "end"}[self.kind]
        flags = "".join(name for name, on in (("S", self.start), ("E", self.end),
                                              ("B", self.bad), ("L", self.last)) if on)
        return (f"{kind} feed {self.feed} seq {self.seq} keep {self.keep:04x} {flags} "
                f"data {self.data.hex()}")


@dataclass
class PacketResult:
    transfers: list
    threshold: int
    malformed: bool
    cancelled: bool
    messages: int


def payload(seq, messages, session=b"GOLDFIELD0", count=None, trailing=b""):
    """MoldUDP64 payload of the given message bodies."""
    count = len(messages) if count is None else count
    body = b"".join(len(message).to_bytes(2, "big") + message for message in messages)
    return session[:10].ljust(10, b" ") + seq.to_bytes(8, "big") + count.to_bytes(2, "big") + body + trailing


def header(data):
    return int.from_bytes(data[10:18], "big"), int.from_bytes(data[18:20], "big")


def gap_marker(feed, seq, count):
    return Transfer(count.to_bytes(8, "little"), 0x00FF, True, feed, seq, KIND_GAP)


def end_marker(feed, seq):
    return Transfer(b"", 0, True, feed, seq, KIND_END)


def split_packet(data, good, threshold, feed, packet_id=None):
    """Transfers of one packet delivered from sequence number threshold on.

    data holds the payload bytes that arrived (up to the eop word), good the
    verdict on the eop word.
    """
    end_byte = len(data)
    seq, count = header(data)
    skip = min(max(threshold - seq, 0), count)
    out = []
    pos = HEADER_BYTES
    read = 0
    delivered = False
    cut = False
    packet_last = None
    while read < count:
        if pos + 2 > end_byte:
            break
        length = int.from_bytes(data[pos:pos + 2], "big")
        first = pos + 2
        pos = first + length
        index = read
        read += 1
        if index < skip:
            continue
        start = not delivered
        delivered = True
        offset = 0
        while True:
            left = length - offset
            size = min(TRANSFER_BYTES, left)
            final = left <= TRANSFER_BYTES
            if first + offset + size > end_byte:
                # The message's data ends early: it is closed here
                out.append(Transfer(b"", 0, True, feed, seq + index, KIND_MESSAGE, start, True, True,
                                    origin=(packet_id, None)))
                cut = True
                break
            last_byte = first + offset + size - 1 if size else None
            out.append(Transfer(data[first + offset:first + offset + size], (1 << size) - 1, final,
                                feed, seq + index, KIND_MESSAGE, start,
                                origin=(packet_id, last_byte)))
            start = False
            if final:
                if read == count:
                    packet_last = len(out) - 1
                break
            offset += TRANSFER_BYTES
        if cut:
            break

    well_formed = not cut and read == count and pos == end_byte
    ok = good and well_formed
    malformed = good and not well_formed
    if packet_last is not None:
        out[packet_last] = replace(out[packet_last], end=True, bad=not ok)
    elif not ok and not cut:
        out.append(Transfer(b"", 0, True, feed, seq + read, KIND_MESSAGE, not delivered, True, True,
                            origin=(packet_id, None), extra=True))
    if malformed and count > skip:
        out.append(gap_marker(feed, max(threshold, seq), count - skip))
    return PacketResult(out, max(threshold, seq + count), malformed, not ok,
                        sum(1 for t in out if t.kind == KIND_MESSAGE and t.last and not t.extra))


def cells(data):
    return (len(data) + CELL_BYTES - 1) // CELL_BYTES


def words(data):
    return (len(data) + 7) // 8


def to_words(data, good=True):
    """Payload as (sop, eop, last_lane, good, value) words."""
    count = words(data)
    result = []
    for index in range(count):
        chunk = data[8 * index:8 * index + 8]
        eop = index == count - 1
        result.append((index == 0, eop, (len(chunk) - 1) if eop else 0, good if eop else False,
                       int.from_bytes(chunk.ljust(8, b"\0"), "little")))
    return result


@dataclass
class Cut:
    line: int
    feed: int
    seq: int
    data: bytes
    good: bool = True
    reserve: int = None
    delay: int = 1

    def __post_init__(self):
        if self.reserve is None:
            self.reserve = words(self.data)


@dataclass
class Chain:
    feed: int
    seq: int
    packets: list


@dataclass
class Gap:
    feed: int
    seq: int
    count: int


@dataclass
class End:
    feed: int
    seq: int


@dataclass
class Expected:
    transfers: list = field(default_factory=list)
    messages: int = 0
    cancels: int = 0
    malformed: int = 0
    gap_markers: int = 0


def expected(commands):
    """Transfers and event counts of a command list, in command order."""
    result = Expected()

    def add(packet):
        result.transfers.extend(packet.transfers)
        result.messages += packet.messages
        result.cancels += packet.cancelled
        result.malformed += packet.malformed

    for index, command in enumerate(commands):
        if isinstance(command, Cut):
            add(split_packet(command.data, command.good, command.seq, command.feed, (index, 0)))
        elif isinstance(command, Chain):
            threshold = command.seq
            for number, data in enumerate(command.packets):
                packet = split_packet(data, True, threshold, command.feed, (index, number))
                threshold = packet.threshold
                add(packet)
        elif isinstance(command, Gap):
            result.transfers.append(gap_marker(command.feed, command.seq, command.count))
        else:
            result.transfers.append(end_marker(command.feed, command.seq))
    result.gap_markers = sum(1 for t in result.transfers if t.kind == KIND_GAP)
    return result
