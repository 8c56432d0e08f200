"""Transaction-level reference model of the engine."""

import struct

from . import regmap as rm
from .frames import ones_add, ones_sum

POOL_CELLS = 512
CELL_BYTES = 128
SESSIONS = 32
TEMPLATES = 16
PREAMBLE_BYTES = 8
FCS_BYTES = 4


def serial_gt(a, b):
    """a > b in 32-bit serial arithmetic."""
    return a != b and ((a - b) & 0xFFFFFFFF) < 0x80000000


def cells_for(length):
    return (length + CELL_BYTES - 1) // CELL_BYTES


class Template:
    def __init__(self, message, late=(), comp_offset=None, declared=0):
        self.message = bytes(message)
        self.late = list(late)  # (offset, size)
        # Every template has a compensation field. TMPL_COMP has no enable, so a template
        # without late fields still carries D + ~0 at its compensation offset.
        self.comp_offset = 0 if comp_offset is None else comp_offset
        self.declared = declared & 0xFFFF

    @property
    def length(self):
        return len(self.message)

    def valid(self):
        if not 32 <= self.length <= 512 or len(self.late) > 4:
            return False
        spans = []
        for offset, size in self.late:
            if not 1 <= size <= 8 or offset + size > self.length:
                return False
            spans.append((offset, offset + size))
        spans.sort()
        for (_, end), (start, _) in zip(spans, spans[1:]):
            if start < end:
                return False
        if self.comp_offset + 2 > self.length:
            return False
        # the compensation field may sit before, between or after the late fields
        return all(self.comp_offset + 2 <= start or end <= self.comp_offset for start, end in spans)

    def special_bytes(self):
        positions = set()
        for offset, size in self.late:
            positions.update(range(offset, offset + size))
        positions.update((self.comp_offset, self.comp_offset + 1))
        return positions

    def masked(self):
        data = bytearray(self.message)
        for position in self.special_bytes():
            data[position] = 0
        return bytes(data)

    def template_sum(self):
        return ones_sum(self.masked())

    def late_bytes(self, index, value):
        offset, size = self.late[index]
        value &= (1 << (8 * size)) - 1
        return offset, value.to_bytes(size, "big")

    def late_sum(self, values):
        total = 0
        for index, value in values.items():
            offset, data = self.late_bytes(index, value)
            for position, byte in enumerate(data, offset):
                total = ones_add(total, byte << 8 if position % 2 == 0 else byte)
        return total

    def compensation(self, values):
        return ones_add(self.declared, ~self.late_sum(values) & 0xFFFF)

    def zero_alias(self, seen, expected):
        """True when the two messages differ only in a compensation field of zero
        written once as 0x0000 and once as 0xFFFF, the same one's complement value."""
        if len(seen) != len(expected):
            return False
        field = slice(self.comp_offset, self.comp_offset + 2)
        if seen[:field.start] != expected[:field.start] or seen[field.stop:] != expected[field.stop:]:
            return False
        return {bytes(seen[field]), bytes(expected[field])} == {b"\x00\x00", b"\xff\xff"}

    def build(self, values):
        """The message as sent, with late values and the compensation field."""
        data = bytearray(self.message)
        for index, value in values.items():
            offset, field = self.late_bytes(index, value)
            data[offset:offset + len(field)] = field
        comp = self.compensation(values)
        high, low = comp >> 8, comp & 0xFF
        if self.comp_offset % 2 == 0:
            data[self.comp_offset:self.comp_offset + 2] = bytes([high, low])
        else:
            data[self.comp_offset:self.comp_offset + 2] = bytes([low, high])
        return bytes(data)

    def crossings(self, lane, header):
        count = 0
        for offset, size in self.late:
            first = lane + PREAMBLE_BYTES + header + offset
            if first // 8 != (first + size - 1) // 8:
                count += 1
        return count

    def start_lane(self, header):
        return 0 if self.crossings(0, header) <= self.crossings(4, header) else 4

    def field_block(self, index, lane, header):
        """Block (from the start block) that holds the first byte of late field index."""
        offset, _ = self.late[index]
        return (lane + PREAMBLE_BYTES + header + offset) // 8

    def due_block(self, index, lane, header):
        """Block whose load the word of late field index must precede: its own first block, or
        the compensation field's block if that comes first, because the field's value is in it."""
        return min(self.field_block(index, lane, header), self.comp_block(lane, header))

    def terminate_block(self, lane, header):
        return (lane + PREAMBLE_BYTES + header + self.length + FCS_BYTES) // 8

    def comp_block(self, lane, header):
        return (lane + PREAMBLE_BYTES + header + self.comp_offset) // 8


class Session:
    def __init__(self, index, **config):
        self.index = index
        self.state = rm.STATE_FREE
        self.generation = 0
        self.peer_mac = config.get("peer_mac", bytes([0x02, 0, 0, 0, 0x10, index]))
        self.peer_ip = config.get("peer_ip", bytes([10, 1, 0, 100 + index]))
        self.local_port = config.get("local_port", 40000 + index)
        self.peer_port = config.get("peer_port", 50000 + index)
        self.vlan = config.get("vlan", None)
        self.timestamps = config.get("timestamps", False)
        self.send_scale = config.get("send_scale", 0)
        self.receive_scale = config.get("receive_scale", 0)
        self.mss = config.get("mss", 1460)
        self.snd_nxt = config.get("snd_nxt", 0x10000000 + index * 0x01000000) & 0xFFFFFFFF
        self.rcv_nxt = config.get("rcv_nxt", 0x20000000 + index * 0x00100000) & 0xFFFFFFFF
        self.snd_wnd = config.get("snd_wnd", 65535)
        self.ts_recent = config.get("ts_recent", 0)
        self.rto = config.get("rto", 200000)
        self.quota = config.get("quota", 64)
        self.snd_una = self.snd_nxt
        self.cells = 0
        self.messages = []  # (seq, payload)
        self.committed_bytes = bytearray()
        self.orders_by_seq = {}
        self.iss = self.snd_nxt

    @property
    def header_length(self):
        return 54 + (4 if self.vlan is not None else 0) + (12 if self.timestamps else 0)

    def staging(self):
        """Register writes of the staging record for this session."""
        mac = self.peer_mac
        options = int(self.timestamps) | self.send_scale << 4 | self.receive_scale << 8 | self.mss << 16
        vlan = 0 if self.vlan is None else (1 << 16) | self.vlan
        return [
            (rm.STG_PEER_MAC_LO, int.from_bytes(mac[2:6], "big")),
            (rm.STG_PEER_MAC_HI, int.from_bytes(mac[0:2], "big")),
            (rm.STG_PEER_IP, int.from_bytes(self.peer_ip, "big")),
            (rm.STG_PORTS, self.local_port << 16 | self.peer_port),
            (rm.STG_VLAN, vlan),
            (rm.STG_OPTIONS, options),
            (rm.STG_SND_NXT, self.snd_nxt),
            (rm.STG_RCV_NXT, self.rcv_nxt),
            (rm.STG_SND_WND, self.snd_wnd),
            (rm.STG_TS_RECENT, self.ts_recent),
            (rm.STG_RTO, self.rto),
            (rm.STG_QUOTA, self.quota),
        ]


class Order:
    def __init__(self, tag, session, template, arm_cycle):
        self.tag = tag
        self.session = session
        self.template = template
        self.arm_cycle = arm_cycle
        self.reply = None
        self.seq = None
        self.late_cycles = {}
        self.late_values = {}
        self.commit_cycle = None
        self.abort_cycle = None
        self.commit_point = None
        self.outcome = None
        self.done_cycle = None
        self.frame = None
        self.dropped = False
        self.expected_outcome = None
        self.lane = None
        self.forced_outcome = None
        self.frame_start = None
        self.start_take = None
        self.template_index = None
        self.sent_message = None

    def message(self):
        if self.sent_message is not None:
            return self.sent_message
        return self.template.build(self.late_values)


class Model:
    """Sessions, templates, pool occupancy and the arm decision."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.sessions = [Session(index) for index in range(SESSIONS)]
        self.templates = [None] * TEMPLATES
        self.pool_free = POOL_CELLS
        self.local_mac = bytes([0x02, 0xAA, 0xBB, 0xCC, 0xDD, 0x01])
        self.local_ip = bytes([10, 1, 0, 1])
        self.ttl = 64
        self.init_done = False
        self.link_fault = False
        self.undecided = None
        self.waiting_start = None

    # arm decision
    def arm_code(self, session_index, template_index, busy=False, pool_free=None, snd_una=None, released=0):
        """Reply code of an arm; released counts the session's cells that an abort has just returned."""
        session = self.sessions[session_index]
        template = self.templates[template_index]
        if busy:
            return rm.BUSY
        if not self.init_done:
            return rm.NOT_READY
        if self.link_fault:
            return rm.LINK_FAULT
        if session.state != rm.STATE_ACTIVE:
            return rm.SESSION
        if template is None:
            return rm.TEMPLATE
        if template.length > session.mss:
            return rm.MSS
        una = session.snd_una if snd_una is None else snd_una
        if serial_gt((session.snd_nxt + template.length) & 0xFFFFFFFF, (una + session.snd_wnd) & 0xFFFFFFFF):
            return rm.WINDOW
        need = cells_for(template.length)
        free = self.pool_free if pool_free is None else pool_free
        if free < need:
            return rm.POOL
        if session.cells - released + need > session.quota:
            return rm.QUOTA
        return rm.ACCEPT

    def accept(self, order):
        session = self.sessions[order.session]
        template = order.template
        need = cells_for(template.length)
        self.pool_free -= need
        session.cells += need
        order.seq = session.snd_nxt
        order.lane = template.start_lane(session.header_length)

    def commit(self, order):
        session = self.sessions[order.session]
        message = order.message()
        if order.seq != session.snd_nxt:
            raise AssertionError(f"order seq {order.seq:#x} != snd_nxt {session.snd_nxt:#x}")
        session.messages.append((order.seq, message))
        session.orders_by_seq[order.seq] = order
        session.committed_bytes.extend(message)
        session.snd_nxt = (session.snd_nxt + len(message)) & 0xFFFFFFFF

    def adopt_zero(self, order, seen):
        """Take the wire's representation of a zero compensation for this order."""
        old = order.message()
        order.sent_message = bytes(seen)
        session = self.sessions[order.session]
        for index, (seq, message) in enumerate(session.messages):
            if seq == order.seq and message == old:
                session.messages[index] = (seq, order.sent_message)
                offset = (seq - session.iss) & 0xFFFFFFFF
                session.committed_bytes[offset:offset + len(old)] = order.sent_message

    def accept_zero_alias(self, index, seq, payload):
        """A segment that is a committed order whose zero compensation was sent
        in the other representation: adopt it and say so."""
        session = self.sessions[index]
        order = session.orders_by_seq.get(seq)
        if order is None or not order.template.zero_alias(payload, order.message()):
            return False
        self.adopt_zero(order, payload)
        return True

    def uncommit(self, order):
        session = self.sessions[order.session]
        if not session.messages or session.messages[-1][0] != order.seq:
            return
        _, message = session.messages.pop()
        del session.committed_bytes[-len(message):]
        session.snd_nxt = order.seq

    def release(self, order):
        session = self.sessions[order.session]
        need = cells_for(order.template.length)
        self.pool_free += need
        session.cells -= need

    def ack(self, session_index, ack):
        """The peer acknowledged up to ack: free every message it covers."""
        session = self.sessions[session_index]
        if not serial_gt(ack, session.snd_una) or serial_gt(ack, session.snd_nxt):
            return
        session.snd_una = ack
        while session.messages:
            seq, message = session.messages[0]
            end = (seq + len(message)) & 0xFFFFFFFF
            if serial_gt(end, ack):
                break
            session.messages.pop(0)
            need = cells_for(len(message))
            session.cells -= need
            self.pool_free += need


def ip_header(model, session, total_length, identification):
    header = struct.pack(
        "!BBHHHBBH4s4s", 0x45, 0, total_length, identification, 0x4000, model.ttl, 6, 0,
        model.local_ip, session.peer_ip)
    checksum = ~ones_sum(header) & 0xFFFF
    return header[:10] + struct.pack("!H", checksum) + header[12:]


def build_frame(model, session, seq, ack, window, identification, payload=b"", tsval=0):
    """A frame laid out as the engine builds it, without FCS."""
    from scapy.all import Dot1Q, Ether, IP, TCP, raw  # noqa: PLC0415

    def text(mac):
        return ":".join(f"{b:02x}" for b in mac)

    ether = Ether(dst=text(session.peer_mac), src=text(model.local_mac))
    if session.vlan is not None:
        ether = ether / Dot1Q(prio=session.vlan >> 13, id=(session.vlan >> 12) & 1, vlan=session.vlan & 0xFFF)
    options = [("NOP", None), ("NOP", None), ("Timestamp", (tsval, session.ts_recent))] if session.timestamps else []
    packet = ether / IP(src=".".join(map(str, model.local_ip)), dst=".".join(map(str, session.peer_ip)),
                        id=identification, flags="DF", ttl=model.ttl) / TCP(
        sport=session.local_port, dport=session.peer_port, seq=seq, ack=ack,
        flags="PA" if payload else "A", window=window, options=options)
    if payload:
        packet = packet / payload
    data = raw(packet)
    return data.ljust(60, b"\0")
