"""Testbench of the request unit and both line transmitters: sources, gearbox and wire receiver."""

import collections
import os
import random
import sys
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from top.env import pcs

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "request"))
from request_model import Settings, check_request_frame, request_frame  # noqa: E402

CLOCK_NS = 2.56
LINES = 2
MIN_FRAME = 60
MIN_GAP = 12
IDLES_AFTER_CUT = 2
PATTERN_10G = [1, 0, 1, 0, 0]


def padded(frame):
    return frame + bytes(max(0, MIN_FRAME - len(frame)))


class Line:
    """Host source, gearbox and wire receiver of one line."""

    def __init__(self, bench, index, speed_25g, rng):
        self.bench = bench
        self.index = index
        phase = rng.randrange(5)
        self.pattern = [1] if speed_25g else PATTERN_10G[phase:] + PATTERN_10G[:phase]
        self.host_queue = collections.deque()
        self.host_frame = None
        self.host_position = 0
        self.offered = []            # cycle each host frame was first offered
        self.starts = []             # cycle each start block was taken
        self.handled = []            # (source, frame) in the order the line took them
        self.request_words = []
        self.matched = 0
        self.flushed = 0
        self.wire = []               # (source, frame) received good
        self.events = collections.Counter()
        self.local_fault = 0
        self.remote_fault = 0
        self.request_prev = 0
        self.fault_prev = (0, 0)
        self.descrambler = pcs.Descrambler(0)
        self.synced = False
        self.reset_block_taken = True
        self.reset_receiver()

    def reset_receiver(self):
        self.sequence = pcs.SequenceChecker()
        self.receiver = pcs.ReceiveStateMachine()
        self.collecting = None
        self.blocks = 0
        self.last_term = None        # (block index, terminate lane)
        self.idles_since_reset = 0
        self.after_reset = True

    def fail(self, text):
        self.bench.fail(f"line {'AB'[self.index]}: {text}")

    # Host source
    def host_word(self):
        if self.host_frame is None and self.host_queue:
            self.host_frame = self.host_queue.popleft()
            self.host_position = 0
            self.offered.append(self.bench.cycle)
        if self.host_frame is None:
            return None
        chunk = self.host_frame[self.host_position:self.host_position + 8]
        last = self.host_position + 8 >= len(self.host_frame)
        data = int.from_bytes(chunk.ljust(8, b"\0"), "little")
        keep = (1 << len(chunk)) - 1
        return data, keep, int(last)

    def host_taken(self, last):
        self.host_position += 8
        if last:
            self.handled.append(("host", self.host_frame))
            self.host_frame = None

    def host_reset(self):
        self.host_frame = None

    def request_taken(self, data, keep, last):
        if keep == 0 or keep & (keep + 1):
            self.fail(f"request keep {keep:#04x} not contiguous")
        self.request_words.append(data.to_bytes(8, "little")[:bin(keep).count("1")])
        if last:
            frame = b"".join(self.request_words)
            self.request_words = []
            self.handled.append(("request", frame))
            self.bench.request_frame_taken(self.index, frame)

    # Wire receiver
    def take_block(self, block, checked):
        sync, payload = pcs.unpack_block(block)
        plain = self.descrambler.descramble(payload)
        if not self.synced:
            self.synced = True
            return
        if not checked:
            self.reset_block_taken = True
            return
        if not self.reset_block_taken:
            # A reset with no load during it restarts the scrambler behind the
            # receiver's back, so its first block after reset arrives garbled.
            self.reset_block_taken = True
            self.blocks += 1
            self.idles_since_reset += 1
            for out, _ in self.receiver.push(pcs.decode(pcs.SYNC_CTRL, pcs.error_payload())):
                self.receive(out)
            return
        column = pcs.decode(sync, plain)
        index = self.blocks
        self.blocks += 1
        local_fault, remote_fault = self.fault_prev
        in_frame = self.sequence.in_frame
        self.sequence.push(column, index)
        if self.sequence.errors:
            for when, text in self.sequence.errors:
                self.fail(f"block {when}: {text}")
            self.sequence.errors = []

        # Between frames the line sends idle, or remote fault during a local fault
        if not in_frame and column.kind == "C":
            want = "remote" if local_fault else None
            if column.fault != want:
                self.fail(f"block {index}: ordered set {column.fault} with local fault "
                          f"{local_fault}, remote fault {remote_fault}")
            if column.fault is None and column.btype != pcs.BT_CTRL:
                self.fail(f"block {index}: control block type {column.btype:#04x} between frames")
            self.idles_since_reset += 1
        if column.kind == "S":
            self.starts.append(self.bench.cycle)
            if local_fault or remote_fault:
                self.fail(f"block {index}: start block loaded during a link fault")
            if column.lane != 0:
                self.fail(f"block {index}: start in lane {column.lane}")
            if self.last_term is not None:
                term_block, term_lane = self.last_term
                gap = 8 * (index - term_block) + column.lane - term_lane
                if gap < MIN_GAP:
                    self.fail(f"block {index}: gap of {gap} bytes")
                self.bench.gaps[gap] += 1
            elif self.after_reset and self.idles_since_reset < IDLES_AFTER_CUT:
                self.fail(f"block {index}: start after {self.idles_since_reset} idle blocks "
                          "from reset")
            self.after_reset = False
        if column.kind == "T":
            self.last_term = (index, column.lane)

        for out, _ in self.receiver.push(column, index):
            self.receive(out)

    def receive(self, column):
        kind = column.kind
        if kind == "S":
            if bytes(column.chars[1:8]) != pcs.PREAMBLE:
                self.fail(f"preamble {bytes(column.chars[1:8]).hex()}")
            self.collecting = bytearray()
        elif kind == "D" and self.collecting is not None:
            self.collecting += bytes(column.chars)
        elif kind == "T" and self.collecting is not None:
            self.collecting += bytes(column.chars[:column.lane])
            self.frame_received(bytes(self.collecting))
            self.collecting = None
        elif kind == "E" and self.collecting is not None:
            self.fail("frame cut by an error block")
            self.collecting = None

    def frame_received(self, frame):
        if len(frame) < MIN_FRAME + 4:
            self.fail(f"frame of {len(frame)} bytes with its FCS")
            return
        body, fcs = frame[:-4], frame[-4:]
        if zlib.crc32(body) != int.from_bytes(fcs, "little"):
            self.fail(f"bad FCS on a {len(body)}-byte frame")
            return
        for position in range(self.matched, len(self.handled)):
            source, sent = self.handled[position]
            if padded(sent) == body:
                self.flushed += position - self.matched
                self.matched = position + 1
                self.wire.append((source, sent))
                if source == "request":
                    for fault in check_request_frame(body):
                        self.fail(f"request frame: {fault}")
                return
        self.fail(f"frame on the wire matches no frame taken: {body[:24].hex()}..., "
                  f"{len(body)} bytes")

    def finish(self):
        """Frames taken and never sent count as flushed, each once."""
        self.flushed += len(self.handled) - self.matched
        self.matched = len(self.handled)
        sources = collections.Counter(source for source, _ in self.wire)
        if self.events["request"] != sources["request"]:
            self.fail(f"{self.events['request']} request frame events, "
                      f"{sources['request']} request frames sent")
        if self.events["host"] != sources["host"]:
            self.fail(f"{self.events['host']} host frame events, "
                      f"{sources['host']} host frames sent")
        if self.events["flush"] != self.flushed:
            self.fail(f"{self.events['flush']} flush events, {self.flushed} frames taken and "
                      "never sent")
        if self.receiver.replaced:
            self.fail(f"receiver replaced blocks {dict(self.receiver.replaced)}")


class Bench:
    def __init__(self, dut, seed, speed_25g=True, settings=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.lines = [Line(self, index, speed_25g, self.rng) for index in range(LINES)]
        self.settings = settings or Settings.random(self.rng, vlan_enable=0)
        self.requests = collections.deque()
        self.accepted = []            # expected frames, in accept order
        self.requests_taken = 0
        self.cycle = 0
        self.errors = []
        self.gaps = collections.Counter()
        self.init_done = 0
        self.in_reset = False
        self.fault_schedule = {}      # cycle: (local, remote) per line

    def fail(self, text):
        if len(self.errors) < 30:
            self.errors.append(f"cycle {self.cycle}: {text}")

    async def start(self, init_delay=8):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.init_done.value = 0
        dut.gbx_request.value = 0
        dut.local_fault.value = 0
        dut.remote_fault.value = 0
        dut.host_valid.value = 0
        dut.host_last.value = 0
        for name in ("host_data_a", "host_data_b", "host_keep_a", "host_keep_b", "request_feed",
                     "request_seq", "request_count", "request_attempt"):
            getattr(dut, name).value = 0
        dut.request_valid.value = 0
        self.settings.drive(dut)
        self.in_reset = True
        for _ in range(4):
            await self.step()
        dut.rst_n.value = 1
        self.in_reset = False
        for _ in range(init_delay):
            await self.step()
        self.init_done = 1

    def set_fault(self, line, local_fault=0, remote_fault=0):
        self.lines[line].local_fault = local_fault
        self.lines[line].remote_fault = remote_fault

    def add_request(self, feed, seq, count, attempt):
        self.requests.append(dict(feed=feed, seq=seq, count=count, attempt=attempt))

    def request_frame_taken(self, line, frame):
        if self.requests_taken >= len(self.accepted):
            self.fail(f"line {line}: request frame taken with no request accepted")
            return
        expected = self.accepted[self.requests_taken]
        self.requests_taken += 1
        if frame != expected:
            self.fail(f"line {line}: request frame\n{frame.hex()}\nexpected\n{expected.hex()}")

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        # Blocks loaded while reset was asserted hold the reset value
        resetting = self.in_reset

        # Outputs of this cycle
        blocks = [dut.block_a.value, dut.block_b.value]
        host_ready = int(dut.host_ready.value)
        request_take = int(dut.request_take.value)
        events = [int(dut.event_request_frame.value), int(dut.event_host_frame.value),
                  int(dut.event_fault_flush.value)]
        for line in self.lines:
            bit = 1 << line.index
            if line.request_prev and blocks[line.index].is_resolvable:
                line.take_block(int(blocks[line.index]), checked=not resetting)
            elif line.request_prev and not resetting:
                self.fail(f"line {'AB'[line.index]}: unknown block {blocks[line.index]}")
            if not self.in_reset:
                line.events["request"] += bool(events[0] & bit)
                line.events["host"] += bool(events[1] & bit)
                line.events["flush"] += bool(events[2] & bit)
            if not self.init_done and (host_ready & bit or request_take & bit):
                self.fail(f"line {'AB'[line.index]}: source taken before the initialization "
                          "sweep ended")
            if request_take & bit:
                line.request_taken(int(dut.request_data.value), int(dut.request_keep.value),
                                   int(dut.request_last.value))

        # Host sources
        valid = 0
        last = 0
        for line in self.lines:
            word = None if self.in_reset else line.host_word()
            if word is None:
                continue
            data, keep, word_last = word
            valid |= 1 << line.index
            last |= word_last << line.index
            (dut.host_data_a if line.index == 0 else dut.host_data_b).value = data
            (dut.host_keep_a if line.index == 0 else dut.host_keep_b).value = keep
            if host_ready >> line.index & 1:
                line.host_taken(word_last)
        dut.host_valid.value = valid
        dut.host_last.value = last

        # Requests
        if self.requests and not self.in_reset:
            request = self.requests[0]
            dut.request_valid.value = 1
            dut.request_feed.value = request["feed"]
            dut.request_seq.value = request["seq"]
            dut.request_count.value = request["count"]
            dut.request_attempt.value = request["attempt"]
            if int(dut.request_ready.value):
                self.requests.popleft()
                self.accepted.append(request_frame(self.settings, request["feed"], request["seq"],
                                                   request["count"]))
        else:
            dut.request_valid.value = 0

        # Gearbox, faults and initialization
        request_bits = 0
        local_bits = 0
        remote_bits = 0
        for line in self.lines:
            request = line.pattern[self.cycle % len(line.pattern)]
            request_bits |= request << line.index
            line.request_prev = request
            line.fault_prev = (line.local_fault, line.remote_fault)
            local_bits |= line.local_fault << line.index
            remote_bits |= line.remote_fault << line.index
        dut.gbx_request.value = request_bits
        dut.local_fault.value = local_bits
        dut.remote_fault.value = remote_bits
        dut.init_done.value = self.init_done

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def idle(self):
        return (not self.requests and len(self.accepted) == self.requests_taken
                and all(not line.host_queue and line.host_frame is None for line in self.lines))

    async def drain(self, limit=40000, settle=200):
        for _ in range(limit):
            if self.idle():
                break
            await self.step()
        else:
            self.fail("sources did not drain")
        await self.run(settle)

    async def reset(self, cycles=3, init_delay=0):
        """Reset the whole block in mid-traffic; sources lose the frames under way."""
        dut = self.dut
        self.in_reset = True
        dut.rst_n.value = 0
        self.init_done = 0
        for line in self.lines:
            line.host_reset()
            if line.request_words:
                line.request_words = []
            # Frames taken and cut by the reset are neither sent nor flushed
            line.handled = line.handled[:line.matched]
            line.collecting = None
            line.reset_block_taken = False
            line.events["flush"] = line.flushed
            # Counters reset with the block. A frame whose terminate was loaded
            # but not taken, or taken and then judged by a garbled next block,
            # is counted and never received.
            sources = collections.Counter(source for source, _ in line.wire)
            for source in ("request", "host"):
                if line.events[source] - sources[source] not in (0, 1):
                    line.fail(f"{line.events[source]} {source} frame events, "
                              f"{sources[source]} {source} frames received before reset")
                line.events[source] = sources[source]
        self.requests.clear()
        self.accepted = self.accepted[:self.requests_taken]
        await self.run(cycles)
        dut.rst_n.value = 1
        self.in_reset = False
        for line in self.lines:
            line.reset_receiver()
        await self.run(init_delay)
        self.init_done = 1

    def done(self):
        for line in self.lines:
            line.finish()
        assert not self.errors, "\n".join(self.errors)


def random_host_frame(rng, short=False):
    if short or rng.random() < 0.3:
        length = rng.randint(1, 70)
    else:
        length = rng.randint(60, 1514)
    return bytes(rng.getrandbits(8) for _ in range(length))
