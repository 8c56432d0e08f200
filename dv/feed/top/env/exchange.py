"""Exchange side: the MoldUDP64 feeds on lines A and B and the retransmission server."""

import collections
from dataclasses import dataclass, field

from . import mold

EXCHANGE_MAC = bytes.fromhex("02a0b0c0d001")
EXCHANGE_IP = 0x0A010101
EXCHANGE_PORT = 30000
LOCAL_MAC = bytes.fromhex("02112233440a")
LOCAL_IP = 0x0A000002
LOCAL_PORT = 40000
SERVER_MAC = bytes.fromhex("02a0b0c0d0ff")
SERVER_IP = 0x0A0101FE
SERVER_PORT = 31000


@dataclass
class Feed:
    index: int
    session: bytes
    groups: tuple
    ports: tuple
    next_seq: int = 1
    first_seq: int = 1
    messages: dict = field(default_factory=dict)
    end_seq: int = None
    end_cycle: int = None


def feed_session(index, generation=0):
    return f"GFD{index}S{generation:05d}".encode().ljust(10, b" ")[:10]


def wire_cycles(frame_bytes, speed_25g):
    """Cycles a frame of frame_bytes (FCS included) takes with preamble and minimum gap."""
    blocks = (frame_bytes + 8 + 12 + 7) // 8
    return blocks if speed_25g else (blocks * 5 + 1) // 2


class Exchange:
    """Eight MoldUDP64 feeds and what the exchange sent on each line."""

    def __init__(self, rng, feeds=8, vlan=None, generation=0):
        self.rng = rng
        self.vlan = vlan
        self.feeds = [
            Feed(index, feed_session(index, generation),
                 (0xE8010000 | index << 8 | 1, 0xE8020000 | index << 8 | 1),
                 (20000 + 2 * index, 20001 + 2 * index))
            for index in range(feeds)
        ]
        self.packets = []
        self.identification = 0

    # message content
    def message(self, feed, seq, size):
        """Bytes of one message; the head names feed and sequence number so a mix-up shows."""
        head = bytes([feed]) + seq.to_bytes(8, "big")
        body = bytes((seq * 7 + feed * 31 + i * 13) & 0xFF for i in range(max(0, size - len(head))))
        return (head + body)[:size]

    def packet(self, feed_index, sizes):
        feed = self.feeds[feed_index]
        if feed.end_seq is not None:
            raise ValueError(f"feed {feed_index} has ended its session")
        seq = feed.next_seq
        messages = []
        for offset, size in enumerate(sizes):
            data = self.message(feed_index, seq + offset, size)
            feed.messages[seq + offset] = data
            messages.append(data)
        feed.next_seq += len(sizes)
        packet = mold.Packet(feed_index, feed.session, seq, messages)
        self.packets.append(packet)
        return packet

    def heartbeat(self, feed_index):
        feed = self.feeds[feed_index]
        return mold.Packet(feed_index, feed.session, feed.next_seq, [])

    def end_session(self, feed_index):
        feed = self.feeds[feed_index]
        feed.end_seq = feed.next_seq
        packet = mold.Packet(feed_index, feed.session, feed.next_seq, [], end=True)
        self.packets.append(packet)
        return packet

    def sizes(self, count, low, high):
        return [self.rng.randint(low, high) for _ in range(count)]

    def fit(self, low, high, limit=mold.PAYLOAD_MAX):
        """Random message sizes that fill at most one packet."""
        sizes = []
        used = mold.HEADER_BYTES
        while True:
            size = self.rng.randint(low, high)
            if used + 2 + size > limit:
                return sizes or [min(size, limit - mold.HEADER_BYTES - 2)]
            sizes.append(size)
            used += 2 + size
            if self.rng.random() < 0.15:
                return sizes

    # framing
    def frame(self, packet, line, udp_checksum=True, bad_udp_checksum=False):
        feed = self.feeds[packet.feed]
        self.identification += 1
        frame = mold.udp_frame(mold.multicast_mac(feed.groups[line]), EXCHANGE_MAC, EXCHANGE_IP, feed.groups[line],
                               EXCHANGE_PORT, feed.ports[line], packet.payload(), vlan=self.vlan,
                               udp_checksum=True if bad_udp_checksum else udp_checksum,
                               identification=self.identification)
        return mold.spoil_udp_checksum(frame, self.vlan) if bad_udp_checksum else frame

    def answer_frame(self, packet, udp_checksum=True):
        self.identification += 1
        return mold.udp_frame(LOCAL_MAC, SERVER_MAC, SERVER_IP, LOCAL_IP, SERVER_PORT, LOCAL_PORT,
                              packet.payload(), vlan=self.vlan, udp_checksum=udp_checksum,
                              identification=self.identification)

    def feed_by_session(self, session):
        for feed in self.feeds:
            if feed.session == session:
                return feed
        return None


class Publisher:
    """Sends the exchange's packets on both lines with a skew and per-line loss and corruption.

    Packets get exchange times at the given load; line A sends each at its
    time plus offset[0], line B at its time plus offset[1].
    """

    def __init__(self, exchange, lines, speed_25g=True):
        self.exchange = exchange
        self.lines = lines
        self.speed_25g = speed_25g
        self.time = 0
        self.offsets = [0, 0]
        self.loss = [0.0, 0.0]
        self.fcs_errors = [0.0, 0.0]
        self.truncations = [0.0, 0.0]
        self.aborts = [0.0, 0.0]
        self.load = 1.0
        self.records = []   # (packet, [Sent or None per line])

    def start_at(self, cycle):
        self.time = max(self.time, cycle)

    def publish(self, packet, fates=(None, None), udp_checksum=True, lines=(0, 1)):
        """Queue one packet on the lines; a fate of None draws one from the per-line rates.

        Besides the line fates of LineDriver.send, "udp" sends the copy with a wrong UDP checksum and a
        good FCS.
        """
        rng = self.exchange.rng
        sent = [None, None]
        length = None
        for line in lines:
            frame = self.exchange.frame(packet, line, udp_checksum, bad_udp_checksum=fates[line] == "udp")
            length = len(frame) + 4
            fate = fates[line]
            if fate is None:
                draw = rng.random()
                fate = "good"
                for name, rate in (("lost", self.loss[line]), ("fcs", self.fcs_errors[line]),
                                   ("truncate", self.truncations[line]), ("abort", self.aborts[line])):
                    if draw < rate:
                        fate = name
                        break
                    draw -= rate
            if fate == "lost":
                continue
            sent[line] = self.lines[line].send(frame, due=self.time + self.offsets[line], packet=packet,
                                               fate=fate, vlan=self.exchange.vlan)
        self.records.append((packet, sent))
        if length is not None:
            cycles = wire_cycles(length, self.speed_25g)
            self.time += max(1, round(cycles / self.load))
        return sent

    def wait(self, cycles):
        self.time += cycles


class Server:
    """Retransmission server: answers requests with ordinary packets to our unicast address.

    mode "same" answers with the requested range as one or more packets,
    "split" with other packet boundaries (an earlier start and random splits),
    "late" after late_cycles, "silent" not at all. drop is the chance that a
    request gets no answer in any mode.
    """

    def __init__(self, exchange, lines, rng, delay=400, mode="split"):
        self.exchange = exchange
        self.lines = lines
        self.rng = rng
        self.delay = delay
        self.late_cycles = 100_000
        self.mode = mode
        self.drop = 0.0
        self.drop_first = 0          # requests left to ignore before the mode applies
        self.feed_delay = {}         # answer delay of single feeds
        self.answer_line = None      # None: the line the request came on
        self.requests = []           # dict per request frame
        self.answers = []            # Sent records

    def on_request(self, request, line, cycle):
        request["line"] = line
        request["cycle"] = cycle
        self.requests.append(request)
        feed = self.exchange.feed_by_session(request["session"])
        ignore = self.drop_first > 0
        self.drop_first -= ignore
        if feed is None or ignore or self.mode == "silent" or self.rng.random() < self.drop:
            request["answered"] = False
            return
        request["answered"] = True
        first = request["seq"]
        last = min(first + request["count"], feed.next_seq)
        if self.mode == "split" and first > feed.first_seq and self.rng.random() < 0.5:
            first -= self.rng.randint(1, min(3, first - feed.first_seq))
        delay = self.late_cycles if self.mode == "late" else self.feed_delay.get(feed.index, self.delay)
        due = cycle + delay
        seq = first
        out_line = line if self.answer_line is None else self.answer_line
        while seq < last:
            if self.mode == "split":
                take = self.rng.randint(1, 4)
            else:
                take = last - seq
            take = min(take, last - seq)
            # stay inside one UDP payload
            size = mold.HEADER_BYTES
            count = 0
            while count < take and size + 2 + len(feed.messages[seq + count]) <= mold.PAYLOAD_MAX:
                size += 2 + len(feed.messages[seq + count])
                count += 1
            packet = mold.Packet(feed.index, feed.session, seq, [feed.messages[s] for s in range(seq, seq + count)])
            record = self.lines[out_line].send(self.exchange.answer_frame(packet), due=due, packet=packet,
                                               source="answer", vlan=self.exchange.vlan)
            self.answers.append(record)
            seq += count
