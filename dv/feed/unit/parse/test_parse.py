"""Both line parsers against the model: requests, payload words, verdicts, host decisions."""

import random
import struct
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import parse_model as model
from parse_model import (ERROR_CODE, ERROR_CRC, ERROR_OVERSIZE, ERROR_RUNT, EVENT_NAMES,
                         KIND_DATA, ROUTE_CUT, ROUTE_DROP, ROUTE_STORE, build, mold)

CLOCK_NS = 2.56
LINES = 2
ROUTE_WAIT_MAX = 12
HOST_WAIT_MAX = 4
TEN_G_SLOTS = (0, 2)
TAG = 100


def watchdog(cycles):
    """Fail a test that runs past its cycle budget."""
    return cocotb.test(timeout_time=int(cycles * CLOCK_NS), timeout_unit="ns")


def bits(signal, line, width):
    """One line's slice of a harness vector, which must hold only 0 and 1."""
    text = str(signal.value)
    low = len(text) - (line + 1) * width
    piece = text[low:low + width]
    assert all(bit in "01" for bit in piece), f"{signal._name}[{line}] is {piece}"
    return int(piece, 2)


@dataclass
class Frame:
    data: bytes
    errors: int = 0
    gap: int = 1
    orphan: bool = False
    expected: model.Expected = None
    beat_cycles: list = field(default_factory=list)
    count_beat: int = None
    beat_count: int = 0
    route: int = None
    answer_cycle: int = None
    verdict_cycle: int = None
    out_cycles: list = field(default_factory=list)

    def beats(self, rng):
        """MAC beats: sof, eof, keep, data, flags. Lanes above keep hold junk."""
        data = self.data
        count = max(1, (len(data) + 7) // 8)
        result = []
        for position in range(count):
            chunk = data[8 * position:8 * position + 8]
            junk = bytes(rng.randrange(256) for _ in range(8 - len(chunk)))
            last = position == count - 1
            result.append((int(position == 0 and not self.orphan), int(last),
                           (1 << len(chunk)) - 1, int.from_bytes(chunk + junk, "little"),
                           self.errors if last else 0))
        return result

    @property
    def eof_cycle(self):
        return self.beat_cycles[-1]


class Line:
    """Stimulus and expectations of one line."""

    def __init__(self, bench, index):
        self.bench = bench
        self.index = index
        self.queue = deque()
        self.current = None
        self.current_beats = []
        self.idle = 0
        self.requests = deque()
        self.hosts = deque()
        self.verdicts = deque()
        self.packets = {ROUTE_CUT: deque(), ROUTE_STORE: deque()}
        self.assembly = {ROUTE_CUT: None, ROUTE_STORE: None}
        self.answers = deque()
        self.last_due = -1
        self.last_out = -1
        self.events_expected = dict.fromkeys(EVENT_NAMES, 0)
        self.events_seen = dict.fromkeys(EVENT_NAMES, 0)
        self.done = []

    def send(self, data, errors=0, gap=1, orphan=False):
        self.queue.append(Frame(bytes(data), errors, gap, orphan))

    def busy(self):
        return bool(self.queue or self.current or self.requests or self.hosts or self.verdicts
                    or self.answers)

    # Stimulus
    def next_beat(self, cycle):
        """The beat to drive in this cycle, or None."""
        if self.bench.ten_g and cycle % 5 not in TEN_G_SLOTS:
            return None
        if self.current is None:
            if not self.queue:
                return None
            if self.idle < self.queue[0].gap:
                self.idle += 1
                return None
            self.idle = 0
            self.start_frame(self.queue.popleft())
        frame = self.current
        beat = self.current_beats.pop(0)
        frame.beat_cycles.append(cycle)
        if not self.current_beats:
            self.current = None
        return beat

    def start_frame(self, frame):
        bench = self.bench
        self.current = frame
        self.current_beats = frame.beats(bench.rng)
        frame.beat_count = len(self.current_beats)
        if frame.orphan:
            frame.expected = model.Expected(host_keep=False)
        else:
            frame.expected = model.expect(frame.data, frame.errors, bench.config, self.index)
            offset = 18 if frame.data[12:14] == b"\x81\x00" else 14
            frame.count_beat = (offset + 47) // 8
            if frame.expected.request is not None:
                self.requests.append(frame)
        self.hosts.append(frame)
        for name, value in frame.expected.events.items():
            self.events_expected[name] += value

    # Checks
    def sample(self, cycle):
        dut = self.bench.dut
        line = self.index
        fail = self.bench.fail

        if bits(dut.request_valid, line, 1):
            seen = (bits(dut.request_feed, line, 3), bits(dut.request_answer, line, 1),
                    bits(dut.request_session_ok, line, 1), bits(dut.request_kind, line, 2),
                    bits(dut.request_seq, line, 64), bits(dut.request_count, line, 16),
                    bits(dut.request_length, line, 11))
            if not self.requests:
                fail(f"line {line}: unexpected route request {seen}")
            else:
                frame = self.requests.popleft()
                if seen != frame.expected.request:
                    fail(f"line {line}: request {seen}, expected {frame.expected.request}")
                count_cycle = frame.beat_cycles[frame.count_beat]
                if cycle != count_cycle + 1:
                    fail(f"line {line}: request {cycle - count_cycle} cycles after the count")
                self.answer(frame, cycle)

        if bits(dut.host_valid, line, 1):
            keep = bits(dut.host_keep, line, 1)
            if not self.hosts:
                fail(f"line {line}: unexpected host decision")
            else:
                frame = self.hosts.popleft()
                if len(frame.beat_cycles) < frame.beat_count:
                    fail(f"line {line}: host decision before the frame end")
                elif cycle - frame.eof_cycle > HOST_WAIT_MAX:
                    fail(f"line {line}: host decision {cycle - frame.eof_cycle} cycles late")
                if keep != frame.expected.host_keep:
                    fail(f"line {line}: host keep {keep} for a frame of {len(frame.data)} bytes, "
                         f"expected {int(frame.expected.host_keep)}")
                self.done.append(frame)

        for route, prefix in ((ROUTE_CUT, "out"), (ROUTE_STORE, "store")):
            if bits(getattr(dut, f"{prefix}_valid"), line, 1):
                self.word(route, prefix, cycle)

        if bits(dut.verdict_valid, line, 1):
            good = bits(dut.verdict_good, line, 1)
            if not self.verdicts:
                fail(f"line {line}: unexpected verdict")
            else:
                frame = self.verdicts.popleft()
                frame.verdict_cycle = cycle
                if good != frame.expected.good:
                    fail(f"line {line}: verdict {good}, expected {int(frame.expected.good)}")
                if frame.route != ROUTE_DROP and (not frame.out_cycles
                                                  or frame.out_cycles[-1] != cycle):
                    fail(f"line {line}: verdict not with the last word")
                if frame.route == ROUTE_DROP and cycle > self.drop_bound(frame):
                    fail(f"line {line}: dropped packet's verdict at {cycle}, "
                         f"bound {self.drop_bound(frame)}")
                self.last_out = cycle

        value = bits(dut.events, line, 5)
        for bit, name in enumerate(EVENT_NAMES):
            self.events_seen[name] += value >> bit & 1

    def drop_bound(self, frame):
        """Latest cycle for a dropped packet's verdict: its words leave unseen."""
        words = (len(frame.expected.payload) + 7) // 8
        out = -1
        for word in range(words):
            out = self.word_bound(frame, word, out)
        return out

    def word_bound(self, frame, word, previous):
        """Latest cycle at which word number word may leave."""
        payload = frame.expected.payload
        offset = 18 if frame.data[12:14] == b"\x81\x00" else 14
        last_byte = min(8 * word + 7, len(payload) - 1)
        complete = frame.beat_cycles[(offset + 28 + last_byte) // 8]
        bound = complete + 2
        if word == 0:
            bound = max(bound, frame.answer_cycle + 1, self.last_out + 1)
        else:
            bound = max(bound, previous + 1)
        if 8 * word + 8 >= len(payload):
            bound = max(bound, frame.eof_cycle + 3)
        return bound

    def word(self, route, prefix, cycle):
        dut = self.bench.dut
        line = self.index
        fail = self.bench.fail
        sop = bits(getattr(dut, f"{prefix}_sop"), line, 1)
        eop = bits(getattr(dut, f"{prefix}_eop"), line, 1)
        last_lane = bits(getattr(dut, f"{prefix}_last_lane"), line, 3)
        good = bits(getattr(dut, f"{prefix}_good"), line, 1)
        data = bits(getattr(dut, f"{prefix}_data"), line, 64).to_bytes(8, "little")
        assembly = self.assembly[route]
        if sop:
            if assembly is not None:
                fail(f"line {line}: {prefix} sop inside a packet")
            if not self.packets[route]:
                fail(f"line {line}: {prefix} packet without a {prefix} route")
                return
            assembly = [self.packets[route].popleft(), bytearray()]
            self.assembly[route] = assembly
        elif assembly is None:
            fail(f"line {line}: {prefix} word outside a packet")
            return
        frame, collected = assembly
        index = len(frame.out_cycles)
        previous = frame.out_cycles[-1] if frame.out_cycles else None
        bound = self.word_bound(frame, index, previous)
        if cycle > bound:
            fail(f"line {line}: {prefix} word {index} at {cycle}, bound {bound}")
        frame.out_cycles.append(cycle)
        if eop:
            collected += data[:last_lane + 1]
            if any(data[last_lane + 1:]):
                fail(f"line {line}: {prefix} bytes above the last lane are not zero")
            if not bits(dut.verdict_valid, line, 1):
                fail(f"line {line}: {prefix} eop without a verdict")
            if bytes(collected) != frame.expected.payload:
                fail(f"line {line}: {prefix} payload of {len(collected)} bytes differs from the "
                     f"expected {len(frame.expected.payload)}")
            if good != frame.expected.good:
                fail(f"line {line}: {prefix} eop good {good}, expected {int(frame.expected.good)}")
            self.assembly[route] = None
        else:
            collected += data
            if good:
                fail(f"line {line}: {prefix} good set before the last word")

    def answer(self, frame, cycle):
        bench = self.bench
        if frame.expected.request[3] != KIND_DATA:
            route = ROUTE_DROP
        else:
            route = bench.rng.choices((ROUTE_CUT, ROUTE_STORE, ROUTE_DROP),
                                      bench.route_weights)[0]
        due = max(cycle + bench.route_wait(), self.last_due + 1)
        assert due - cycle <= ROUTE_WAIT_MAX
        self.last_due = due
        frame.route = route
        frame.answer_cycle = due
        self.answers.append((due, route))
        self.verdicts.append(frame)
        if route != ROUTE_DROP:
            self.packets[route].append(frame)

    def next_answer(self, cycle):
        if self.answers and self.answers[0][0] == cycle:
            return self.answers.popleft()[1]
        return None

    def reset(self):
        """Forget everything in flight, as a reset does."""
        self.requests.clear()
        self.verdicts.clear()
        self.answers.clear()
        self.last_due = -1
        self.last_out = -1
        for route in self.packets:
            self.packets[route].clear()
            self.assembly[route] = None
        self.hosts.clear()

    def check_end(self):
        fail = self.bench.fail
        if self.events_seen != self.events_expected:
            fail(f"line {self.index}: events {self.events_seen}, expected {self.events_expected}")
        for route in self.packets:
            if self.packets[route] or self.assembly[route]:
                fail(f"line {self.index}: packets of route {route} never sent")


class Bench:
    """Drives both lines cycle by cycle and checks what comes out."""

    def __init__(self, dut, seed, ten_g=False, route_weights=(2, 2, 1), route_wait=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ten_g = ten_g
        self.route_weights = route_weights
        self.route_wait = route_wait or (lambda: self.rng.randint(1, ROUTE_WAIT_MAX))
        self.config = model.default_config()
        self.lines = [Line(self, line) for line in range(LINES)]
        self.cycle = 0
        self.errors = []
        self.in_reset = True

    def fail(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        config = self.config
        dut.local_ip.value = config.local_ip
        dut.local_port.value = config.local_port
        group = port = session = 0
        for feed in reversed(range(model.FEEDS)):
            for line in reversed(range(LINES)):
                group = group << 32 | config.group[feed][line]
                port = port << 16 | config.port[feed][line]
            session = session << 80 | int.from_bytes(config.session[feed], "big")
        dut.group.value = group
        dut.port.value = port
        dut.session.value = session
        self.idle_inputs()
        dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False

    def idle_inputs(self):
        dut = self.dut
        for name in ("beat_valid", "beat_sof", "beat_eof", "beat_keep", "beat_data",
                     "beat_error", "route_valid", "route_route"):
            getattr(dut, name).value = 0

    async def step(self):
        """One cycle: check the outputs, then drive the next inputs."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        if self.in_reset:
            for name in ("request_valid", "verdict_valid", "out_valid", "store_valid",
                         "host_valid", "events"):
                if int(getattr(dut, name).value):
                    self.fail(f"{name} during reset")
            return
        for line in self.lines:
            line.sample(self.cycle)
        self.drive()

    def drive(self):
        dut = self.dut
        valid = sof = eof = keep = data = error = route_valid = route_route = 0
        for line in self.lines:
            beat = line.next_beat(self.cycle)
            if beat is not None:
                valid |= 1 << line.index
                sof |= beat[0] << line.index
                eof |= beat[1] << line.index
                keep |= beat[2] << (8 * line.index)
                data |= beat[3] << (64 * line.index)
                error |= beat[4] << (4 * line.index)
            route = line.next_answer(self.cycle)
            if route is not None:
                route_valid |= 1 << line.index
                route_route |= route << (2 * line.index)
        dut.beat_valid.value = valid
        dut.beat_sof.value = sof
        dut.beat_eof.value = eof
        dut.beat_keep.value = keep
        dut.beat_data.value = data
        dut.beat_error.value = error
        dut.route_valid.value = route_valid
        dut.route_route.value = route_route

    async def reset(self, cycles=3):
        """Reset in mid-traffic; the rest of any frame on the wire comes as an orphan."""
        dut = self.dut
        dut.rst_n.value = 0
        self.in_reset = True
        self.idle_inputs()
        for line in self.lines:
            line.reset()
            if line.current is not None:
                frame = line.current
                remainder = line.current_beats
                line.current = None
                line.current_beats = []
                tail = Frame(b"", frame.errors, 0, orphan=True)
                tail.beats = lambda rng, beats=remainder: list(beats)
                line.queue.appendleft(tail)
        for _ in range(cycles):
            await self.step()
        dut.rst_n.value = 1
        self.in_reset = False
        self.drive()

    async def run(self, limit=200000):
        for _ in range(limit):
            await self.step()
            if not any(line.busy() for line in self.lines):
                break
        else:
            self.fail("traffic did not drain")
        for _ in range(20):
            await self.step()
        for line in self.lines:
            line.check_end()
            routes = [frame.route for frame in line.done if frame.route is not None]
            self.dut._log.info(
                f"line {line.index}: {len(line.done)} frames, {len(routes)} requests "
                f"({routes.count(ROUTE_CUT)} cut, {routes.count(ROUTE_STORE)} stored), "
                f"{sum(frame.expected.host_keep for frame in line.done)} to host, "
                f"{sum(not frame.expected.good for frame in line.done if frame.route is not None)}"
                f" bad verdicts, events {line.events_seen}")
        assert not self.errors, "\n".join(self.errors)


# Frames

def messages(rng, total_max=200):
    """Random message blocks that fill up to total_max bytes."""
    result = []
    size = 0
    while size + 3 <= total_max:
        length = rng.choice((1, 7, 12, 17, 25, 31, 64)) if rng.random() < 0.7 \
            else rng.randint(1, 300)
        length = min(length, total_max - size - 2)
        result.append(bytes(rng.randrange(256) for _ in range(length)))
        size += length + 2
    return result


def feed_packet(rng, config, line, feed=None, tag=None, count=None, payload_max=200,
                session=None, **faults):
    feed = rng.randrange(model.FEEDS) if feed is None else feed
    blocks = messages(rng, payload_max - 20)
    payload = mold(config.session[feed] if session is None else session,
                   rng.getrandbits(64), blocks, count)
    return build(config.group[feed][line], config.port[feed][line], payload, tag=tag, **faults)


def answer_packet(rng, config, feed, tag=None, **faults):
    payload = mold(config.session[feed], rng.getrandbits(64), messages(rng, 120))
    return build(config.local_ip, config.local_port, payload, tag=tag, **faults)


def random_frame(rng, config, line):
    """A frame of the random mix, with its MAC error flags."""
    tag = TAG if rng.random() < 0.4 else None
    choice = rng.random()
    errors = 0
    if rng.random() < 0.05:
        errors = rng.choice((ERROR_CRC, ERROR_RUNT, ERROR_OVERSIZE, ERROR_CODE))
    checksum = rng.choice(("good", "good", "zero", "bad")) if rng.random() < 0.2 else "good"
    if choice < 0.55:
        frame = feed_packet(rng, config, line, tag=tag, checksum=checksum,
                            payload_max=rng.choice((40, 120, 400, 1472)))
    elif choice < 0.60:
        frame = feed_packet(rng, config, line, tag=tag, count=rng.choice((0, 0xFFFF)))
    elif choice < 0.66:
        frame = answer_packet(rng, config, rng.randrange(model.FEEDS), tag=tag, checksum=checksum)
    elif choice < 0.69:
        frame = feed_packet(rng, config, line, tag=tag, session=b"OTHERSESSN")
    elif choice < 0.72:
        payload = mold(b"NOSUCHSESS", 5, messages(rng, 60))
        frame = build(config.local_ip, config.local_port, payload, tag=tag)
    elif choice < 0.75:
        frame = feed_packet(rng, config, 1 - line, tag=tag)
    elif choice < 0.79:
        frame = feed_packet(rng, config, line, tag=tag, ip_bad=True)
    elif choice < 0.83:
        frame = feed_packet(rng, config, line, tag=tag, payload_max=100,
                            udp_length=rng.choice((20, 27, 200)))
    elif choice < 0.86:
        whole = feed_packet(rng, config, line, tag=tag, payload_max=300)
        shortest = 66 if tag else 62
        frame = whole[:rng.randint(shortest, len(whole) - 1)] if len(whole) > shortest else whole
    elif choice < 0.89:
        frame = feed_packet(rng, config, line, tag=tag, options=True)
    elif choice < 0.92:
        frame = feed_packet(rng, config, line, tag=tag, flags=1, fragment=rng.choice((0, 8)))
    elif choice < 0.94:
        frame = model.arp_frame()
    elif choice < 0.96:
        frame = model.igmp_frame(config.group[0][line])
    elif choice < 0.98:
        frame = model.tcp_frame(config.group[1][line], config.port[1][line], b"x" * 40)
    else:
        frame = feed_packet(rng, config, line, tag=tag, ip_extra=b"pad" * 3, trailer=b"tail")
    if errors == ERROR_RUNT:
        frame = frame[:rng.randint(0, 59)]
    return frame, errors


# Tests

@watchdog(20000)
async def test_feed_packets(dut):
    """Data packets, heartbeats and session ends, tagged and untagged, on both lines."""
    bench = Bench(dut, seed=1)
    await bench.start()
    rng = bench.rng
    for line in range(LINES):
        for tag in (None, TAG):
            for feed in range(model.FEEDS):
                bench.lines[line].send(feed_packet(rng, bench.config, line, feed=feed, tag=tag))
            bench.lines[line].send(feed_packet(rng, bench.config, line, tag=tag, count=0))
            bench.lines[line].send(feed_packet(rng, bench.config, line, tag=tag, count=0xFFFF))
            bench.lines[line].send(feed_packet(rng, bench.config, line, tag=tag,
                                               payload_max=1472))
    await bench.run()


@watchdog(20000)
async def test_match_rules(dut):
    """Lowest feed wins, unicast answers by session, session mismatch, the other line's group."""
    bench = Bench(dut, seed=2)
    config = bench.config
    config.group[5][0], config.port[5][0] = config.group[2][0], config.port[2][0]
    config.session[6] = config.session[3]
    await bench.start()
    rng = bench.rng
    line = bench.lines[0]
    for tag in (None, TAG):
        line.send(feed_packet(rng, config, 0, feed=5, tag=tag))
        line.send(answer_packet(rng, config, 3, tag=tag))
        line.send(answer_packet(rng, config, 7, tag=tag, checksum="zero"))
        line.send(feed_packet(rng, config, 0, feed=4, tag=tag, session=config.session[1]))
        line.send(build(config.local_ip, config.local_port, mold(b"UNKNOWNSES", 1, [b"m"]),
                        tag=tag))
        line.send(feed_packet(rng, config, 1, feed=4, tag=tag))
        line.send(build(config.local_ip, config.local_port + 1, mold(config.session[0], 1,
                                                                      [b"m"]), tag=tag))
    await bench.run()


@watchdog(30000)
async def test_reject_reasons(dut):
    """Every reason for no route request, and frames the host must or must not see."""
    bench = Bench(dut, seed=3)
    await bench.start()
    rng = bench.rng
    config = bench.config
    line = bench.lines[1]
    for tag in (None, TAG):
        def packet(**faults):
            return feed_packet(rng, config, 1, tag=tag, payload_max=120, **faults)
        line.send(packet(ip_bad=True))
        line.send(packet(udp_length=27))
        line.send(packet(udp_length=20))
        line.send(packet(udp_length=400))
        line.send(packet(ip_length=60))
        line.send(feed_packet(rng, config, 1, tag=tag, payload_max=1472, udp_length=1481,
                              ip_length=1501, ip_extra=b"\x00"))
        line.send(packet(options=True))
        line.send(packet(flags=1))
        line.send(packet(fragment=16))
        line.send(packet(flags=2))
        line.send(packet(protocol=6))
        line.send(build(config.group[0][1] + 1, config.port[0][1], mold(config.session[0], 1,
                                                                         [b"m"]), tag=tag))
        line.send(build(config.group[0][1] + 1, config.port[0][1], mold(config.session[0], 1,
                                                                         [b"m"]), tag=tag,
                        ip_bad=True))
        line.send(model.arp_frame())
        line.send(model.igmp_frame(config.group[2][1]))
        line.send(model.icmp_frame())
        line.send(model.tcp_frame(config.group[3][1], config.port[3][1], b"t" * 30))
        for error in (ERROR_CRC, ERROR_OVERSIZE, ERROR_CODE):
            line.send(packet(), errors=error)
            line.send(model.arp_frame(), errors=error)
            line.send(packet(ip_bad=True), errors=error)
        line.send(packet()[:40], errors=ERROR_RUNT)
        line.send(b"", errors=ERROR_RUNT | ERROR_CRC)
        inner = packet()
        line.send(inner[:12] + b"\x81\x00\x00\x07" + inner[12:])
    for index in range(LINES):
        bench.lines[index].send(feed_packet(rng, config, index, payload_max=1472,
                                            trailer=bytes(700)), errors=ERROR_OVERSIZE)
    await bench.run()


@watchdog(20000)
async def test_udp_checksum(dut):
    """UDP checksum zero, good and bad, with and without padding after the UDP length."""
    bench = Bench(dut, seed=4)
    await bench.start()
    rng = bench.rng
    for line in range(LINES):
        for tag in (None, TAG):
            for checksum in ("zero", "good", "bad"):
                for payload_max in (20, 23, 26, 60, 333, 1472):
                    bench.lines[line].send(feed_packet(rng, bench.config, line, tag=tag,
                                                       checksum=checksum,
                                                       payload_max=payload_max))
                bench.lines[line].send(feed_packet(rng, bench.config, line, tag=tag,
                                                   checksum=checksum, ip_extra=b"xyz",
                                                   trailer=b"trail"))
            bench.lines[line].send(all_ones_packet(rng, bench.config, line, tag))
    await bench.run()


def all_ones_packet(rng, config, line, tag):
    """A packet whose UDP checksum comes to zero and is sent as 0xffff."""
    blocks = [bytes(rng.randrange(256) for _ in range(2 * rng.randint(1, 20)))
              for _ in range(3)] + [b"\x00\x00"]
    payload = mold(config.session[0], rng.getrandbits(64), blocks)
    frame = bytearray(build(config.group[0][line], config.port[0][line], payload, tag=tag,
                            checksum="zero"))
    offset = 18 if tag else 14
    udp_length = struct.unpack(">H", frame[offset + 24:offset + 26])[0]
    pseudo = frame[offset + 12:offset + 20] + struct.pack(">BBH", 0, 17, udp_length)
    total = model.ones_sum(bytes(pseudo + frame[offset + 20:offset + 20 + udp_length]))
    end = offset + 20 + udp_length
    frame[end - 2:end] = struct.pack(">H", 0xFFFF - total)
    frame[offset + 26:offset + 28] = b"\xff\xff"
    return bytes(frame)


@watchdog(30000)
async def test_truncated(dut):
    """Frames that end before the UDP length, at every lane, and before the count."""
    bench = Bench(dut, seed=5)
    await bench.start()
    rng = bench.rng
    config = bench.config
    for line in range(LINES):
        for tag in (None, TAG):
            whole = feed_packet(rng, config, line, tag=tag, payload_max=140)
            count_end = (66 if tag else 62)
            for cut in range(60, count_end + 18):
                bench.lines[line].send(whole[:cut])
    await bench.run()


async def back_to_back(dut, ten_g):
    bench = Bench(dut, seed=6 + ten_g, ten_g=ten_g, route_wait=lambda: ROUTE_WAIT_MAX)
    await bench.start()
    rng = bench.rng
    for line in range(LINES):
        for position in range(40):
            tag = TAG if position % 3 == 0 else None
            size = rng.choice((20, 23, 40, 1472, 700))
            bench.lines[line].send(feed_packet(rng, bench.config, line, tag=tag,
                                               payload_max=size), gap=0)
    await bench.run()


@watchdog(40000)
async def test_back_to_back_25g(dut):
    """No idle cycle between frames and the latest route answers at 25G."""
    await back_to_back(dut, ten_g=False)


@watchdog(80000)
async def test_back_to_back_10g(dut):
    """No idle beat slot between frames and the latest route answers at 10G."""
    await back_to_back(dut, ten_g=True)


@watchdog(400000)
async def test_random_25g(dut):
    """A random mix of every frame kind on both lines at 25G rhythm."""
    bench = Bench(dut, seed=8)
    await bench.start()
    rng = bench.rng
    for line in range(LINES):
        for _ in range(500):
            frame, errors = random_frame(rng, bench.config, line)
            bench.lines[line].send(frame, errors, gap=rng.choice((0, 1, 1, 2, 5)))
    await bench.run()


@watchdog(400000)
async def test_random_10g(dut):
    """The random mix at 10G rhythm, two beats in five cycles."""
    bench = Bench(dut, seed=9, ten_g=True)
    await bench.start()
    rng = bench.rng
    for line in range(LINES):
        for _ in range(200):
            frame, errors = random_frame(rng, bench.config, line)
            bench.lines[line].send(frame, errors, gap=rng.choice((0, 1, 3)))
    await bench.run()


@watchdog(60000)
async def test_reset_mid_frame(dut):
    """Reset in the middle of frames and words, and a frame in the first cycle after it."""
    bench = Bench(dut, seed=10)
    await bench.start()
    rng = bench.rng
    config = bench.config
    for round_number in range(6):
        for line in range(LINES):
            bench.lines[line].send(feed_packet(rng, config, line, payload_max=600,
                                               tag=TAG if round_number % 2 else None))
        # Cut the second frame after a varying number of its beats
        wait = 3 + 4 * round_number
        for _ in range(200):
            await bench.step()
            if not any(line.busy() for line in bench.lines):
                break
        for line in range(LINES):
            bench.lines[line].send(feed_packet(rng, config, line, payload_max=600), gap=0)
        for _ in range(wait):
            await bench.step()
        await bench.reset(cycles=1 + round_number % 3)
        for line in range(LINES):
            bench.lines[line].send(feed_packet(rng, config, line, payload_max=60), gap=0)
            for name in bench.lines[line].events_expected:
                bench.lines[line].events_expected[name] = 0
                bench.lines[line].events_seen[name] = 0
    await bench.run()
