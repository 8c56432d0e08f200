"""Transaction-level reference model of what the strategy must see."""

import collections
from dataclasses import dataclass, field

from .stream import KIND_END, KIND_GAP, KIND_MESSAGE, KIND_NAMES

GAP_KEEP = 0x00FF
FULL_KEEP = 0xFFFF


@dataclass
class Item:
    """A message or marker rebuilt from its transfers."""

    kind: int
    feed: int
    seq: int
    data: bytes = b""
    count: int = 0
    first_cycle: int = 0
    cycle: int = 0
    packet: int = None           # index of the packet it came in
    transfers: int = 0


@dataclass
class StreamPacket:
    index: int
    feed: int
    items: list = field(default_factory=list)
    bad: bool = False
    start_cycle: int = 0
    end_cycle: int = 0


class StreamAssembler:
    """Rebuilds messages, markers and packets from transfers and checks the stream rules."""

    def __init__(self, errors):
        self.errors = errors
        self.items = []              # every message and marker, cancelled ones included
        self.packets = []
        self.open_packet = None
        self.current = []
        self.cancel_transfers = 0
        self.empty_bad_ends = 0

    def error(self, cycle, text):
        self.errors.append((cycle, text))

    def push(self, transfer):
        cycle = transfer.cycle
        if transfer.keep & (transfer.keep + 1):
            self.error(cycle, f"tkeep {transfer.keep:#06x} is not contiguous from lane 0")
        if not transfer.last and transfer.keep != FULL_KEEP:
            self.error(cycle, f"tkeep {transfer.keep:#06x} on a transfer that is not the last of its group")
        if transfer.packet_bad and not transfer.packet_end:
            self.error(cycle, "packet_bad without packet_end")
        if self.current:
            head = self.current[0]
            if (transfer.kind, transfer.feed, transfer.seq) != (head.kind, head.feed, head.seq):
                self.error(cycle, "tuser kind, feed or sequence number changed inside a message")
            if transfer.packet_start:
                self.error(cycle, "packet_start on a transfer that does not begin a message")
        if transfer.packet_end and not transfer.last:
            self.error(cycle, "packet_end on a transfer without tlast")
        self.current.append(transfer)
        if transfer.last:
            self._group(self.current)
            self.current = []

    def _group(self, transfers):
        head = transfers[0]
        tail = transfers[-1]
        kind = head.kind
        cycle = tail.cycle
        if kind in (KIND_GAP, KIND_END):
            if len(transfers) != 1:
                self.error(cycle, f"{KIND_NAMES[kind]} marker of {len(transfers)} transfers")
            if head.packet_start or head.packet_end or head.packet_bad:
                self.error(cycle, f"{KIND_NAMES[kind]} marker carries packet flags")
            if self.open_packet is not None:
                self.error(cycle, f"{KIND_NAMES[kind]} marker inside packet {self.open_packet.index}")
            if kind == KIND_GAP:
                if head.keep != GAP_KEEP:
                    self.error(cycle, f"gap marker tkeep {head.keep:#06x}")
                count = head.data & ((1 << 64) - 1)
                if count == 0:
                    self.error(cycle, "gap marker with a count of 0")
                item = Item(kind, head.feed, head.seq, count=count, first_cycle=head.cycle, cycle=cycle)
            else:
                if head.keep != 0:
                    self.error(cycle, f"session-end marker tkeep {head.keep:#06x}")
                item = Item(kind, head.feed, head.seq, first_cycle=head.cycle, cycle=cycle)
            self.items.append(item)
            return
        if kind != KIND_MESSAGE:
            self.error(cycle, f"transfer of kind {kind}")
            return
        # A lone empty transfer with packet_end and packet_bad cancels a packet and carries no message.
        cancel_only = (len(transfers) == 1 and head.keep == 0 and head.packet_end and head.packet_bad
                       and not head.packet_start)
        if head.packet_start:
            if self.open_packet is not None:
                self.error(cycle, f"packet_start inside open packet {self.open_packet.index}")
            self.open_packet = StreamPacket(len(self.packets), head.feed, start_cycle=head.cycle)
            self.packets.append(self.open_packet)
        if cancel_only:
            self.cancel_transfers += 1
            if self.open_packet is None:
                self.empty_bad_ends += 1
            else:
                self._close(tail)
            return
        data = b"".join(t.payload() for t in transfers)
        item = Item(kind, head.feed, head.seq, data, first_cycle=head.cycle, cycle=cycle,
                    transfers=len(transfers))
        if self.open_packet is None:
            self.error(cycle, f"feed {head.feed} message {head.seq} outside a packet")
        else:
            if head.feed != self.open_packet.feed:
                self.error(cycle, f"packet {self.open_packet.index} of feed {self.open_packet.feed} holds a "
                                  f"message of feed {head.feed}")
            item.packet = self.open_packet.index
            self.open_packet.items.append(item)
        self.items.append(item)
        if tail.packet_end:
            self._close(tail)

    def _close(self, tail):
        packet = self.open_packet
        if packet is None:
            self.error(tail.cycle, "packet_end without packet_start")
            return
        packet.bad = bool(tail.packet_bad)
        packet.end_cycle = tail.cycle
        self.open_packet = None

    def kept(self):
        """Messages and markers left after cancelled packets are removed."""
        bad = {packet.index for packet in self.packets if packet.bad}
        return [item for item in self.items if item.packet is None or item.packet not in bad]


@dataclass
class FeedRecord:
    """What the reference model expects of one feed."""

    index: int
    first: int
    messages: dict
    end_seq: int = None
    last: int = None


class Jump:
    """A host command that moves a feed's expected sequence number.

    A strict jump is taken only where the stream leaves its own order, and
    only to value or to one of candidates. Items that the output had before
    the command may still follow it in order, so a strict jump also waits
    past an item that only happens to carry the new sequence number.
    """

    def __init__(self, cycle, value=None, learn=False, strict=False, candidates=None):
        self.cycle = cycle
        self.value = value    # None: learned from the first packet
        self.learn = learn    # value to be taken from the records by learned_seq
        self.strict = strict
        self.candidates = candidates
        self.taken = None     # sequence number it was taken at

    def fits(self, seq):
        if self.value is not None:
            return seq == self.value
        return self.candidates is not None and seq in self.candidates


def learned_seq(records, feed, applied):
    """Where a LEARN applied by cycle applied puts the feed: the first good data packet that follows.

    Copies are taken in the order their first block reached the block, and heartbeats, session ends
    and damaged copies are passed over. None when no such copy came.
    """
    first = None
    for record in records:
        packet = record.packet
        if packet is None or packet.feed != feed or packet.end or packet.heartbeat or not record.good:
            continue
        if not record.block_cycles or record.block_cycles[0] <= applied:
            continue
        if first is None or record.block_cycles[0] < first[0]:
            first = (record.block_cycles[0], packet.seq)
    return None if first is None else first[1]


def walk(items, feeds, errors, jumps=None, end_open=False):
    """Check every feed's kept stream against the exchange's messages.

    Returns per feed the delivered sequence numbers and the gap markers as
    (first, count, cycle).
    """
    jumps = {feed: list(entries) for feed, entries in (jumps or {}).items()}
    next_seq = {feed.index: feed.first for feed in feeds.values()}
    delivered = collections.defaultdict(list)
    gaps = collections.defaultdict(list)
    ends = collections.defaultdict(list)
    for item in items:
        feed = feeds.get(item.feed)
        if feed is None:
            errors.append((item.cycle, f"{KIND_NAMES[item.kind]} for unused feed {item.feed}"))
            continue
        expected = next_seq[item.feed]
        pending = [jump for jump in jumps.get(item.feed, []) if jump.cycle <= item.cycle]
        loose = [jump for jump in pending if not jump.strict]
        strict = [jump for jump in pending if jump.strict]
        if loose:
            jump = loose[0]
            if (jump.value is None and item.seq != expected) or jump.value == item.seq:
                jumps[item.feed].remove(jump)
                expected = item.seq
        if strict and item.seq != expected:
            fitting = [jump for jump in strict if jump.fits(item.seq)]
            if fitting:
                # A later command overrides the earlier ones still pending
                chosen = fitting[-1]
                chosen.taken = item.seq
                for jump in strict:
                    if jump.cycle <= chosen.cycle:
                        jumps[item.feed].remove(jump)
                expected = item.seq
        if item.seq != expected:
            errors.append((item.cycle, f"feed {item.feed}: {KIND_NAMES[item.kind]} {item.seq} where {expected} "
                                       f"is due"))
            expected = item.seq
        if item.kind == KIND_MESSAGE:
            wanted = feed.messages.get(item.seq)
            if wanted is None:
                errors.append((item.cycle, f"feed {item.feed}: message {item.seq} was never sent by the exchange"))
            elif wanted != item.data:
                errors.append((item.cycle, f"feed {item.feed}: message {item.seq} has {len(item.data)} bytes that "
                                           f"differ from the exchange's {len(wanted)}"))
            delivered[item.feed].append(item.seq)
            next_seq[item.feed] = item.seq + 1
        elif item.kind == KIND_GAP:
            gaps[item.feed].append((item.seq, item.count, item.cycle))
            next_seq[item.feed] = item.seq + item.count
        else:
            if feed.end_seq is None or item.seq != feed.end_seq:
                errors.append((item.cycle, f"feed {item.feed}: session end at {item.seq}, the exchange ended it "
                                           f"at {feed.end_seq}"))
            ends[item.feed].append(item.seq)
            next_seq[item.feed] = item.seq
    for feed in feeds.values():
        last = feed.last if feed.last is not None else max(feed.messages, default=feed.first - 1) + 1
        if feed.end_seq is not None and not ends[feed.index] and not end_open:
            errors.append((None, f"feed {feed.index}: no session-end marker for the end at {feed.end_seq}"))
        if next_seq[feed.index] < last and not end_open:
            errors.append((None, f"feed {feed.index}: stream stops at {next_seq[feed.index]}, the exchange sent up "
                                 f"to {last - 1}"))
    return delivered, gaps, ends, next_seq, jumps


def good_arrivals(records):
    """Earliest cycle a good copy of every (feed, seq) reached the block, from Sent records."""
    arrivals = {}
    for record in records:
        if not record.good or record.packet is None or record.packet.end or record.source == "malformed":
            continue
        packet = record.packet
        for seq in range(packet.seq, packet.last):
            key = (packet.feed, seq)
            if key not in arrivals or record.end_cycle < arrivals[key][0]:
                arrivals[key] = (record.end_cycle, record.line, record.source)
    return arrivals


def maybe_not_adjacent(copies, damaged, markers, first, slack):
    """Good copies of one feed that the chain rules may have freed without taking their messages.

    copies are (end_cycle, seq, last, key) of the good copies, damaged are (first_block, end_cycle)
    of the damaged ones, whose header may claim any range, and markers are (first, count, cycle).
    Copies are judged in the order they end, and one that ends within slack cycles of another may be
    judged before or after it. A message is settled from the end of a copy that was surely taken, or
    from its gap marker. A copy is surely taken when no damaged copy was on the line around its end
    (a copy that ends while another is cut through is freed if a standby copy is already there) and
    one of these holds:

    * every message from first up to its own was settled, so it covers expected or continues a chain,
    * it overlaps or adjoins a copy that was surely taken, which is delivered or in a chain,
    * no other copy lies wholly above the first unsettled message, so it finds no held chain to miss.

    Returns the keys of the other copies.
    """
    top = max([last for _, _, last, _ in copies] + [start + count for start, count, _ in markers], default=first)
    settled = [None] * max(0, top - first)

    def settle(low, high, cycle):
        for seq in range(max(low, first), min(high, top)):
            index = seq - first
            if settled[index] is None or cycle < settled[index]:
                settled[index] = cycle

    for start, count, cycle in markers:
        settle(start, start + count, cycle)
    order = sorted(copies, key=lambda copy: copy[0])
    freed = set()
    frontier = first
    judged = []                   # (end_cycle, seq, last, taken) of earlier copies above the frontier
    for index, (end_cycle, seq, last, key) in enumerate(order):
        while frontier < top and settled[frontier - first] is not None and \
                settled[frontier - first] <= end_cycle - slack:
            frontier += 1
        judged = [entry for entry in judged if entry[2] > frontier]
        later = []
        for entry in order[index + 1:]:
            if entry[0] > end_cycle + slack:
                break
            later.append(entry)
        if any(start - slack <= end_cycle <= stop + slack for start, stop in damaged):
            taken = False
        elif frontier >= seq:
            taken = True
        elif any(done and stop <= end_cycle - slack and low <= last and seq <= high
                 for stop, low, high, done in judged):
            taken = True
        else:
            taken = not any(low > frontier for _, low, _, _ in judged) and \
                not any(low > frontier for _, low, _, _ in later)
        if taken:
            settle(seq, last, end_cycle)
        else:
            freed.add(key)
        judged.append((end_cycle, seq, last, taken))
    return freed
