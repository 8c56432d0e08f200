"""Reference model of receive processing, written from doc/interface.rst."""

import struct
from dataclasses import dataclass, field

MASK32 = 0xFFFFFFFF

# Slow-path reasons
OTHER, ARP, ICMP, UNKNOWN_TUPLE, CONTROL, FROZEN, UNEXPECTED = range(7)

# Session states
FREE, ACTIVE, DRAINING, DRAINED, FROZEN_STATE = range(5)

# Counter indices
EV_DELIVERED = 16
EV_FREEZE = 17
EV_OLD_DROP = 18
EV_NO_CELL = 19
EV_OOO_DROP = 20
EV_SLOW = 21
EV_CHECKSUM = 22

OOO_ENTRIES = 8


def serial_diff(a, b):
    """a - b as a signed 32-bit number."""
    d = (a - b) & MASK32
    return d - (1 << 32) if d & 0x80000000 else d


def ones_sum(data):
    if len(data) % 2:
        data = data + b"\0"
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


@dataclass
class Session:
    state: int = FREE
    generation: int = 0
    peer_ip: int = 0
    peer_port: int = 0
    local_port: int = 0
    snd_scale: int = 0
    rcv_scale: int = 0
    mss: int = 1460
    snd_nxt: int = 0
    snd_una: int = 0
    snd_wnd: int = 0
    rcv_nxt: int = 0
    ts_recent: int = 0
    queued: int = 0
    # Field kept while a duplicate ACK is owed. No frame ends here, so it is the field of the moment.
    held_window: int = None


@dataclass
class Held:
    session: int
    seq: int
    end: int
    payload: bytes


@dataclass
class Outcome:
    decision: tuple = None
    ack_event: tuple = None
    ack_requests: list = field(default_factory=list)
    freeze: int = None
    deliveries: list = field(default_factory=list)
    events: list = field(default_factory=list)


class RxModel:
    def __init__(self, local_ip, rx_window):
        self.local_ip = local_ip
        self.rx_window = rx_window
        self.sessions = [Session() for _ in range(32)]
        self.held = []

    # Window seen by the peer
    def avail(self, s):
        return max(0, self.rx_window - self.sessions[s].queued)

    def window(self, s):
        if self.sessions[s].held_window is not None:
            return self.sessions[s].held_window
        return min(0xFFFF, self.avail(s) >> self.sessions[s].rcv_scale)

    def hold(self, s):
        if self.sessions[s].held_window is None:
            self.sessions[s].held_window = self.window(s)

    def drained(self, s, count):
        self.sessions[s].queued -= count
        assert self.sessions[s].queued >= 0

    def parse(self, frame):
        """Fields of a frame, or None where the layout is not plain IPv4 TCP."""
        info = {"arp": False, "ipv4": False, "tcp": False, "icmp": False, "plain": False}
        ethertype = struct.unpack(">H", frame[12:14])[0]
        base = 14
        if ethertype == 0x8100:
            ethertype = struct.unpack(">H", frame[16:18])[0]
            base = 18
        info["arp"] = ethertype == 0x0806
        if ethertype != 0x0800 or len(frame) < base + 20 or frame[base] >> 4 != 4:
            return info
        info["ipv4"] = True
        ihl = frame[base] & 15
        total = struct.unpack(">H", frame[base + 2:base + 4])[0]
        frag = struct.unpack(">H", frame[base + 6:base + 8])[0]
        proto = frame[base + 9]
        info["tcp"] = proto == 6
        info["icmp"] = proto == 1
        if not info["tcp"]:
            return info
        tcp = base + 20
        doff = frame[tcp + 12] >> 4
        if (ihl != 5 or frag & 0x3FFF or doff < 5 or total < 20 + 4 * doff or total > 1500
                or base + total > len(frame)):
            return info
        info["plain"] = True
        ip_header = frame[base:base + 20]
        segment = frame[tcp:base + total]
        pseudo = frame[base + 12:base + 20] + struct.pack(">HH", 6, total - 20)
        info["checksum_ok"] = (ones_sum(ip_header) == 0xFFFF
                               and ones_sum(pseudo + segment) == 0xFFFF)
        info["src_ip"] = struct.unpack(">I", frame[base + 12:base + 16])[0]
        info["dst_ip"] = struct.unpack(">I", frame[base + 16:base + 20])[0]
        info["sport"], info["dport"], info["seq"], info["ack"] = struct.unpack(
            ">HHII", frame[tcp:tcp + 12])
        info["flags"] = frame[tcp + 13]
        info["window"] = struct.unpack(">H", frame[tcp + 14:tcp + 16])[0]
        info["payload"] = bytes(frame[tcp + 4 * doff:base + total])
        options = frame[tcp + 20:tcp + 4 * doff]
        info["tsval"] = None
        if doff >= 8 and options[:4] == b"\x01\x01\x08\x0a":
            info["tsval"] = struct.unpack(">I", options[4:8])[0]
        return info

    def lookup(self, info):
        if info["dst_ip"] != self.local_ip:
            return None
        for s, sess in enumerate(self.sessions):
            if (sess.state != FREE and sess.peer_ip == info["src_ip"]
                    and sess.peer_port == info["sport"] and sess.local_port == info["dport"]):
                return s
        return None

    def frame(self, frame, bad=False, no_cell=False):
        out = Outcome()
        if bad:
            out.decision = (0, None, None)
            return out
        info = self.parse(frame)
        if not info["ipv4"]:
            return self._slow(out, ARP if info["arp"] else OTHER, 0)
        if not info["tcp"]:
            return self._slow(out, ICMP if info["icmp"] else OTHER, 0)
        if not info["plain"]:
            return self._slow(out, OTHER, 0)
        if not info["checksum_ok"]:
            out.decision = (0, None, None)
            out.events.append(EV_CHECKSUM)
            return out
        s = self.lookup(info)
        if s is None:
            return self._slow(out, UNKNOWN_TUPLE, 0)
        sess = self.sessions[s]
        if sess.state == FROZEN_STATE:
            return self._slow(out, FROZEN, s)
        flags = info["flags"]
        if flags & 0x07:
            return self._freeze(out, CONTROL, s)
        if flags & 0x20 or not flags & 0x10 or serial_diff(info["ack"], sess.snd_nxt) > 0:
            return self._freeze(out, UNEXPECTED, s)
        out.decision = (0, None, None)
        self._fast(out, s, info, no_cell)
        return out

    def _slow(self, out, reason, session):
        out.decision = (1, reason, session)
        out.events.append(EV_SLOW)
        return out

    def _freeze(self, out, reason, session):
        self.sessions[session].state = FROZEN_STATE
        out.freeze = session
        out.events += [EV_FREEZE]
        return self._slow(out, reason, session)

    def _fast(self, out, s, info, no_cell):
        sess = self.sessions[s]
        ack, seq, payload = info["ack"], info["seq"], info["payload"]
        length = len(payload)

        # ACK
        advance = serial_diff(ack, sess.snd_una) > 0 and serial_diff(sess.snd_nxt, ack) >= 0
        una_new = ack if advance else sess.snd_una
        wnd_new = (info["window"] << sess.snd_scale) & MASK32
        dup = (not advance and length == 0 and wnd_new == sess.snd_wnd
               and sess.snd_una != sess.snd_nxt)
        opened = serial_diff((una_new + wnd_new) & MASK32,
                             (sess.snd_una + sess.snd_wnd) & MASK32) > 0
        out.ack_event = (s, int(advance), int(dup), int(opened))
        sess.snd_una, sess.snd_wnd = una_new, wnd_new

        # Timestamp of a segment at rcv_nxt, with or without data
        seq_off = serial_diff(seq, sess.rcv_nxt)
        end_off = seq_off + length
        if info["tsval"] is not None and seq_off == 0:
            sess.ts_recent = info["tsval"]

        # Data
        if length == 0:
            return
        if end_off <= 0 or end_off > self.avail(s):
            out.ack_requests.append((s, 1, 0, 0))
            out.events.append(EV_OLD_DROP)
            return
        if seq_off <= 0:
            if no_cell:
                out.events.append(EV_NO_CELL)
                return
            gap = any(h.session == s for h in self.held)
            out.ack_requests.append((s, int(gap), 1, 0))
            self._deliver(out, s, payload[-seq_off:], (seq + length) & MASK32)
            self._release(out, s)
            return
        if no_cell:
            out.events.append(EV_NO_CELL)
            return
        end = (seq + length) & MASK32
        overlap = any(h.session == s and serial_diff(seq, h.end) < 0 and serial_diff(h.seq, end) < 0
                      for h in self.held)
        if len(self.held) < OOO_ENTRIES and not overlap:
            self.held.append(Held(s, seq, end, payload))
            out.ack_requests.append((s, 1, 0, 1))
        else:
            out.ack_requests.append((s, 1, 0, 1))
            out.events.append(EV_OOO_DROP)
        self.hold(s)

    def _deliver(self, out, s, data, end):
        sess = self.sessions[s]
        out.deliveries.append((s, bytes(data)))
        out.events.append(EV_DELIVERED)
        sess.queued += len(data)
        sess.rcv_nxt = end
        sess.held_window = None

    def _release(self, out, s):
        sess = self.sessions[s]
        while True:
            due = [h for h in self.held if h.session == s and serial_diff(h.seq, sess.rcv_nxt) <= 0]
            if not due:
                return
            h = due[0]
            self.held.remove(h)
            if serial_diff(h.end, sess.rcv_nxt) <= 0:
                continue
            trim = serial_diff(sess.rcv_nxt, h.seq)
            self._deliver(out, s, h.payload[trim:], h.end)
            out.ack_requests.append((s, 1, 0, 0))

    def remove(self, s):
        self.held = [h for h in self.held if h.session != s]
