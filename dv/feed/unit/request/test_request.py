"""Request frames, line choice, backpressure and reset of the request unit."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from request_model import Settings, check_request_frame, corner_request, expected_line, \
    first_fold_carries, folded_sum, ip_words, udp_words, \
    random_request, request_frame

CLOCK_NS = 2.56
FAULT_CASES = [(0, 0), (1, 0), (0, 1), (1, 1)]  # (local, remote) of one line


class Bench:
    """Drives requests and per-line ready, collects the frame words of each line."""

    def __init__(self, dut, rng, ready_chance=1.0):
        self.dut = dut
        self.rng = rng
        self.ready_chance = ready_chance
        self.pending = []
        self.sent = []           # (request, line it was sent on, frame bytes)
        self.words = [[], []]
        self.current = None      # request being offered or under way
        self.offered_at = None
        self.cycle = 0
        self.errors = []
        self.local_fault = [0, 0]
        self.remote_fault = [0, 0]

    def fail(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.request_valid.value = 0
        dut.request_feed.value = 0
        dut.request_seq.value = 0
        dut.request_count.value = 0
        dut.request_attempt.value = 0
        dut.tx_ready.value = 0
        self.set_faults([0, 0], [0, 0])
        for _ in range(4):
            await FallingEdge(dut.clk)
            if int(dut.request_ready.value):
                self.fail("request ready during reset")
            if int(dut.tx_valid.value):
                self.fail("frame word offered during reset")
        dut.rst_n.value = 1

    def set_faults(self, local_fault, remote_fault):
        self.local_fault = list(local_fault)
        self.remote_fault = list(remote_fault)
        self.dut.local_fault.value = local_fault[0] | local_fault[1] << 1
        self.dut.remote_fault.value = remote_fault[0] | remote_fault[1] << 1

    def read_word(self, line):
        dut = self.dut
        raw_value = (dut.tx_data_a if line == 0 else dut.tx_data_b).value
        if not raw_value.is_resolvable:
            self.fail(f"line {line}: data {raw_value}")
            return 0, 0xFF, 0
        data = int(raw_value)
        keep = int((dut.tx_keep_a if line == 0 else dut.tx_keep_b).value)
        last = (int(dut.tx_last.value) >> line) & 1
        return data, keep, last

    async def step(self):
        """One cycle: sample outputs at the falling edge, then drive this cycle's inputs."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1

        # Frame words
        valid = int(dut.tx_valid.value)
        ready = 0
        for line in range(2):
            if self.rng.random() < self.ready_chance:
                ready |= 1 << line
        dut.tx_ready.value = ready
        if valid == 3:
            self.fail("frame offered to both lines")
        for line in range(2):
            if valid >> line & 1 and ready >> line & 1:
                data, keep, last = self.read_word(line)
                if keep == 0 or keep & (keep + 1):
                    self.fail(f"line {line}: keep {keep:#04x} not contiguous from lane 0")
                if not last and keep != 0xFF:
                    self.fail(f"line {line}: partial word before the last")
                self.words[line].append((data, keep))
                if last:
                    self.finish(line)

        # Requests. Ready is a flop, so the transfer at the next edge is known now.
        if self.pending and self.current is None:
            request = self.pending[0]
            dut.request_valid.value = 1
            dut.request_feed.value = request["feed"]
            dut.request_seq.value = request["seq"]
            dut.request_count.value = request["count"]
            dut.request_attempt.value = request["attempt"]
            if int(dut.request_ready.value):
                self.current = self.pending.pop(0)
        else:
            dut.request_valid.value = 0

    def finish(self, line):
        words = self.words[line]
        self.words[line] = []
        if self.current is None:
            self.fail(f"line {line}: frame with no request taken")
            return
        self.sent.append((self.current, line, words))
        self.current = None

    async def run(self, requests, settings, faults=None, limit_per_request=200):
        """Send requests one by one, each with its own fault setting, and check every frame."""
        faults = faults or [None] * len(requests)
        for request, fault in zip(requests, faults):
            if fault is not None:
                self.set_faults(*fault)
            before = len(self.sent)
            self.pending.append(request)
            for _ in range(limit_per_request):
                await self.step()
                if len(self.sent) > before:
                    break
            else:
                self.fail(f"request {request} not sent within {limit_per_request} cycles")
                return
            _, line, words = self.sent[-1]
            self.check(settings, request, line, words)

    def check(self, settings, request, line, words):
        want_line = expected_line(settings.request_line, request["attempt"], self.local_fault,
                                  self.remote_fault)
        if line != want_line:
            self.fail(f"request {request} on line {line}, expected {want_line} "
                      f"(request line {settings.request_line}, local {self.local_fault}, "
                      f"remote {self.remote_fault})")
        expected = request_frame(settings, request["feed"], request["seq"], request["count"])
        frame = b"".join(data.to_bytes(8, "little")[:bin(keep).count("1")] for data, keep in words)
        if frame != expected:
            self.fail(f"request {request}: frame\n{frame.hex()}\nexpected\n{expected.hex()}")

        # Lanes outside keep of the last word must be zero as well
        image = b"".join(data.to_bytes(8, "little") for data, _ in words)
        padded = expected + bytes(-len(expected) % 8)
        if image != padded:
            self.fail(f"request {request}: words\n{image.hex()}\nexpected\n{padded.hex()}")
        for fault in check_request_frame(frame):
            self.fail(f"request {request}: {fault}")

    def done(self):
        assert not self.errors, "\n".join(self.errors)


@cocotb.test()
async def test_frames_random(dut):
    """Random settings and requests, VLAN off then on, random backpressure on both lines."""
    rng = random.Random(101)
    bench = Bench(dut, rng, ready_chance=0.6)
    await bench.start()
    for vlan in (0, 1):
        settings = Settings.random(rng, vlan_enable=vlan)
        settings.drive(dut)
        requests = [random_request(rng) for _ in range(120)]
        requests += [corner_request(rng, index) for index in range(32)]
        await bench.run(requests, settings)
    assert len(bench.sent) == 2 * 152
    bench.done()


@cocotb.test()
async def test_frames_checksum_corners(dut):
    """Addresses and ports of all ones and all zeros push both checksums to their folds."""
    rng = random.Random(102)
    bench = Bench(dut, rng)
    await bench.start()
    for ones in (0, 1):
        for vlan in (0, 1):
            settings = Settings(local_mac=0xFEFFFFFFFFFF * ones, local_ip=0xFFFFFFFF * ones,
                                local_port=0xFFFF * ones, server_mac=0xFEFFFFFFFFFF * ones,
                                server_ip=0xFFFFFFFF * ones, server_port=0xFFFF * ones,
                                vlan_enable=vlan, vlan_id=0xFFF * ones, request_line=ones,
                                sessions=[((1 << 80) - 1) * ones] * 8)
            settings.drive(dut)
            value = ((1 << 64) - 1) * ones
            requests = [dict(feed=feed, seq=value, count=0xFFFF * ones, attempt=feed)
                        for feed in range(8)]
            await bench.run(requests, settings)
    bench.done()


@cocotb.test()
async def test_line_choice(dut):
    """Every request line, attempt parity and fault combination of the two lines."""
    rng = random.Random(103)
    bench = Bench(dut, rng, ready_chance=0.8)
    await bench.start()
    settings = Settings.random(rng, vlan_enable=0)
    requests = []
    faults = []
    choices = set()
    for request_line in (0, 1):
        for attempt in range(16):
            for fault_a in FAULT_CASES:
                for fault_b in FAULT_CASES:
                    request = random_request(rng)
                    request["attempt"] = attempt
                    requests.append((request_line, request))
                    faults.append(([fault_a[0], fault_b[0]], [fault_a[1], fault_b[1]]))
    for (request_line, request), fault in zip(requests, faults):
        if settings.request_line != request_line:
            settings.request_line = request_line
            settings.drive(dut)
        await bench.run([request], settings, [fault])
        choices.add((request_line, request["attempt"] & 1, tuple(fault[0]), tuple(fault[1]),
                     bench.sent[-1][1]))
    assert len(bench.sent) == len(requests)
    assert len({choice[:4] for choice in choices}) == 2 * 2 * 16
    bench.done()


@cocotb.test()
async def test_reset_mid_request(dut):
    """Reset while the checksums are summed and while the frame is offered, then carry on."""
    rng = random.Random(104)
    bench = Bench(dut, rng, ready_chance=0.3)
    await bench.start()
    settings = Settings.random(rng, vlan_enable=1)
    settings.drive(dut)
    for hold in (1, 3, 6, 9, 12, 20):
        bench.pending.append(random_request(rng))
        for _ in range(hold):
            await bench.step()
        dut.rst_n.value = 0
        dut.request_valid.value = 0
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        if int(dut.tx_valid.value) or int(dut.request_ready.value):
            bench.fail("request unit offers or takes during reset")
        bench.pending = []
        bench.current = None
        bench.words = [[], []]
        dut.rst_n.value = 1

        # A request waiting in the first cycle after reset
        requests = [random_request(rng) for _ in range(3)]
        await bench.run(requests, settings)
    bench.done()


@cocotb.test()
async def test_checksum_folds(dut):
    """Counts and addresses chosen so that the last end-around carry of each sum is needed,
    and so that the UDP sum comes out as zero and must be sent as 0xFFFF."""
    rng = random.Random(105)
    bench = Bench(dut, rng, ready_chance=0.7)
    await bench.start()
    cases = {"udp carry": 0, "udp zero": 0, "ip carry": 0}
    for round_ in range(12):
        settings = Settings.random(rng, vlan_enable=round_ & 1)
        feed = rng.randrange(8)
        seq = rng.getrandbits(64)

        # An IPv4 header whose sum needs the last carry
        for _ in range(100000):
            if first_fold_carries(ip_words(settings)):
                cases["ip carry"] += 1
                break
            settings.local_ip = rng.getrandbits(32) | 0xFFF00000
        settings.drive(dut)

        requests = []
        for count in range(0x10000):
            words = udp_words(settings, feed, seq, count)
            if first_fold_carries(words):
                requests.append(dict(feed=feed, seq=seq, count=count, attempt=0))
                cases["udp carry"] += 1
                break
        for count in range(0x10000):
            if folded_sum(udp_words(settings, feed, seq, count)) == 0xFFFF:
                requests.append(dict(feed=feed, seq=seq, count=count, attempt=1))
                cases["udp zero"] += 1
                break
        await bench.run(requests, settings)
    assert all(found == 12 for found in cases.values()), cases
    bench.done()
