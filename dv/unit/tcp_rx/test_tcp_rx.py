"""TCP receiver and receive buffer against the reference model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from scapy.layers.inet import ICMP, IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import ARP, Dot1Q, Ether
from scapy.packet import Raw

import rx_model
from rx_model import MASK32, RxModel

CLOCK_PS = 2560
LOCAL_IP = 0x0A000001
LOCAL_MAC = "02:00:00:00:00:01"
PEER_MAC = "02:00:00:00:00:02"
LOCAL_PORT_BASE = 40000
PEER_PORT = 9001


def watchdog(cycles):
    """Fail a test that runs past its cycle budget."""
    return cocotb.test(timeout_time=cycles * CLOCK_PS, timeout_unit="ps")


def ip_text(value):
    return ".".join(str((value >> s) & 255) for s in (24, 16, 8, 0))


def peer_ip(session):
    return 0x0A000100 + session


def read(signal):
    text = str(signal.value)
    assert all(bit in "01" for bit in text), f"{signal._name} is {text}"
    return int(text, 2)


class Bench:
    """Drives MAC beats, programs sessions and collects every output."""

    def __init__(self, dut, rx_window=65535, seed=1):
        self.dut = dut
        self.model = RxModel(LOCAL_IP, rx_window)
        self.rx_window = rx_window
        self.rng = random.Random(seed)
        self.tready_rate = 1.0
        self.ten_g = False
        self.expected = {"decisions": [], "ack_events": [], "ack_requests": [], "freezes": [],
                         "deliveries": []}
        self.expected_events = {}
        self.seen = {"decisions": [], "ack_events": [], "ack_requests": [], "freezes": [],
                     "deliveries": []}
        self.seen_events = {}
        self.window_updates = []
        self.eof_count = 0
        self.cycle = 0
        self.eof_cycles = []
        self.decision_cycles = []
        self.ack_cycles = []
        self.packet = bytearray()
        self.last_offer = None
        self.request_reads = []
        self.request_due = None
        self.busy_trace = []
        self.delivery_cycles = []

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_PS, unit="ps").start()
        for name in ("beat_valid", "beat_sof", "beat_eof", "beat_keep", "beat_data", "beat_error",
                     "session_write", "session_index", "session_state", "session_generation",
                     "session_peer_ip", "session_peer_port", "session_local_port",
                     "session_snd_scale", "session_rcv_scale", "session_mss", "session_snd_nxt",
                     "op_valid", "op_cmd", "op_session", "init_snd_iss", "init_rcv_irs",
                     "init_snd_wnd", "init_ts_recent", "rx_tready", "read_session"):
            getattr(dut, name).value = 0
        dut.local_ip.value = LOCAL_IP
        dut.rx_window.value = self.rx_window
        dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())
        for _ in range(200):
            await FallingEdge(dut.clk)
            if read(dut.ready):
                return
        raise AssertionError("initialization sweep did not end")

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if read(dut.slow_valid):
                if read(dut.slow_sof):
                    assert self.eof_count == len(self.seen["decisions"]), \
                        "next frame's first slow beat before the previous decision"
                if read(dut.slow_eof):
                    self.eof_count += 1
            if read(dut.decision_valid):
                assert self.eof_count == len(self.seen["decisions"]) + 1, \
                    "decision not after its eof beat"
                keep = read(dut.decision_keep)
                entry = (keep, read(dut.decision_reason), read(dut.decision_session)) if keep \
                    else (0, None, None)
                self.seen["decisions"].append(entry)
                self.decision_cycles.append(self.cycle)
            if read(dut.ack_event_valid):
                self.seen["ack_events"].append((read(dut.ack_event_session),
                                                read(dut.ack_event_new_data),
                                                read(dut.ack_event_dup),
                                                read(dut.ack_event_window_open)))
                self.ack_cycles.append(self.cycle)
            # The transmit side registers a request and reads rcv_nxt in the next cycle
            if self.request_due is not None:
                self.request_reads.append((self.cycle, self.request_due, read(dut.read_rcv_nxt)))
                self.request_due = None
            if read(dut.ack_request_valid):
                self.seen["ack_requests"].append((read(dut.ack_request_session),
                                                  read(dut.ack_request_immediate),
                                                  read(dut.ack_request_data),
                                                  read(dut.ack_request_duplicate)))
                if read(dut.ack_request_session) == read(dut.read_session):
                    self.request_due = read(dut.ack_request_immediate)
            self.busy_trace.append((self.cycle, read(dut.read_busy)))
            if read(dut.freeze_valid):
                self.seen["freezes"].append(read(dut.freeze_session))
            if read(dut.window_update):
                self.window_updates.append(read(dut.window_update_session))
            events = read(dut.events)
            for bit in range(32):
                if events >> bit & 1:
                    self.seen_events[bit] = self.seen_events.get(bit, 0) + 1
            self.sample_stream()

    def sample_stream(self):
        """Take the word on offer now if the tready set now lets the next edge take it."""
        dut = self.dut
        ready = int(self.rng.random() < self.tready_rate)
        dut.rx_tready.value = ready
        if not read(dut.rst_n):
            self.last_offer = None
            self.packet = bytearray()
            return
        if not read(dut.rx_tvalid):
            assert self.last_offer is None, "tvalid fell before the transfer"
            return
        offer = (read(dut.rx_tdata), read(dut.rx_tkeep), read(dut.rx_tlast), read(dut.rx_tuser))
        if self.last_offer is not None:
            assert offer == self.last_offer, "stream changed while waiting for tready"
        self.last_offer = None if ready else offer
        if not ready:
            return
        data, keep, last, user = offer
        assert keep in (1, 3, 7, 15, 31, 63, 127, 255), f"tkeep {keep:#x} not contiguous"
        assert last or keep == 255, "partial word before tlast"
        count = bin(keep).count("1")
        self.packet += data.to_bytes(8, "little")[:count]
        self.model.drained(user, count)
        if last:
            self.seen["deliveries"].append((user, bytes(self.packet)))
            self.delivery_cycles.append(self.cycle)
            self.packet = bytearray()

    async def tick(self, count=1):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def program(self, session, state=rx_model.ACTIVE, snd_iss=1000, rcv_irs=5000,
                      snd_wnd=65535, snd_nxt=None, ts_recent=0, snd_scale=0, rcv_scale=0,
                      mss=1460, activate=True):
        """Install a session the way the session table does at activation."""
        dut = self.dut
        sess = self.model.sessions[session]
        sess.state = state
        sess.peer_ip = peer_ip(session)
        sess.peer_port = PEER_PORT
        sess.local_port = LOCAL_PORT_BASE + session
        sess.snd_scale, sess.rcv_scale, sess.mss = snd_scale, rcv_scale, mss
        sess.snd_nxt = snd_iss if snd_nxt is None else snd_nxt
        if activate:
            sess.generation = (sess.generation + 1) & 15
            sess.snd_una, sess.rcv_nxt, sess.snd_wnd, sess.ts_recent = snd_iss, rcv_irs, snd_wnd, ts_recent
            sess.queued = 0
            sess.held_window = None
            self.model.remove(session)
        await FallingEdge(dut.clk)
        dut.session_write.value = 1
        dut.session_index.value = session
        dut.session_state.value = state
        dut.session_generation.value = sess.generation
        dut.session_peer_ip.value = sess.peer_ip
        dut.session_peer_port.value = sess.peer_port
        dut.session_local_port.value = sess.local_port
        dut.session_snd_scale.value = snd_scale
        dut.session_rcv_scale.value = rcv_scale
        dut.session_mss.value = mss
        dut.session_snd_nxt.value = sess.snd_nxt
        if activate:
            dut.op_valid.value = 1
            dut.op_cmd.value = 1
            dut.op_session.value = session
            dut.init_snd_iss.value = snd_iss
            dut.init_rcv_irs.value = rcv_irs
            dut.init_snd_wnd.value = snd_wnd
            dut.init_ts_recent.value = ts_recent
        await FallingEdge(dut.clk)
        dut.session_write.value = 0
        dut.op_valid.value = 0

    async def send_bytes(self, frame, error=0, gap=2):
        """Send one frame as MAC beats, error flags on the eof beat."""
        dut = self.dut
        beats = [frame[i:i + 8] for i in range(0, len(frame), 8)]
        for index, chunk in enumerate(beats):
            if self.ten_g:
                while self.rng.random() < 0.6:
                    dut.beat_valid.value = 0
                    await FallingEdge(dut.clk)
            dut.beat_valid.value = 1
            dut.beat_sof.value = int(index == 0)
            dut.beat_eof.value = int(index == len(beats) - 1)
            dut.beat_keep.value = (1 << len(chunk)) - 1
            dut.beat_data.value = int.from_bytes(chunk.ljust(8, b"\0"), "little")
            dut.beat_error.value = error if index == len(beats) - 1 else 0
            await FallingEdge(dut.clk)
        self.eof_cycles.append(self.cycle)
        dut.beat_valid.value = 0
        dut.beat_sof.value = 0
        dut.beat_eof.value = 0
        dut.beat_error.value = 0
        for _ in range(gap):
            await FallingEdge(dut.clk)

    async def send(self, frame, error=0, gap=2, no_cell=False):
        frame = bytes(frame)
        if len(frame) < 60:
            # Padding content is arbitrary on the wire, and it must stay out of the checksum
            frame = frame + bytes(self.rng.randrange(256) for _ in range(60 - len(frame)))
        out = self.model.frame(frame, bad=bool(error), no_cell=no_cell)
        self.expect(out)
        await self.send_bytes(frame, error, gap)
        return out

    def expect(self, out):
        self.expected["decisions"].append(out.decision)
        if out.ack_event is not None:
            self.expected["ack_events"].append(out.ack_event)
        self.expected["ack_requests"] += out.ack_requests
        if out.freeze is not None:
            self.expected["freezes"].append(out.freeze)
        self.expected["deliveries"] += out.deliveries
        for bit in out.events:
            self.expected_events[bit] = self.expected_events.get(bit, 0) + 1

    async def settle(self, cycles=60):
        await self.tick(cycles)
        for _ in range(3000 if self.tready_rate else 0):
            if len(self.seen["deliveries"]) >= len(self.expected["deliveries"]):
                break
            await self.tick()
        await self.tick(10)

    async def readback(self, session):
        self.dut.read_session.value = session
        await FallingEdge(self.dut.clk)
        d = self.dut
        return {"snd_una": read(d.read_snd_una), "snd_wnd": read(d.read_snd_wnd),
                "rcv_nxt": read(d.read_rcv_nxt), "ts_recent": read(d.read_ts_recent),
                "window": read(d.read_window), "busy": read(d.read_busy)}

    async def check(self, sessions=(), stream=True):
        await self.settle()
        for key in self.expected:
            if key == "deliveries" and not stream:
                continue
            seen, expected = self.seen[key], self.expected[key]
            if seen != expected:
                first = next((i for i, (a, b) in enumerate(zip(seen, expected)) if a != b),
                             min(len(seen), len(expected)))
                raise AssertionError(
                    f"{key}: {len(seen)} seen, {len(expected)} expected, first difference at "
                    f"{first}: seen {seen[first:first + 3]} expected {expected[first:first + 3]}")
        for bit in set(self.seen_events) | set(self.expected_events):
            if bit < 16:
                continue
            assert self.seen_events.get(bit, 0) == self.expected_events.get(bit, 0), \
                f"event {bit}: seen {self.seen_events.get(bit, 0)} expected {self.expected_events.get(bit, 0)}"
        for s in sessions:
            state = await self.readback(s)
            sess = self.model.sessions[s]
            want = {"snd_una": sess.snd_una, "snd_wnd": sess.snd_wnd, "rcv_nxt": sess.rcv_nxt,
                    "ts_recent": sess.ts_recent, "window": self.model.window(s)}
            for key, value in want.items():
                assert state[key] == value, f"session {s} {key}: {state[key]:#x} expected {value:#x}"


def tcp_frame(session, seq, ack, payload=b"", flags="A", window=8192, vlan=None, ts=None,
              bad_ip=False, bad_tcp=False, dport=None, dst_ip=LOCAL_IP, ip_options=False,
              fragment=False):
    eth = Ether(dst=LOCAL_MAC, src=PEER_MAC)
    if vlan is not None:
        eth = eth / Dot1Q(vlan=vlan)
    ip = IP(src=ip_text(peer_ip(session)), dst=ip_text(dst_ip), flags="DF", id=7)
    if ip_options:
        ip.options = [b"\x01\x01\x01\x00"]
    if fragment:
        ip.flags = "MF"
    options = [("NOP", None), ("NOP", None), ("Timestamp", ts)] if ts is not None else []
    tcp = TCP(sport=PEER_PORT, dport=LOCAL_PORT_BASE + session if dport is None else dport,
              seq=seq & MASK32, ack=ack & MASK32, flags=flags, window=window, options=options)
    raw = bytearray(bytes(eth / ip / tcp / Raw(payload)) if payload else bytes(eth / ip / tcp))
    base = 18 if vlan is not None else 14
    if bad_ip:
        raw[base + 10] ^= 0x01
    if bad_tcp:
        ihl = (raw[base] & 15) * 4
        raw[base + ihl + 16] ^= 0x80
    return bytes(raw)


def payload_bytes(rng, length):
    return bytes(rng.randrange(256) for _ in range(length))


@watchdog(20000)
async def test_header_layouts(dut):
    """Four header layouts, good and bad checksums, Ethernet padding."""
    bench = Bench(dut, seed=11)
    await bench.start()
    await bench.program(0, snd_iss=1000, rcv_irs=5000)
    rng = random.Random(11)
    sess = bench.model.sessions[0]
    for vlan in (None, 100):
        for ts in (None, (0x11223344, 0x55667788)):
            for length in (1, 2, 5, 6, 7, 64, 301):
                for fault in ("", "ip", "tcp"):
                    frame = tcp_frame(0, sess.rcv_nxt, sess.snd_nxt, payload_bytes(rng, length),
                                      vlan=vlan, ts=ts, bad_ip=fault == "ip",
                                      bad_tcp=fault == "tcp")
                    await bench.send(frame)
    await bench.check(sessions=[0])


@watchdog(20000)
async def test_slow_path_reasons(dut):
    """ARP, ICMP, UDP, unknown tuple, IP options, control flags and frozen sessions."""
    bench = Bench(dut, seed=12)
    await bench.start()
    for s in range(4):
        await bench.program(s, snd_iss=1000, snd_nxt=2000, rcv_irs=5000)
    await bench.program(5, state=rx_model.FROZEN_STATE, rcv_irs=5000)
    arp = Ether(dst="ff:ff:ff:ff:ff:ff", src=PEER_MAC) / ARP(psrc="10.0.1.0", pdst="10.0.0.1")
    await bench.send(arp)
    await bench.send(Ether(dst=LOCAL_MAC, src=PEER_MAC) / Dot1Q(vlan=5) / ARP())
    await bench.send(Ether(dst=LOCAL_MAC, src=PEER_MAC) / IP(src="10.0.1.0", dst="10.0.0.1") / ICMP())
    await bench.send(Ether(dst=LOCAL_MAC, src=PEER_MAC) / IP(src="10.0.1.0", dst="10.0.0.1")
                     / UDP(sport=5000, dport=9) / Raw(b"u" * 24))
    await bench.send(Ether(dst=LOCAL_MAC, src=PEER_MAC) / IPv6() / Raw(b"x" * 40))
    await bench.send(tcp_frame(0, 5000, 1500, dport=1234))
    await bench.send(tcp_frame(0, 5000, 1500, dst_ip=0x0A000002))
    await bench.send(tcp_frame(7, 5000, 1500))
    await bench.send(tcp_frame(0, 5000, 1500, ip_options=True))
    await bench.send(tcp_frame(0, 5000, 1500, fragment=True))
    await bench.send(tcp_frame(5, 5000, 1500, b"frozen"))
    await bench.send(tcp_frame(0, 5000, 1500, flags="AS"))
    await bench.send(tcp_frame(0, 5000, 1500, b"after freeze"))
    await bench.send(tcp_frame(1, 5000, 1500, flags="AR"))
    await bench.send(tcp_frame(2, 5000, 1500, flags="AF"))
    await bench.send(tcp_frame(3, 5000, 2001))
    await bench.program(0, snd_iss=1000, snd_nxt=2000, rcv_irs=5000)
    await bench.send(tcp_frame(0, 5000, 1500, flags="AU"))
    await bench.program(1, snd_iss=1000, snd_nxt=2000, rcv_irs=5000)
    await bench.send(tcp_frame(1, 5000, 1500, flags=""))
    await bench.program(2, snd_iss=1000, snd_nxt=2000, rcv_irs=5000)
    await bench.send(tcp_frame(2, 5000, 2000, b"fine"))
    await bench.check(sessions=[0, 1, 2, 3, 5])


@watchdog(20000)
async def test_bad_frame_burst(dut):
    """Runts and errored frames every two blocks, then good segments (DR-14)."""
    bench = Bench(dut, seed=13)
    await bench.start()
    await bench.program(0, rcv_irs=100)
    rng = random.Random(13)
    sess = bench.model.sessions[0]
    for round_index in range(6):
        for _ in range(10):
            await bench.send(bytes(rng.randrange(256) for _ in range(8)), error=2, gap=1)
        for error in (1, 8, 4):
            frame = tcp_frame(0, sess.rcv_nxt, sess.snd_nxt, payload_bytes(rng, 200))
            await bench.send(frame, error=error, gap=round_index % 2)
        for _ in range(3):
            frame = tcp_frame(0, sess.rcv_nxt, sess.snd_nxt, payload_bytes(rng, 40 + 90 * round_index))
            await bench.send(frame, gap=2)
            await bench.send(bytes(rng.randrange(256) for _ in range(16)), error=8, gap=0)
    await bench.check(sessions=[0])


@watchdog(30000)
async def test_ack_processing(dut):
    """snd_una, snd_wnd at send scale 0 and 14, duplicates and sequence wrap."""
    bench = Bench(dut, seed=14)
    await bench.start()
    await bench.program(0, snd_iss=0xFFFFFF00, snd_nxt=0x00000200, rcv_irs=0xFFFFFFF0,
                        snd_wnd=4096, snd_scale=0)
    await bench.program(1, snd_iss=0x7FFFFF00, snd_nxt=0x80000100, rcv_irs=10, snd_wnd=1 << 20,
                        snd_scale=14)
    for s in (0, 1):
        sess = bench.model.sessions[s]
        una = sess.snd_una
        for step, ack in enumerate((una + 0x80, una + 0x80, una + 0x80, una + 0x100, una + 0x50,
                                    una + 0x200, una + 0x200)):
            window = 1024 + 16 * step if step != 2 else 1024 + 16
            await bench.send(tcp_frame(s, sess.rcv_nxt, ack, window=window))
        await bench.send(tcp_frame(s, sess.rcv_nxt, sess.snd_nxt, window=3))
        await bench.send(tcp_frame(s, sess.rcv_nxt, sess.snd_nxt, window=3))
        await bench.send(tcp_frame(s, sess.rcv_nxt, sess.snd_nxt, b"wrap" * 10,
                                   ts=(0xFFFFFFFE, 1)))
        await bench.send(tcp_frame(s, sess.rcv_nxt, sess.snd_nxt, b"more" * 10, ts=(3, 1)))
    await bench.check(sessions=[0, 1])


@watchdog(200000)
async def test_in_order_backpressure(dut):
    """In-order segments of eight sessions under random tready, both speeds."""
    bench = Bench(dut, seed=15)
    await bench.start()
    bench.tready_rate = 0.4
    rng = random.Random(15)
    for s in range(8):
        await bench.program(s, rcv_irs=rng.randrange(1 << 32), snd_iss=1000, snd_nxt=1000)
    for index in range(120):
        bench.ten_g = index >= 60
        s = rng.randrange(8)
        sess = bench.model.sessions[s]
        length = rng.choice([1, 7, 8, 9, 63, 64, 65, 128, 129, 500, 1024, 1460])
        vlan = rng.choice([None, 7])
        ts = rng.choice([None, (index, 0)])
        if ts is not None:
            length = min(length, 1448)
        frame = tcp_frame(s, sess.rcv_nxt, sess.snd_nxt, payload_bytes(rng, length), vlan=vlan, ts=ts)
        await bench.send(frame, gap=rng.choice([2, 3, 8]))
        while sum(x.queued for x in bench.model.sessions) > 12000:
            await bench.tick(20)
    await bench.check(sessions=list(range(8)))


@watchdog(60000)
async def test_out_of_order(dut):
    """Held segments delivered when the gap fills; the ninth is dropped."""
    bench = Bench(dut, seed=16)
    await bench.start()
    await bench.program(0, rcv_irs=0xFFFFFC00)
    await bench.program(1, rcv_irs=7000)
    rng = random.Random(16)
    s0 = bench.model.sessions[0]
    base = s0.rcv_nxt
    data = payload_bytes(rng, 2000)

    def piece(start, end):
        return tcp_frame(0, base + start, s0.snd_nxt, data[start:end])

    await bench.send(piece(300, 400))
    await bench.send(piece(100, 200))
    await bench.send(piece(500, 650))
    await bench.send(piece(150, 250))
    await bench.send(piece(700, 800))
    await bench.send(piece(900, 1000))
    await bench.send(piece(1100, 1200))
    await bench.send(tcp_frame(1, 7100, 1000, b"other session hold"))
    await bench.send(piece(1300, 1400))
    await bench.send(piece(1500, 1600))
    await bench.send(piece(1700, 1800))
    await bench.send(piece(0, 120))
    await bench.send(piece(120, 350))
    await bench.send(piece(350, 1000))
    await bench.send(piece(1000, 1310))
    await bench.send(piece(1310, 2000))
    await bench.send(tcp_frame(1, 7000, 1000, b"x" * 100))
    await bench.send(tcp_frame(1, 7000, 1000, b"x" * 100))
    await bench.check(sessions=[0, 1])


@watchdog(60000)
async def test_window_and_full_buffer(dut):
    """Advertised window at receive scale 0 and 14, full buffer and window updates."""
    bench = Bench(dut, seed=17, rx_window=40000)
    await bench.start()
    bench.tready_rate = 0.0
    await bench.program(0, rcv_irs=1000, rcv_scale=0, mss=1000)
    await bench.program(1, rcv_irs=2000, rcv_scale=14, mss=1000)
    rng = random.Random(17)
    edges = {0: [], 1: []}

    async def log_edges():
        for s in (0, 1):
            state = await bench.readback(s)
            edges[s].append(state["rcv_nxt"] + (state["window"] << (0 if s == 0 else 14)))

    await log_edges()
    s0, s1 = bench.model.sessions[0], bench.model.sessions[1]
    await bench.send(tcp_frame(1, s1.rcv_nxt + 1024, 1000, payload_bytes(rng, 1024)))
    for index in range(7):
        await bench.send(tcp_frame(0, s0.rcv_nxt, 1000, payload_bytes(rng, 1024)))
        await bench.send(tcp_frame(1, s1.rcv_nxt, 1000, payload_bytes(rng, 1024)))
        await log_edges()
    await bench.send(tcp_frame(0, s0.rcv_nxt, 1000, payload_bytes(rng, 1024)))
    await log_edges()
    await bench.check(sessions=[0, 1], stream=False)
    # Sixteen segments of eight cells fill the buffer
    await bench.send(tcp_frame(0, s0.rcv_nxt, 1000, payload_bytes(rng, 1024)), no_cell=True)
    await bench.check(sessions=[0, 1], stream=False)
    for s in (0, 1):
        for before, after in zip(edges[s], edges[s][1:]):
            assert rx_model.serial_diff(after, before) > -(1 << (0 if s == 0 else 14)), \
                f"session {s} right edge moved left from {before:#x} to {after:#x}"
    bench.tready_rate = 1.0
    await bench.settle()
    assert 0 in bench.window_updates and 1 in bench.window_updates, bench.window_updates
    await bench.send(tcp_frame(0, s0.rcv_nxt, 1000, payload_bytes(rng, 1024)))
    await bench.check(sessions=[0, 1])
    for s in (0, 1):
        assert (await bench.readback(s))["busy"] == 0


@watchdog(20000)
async def test_latency(dut):
    """Cycles from the eof beat to the slow decision and to the ACK event."""
    bench = Bench(dut, seed=18)
    await bench.start()
    await bench.program(0, rcv_irs=100)
    await bench.send(tcp_frame(0, 100, 1000, b"latency"))
    await bench.check(sessions=[0])
    decision = bench.decision_cycles[0] - bench.eof_cycles[0]
    ack = bench.ack_cycles[0] - bench.eof_cycles[0]
    dut._log.info("eof beat to decision %d cycles, to ACK event %d cycles", decision, ack)
    assert decision == 6 and ack == 6, (decision, ack)


@watchdog(400000)
async def test_random_traffic(dut):
    """Random mix of segment kinds, ACKs, bad and slow frames on six sessions."""
    bench = Bench(dut, seed=19)
    await bench.start()
    bench.tready_rate = 0.6
    rng = random.Random(19)
    sessions = [0, 1, 2, 3, 30, 31]
    for s in sessions:
        await bench.program(s, snd_iss=rng.randrange(1 << 32), rcv_irs=rng.randrange(1 << 32),
                            snd_scale=rng.choice([0, 7, 14]))
        sess = bench.model.sessions[s]
        sess.snd_nxt = (sess.snd_una + 50000) & MASK32
        await bench.program(s, snd_nxt=sess.snd_nxt, activate=False,
                            snd_scale=sess.snd_scale)
    for index in range(400):
        bench.ten_g = rng.random() < 0.3
        s = rng.choice(sessions)
        sess = bench.model.sessions[s]
        kind = rng.choices(["in", "ooo", "old", "overlap", "ack", "bad", "slow", "remove"],
                           [40, 15, 8, 8, 12, 8, 5, 1])[0]
        ack = (sess.snd_una + rng.choice([0, 0, 1, 100, 1000])) & MASK32
        window = rng.randrange(1 << 16)
        vlan = rng.choice([None, 9])
        ts = rng.choice([None, (rng.randrange(1 << 32), 5)])
        gap = rng.choice([0, 1, 2, 5])
        if kind == "in":
            frame = tcp_frame(s, sess.rcv_nxt, ack, payload_bytes(rng, rng.randrange(1, 600)),
                              window=window, vlan=vlan, ts=ts)
        elif kind == "ooo":
            frame = tcp_frame(s, sess.rcv_nxt + rng.randrange(1, 2000), ack,
                              payload_bytes(rng, rng.randrange(1, 256)), window=window, vlan=vlan)
        elif kind == "old":
            frame = tcp_frame(s, sess.rcv_nxt - rng.randrange(50, 400), ack,
                              payload_bytes(rng, rng.randrange(1, 50)), window=window)
        elif kind == "overlap":
            frame = tcp_frame(s, sess.rcv_nxt - rng.randrange(1, 40), ack,
                              payload_bytes(rng, rng.randrange(41, 300)), window=window, ts=ts)
        elif kind == "ack":
            frame = tcp_frame(s, sess.rcv_nxt, ack, window=window, vlan=vlan, ts=ts)
        elif kind == "bad":
            frame = tcp_frame(s, sess.rcv_nxt, ack, payload_bytes(rng, rng.randrange(0, 300)))
            await bench.send(frame, error=rng.choice([1, 2, 4, 8]), gap=gap)
            continue
        elif kind == "slow":
            frame = Ether(dst=LOCAL_MAC, src=PEER_MAC) / IP(src="10.0.1.0", dst="10.0.0.1") / ICMP()
        else:
            bench.dut.op_valid.value = 1
            bench.dut.op_cmd.value = 4
            bench.dut.op_session.value = s
            await bench.tick()
            bench.dut.op_valid.value = 0
            bench.model.remove(s)
            continue
        await bench.send(frame, gap=gap)
        for _ in range(500):
            if sum(x.queued for x in bench.model.sessions) <= 6000:
                break
            await bench.tick(20)
        else:
            await bench.check()
    await bench.check(sessions=sessions)


@watchdog(60000)
async def test_reset_mid_traffic(dut):
    """Reset with payload queued and a frame on the wire, then traffic from a clean state."""
    bench = Bench(dut, seed=20)
    await bench.start()
    bench.tready_rate = 0.0
    rng = random.Random(20)
    await bench.program(4, rcv_irs=300)
    s4 = bench.model.sessions[4]
    for _ in range(3):
        await bench.send(tcp_frame(4, s4.rcv_nxt, 1000, payload_bytes(rng, 500)))
    await bench.send(tcp_frame(4, s4.rcv_nxt + 900, 1000, payload_bytes(rng, 100)))
    frame = tcp_frame(4, s4.rcv_nxt, 1000, payload_bytes(rng, 700))
    sender = cocotb.start_soon(bench.send_bytes(frame))
    await bench.tick(30)
    assert read(dut.rx_tvalid)
    dut.rst_n.value = 0
    await bench.tick()
    assert not read(dut.rx_tvalid) and not read(dut.decision_valid) and not read(dut.ready)
    await sender
    await bench.tick(2)
    # Fresh bench state for the second life
    bench.model = RxModel(LOCAL_IP, bench.rx_window)
    for key in bench.expected:
        bench.expected[key] = []
        bench.seen[key] = []
    bench.expected_events, bench.seen_events = {}, {}
    bench.eof_count = 0
    bench.tready_rate = 1.0

    # A frame from the first cycle after reset: every session is FREE again
    dut.rst_n.value = 1
    await bench.send(tcp_frame(4, 300, 1000, b"stale"))
    assert not read(dut.rx_tvalid)
    state = await bench.readback(4)
    assert state["rcv_nxt"] == 0 and state["busy"] == 0
    for _ in range(200):
        await bench.tick()
        if read(dut.ready):
            break
    await bench.program(4, rcv_irs=7000)
    s4 = bench.model.sessions[4]
    for _ in range(4):
        await bench.send(tcp_frame(4, s4.rcv_nxt, 1000, payload_bytes(rng, 333)))
    await bench.check(sessions=[4])


@watchdog(30000)
async def test_generation_change(dut):
    """A session activated again while its segment arrives sends that segment to the host."""
    bench = Bench(dut, seed=22)
    await bench.start()
    await bench.program(6, rcv_irs=100)
    frame = bytes(tcp_frame(6, 100, 1000, b"z" * 400))
    sender = cocotb.start_soon(bench.send_bytes(frame))
    await bench.tick(40)
    await bench.program(6, rcv_irs=900)
    await sender
    bench.expected["decisions"].append((1, rx_model.UNKNOWN_TUPLE, 0))
    bench.expected_events[rx_model.EV_SLOW] = 1
    await bench.send(tcp_frame(6, 900, 1000, b"after"))
    await bench.check(sessions=[6])


@watchdog(30000)
async def test_window_edge(dut):
    """A segment that ends exactly at the right edge is taken, one byte more is not."""
    bench = Bench(dut, seed=23, rx_window=3000)
    await bench.start()
    bench.tready_rate = 0.0
    await bench.program(8, rcv_irs=0xFFFFFA00)
    rng = random.Random(23)
    s8 = bench.model.sessions[8]
    for length in (1460, 1460, 81):
        await bench.send(tcp_frame(8, s8.rcv_nxt, 1000, payload_bytes(rng, length)))
    await bench.send(tcp_frame(8, s8.rcv_nxt, 1000, payload_bytes(rng, 80)))
    assert bench.model.avail(8) == 0
    await bench.send(tcp_frame(8, s8.rcv_nxt, 1000, payload_bytes(rng, 1)))
    assert bench.expected_events[rx_model.EV_OLD_DROP] == 2
    await bench.check(sessions=[8], stream=False)
    bench.tready_rate = 1.0
    await bench.check(sessions=[8])


@watchdog(30000)
async def test_gap_fill_chain(dut):
    """Seven held segments are handed back without further frames, each with an immediate ACK request."""
    bench = Bench(dut, seed=24, rx_window=8192)
    await bench.start()
    bench.tready_rate = 0.0
    await bench.program(0, rcv_irs=0xFFFFF000)
    dut.read_session.value = 0
    rng = random.Random(24)
    s0 = bench.model.sessions[0]
    base = s0.rcv_nxt
    payloads = [payload_bytes(rng, 500) for _ in range(8)]
    frames = [tcp_frame(0, base + 500 * n, s0.snd_nxt, payloads[n]) for n in range(8)]
    for frame in frames[1:]:
        await bench.send(frame)
    await bench.tick(40)
    start = bench.cycle
    await bench.send(frames[0], gap=0)
    eof = bench.eof_cycles[-1]

    # nothing else arrives while the held segments go back
    await bench.tick(80)
    final = (base + 4000) & MASK32
    reads = [r for r in bench.request_reads if r[0] > start]
    assert reads, "no ACK request after the gap filled"
    assert all(immediate for _, immediate, _ in reads), reads
    assert reads[-1][2] == final, \
        f"last ACK request reads rcv_nxt {reads[-1][2]:#x}, expected {final:#x} ({reads})"
    assert reads[-1][0] - eof <= 8 * 6, f"hand-back took {reads[-1][0] - eof} cycles after the eof beat"
    state = await bench.readback(0)
    assert state["rcv_nxt"] == final, f"rcv_nxt {state['rcv_nxt']:#x}"
    assert state["window"] == 8192 - 4000, state["window"]
    await bench.check(sessions=[0], stream=False)
    bench.tready_rate = 1.0
    await bench.check(sessions=[0])


@watchdog(30000)
async def test_ts_recent(dut):
    """ts_recent follows segments that start at rcv_nxt only, whatever becomes of their data."""
    bench = Bench(dut, seed=25, rx_window=1500)
    await bench.start()
    bench.tready_rate = 0.0
    await bench.program(3, rcv_irs=0xFFFFFF80, ts_recent=7)
    rng = random.Random(25)
    s3 = bench.model.sessions[3]
    ack = s3.snd_nxt
    cases = [
        (0, 100, 111),      # in order
        (-50, 250, 222),    # trimmed at the front, so it starts before rcv_nxt
        (0, 0, 333),        # pure ACK at rcv_nxt
        (900, 100, 444),    # held out of order
        (0, 1300, 555),     # at rcv_nxt but past the window, dropped
        (-1, 0, 666),       # pure ACK below rcv_nxt
    ]
    for offset, length, tsval in cases:
        await bench.send(tcp_frame(3, s3.rcv_nxt + offset, ack, payload_bytes(rng, length),
                                   ts=(tsval, 5)))
        await bench.tick(12)
        assert (await bench.readback(3))["ts_recent"] == s3.ts_recent, \
            f"TSval {tsval}: ts_recent {(await bench.readback(3))['ts_recent']}, expected {s3.ts_recent}"
    assert s3.ts_recent == 555
    await bench.check(sessions=[3], stream=False)
    bench.tready_rate = 1.0
    await bench.check(sessions=[3])


@watchdog(30000)
async def test_busy_for_remove(dut):
    """Busy covers a segment from its state check until its payload, and the held one it frees, leave the stream."""
    bench = Bench(dut, seed=26)
    await bench.start()
    bench.tready_rate = 0.0
    await bench.program(5, rcv_irs=0x7FFFFF00)
    dut.read_session.value = 5
    rng = random.Random(26)
    s5 = bench.model.sessions[5]
    base = s5.rcv_nxt
    await bench.send(tcp_frame(5, base + 8, s5.snd_nxt, payload_bytes(rng, 300)))
    await bench.tick(20)
    assert not read(dut.read_busy), "a held segment alone holds up a remove"

    bench.tready_rate = 1.0
    await bench.tick(5)
    await bench.send(tcp_frame(5, base, s5.snd_nxt, payload_bytes(rng, 8)), gap=0)
    await bench.tick(60)
    assert len(bench.delivery_cycles) == 2, bench.delivery_cycles
    request = bench.request_reads[-2][0] - 1
    state_check = request - 1
    window = [(cycle, busy) for cycle, busy in bench.busy_trace
              if state_check <= cycle <= bench.delivery_cycles[-1]]
    idle = [cycle for cycle, busy in window if not busy]
    assert not idle, f"busy low in cycles {idle} between the state check ({state_check}) and the last word " \
                     f"({bench.delivery_cycles[-1]})"
    assert not read(dut.read_busy), "busy after the payload left"
    await bench.check(sessions=[5])
