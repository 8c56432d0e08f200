"""Expected MoldUDP64 request frames and request line choice, from the design description."""

from dataclasses import dataclass, field

from scapy.all import IP, UDP, Dot1Q, Ether, Raw, raw

FEEDS = 8
LINES = 2
SESSION_BYTES = 10


def mac_text(value):
    return ":".join(f"{b:02x}" for b in value.to_bytes(6, "big"))


def ip_text(value):
    return ".".join(str(b) for b in value.to_bytes(4, "big"))


@dataclass
class Settings:
    local_mac: int = 0x020000000001
    local_ip: int = 0x0A000001
    local_port: int = 40000
    server_mac: int = 0x020000000002
    server_ip: int = 0x0A000002
    server_port: int = 50000
    vlan_enable: int = 0
    vlan_id: int = 0
    request_line: int = 0
    sessions: list = field(default_factory=lambda: [0] * FEEDS)

    @classmethod
    def random(cls, rng, vlan_enable=None):
        settings = cls(
            local_mac=rng.getrandbits(48) & ~(1 << 40),
            local_ip=rng.getrandbits(32),
            local_port=rng.getrandbits(16),
            server_mac=rng.getrandbits(48) & ~(1 << 40),
            server_ip=rng.getrandbits(32),
            server_port=rng.getrandbits(16),
            vlan_enable=rng.getrandbits(1) if vlan_enable is None else int(vlan_enable),
            vlan_id=rng.getrandbits(12),
            request_line=rng.getrandbits(1),
            sessions=[rng.getrandbits(80) for _ in range(FEEDS)],
        )
        return settings

    def drive(self, dut):
        for name in ("local_mac", "local_ip", "local_port", "server_mac", "server_ip",
                     "server_port", "vlan_enable", "vlan_id", "request_line"):
            getattr(dut, name).value = getattr(self, name)
        packed = 0
        for feed, session in enumerate(self.sessions):
            packed |= session << (80 * feed)
        dut.sessions.value = packed


def request_frame(settings, feed, seq, count):
    """Frame bytes from the destination MAC to the end of the UDP payload, no padding or FCS."""
    payload = (settings.sessions[feed].to_bytes(SESSION_BYTES, "big") + seq.to_bytes(8, "big")
               + count.to_bytes(2, "big"))
    ether = Ether(dst=mac_text(settings.server_mac), src=mac_text(settings.local_mac))
    if settings.vlan_enable:
        ether = ether / Dot1Q(prio=0, id=0, vlan=settings.vlan_id)
    packet = ether / IP(src=ip_text(settings.local_ip), dst=ip_text(settings.server_ip), ttl=64,
                        id=0, flags="DF", tos=0) / UDP(sport=settings.local_port,
                                                       dport=settings.server_port) / Raw(payload)
    return raw(packet)


def check_request_frame(frame):
    """Dissect a request frame and recompute both checksums; returns a list of faults."""
    faults = []
    packet = Ether(frame)
    ip = packet[IP] if IP in packet else None
    if ip is None or UDP not in packet:
        return ["not an IPv4 UDP frame"]
    ip_sum = ip.chksum
    udp_sum = packet[UDP].chksum
    rebuilt = Ether(frame)
    del rebuilt[IP].chksum
    del rebuilt[UDP].chksum
    rebuilt = Ether(raw(rebuilt))
    if rebuilt[IP].chksum != ip_sum:
        faults.append(f"IPv4 checksum {ip_sum:#06x}, expected {rebuilt[IP].chksum:#06x}")
    if rebuilt[UDP].chksum != udp_sum:
        faults.append(f"UDP checksum {udp_sum:#06x}, expected {rebuilt[UDP].chksum:#06x}")
    if ip.ihl != 5 or ip.ttl != 64 or ip.flags != "DF" or ip.id != 0 or ip.proto != 17:
        faults.append(f"IPv4 header fields {ip.summary()}")
    if packet[UDP].len != 28 or len(bytes(packet[UDP].payload)) < 20:
        faults.append(f"UDP length {packet[UDP].len}")
    return faults


def expected_line(request_line, attempt, local_fault, remote_fault):
    """Line of a request: by attempt parity, away from a faulted line while the other is clear."""
    preferred = request_line ^ (attempt & 1)
    other = 1 - preferred

    def faulted(line):
        return bool(local_fault[line] or remote_fault[line])

    if faulted(preferred) and not faulted(other):
        return other
    return preferred


def random_request(rng):
    return dict(feed=rng.randrange(FEEDS), seq=rng.getrandbits(64), count=rng.getrandbits(16),
                attempt=rng.randrange(16))


def corner_request(rng, index):
    """Requests at the ends of the sequence, count and checksum ranges."""
    seq = [0, (1 << 64) - 1, 0x8000000000000000, rng.getrandbits(64)][index % 4]
    count = [1, 0xFFFF, 0, rng.getrandbits(16)][(index // 4) % 4]
    return dict(feed=index % FEEDS, seq=seq, count=count, attempt=index % 16)



def _words(data):
    return [int.from_bytes(data[i:i + 2], "big") for i in range(0, len(data), 2)]


def udp_words(settings, feed, seq, count):
    """16-bit words of the UDP checksum: pseudo-header, UDP header without checksum, payload."""
    pseudo = (settings.local_ip.to_bytes(4, "big") + settings.server_ip.to_bytes(4, "big")
              + bytes([0, 17]) + (28).to_bytes(2, "big"))
    header = (settings.local_port.to_bytes(2, "big") + settings.server_port.to_bytes(2, "big")
              + (28).to_bytes(2, "big") + bytes(2))
    payload = (settings.sessions[feed].to_bytes(10, "big") + seq.to_bytes(8, "big")
               + count.to_bytes(2, "big"))
    return _words(pseudo + header + payload)


def ip_words(settings):
    header = bytes([0x45, 0, 0, 48, 0, 0, 0x40, 0, 64, 17, 0, 0])
    addresses = settings.local_ip.to_bytes(4, "big") + settings.server_ip.to_bytes(4, "big")
    return _words(header + addresses)


def first_fold_carries(words):
    """True when folding the plain sum once more leaves a carry to add back."""
    total = sum(words)
    folded = (total & 0xFFFF) + (total >> 16)
    return folded > 0xFFFF


def folded_sum(words):
    total = sum(words)
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total
