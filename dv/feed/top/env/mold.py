"""MoldUDP64 packets and their Ethernet, IPv4 and UDP framing."""

import struct
from dataclasses import dataclass, field

from top.env.frames import fcs, ones_sum

HEADER_BYTES = 20
PAYLOAD_MAX = 1472
COUNT_END = 0xFFFF
ETH_IPV4 = 0x0800
ETH_VLAN = 0x8100


@dataclass
class Packet:
    """One MoldUDP64 packet: header fields and its message blocks."""

    feed: int
    session: bytes
    seq: int
    messages: list = field(default_factory=list)
    end: bool = False

    @property
    def count(self):
        return COUNT_END if self.end else len(self.messages)

    @property
    def heartbeat(self):
        return not self.end and not self.messages

    @property
    def last(self):
        """One past the last sequence number carried."""
        return self.seq + len(self.messages)

    def payload(self):
        blocks = b"".join(struct.pack(">H", len(m)) + m for m in self.messages)
        return self.session + struct.pack(">QH", self.seq, self.count) + blocks

    def message_offsets(self):
        """Payload offset of the last byte of every message."""
        offsets = []
        position = HEADER_BYTES
        for message in self.messages:
            position += 2 + len(message)
            offsets.append(position - 1)
        return offsets


def request_payload(session, seq, count):
    return session + struct.pack(">QH", seq, count)


def parse_mold(payload):
    """(session, seq, count, messages) of a MoldUDP64 payload, or None if it is malformed."""
    if len(payload) < HEADER_BYTES:
        return None
    session = payload[:10]
    seq, count = struct.unpack(">QH", payload[10:20])
    messages = []
    position = HEADER_BYTES
    if count not in (0, COUNT_END):
        for _ in range(count):
            if position + 2 > len(payload):
                return None
            (length,) = struct.unpack(">H", payload[position:position + 2])
            if position + 2 + length > len(payload):
                return None
            messages.append(payload[position + 2:position + 2 + length])
            position += 2 + length
    if position != len(payload):
        return None
    return session, seq, count, messages


def multicast_mac(group):
    return bytes([0x01, 0x00, 0x5E, (group >> 16) & 0x7F, (group >> 8) & 0xFF, group & 0xFF])


def ip_bytes(address):
    return address.to_bytes(4, "big")


def udp_frame(dst_mac, src_mac, src_ip, dst_ip, src_port, dst_port, payload, vlan=None,
              udp_checksum=True, ttl=1, identification=0):
    """Ethernet frame without FCS, padded to 60 bytes."""
    udp_length = 8 + len(payload)
    pseudo = ip_bytes(src_ip) + ip_bytes(dst_ip) + struct.pack(">BBH", 0, 17, udp_length)
    udp = struct.pack(">HHHH", src_port, dst_port, udp_length, 0) + payload
    if udp_checksum:
        checksum = 0xFFFF ^ ones_sum(pseudo + udp)
        udp = udp[:6] + struct.pack(">H", checksum or 0xFFFF) + udp[8:]
    header = struct.pack(">BBHHHBBH", 0x45, 0, 20 + udp_length, identification & 0xFFFF, 0x4000, ttl, 17, 0)
    header += ip_bytes(src_ip) + ip_bytes(dst_ip)
    header = header[:10] + struct.pack(">H", 0xFFFF ^ ones_sum(header)) + header[12:]
    ethernet = dst_mac + src_mac
    if vlan is not None:
        ethernet += struct.pack(">HH", ETH_VLAN, vlan & 0x0FFF)
    frame = ethernet + struct.pack(">H", ETH_IPV4) + header + udp
    return frame.ljust(60, b"\0")


def spoil_udp_checksum(frame, vlan):
    """The frame with its UDP checksum off by one and never zero, which would mean no checksum."""
    offset = payload_offset(vlan) - 2
    checksum = int.from_bytes(frame[offset:offset + 2], "big")
    spoiled = checksum + 1 if checksum < 0xFFFE else 1
    return frame[:offset] + spoiled.to_bytes(2, "big") + frame[offset + 2:]


def payload_offset(vlan):
    """Frame offset of the first UDP payload byte."""
    return 14 + (4 if vlan is not None else 0) + 20 + 8


def with_fcs(frame):
    return frame + fcs(frame)


def dissect(frame):
    """scapy's reading of a frame without FCS."""
    from scapy.all import Ether  # noqa: PLC0415
    return Ether(frame)


def parse_request(frame):
    """(dst_mac, src_mac, src_ip, dst_ip, src_port, dst_port, vlan, session, seq, count) of a
    MoldUDP64 request frame, checked with scapy, or None if the frame is something else."""
    from scapy.all import IP, UDP, Dot1Q, raw  # noqa: PLC0415
    packet = dissect(frame)
    if IP not in packet or UDP not in packet:
        return None
    ip = packet[IP]
    udp = packet[UDP]
    payload = bytes(udp.payload)
    if len(payload) != HEADER_BYTES or udp.len != 8 + HEADER_BYTES:
        return None
    # Recompute both checksums with scapy and compare with the frame's
    check = ip.copy()
    del check.chksum
    del check[UDP].chksum
    rebuilt = IP(raw(check))
    checks_ok = rebuilt.chksum == ip.chksum and (udp.chksum == 0 or rebuilt[UDP].chksum == udp.chksum)
    session = payload[:10]
    seq, count = struct.unpack(">QH", payload[10:20])
    vlan = packet[Dot1Q].vlan if Dot1Q in packet else None
    return dict(dst_mac=bytes.fromhex(packet.dst.replace(":", "")),
                src_mac=bytes.fromhex(packet.src.replace(":", "")),
                src_ip=int.from_bytes(bytes(map(int, ip.src.split("."))), "big"),
                dst_ip=int.from_bytes(bytes(map(int, ip.dst.split("."))), "big"),
                src_port=udp.sport, dst_port=udp.dport, vlan=vlan, session=session, seq=seq,
                count=count, checksums_ok=checks_ok, ttl=ip.ttl)
