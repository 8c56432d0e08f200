"""Frames for the line parser and what the parser must do with each one."""

import struct
from dataclasses import dataclass, field

from scapy.layers.inet import ICMP, IP, TCP, UDP
from scapy.layers.l2 import ARP, Dot1Q, Ether
from scapy.packet import Raw

FEEDS = 8
ETHERTYPE_VLAN = 0x8100
ETHERTYPE_IPV4 = 0x0800
UDP_LENGTH_MIN = 28
UDP_LENGTH_MAX = 1480
PAYLOAD_MAX = 1472
FRAME_MIN = 60
MATCH_MIN = 56
LOCAL_MAC = "02:00:00:00:00:01"
SOURCE_MAC = "02:00:00:00:00:99"
SOURCE_IP = "198.51.100.7"

ROUTE_DROP, ROUTE_CUT, ROUTE_STORE = 0, 1, 2
KIND_DATA, KIND_HEARTBEAT, KIND_END = 0, 1, 2
ERROR_CRC, ERROR_RUNT, ERROR_OVERSIZE, ERROR_CODE = 1, 2, 4, 8

EVENT_NAMES = ("to_host", "length_error", "udp_checksum_error", "ip_checksum_error",
               "feed_packet")


def ip_text(value):
    return ".".join(str((value >> shift) & 255) for shift in (24, 16, 8, 0))


@dataclass
class Config:
    """Addresses of both lines and the sessions of every feed."""
    local_ip: int
    local_port: int
    group: list      # group[feed][line]
    port: list       # port[feed][line]
    session: list    # 10-byte sessions


def default_config():
    group = [[0xEF010100 + 16 * feed + line for line in range(2)] for feed in range(FEEDS)]
    port = [[20000 + 10 * feed + line for line in range(2)] for feed in range(FEEDS)]
    session = [f"SESSION{feed:03d}".encode() for feed in range(FEEDS)]
    return Config(0x0A000001, 40000, group, port, session)


def mold(session, seq, messages, count=None):
    """A MoldUDP64 packet: session, sequence number, count and message blocks."""
    blocks = b"".join(struct.pack(">H", len(message)) + message for message in messages)
    return session + struct.pack(">QH", seq, len(messages) if count is None else count) + blocks


def ones_sum(data):
    if len(data) % 2:
        data += b"\x00"
    total = sum(struct.unpack(f">{len(data) // 2}H", data))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def udp_checksum(source, destination, udp_bytes):
    pseudo = source + destination + struct.pack(">BBH", 0, 17, len(udp_bytes))
    value = 0xFFFF - ones_sum(pseudo + udp_bytes)
    return value or 0xFFFF


def build(destination_ip, destination_port, payload, tag=None, checksum="good", ip_bad=False,
          options=False, flags=0, fragment=0, protocol=None, udp_length=None, ip_extra=b"",
          trailer=b"", cut=None, ip_length=None):
    """Build an Ethernet frame (no FCS) with scapy and apply the faults asked for.

    udp_length overrides the UDP length field, ip_extra goes inside the IPv4
    packet after the UDP payload, trailer after the IPv4 packet, and cut
    truncates the frame to that many bytes.
    """
    ether = Ether(dst=LOCAL_MAC, src=SOURCE_MAC)
    if tag is not None:
        ether = ether / Dot1Q(vlan=tag)
    ip_fields = dict(src=SOURCE_IP, dst=ip_text(destination_ip), flags=flags, frag=fragment, ttl=16)
    if options:
        ip_fields["options"] = b"\x01\x01\x01\x00"
    if protocol is not None:
        ip_fields["proto"] = protocol
    udp = UDP(sport=31000, dport=destination_port, chksum=0)
    if udp_length is not None:
        udp.len = udp_length
    frame = bytearray(bytes(ether / IP(**ip_fields) / udp / Raw(payload + ip_extra)))
    offset = 18 if tag is not None else 14
    header = 4 * (frame[offset] & 0x0F)
    udp_start = offset + header

    # UDP checksum over the UDP length only, set before any IP fault
    if checksum != "zero" and (protocol is None or protocol == 17):
        length = struct.unpack(">H", frame[udp_start + 4:udp_start + 6])[0]
        body = bytes(frame[udp_start:udp_start + length])
        if len(body) == length:
            value = udp_checksum(bytes(frame[offset + 12:offset + 16]),
                                 bytes(frame[offset + 16:offset + 20]),
                                 body[:6] + b"\x00\x00" + body[8:])
            if checksum == "bad":
                value = value ^ 0x0100
            frame[udp_start + 6:udp_start + 8] = struct.pack(">H", value)
    if ip_length is not None:
        frame[offset + 2:offset + 4] = struct.pack(">H", ip_length)
        frame[offset + 10:offset + 12] = b"\x00\x00"
        value = 0xFFFF - ones_sum(bytes(frame[offset:offset + header]))
        frame[offset + 10:offset + 12] = struct.pack(">H", value)
    if ip_bad:
        frame[offset + 10] ^= 0x10
    frame += trailer
    if cut is not None:
        frame = frame[:cut]
    elif len(frame) < FRAME_MIN:
        frame += bytes(FRAME_MIN - len(frame))
    return bytes(frame)


def arp_frame():
    return bytes(Ether(dst="ff:ff:ff:ff:ff:ff", src=SOURCE_MAC) /
                 ARP(op=1, psrc=SOURCE_IP, pdst="10.0.0.1")).ljust(FRAME_MIN, b"\x00")


def igmp_frame(group):
    # IGMPv2 membership report, protocol 2, with a router alert option
    igmp = struct.pack(">BBH", 0x16, 0, 0) + struct.pack(">I", group)
    value = 0xFFFF - ones_sum(igmp)
    igmp = igmp[:2] + struct.pack(">H", value) + igmp[4:]
    frame = Ether(dst="01:00:5e:01:01:00", src=SOURCE_MAC) / \
        IP(src=SOURCE_IP, dst=ip_text(group), proto=2, ttl=1, options=b"\x94\x04\x00\x00") / \
        Raw(igmp)
    return bytes(frame).ljust(FRAME_MIN, b"\x00")


def tcp_frame(destination_ip, destination_port, payload):
    frame = Ether(dst=LOCAL_MAC, src=SOURCE_MAC) / \
        IP(src=SOURCE_IP, dst=ip_text(destination_ip)) / \
        TCP(sport=31000, dport=destination_port, flags="PA") / Raw(payload)
    return bytes(frame).ljust(FRAME_MIN, b"\x00")


def icmp_frame():
    frame = Ether(dst=LOCAL_MAC, src=SOURCE_MAC) / IP(src=SOURCE_IP, dst="10.0.0.1") / \
        ICMP() / Raw(b"ping" * 8)
    return bytes(frame)


@dataclass
class Expected:
    """The parser's visible results for one frame."""
    host_keep: bool
    request: tuple = None        # (feed, answer, session_ok, kind, seq, count, length)
    payload: bytes = b""         # UDP payload bytes that are sent
    good: bool = False           # verdict
    events: dict = field(default_factory=dict)


def expect(frame, errors, config, line):
    """What the parser must do with a frame, by the rules of the design."""
    events = dict.fromkeys(EVENT_NAMES, 0)
    mac_error = errors != 0
    offset = 14
    ethertype = struct.unpack(">H", frame[12:14])[0] if len(frame) >= 14 else 0
    if ethertype == ETHERTYPE_VLAN and len(frame) >= 18:
        offset = 18
        ethertype = struct.unpack(">H", frame[16:18])[0]

    # A frame of 56 bytes or less (a runt) is never feed traffic
    matching = False
    if len(frame) > MATCH_MIN and ethertype == ETHERTYPE_IPV4:
        ip = frame[offset:offset + 20]
        plain = (ip[0] == 0x45 and struct.unpack(">H", ip[6:8])[0] & 0x3FFF == 0
                 and ip[9] == 17)
        destination_ip = struct.unpack(">I", ip[16:20])[0]
        udp = frame[offset + 20:offset + 28]
        destination_port, udp_length, checksum_field = struct.unpack(">HHH", udp[2:8])
        session = frame[offset + 28:offset + 38]
        group_feeds = [feed for feed in range(FEEDS)
                       if (config.group[feed][line], config.port[feed][line])
                       == (destination_ip, destination_port)]
        session_feeds = [feed for feed in range(FEEDS) if config.session[feed] == session]
        unicast = (destination_ip, destination_port) == (config.local_ip, config.local_port)
        matching = plain and bool(group_feeds or (unicast and session_feeds))

    if not matching:
        keep = not mac_error
        events["to_host"] = int(keep)
        return Expected(host_keep=keep, events=events)

    ip_ok = ones_sum(frame[offset:offset + 20]) == 0xFFFF
    ip_length = struct.unpack(">H", frame[offset + 2:offset + 4])[0]
    count_in = len(frame) >= offset + 48
    length_ok = (UDP_LENGTH_MIN <= udp_length <= UDP_LENGTH_MAX
                 and udp_length + 20 <= ip_length)
    if not ip_ok:
        events["ip_checksum_error"] = int(not mac_error)
        return Expected(host_keep=False, events=events)
    if not (count_in and length_ok):
        events["length_error"] = int(not mac_error)
        return Expected(host_keep=False, events=events)

    if group_feeds:
        feed = group_feeds[0]
        answer = False
        session_ok = config.session[feed] == session
    else:
        feed = session_feeds[0]
        answer = True
        session_ok = True
    seq, count = struct.unpack(">QH", frame[offset + 38:offset + 48])
    kind = KIND_HEARTBEAT if count == 0 else KIND_END if count == 0xFFFF else KIND_DATA
    length = udp_length - 8
    start = offset + 28
    payload = frame[start:start + length]
    complete = len(payload) == length

    udp_ok = True
    if checksum_field != 0 and complete:
        pseudo = frame[offset + 12:offset + 20] + struct.pack(">BBH", 0, 17, udp_length)
        udp_ok = ones_sum(pseudo + frame[offset + 20:offset + 20 + udp_length]) == 0xFFFF
    good = not mac_error and complete and udp_ok
    events["feed_packet"] = 1
    events["udp_checksum_error"] = int(not mac_error and complete and not udp_ok)
    return Expected(host_keep=False,
                    request=(feed, int(answer), int(session_ok), kind, seq, count, length),
                    payload=payload, good=good, events=events)
