"""Gearbox models of one line: the far-end transmitter on RX and the far-end receiver on TX."""

import array
import collections
import heapq
from dataclasses import dataclass, field

from top.env import pcs
from top.env.frames import MacReceiver, fcs

from . import mold

TEN_G_PATTERN = (1, 0, 1, 0, 0)
GAP_CHARS = 12
PREAMBLE_CHARS = 8
FAULT_CODES = {"local": 1, "remote": 2}
ACQUIRE_BLOCKS = 16
IDLE = (pcs.XG_IDLE, True)
IDLE_CHARS = [pcs.XG_IDLE] * 8
IDLE_CODE = pcs.encode(IDLE_CHARS, 0xFF)
BLOCK_MASK = (1 << 66) - 1
CONTROL_COLUMNS = {}                 # decoded idle and ordered-set blocks, which repeat


def ten_g_slot(cycle, phase):
    return TEN_G_PATTERN[(cycle + phase) % 5]


@dataclass(eq=False)
class Sent:
    """A frame given to a line and what became of it."""

    line: int
    frame: bytes
    packet: object = None          # mold.Packet, or None for other frames
    source: str = "feed"           # feed, answer or other
    fate: str = "good"             # good, fcs, truncate, abort, lost, udp (bad UDP checksum)
    vlan: object = None
    due: int = 0
    start_cycle: int = None
    end_cycle: int = None          # cycle of the block holding the last FCS byte
    start_block: int = None
    start_lane: int = 0
    blocks: int = 0
    block_cycles: array.array = field(default_factory=lambda: array.array("q"))
    hit: bool = False              # a block of it was corrupted on the line

    columns: int = 0
    wire_length: int = 0
    error_at: object = None

    @property
    def good(self):
        return self.fate == "good" and not self.hit and self.end_cycle is not None

    def byte_cycle(self, frame_byte):
        """Cycle in which the block holding frame byte frame_byte (FCS included) was presented."""
        index = (self.start_lane + PREAMBLE_CHARS + frame_byte) // 8
        return self.block_cycles[index] if index < len(self.block_cycles) else None

    def message_end_cycles(self):
        """Presentation cycle of the block holding the last byte of every message."""
        base = mold.payload_offset(self.vlan)
        return [self.byte_cycle(base + offset) for offset in self.packet.message_offsets()]


class LineDriver:
    """Far-end transmitter of one receive line.

    Frames wait in a queue with a due cycle and leave back to back with the
    minimum gap, starting in lane 0 or 4. The bit stream is cut into 66-bit
    blocks at an offset that follows the receiver's slips.
    """

    def __init__(self, line, rng, speed_25g=True, phase=0, offset=0):
        self.line = line
        self.rng = rng
        self.speed_25g = speed_25g
        self.phase = phase
        self.scrambler = pcs.Scrambler(rng.getrandbits(58))
        self.bits = 0
        self.nbits = 0
        self.offset = offset
        self.queue = []                      # heap of (due, order, Sent)
        self.queued = 0
        self.columns = collections.deque()   # (chars, ctrl, owner, last of frame)
        self.partial = []                    # characters of the column being filled
        self.partial_owners = []
        self.gap = GAP_CHARS
        self.sent = []
        self.encoded = 0                     # encoded blocks so far
        self.pending_owners = collections.deque()  # (end bit in the stream, owners) of encoded blocks
        self.consumed = 0                    # bits of the stream presented or slipped
        self.presented = 0
        self.slips = 0
        self.follow_slips = True
        self.sync_errors = 0                 # next blocks presented with a bad header
        self.bit_errors = 0                  # next blocks presented with a flipped payload bit
        self.fault = None                    # local or remote: send fault sets instead of frames
        self.fault_drops_frames = True
        self.garbage = 0                     # next blocks presented as random bits
        self.on_start = []
        self.on_end = []
        self.in_flight = 0

    # frame queue
    def send(self, frame, due=0, packet=None, source="feed", fate="good", vlan=None, error_at=None):
        """Queue a frame (no FCS). fate: good, fcs, truncate (shortened with a good FCS) or abort."""
        record = Sent(self.line, frame, packet, source, fate, vlan, due, error_at=error_at)
        # Frames leave in order of their due cycle, so a server answer is not held behind traffic queued
        # for later. Frames due in the same cycle keep their order.
        heapq.heappush(self.queue, (due, self.queued, record))
        self.queued += 1
        return record

    def busy(self):
        """Frames wait or are still on their way out."""
        return bool(self.queue) or self.in_flight > 0

    def _wire_bytes(self, record):
        frame = record.frame
        if record.fate == "truncate":
            cut = record.error_at or max(60, len(frame) - self.rng.randrange(1, 9))
            frame = frame[:cut]
        data = mold.with_fcs(frame)
        if record.fate == "fcs":
            position = self.rng.randrange(len(data))
            data = data[:position] + bytes([data[position] ^ (1 << self.rng.randrange(8))]) + data[position + 1:]
        return data

    def _append(self, char, owner=None):
        if owner is not None and owner not in self.partial_owners:
            self.partial_owners.append(owner)
        self.partial.append(char)
        if len(self.partial) == 8:
            chars = [c for c, _ in self.partial]
            ctrl = sum(1 << i for i, (_, is_ctrl) in enumerate(self.partial) if is_ctrl)
            self.columns.append((chars, ctrl, tuple(self.partial_owners)))
            self.partial = []
            self.partial_owners = []

    def _extend(self, items, owner):
        """_append for many characters, with whole columns built at once."""
        position = 0
        total = len(items)
        while position < total and self.partial:
            self._append(items[position], owner)
            position += 1
        while total - position >= 8:
            chunk = items[position:position + 8]
            ctrl = 0
            for index, (_, is_ctrl) in enumerate(chunk):
                if is_ctrl:
                    ctrl |= 1 << index
            self.columns.append(([char for char, _ in chunk], ctrl, (owner,)))
            position += 8
        for item in items[position:]:
            self._append(item, owner)

    def _start_frame(self, record, cycle):
        while self.gap < GAP_CHARS or len(self.partial) not in (0, 4):
            self._append(IDLE)
            self.gap += 1
        data = self._wire_bytes(record)
        record.start_lane = len(self.partial)
        record.start_cycle = cycle
        record.wire_length = len(data)
        chars = [(pcs.XG_START, True)] + [(b, False) for b in pcs.PREAMBLE] + [(b, False) for b in data]
        if record.fate == "abort":
            cut = record.error_at or self.rng.randrange(16, len(chars) - 4)
            chars = chars[:cut]
            chars += [(pcs.XG_ERROR, True)] * (8 - (len(self.partial) + len(chars)) % 8)
        else:
            chars.append((pcs.XG_TERM, True))
        record.columns = (record.start_lane + len(chars) + 7) // 8
        self._extend(chars, record)
        self.gap = 1
        self.in_flight += 1
        self.sent.append(record)
        for callback in self.on_start:
            callback(record, cycle)

    def _refill(self, cycle):
        """Keep at least two whole columns ready."""
        while len(self.columns) < 2:
            if self.fault is not None:
                if self.partial:
                    while self.partial:
                        self._append(IDLE)
                chars = [pcs.XG_SEQ, 0, 0, FAULT_CODES[self.fault]] + [pcs.XG_IDLE] * 4
                self.columns.append((chars, 0xF1, ()))
                self.gap = GAP_CHARS
                if self.fault_drops_frames:
                    while self.queue and self.queue[0][0] <= cycle:
                        record = heapq.heappop(self.queue)[2]
                        record.fate = "lost"
                        self.sent.append(record)
                continue
            if self.queue and self.queue[0][0] <= cycle:
                self._start_frame(heapq.heappop(self.queue)[2], cycle)
            elif not self.partial:
                self.columns.append((IDLE_CHARS, 0xFF, ()))
                self.gap += 8
            else:
                self._append(IDLE)
                self.gap += 1

    # block stream
    def slot(self, cycle):
        return self.speed_25g or ten_g_slot(cycle, self.phase)

    def next_block(self, cycle):
        """The block presented in this cycle, or None outside a 10G slot."""
        if not self.slot(cycle):
            return None
        while self.nbits < 66 + self.offset:
            self._refill(cycle)
            chars, ctrl, owners = self.columns.popleft()
            if ctrl == 0:
                sync, payload = pcs.SYNC_DATA, int.from_bytes(bytes(chars), "little")
            elif ctrl == 0xFF and chars == IDLE_CHARS:
                sync, payload = IDLE_CODE
            else:
                sync, payload = pcs.encode(chars, ctrl)
            payload = self.scrambler.scramble(payload)
            self.bits |= (payload << 2 | sync) << self.nbits
            self.nbits += 66
            if owners:
                self.pending_owners.append((self.consumed + self.nbits, owners))
        if self.offset:
            self.bits >>= self.offset
            self.nbits -= self.offset
            self.consumed += self.offset
            self.offset = 0
        block = self.bits & BLOCK_MASK
        self.bits >>= 66
        self.nbits -= 66
        hit = False
        if self.garbage:
            self.garbage -= 1
            block = self.rng.getrandbits(66)
            hit = True
        elif self.sync_errors:
            self.sync_errors -= 1
            block = (block & ~3) | self.rng.choice((0, 3))
            hit = True
        elif self.bit_errors:
            self.bit_errors -= 1
            block ^= 1 << self.rng.randrange(2, 66)
            hit = True

        # Every encoded block whose last bit is now out has been presented. Ends are counted in
        # bits from the start of the stream.
        limit = self.consumed + 66
        pending = self.pending_owners
        while pending and pending[0][0] <= limit:
            _, owners = pending.popleft()
            for owner in owners:
                owner.block_cycles.append(cycle)
                if hit:
                    owner.hit = True
                if len(owner.block_cycles) == owner.columns:
                    owner.end_cycle = cycle
                    self.in_flight -= 1
                    for callback in self.on_end:
                        callback(owner, cycle)

        # Blocks still in the buffer that got part of a hit block
        if hit:
            for end, owners in pending:
                if end - limit < 66:
                    for owner in owners:
                        owner.hit = True
        self.consumed = limit
        self.presented += 1
        return block

    def slip(self):
        self.slips += 1
        if self.follow_slips:
            self.offset += 1


class LineMonitor:
    """Far-end receiver of one transmit line: descrambles, decodes and collects frames."""

    def __init__(self, line, speed_25g=True, phase=0):
        self.line = line
        self.speed_25g = speed_25g
        self.phase = phase
        self.descrambler = pcs.Descrambler()
        self.checker = pcs.SequenceChecker()
        self.receiver = pcs.ReceiveStateMachine()
        self.mac = MacReceiver()
        self.blocks = 0
        self.holding = True        # in reset: blocks are not decoded
        self.acquiring = False     # after reset: waiting for the first idle block that descrambles
        self.acquire_left = 0
        self.frames = []           # (cycle, status, frame without FCS)
        self.fault_sets = collections.Counter()
        self.last_fault_cycle = {}
        self.errors = []
        self.on_frame = []
        self.request_prev = 0

    def request(self, cycle):
        return 1 if self.speed_25g else ten_g_slot(cycle, self.phase)

    def reset(self):
        self.checker.in_frame = False
        self.checker.after_error = False
        self.receiver.reset()
        self.mac.current = None
        self.holding = True
        self.acquiring = False

    def release(self):
        self.holding = False
        self.acquiring = True
        self.acquire_left = ACQUIRE_BLOCKS

    def take(self, block, cycle):
        sync, payload = pcs.unpack_block(block)
        payload = self.descrambler.descramble(payload)
        index = self.blocks
        self.blocks += 1
        if self.holding:
            return
        if sync == pcs.SYNC_DATA:
            column = pcs.Column("D", list(payload.to_bytes(8, "little")), 0)
        else:
            column = CONTROL_COLUMNS.get((sync, payload))
            if column is None:
                column = pcs.decode(sync, payload)
                if column.kind == "C":
                    CONTROL_COLUMNS[(sync, payload)] = column

        # The block's scrambler state is unknown in reset and for the few blocks that its output
        # register holds afterwards, and the descrambler needs one block of the real stream. We skip
        # blocks until the first clean control block (idle or a fault ordered set), which is all the
        # line sends before INIT_DONE.
        if self.acquiring:
            if column.kind == "C":
                self.acquiring = False
            else:
                self.acquire_left -= 1
                if not self.acquire_left:
                    self.acquiring = False
                    self.errors.append((cycle, f"line {self.line} transmit: no clean control block within "
                                               f"{ACQUIRE_BLOCKS} blocks after reset"))
                return
        if column.fault:
            self.fault_sets[column.fault] += 1
            self.last_fault_cycle[column.fault] = cycle
        before = len(self.checker.errors)
        self.checker.push(column, cycle)
        if len(self.checker.errors) > before:
            self.errors.append((cycle, f"line {self.line} transmit: {self.checker.errors[-1][1]}"))
        lost = self.receiver.replaced["T"]
        for decoded, tag in self.receiver.push(column, (index, cycle)):
            frame = self.mac.push(decoded, tag[0], tag[1])
            if frame is not None:
                self.frames.append((cycle, frame.status, frame.frame if frame.status == "good" else frame.data))
                for callback in self.on_frame:
                    callback(self.line, frame, cycle)
        if self.receiver.replaced["T"] > lost:
            self.errors.append((cycle, f"line {self.line} transmit: terminate block followed by {column.kind}"))


def fcs_ok(data):
    return len(data) >= 4 and fcs(data[:-4]) == data[-4:]
