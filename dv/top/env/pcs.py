"""64b/66b coding, scrambling and block-sequence checks after IEEE 802.3 Clause 49."""

import collections

MASK58 = (1 << 58) - 1
MASK64 = (1 << 64) - 1

SYNC_DATA = 0b10
SYNC_CTRL = 0b01

# XGMII characters
XG_IDLE = 0x07
XG_START = 0xFB
XG_TERM = 0xFD
XG_ERROR = 0xFE
XG_SEQ = 0x9C

# 7-bit block control codes
CC_IDLE = 0x00
CC_ERROR = 0x1E

BT_CTRL = 0x1E
BT_S0 = 0x78
BT_S4 = 0x33
BT_OS0 = 0x4B
BT_OS4 = 0x2D
BT_OS_OS = 0x55
BT_OS_S4 = 0x66
BT_TERM = (0x87, 0x99, 0xAA, 0xB4, 0xCC, 0xD2, 0xE1, 0xFF)

PREAMBLE = bytes([0x55] * 6 + [0xD5])


class Scrambler:
    """Self-synchronizing x^58 + x^39 + 1 scrambler, bit 0 first."""

    def __init__(self, state=MASK58):
        self.state = state & MASK58

    def scramble(self, payload):
        history = self.state
        out = 0
        # Chunks of 19 bits only need outputs from earlier chunks.
        for start in range(0, 64, 19):
            width = min(19, 64 - start)
            mask = (1 << width) - 1
            tap39 = (history >> (start + 19)) & mask
            tap58 = (history >> start) & mask
            chunk = ((payload >> start) & mask) ^ tap39 ^ tap58
            history |= chunk << (58 + start)
            out |= chunk << start
        self.state = (history >> 64) & MASK58
        return out


class Descrambler:
    def __init__(self, state=0):
        self.state = state & MASK58

    def descramble(self, payload):
        full = self.state | (payload << 58)
        out = (payload ^ (full >> 19) ^ full) & MASK64
        self.state = (full >> 64) & MASK58
        return out


def _ctrl_codes(chars, lanes):
    word = 0
    for position, lane in enumerate(lanes):
        code = CC_IDLE if chars[lane] == XG_IDLE else CC_ERROR
        word |= code << (7 * position)
    return word


def _data_bytes(chars, lanes):
    word = 0
    for position, lane in enumerate(lanes):
        word |= chars[lane] << (8 * position)
    return word


def error_payload():
    return BT_CTRL | _ctrl_codes([XG_ERROR] * 8, range(8)) << 8


def encode(chars, ctrl):
    """Encode one XGMII column (8 characters, control mask) into (sync, payload)."""
    if ctrl == 0:
        return SYNC_DATA, _data_bytes(chars, range(8))
    if ctrl == 0xFF and all(c in (XG_IDLE, XG_ERROR) for c in chars):
        return SYNC_CTRL, BT_CTRL | _ctrl_codes(chars, range(8)) << 8
    if ctrl == 0x01 and chars[0] == XG_START:
        return SYNC_CTRL, BT_S0 | _data_bytes(chars, range(1, 8)) << 8
    if ctrl == 0x1F and chars[4] == XG_START and all(c == XG_IDLE for c in chars[:4]):
        return SYNC_CTRL, BT_S4 | _ctrl_codes(chars, range(4)) << 8 | _data_bytes(chars, range(5, 8)) << 40
    if ctrl == 0xF1 and chars[0] == XG_SEQ and all(c == XG_IDLE for c in chars[4:]):
        return SYNC_CTRL, BT_OS0 | _data_bytes(chars, range(1, 4)) << 8 | _ctrl_codes(chars, range(4, 8)) << 36
    for lane in range(8):
        if ctrl == (0xFF << lane) & 0xFF and chars[lane] == XG_TERM:
            payload = BT_TERM[lane] | _data_bytes(chars, range(lane)) << 8
            payload |= _ctrl_codes(chars, range(lane + 1, 8)) << (64 - 7 * (7 - lane))
            return SYNC_CTRL, payload
    return SYNC_CTRL, error_payload()


def _codes(payload, first_bit, count):
    return [(payload >> (first_bit + 7 * i)) & 0x7F for i in range(count)]


def _bytes(payload, first_bit, count):
    return [(payload >> (first_bit + 8 * i)) & 0xFF for i in range(count)]


def _code_chars(codes):
    out = []
    for code in codes:
        if code == CC_IDLE:
            out.append(XG_IDLE)
        elif code == CC_ERROR:
            out.append(XG_ERROR)
        else:
            return None
    return out


class Column:
    """One decoded block: kind is D, S, T, C (idle or ordered set) or E."""

    __slots__ = ("kind", "chars", "ctrl", "lane", "btype", "fault")

    def __init__(self, kind, chars, ctrl, lane=0, btype=None, fault=None):
        self.kind = kind
        self.chars = chars
        self.ctrl = ctrl
        self.lane = lane
        self.btype = btype
        self.fault = fault


def _error_column(btype=None):
    return Column("E", [XG_ERROR] * 8, 0xFF, btype=btype)


def decode(sync, payload):
    """Decode (sync, descrambled payload) into a Column."""
    if sync == SYNC_DATA:
        return Column("D", _bytes(payload, 0, 8), 0)
    if sync != SYNC_CTRL:
        return _error_column()
    btype = payload & 0xFF
    if btype == BT_CTRL:
        chars = _code_chars(_codes(payload, 8, 8))
        if chars is None:
            return _error_column(btype)
        kind = "E" if XG_ERROR in chars else "C"
        return Column(kind, chars, 0xFF, btype=btype)
    if btype == BT_S0:
        return Column("S", [XG_START] + _bytes(payload, 8, 7), 0x01, lane=0, btype=btype)
    if btype == BT_S4:
        head = _code_chars(_codes(payload, 8, 4))
        if head is None or XG_ERROR in head:
            return _error_column(btype)
        return Column("S", head + [XG_START] + _bytes(payload, 40, 3), 0x1F, lane=4, btype=btype)
    if btype == BT_OS0:
        tail = _code_chars(_codes(payload, 36, 4))
        ocode = (payload >> 32) & 0xF
        if tail is None or ocode != 0:
            return _error_column(btype)
        data = _bytes(payload, 8, 3)
        fault = {(0, 0, 1): "local", (0, 0, 2): "remote"}.get(tuple(data))
        return Column("C", [XG_SEQ] + data + tail, 0xF1, btype=btype, fault=fault)
    if btype in BT_TERM:
        lane = BT_TERM.index(btype)
        data = _bytes(payload, 8, lane)
        tail = _code_chars(_codes(payload, 64 - 7 * (7 - lane), 7 - lane))
        if tail is None:
            return _error_column(btype)
        return Column("T", data + [XG_TERM] + tail, (0xFF << lane) & 0xFF, lane=lane, btype=btype)
    return _error_column(btype)


def pack_block(sync, payload):
    return (payload << 2) | sync


def unpack_block(block):
    return block & 3, block >> 2


def idle_column():
    return [XG_IDLE] * 8, 0xFF


def frame_columns(frame, lane=0):
    """XGMII columns of a frame (FCS included) with preamble, start in lane 0 or 4."""
    stream = [(XG_START, True)] + [(b, False) for b in PREAMBLE]
    stream += [(b, False) for b in frame]
    stream.append((XG_TERM, True))
    head = [(XG_IDLE, True)] * lane
    stream = head + stream
    while len(stream) % 8:
        stream.append((XG_IDLE, True))
    columns = []
    for index in range(0, len(stream), 8):
        chars = [c for c, _ in stream[index:index + 8]]
        ctrl = sum(1 << i for i, (_, is_ctrl) in enumerate(stream[index:index + 8]) if is_ctrl)
        columns.append((chars, ctrl))
    return columns


class SequenceChecker:
    """Transmit block-type sequence after the Clause 49 transmit state diagram.

    Every start must follow a control or terminate block, a frame holds only
    data blocks until its terminate or error block, and nothing else may appear
    inside or outside a frame. A start right after an error block and an error
    block between frames are flagged too, because a receiver drops the frame of
    that start, and the frame before an error block that follows a terminate.
    """

    def __init__(self):
        self.in_frame = False
        self.after_error = False
        self.errors = []
        self.count = 0

    def push(self, column, when=None):
        self.count += 1
        kind = column.kind
        after_error = self.after_error
        self.after_error = kind == "E"
        if self.in_frame:
            if kind == "D":
                return
            if kind in ("T", "E"):
                self.in_frame = False
                return
            self.errors.append((when, f"{kind} block (type {column.btype}) inside a frame"))
            self.in_frame = kind == "S"
            return
        if kind == "S":
            self.in_frame = True
            if after_error:
                self.errors.append((when, f"start block (type {column.btype:#04x}) right after an error block"))
        elif kind in ("D", "T"):
            self.errors.append((when, f"{kind} block outside a frame"))
        elif kind == "E":
            self.errors.append((when, "error block outside a frame"))


class ReceiveStateMachine:
    """Clause 49 receive state machine, as a far-end receiver applies it.

    A terminate block is judged by the type of the next block, so it is held
    until that block arrives. Every other block is decided at once. push()
    returns the (column, tag) pairs that leave, in order, with a replaced block
    turned into error characters. tag is whatever the caller passed with the
    block, such as its index and take cycle.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.state = "INIT"
        self.held = None
        self.replaced = collections.Counter()

    def _replace(self, column, tag):
        self.replaced[column.kind] += 1
        return _error_column(column.btype), tag

    def push(self, column, tag=None):
        out = []
        kind = column.kind
        if self.held is not None:
            held, held_tag = self.held
            self.held = None
            if kind in ("S", "C"):
                self.state = "T"
                out.append((held, held_tag))
            else:
                out.append(self._replace(held, held_tag))
                self.state = "E"
        if kind == "T":
            if self.state in ("D", "E"):
                # judged when the next block is known
                self.held = (column, tag)
            else:
                out.append(self._replace(column, tag))
                self.state = "E"
            return out
        if kind == "E":
            self.state = "E"
            out.append((column, tag))
            return out
        if self.state in ("INIT", "C", "T"):
            allowed = {"C": "C", "S": "D"}
        elif self.state == "D":
            allowed = {"D": "D"}
        else:
            allowed = {"C": "C", "D": "D"}
        if kind in allowed:
            self.state = allowed[kind]
            out.append((column, tag))
        else:
            out.append(self._replace(column, tag))
            self.state = "E"
        return out
