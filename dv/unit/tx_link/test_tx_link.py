"""Transmit MAC and PCS against a Python frame builder and a Clause 49 wire decoder."""

import os
import sys
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "pcs_rx"))
import pcs_model as pm  # noqa: E402

PREAMBLE_AFTER_START = bytes([0x55] * 6 + [0xD5])
MIN_GAP = 12


def make_preblocks(rng, frame, lane4, error_at=None, mute=False, bypass=False):
    """Pre-blocks of one frame: start lane, preamble and SFD in place, CRC lanes marked.

    With bypass the start block is asked for on the start bypass instead, which
    sends the same preamble-only start block.
    """
    start = 4 if lane4 else 0
    stream = [None] * (start + 1) + list(PREAMBLE_AFTER_START) + list(frame)
    crc_from = start + 1 + len(PREAMBLE_AFTER_START)
    blocks = []
    nblocks = (len(stream) + 7) // 8
    for b in range(nblocks):
        data = 0
        mask = 0
        for lane in range(8):
            idx = 8 * b + lane
            value = stream[idx] if idx < len(stream) and stream[idx] is not None else rng.randrange(256)
            data |= value << (8 * lane)
            if crc_from <= idx < len(stream):
                mask |= 1 << lane
        blocks.append(dict(sof=int(b == 0), start_lane4=int(lane4), eof=int(b == nblocks - 1),
                           last_lane=(len(stream) - 1) % 8 if b == nblocks - 1 else rng.randrange(8),
                           crc_mask=mask, error=0, mute=int(mute), data=data))
    if error_at is not None:
        blocks = blocks[:error_at + 1]
        blocks[-1]["error"] = 1
    if bypass:
        blocks[0]["bypass"] = True
    return blocks


class TxLink:
    def __init__(self, dut, rng, pattern=None):
        self.dut = dut
        self.rng = rng
        self.pattern = pattern or [1]
        self.cycle = 0
        self.queue = []          # pre-blocks and ('gap', n) entries
        self.expected = []       # ('T', bytes) or ('E', data blocks before the error block)
        self.local_fault = 0
        self.remote_fault = 0
        self.prev_request = 0
        self.descrambler = pm.Scrambler(0)
        self.skip_blocks = 1
        self.in_frame = False
        self.frame_bytes = None
        self.frame_blocks = 0
        self.since_term = 64
        self.wire = []           # decoded outcomes, same form as expected
        self.kinds = []
        self.frame_end_count = 0
        self.event_frames = 0
        self.event_errors = 0
        self.event_oversize = 0
        self.errors = []
        self.pops = 0
        self.rst_n = 1
        self.resetting = False
        self.prev_local = 0
        self.local_fault_seen = 0
        self.rx_state = "INIT"   # Clause 49 receive state machine
        self.rx_held = None      # block type waiting for its look-ahead
        self.rx_open = False
        self.rx_frames = 0
        self.rx_rejects = []
        self.dropped = 0         # frames aborted on their start pre-block
        self.last_end = None     # [kind of the block that ended the last frame, idle blocks since]
        self.starts = []         # (start lane, last_end) of every start block

    def add_frame(self, frame, lane4, error_at=None, mute=False, bypass=False):
        self.queue.extend(make_preblocks(self.rng, frame, lane4, error_at, mute, bypass))
        if mute:
            return
        if error_at == 0:
            self.dropped += 1
        elif error_at is None:
            self.expected.append(("T", bytes(frame)))
        else:
            self.expected.append(("E", error_at))

    def add_gap(self, loads):
        self.queue.append(("gap", loads))

    def fail(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    # Clause 49 receiver, one block of look-ahead. A block that it turns into
    # errors, other than an error block itself, is a sequence fault.
    def receive(self, kind):
        held, self.rx_held = self.rx_held, kind
        if held is None:
            return
        state = pm.next_rx_state(self.rx_state, held, kind)
        if state == "E" and held != "E":
            if len(self.rx_rejects) < 20:
                self.rx_rejects.append(f"cycle {self.cycle}: {held} block followed by {kind} "
                                       f"rejected in receive state {self.rx_state}")
        if state == "D" and held == "S":
            self.rx_open = True
        elif state != "D":
            self.rx_frames += int(self.rx_open and state == "T")
            self.rx_open = False
        self.rx_state = state

    def restart_receiver(self):
        self.rx_state = "INIT"
        self.rx_held = None
        self.rx_open = False

    # Wire side
    def start_allowed(self, lane):
        return self.since_term is not None and self.since_term + lane >= MIN_GAP

    def take_block(self, block):
        sync, payload = pm.split_block(block)
        if sync not in (pm.SYNC_DATA, pm.SYNC_CTRL):
            self.fail(f"bad sync header {sync}")
        payload = self.descrambler.descramble(payload)
        if self.resetting:
            self.restart_receiver()
            return
        if self.skip_blocks:
            self.skip_blocks -= 1
            return
        kind, ctrl, lanes = pm.decode(sync, payload)
        self.kinds.append(kind)
        self.receive(kind)
        fault_lanes = [pm.SEQ, 0x00, 0x00, 0x02] + [pm.IDLE] * 4
        if self.in_frame:
            if kind == "D":
                self.frame_bytes += bytes(lanes)
                self.frame_blocks += 1
            elif kind == "T":
                # The terminate lane comes from the block type, because an FCS byte may equal /T/
                k = (ctrl & -ctrl).bit_length() - 1
                self.frame_bytes += bytes(lanes[:k])
                self.close_frame(k)
            elif kind == "E":
                self.wire.append(("E", self.frame_blocks))
                self.in_frame = False
                self.since_term = 0
                self.last_end = ["E", 0]
            else:
                self.fail(f"{kind} block inside a frame")
                self.in_frame = False
                self.since_term = 0
        else:
            if kind == "S":
                lane = 0 if ctrl == 0x01 else 4
                if not self.start_allowed(lane):
                    self.fail(f"start in lane {lane} with gap {self.since_term}")
                self.in_frame = True
                self.since_term = None
                self.starts.append((lane, tuple(self.last_end) if self.last_end else None))
                self.frame_bytes = bytes(lanes[lane + 1:])
                self.frame_blocks = 1
            elif kind == "E":
                self.wire.append(("E", 0))
                self.since_term = 0
                self.last_end = ["E", 0]
            elif kind == "C":
                if lanes == fault_lanes:
                    if not self.local_fault_seen:
                        self.fail("remote fault ordered set without a local fault")
                elif lanes != [pm.IDLE] * 8:
                    self.fail(f"unexpected control block {lanes}")
                elif self.local_fault_seen:
                    self.fail("idle block during a local fault")
                self.since_term = min(self.since_term + 8, 64)
                if self.last_end:
                    self.last_end[1] += 1
            else:
                self.fail(f"{kind} block outside a frame")

    def close_frame(self, term_lane):
        raw = self.frame_bytes
        self.in_frame = False
        self.since_term = 8 - term_lane
        self.last_end = ["T", 0]
        if raw[:7] != PREAMBLE_AFTER_START:
            self.fail("bad preamble")
        body, fcs = raw[7:-4], raw[-4:]
        if zlib.crc32(body).to_bytes(4, "little") != fcs:
            self.fail(f"bad FCS on a frame of {len(body)} bytes")
        self.wire.append(("T", body))

    # One clock cycle: capture the block loaded last time, drive, then sample
    async def step(self, request=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.local_fault_seen = self.prev_local
        if self.prev_request:
            self.take_block(int(dut.block.value))
        self.event_frames += int(dut.event_frame.value)
        self.event_errors += int(dut.event_error_block.value)
        self.event_oversize += int(dut.event_oversize.value)
        if request is None:
            request = self.pattern[self.cycle % len(self.pattern)]
        start_ok = int(dut.start_ok.value)
        head = self.queue[0] if self.queue else None
        gap = isinstance(head, tuple)
        bypass = not gap and head is not None and head.get("bypass", False)
        present = head is not None and not gap and not bypass
        dut.rst_n.value = self.rst_n
        dut.request.value = request
        self.prev_local = self.local_fault
        dut.local_fault.value = self.local_fault
        dut.remote_fault.value = self.remote_fault
        dut.pre_valid.value = int(present)
        dut.start.value = int(bypass)
        dut.start_lane4.value = head["start_lane4"] if bypass else 0
        if present:
            for name, value in head.items():
                if name != "tail_only":
                    getattr(dut, "pre_" + name).value = value
        else:
            dut.pre_sof.value = 0
            dut.pre_mute.value = 0
            dut.pre_error.value = 0
        await ReadOnly()
        pop = int(dut.pop.value)
        frame_end = int(dut.frame_end.value)
        self.frame_end_count += frame_end
        fault = self.local_fault or self.remote_fault
        if request and not self.in_frame:
            for lane, bit in ((0, 0), (4, 1)):
                if ((start_ok >> bit) & 1) != int(self.start_allowed(lane)):
                    self.fail(f"start_ok[{bit}]={(start_ok >> bit) & 1} but gap {self.since_term}")
        if pop and not (request and (present or bypass)):
            self.fail("pop without a load of a presented pre-block")
        if request and bypass and not pop and not fault and self.start_allowed(4 * head["start_lane4"]):
            self.fail("bypass start held back although the gap allows it")
        if request and present and not pop:
            if head.get("tail_only"):
                pass
            elif self.in_frame and head["sof"]:
                pass
            elif not head["sof"] or head["mute"] or fault:
                self.fail("pre-block not popped")
            elif self.start_allowed(4 * head["start_lane4"]):
                self.fail("start held back although the gap allows it")
        if present and head.get("tail_only"):
            if pop:
                self.fail("tail abort pre-block popped")
            if request:
                self.queue.pop(0)
        elif pop:
            self.queue.pop(0)
            self.pops += 1
        if request and gap:
            remaining = head[1] - 1
            if remaining:
                self.queue[0] = ("gap", remaining)
            else:
                self.queue.pop(0)
        self.prev_request = request
        self.cycle += 1

    async def until_pops(self, count, limit=2000):
        for _ in range(limit):
            if self.pops >= count:
                return
            await self.step()
        raise AssertionError(f"watchdog: {count} pops not reached in {limit} cycles")

    async def run_until_empty(self, limit):
        while self.queue or self.in_frame:
            await self.step()
            if self.cycle > limit:
                raise AssertionError(f"watchdog: {limit} cycles, {len(self.queue)} pre-blocks left")
        for _ in range(40):
            await self.step()

    def check(self):
        assert not self.errors, "\n".join(self.errors)
        assert not self.rx_rejects, "\n".join(self.rx_rejects)
        assert self.wire == self.expected, self.describe_mismatch()
        ends = sum(1 for kind, _ in self.wire)
        assert self.frame_end_count == ends + self.dropped, \
            f"frame_end {self.frame_end_count}, frames {ends}, dropped {self.dropped}"
        terms = sum(1 for kind, _ in self.wire if kind == "T")
        assert self.event_frames == terms, f"mac_tx_frame {self.event_frames}, terminates {terms}"
        assert self.rx_frames == terms, f"{self.rx_frames} frames received, {terms} terminated"

    def describe_mismatch(self):
        for i, (got, want) in enumerate(zip(self.wire, self.expected)):
            if got != want:
                return f"frame {i}: got {got[0]} {got[1] if got[0] == 'E' else len(got[1])}, " \
                       f"want {want[0]} {want[1] if want[0] == 'E' else len(want[1])}"
        return f"{len(self.wire)} frames on the wire, {len(self.expected)} expected"


async def reset(dut, cycles=4):
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.request.value = 0
    dut.pre_valid.value = 0
    dut.local_fault.value = 0
    dut.remote_fault.value = 0
    dut.start.value = 0
    dut.start_lane4.value = 0
    for name in ("sof", "start_lane4", "eof", "last_lane", "crc_mask", "error", "mute", "data"):
        getattr(dut, "pre_" + name).value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


async def setup(dut, seed, pattern=None, start_clock=True):
    if start_clock:
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 2560, unit="ps").start())
    await reset(dut)
    env = TxLink(dut, pm.seeded(seed), pattern)
    for _ in range(12):
        await env.step()
    return env


def ten_g(phase):
    return [int((c + phase) % 5 in (0, 2)) for c in range(5)]


def random_traffic(env, count, gaps):
    rng = env.rng
    for _ in range(count):
        length = rng.choice([60, 61, 62, 63, 64, 65, 66, 67, 1514, rng.randrange(60, 1515),
                             rng.randrange(60, 200)])
        env.add_frame(pm.random_frame_bytes(rng, length), rng.randrange(2))
        if gaps and rng.random() < 0.5:
            env.add_gap(rng.randrange(1, 4))


@cocotb.test()
async def test_every_end_lane_25g(dut):
    """Frames ending in every lane after both start lanes, back to back."""
    env = await setup(dut, 11)
    for lane4 in (0, 1):
        for length in range(60, 76):
            env.add_frame(pm.random_frame_bytes(env.rng, length), lane4)
    await env.run_until_empty(20000)
    env.check()


@cocotb.test()
async def test_random_25g(dut):
    """Random lengths and lanes at 25G, back to back and with gaps."""
    env = await setup(dut, 12)
    random_traffic(env, 40, gaps=False)
    random_traffic(env, 40, gaps=True)
    await env.run_until_empty(60000)
    env.check()


@cocotb.test()
async def test_random_10g_every_phase(dut):
    """Random frames with the request on two cycles in five, in all five phases."""
    for phase in range(5):
        env = await setup(dut, 20 + phase, ten_g(phase), start_clock=phase == 0)
        random_traffic(env, 12, gaps=True)
        await env.run_until_empty(120000)
        env.check()


@cocotb.test()
async def test_error_every_position(dut):
    """An error pre-block at every block of a frame, for both start lanes and both speeds."""
    for pattern in ([1], ten_g(1)):
        env = await setup(dut, 30, pattern, start_clock=pattern == [1])
        for lane4 in (0, 1):
            for length in (60, 63, 64, 67):
                frame = pm.random_frame_bytes(env.rng, length)
                nblocks = len(make_preblocks(env.rng, frame, lane4))
                for position in range(nblocks):
                    env.add_frame(frame, lane4, error_at=position)
                    env.add_frame(pm.random_frame_bytes(env.rng, 60), 1 - lane4)
        await env.run_until_empty(60000)
        env.check()
        errors = sum(1 for kind, _ in env.wire if kind == "E")
        assert env.event_errors == errors, f"mac_tx_error_block {env.event_errors}, error blocks {errors}"


@cocotb.test()
async def test_frame_length_guard(dut):
    """A frame whose pre-block 191 is not its last goes out with an error block there and is counted; the
    longest frame, 1518 bytes before the FCS after a lane 4 start, and 1522 after lane 0, pass whole."""
    last_block = 191
    for pattern in ([1], ten_g(3)):
        env = await setup(dut, 33, pattern, start_clock=pattern == [1])
        for lane4, longest in ((1, 1518), (0, 1522)):
            env.add_frame(pm.random_frame_bytes(env.rng, longest), lane4)
            for length in (longest + 8, 1600, 2100):
                blocks = make_preblocks(env.rng, pm.random_frame_bytes(env.rng, length), lane4)
                env.queue.extend(blocks)
                env.expected.append(("E", last_block))
            env.add_frame(pm.random_frame_bytes(env.rng, 60), lane4)
        await env.run_until_empty(60000)
        env.check()
        assert env.event_oversize == 6, f"mac_tx_oversize counted {env.event_oversize}, 6 frames cut"
        errors = sum(1 for kind, _ in env.wire if kind == "E")
        assert env.event_errors == errors, f"mac_tx_error_block {env.event_errors}, error blocks {errors}"


@cocotb.test()
async def test_mute(dut):
    """Muted frames are popped one per load and leave only idles on the wire."""
    env = await setup(dut, 40)
    env.add_frame(pm.random_frame_bytes(env.rng, 100), 0)
    muted = make_preblocks(env.rng, pm.random_frame_bytes(env.rng, 200), 1, mute=True)
    env.queue.extend(muted)
    env.add_frame(pm.random_frame_bytes(env.rng, 80), 1)
    muted_lane0 = make_preblocks(env.rng, pm.random_frame_bytes(env.rng, 90), 0, mute=True)
    env.queue.extend(muted_lane0)
    muted += muted_lane0
    await env.run_until_empty(5000)
    env.check()
    assert env.pops == sum(len(make_preblocks(env.rng, bytes(n), lane)) for n, lane in ((100, 0), (80, 1))) \
        + len(muted)


@cocotb.test()
async def test_link_fault(dut):
    """Local and remote faults in the middle of a frame: error block, fault signalling, pops go on."""
    for fault in ("local", "remote"):
        env = await setup(dut, 50 if fault == "local" else 51, start_clock=fault == "local")
        env.add_frame(pm.random_frame_bytes(env.rng, 60), 0)
        frame = pm.random_frame_bytes(env.rng, 300)
        env.queue.extend(make_preblocks(env.rng, frame, 1))
        await env.until_pops(14)
        setattr(env, fault + "_fault", 1)
        await env.step()
        cut_at = env.pops
        for _ in range(60):
            await env.step()
            if env.queue:
                assert env.pops > cut_at, "pre-blocks not popped during the fault"
        assert not env.queue, "cut frame not drained during the fault"
        for _ in range(10):
            await env.step()
        setattr(env, fault + "_fault", 0)
        env.add_frame(pm.random_frame_bytes(env.rng, 90), 0)
        await env.run_until_empty(5000)
        assert not env.errors, "\n".join(env.errors)
        assert env.wire[0] == ("T", env.expected[0][1])
        assert env.wire[1][0] == "E", f"cut frame ended with {env.wire[1]}"
        assert env.wire[2] == ("T", env.expected[1][1])
        assert len(env.wire) == 3
        if fault == "local":
            assert sum(1 for k in env.kinds if k == "C") > 50


@cocotb.test()
async def test_fault_on_fcs_block(dut):
    """A fault that appears when the spilled FCS block is due turns that block into an error block."""
    env = await setup(dut, 55)
    for lane4, length in ((0, 64), (1, 68), (0, 61)):
        frame = pm.random_frame_bytes(env.rng, length)
        blocks = make_preblocks(env.rng, frame, lane4)
        assert blocks[-1]["last_lane"] >= 3
        env.queue.extend(blocks)
        env.expected.append(("E", len(blocks)))
        await env.until_pops(env.pops + len(blocks))
        env.local_fault = 1
        await env.step()
        env.local_fault = 0
        for _ in range(4):
            await env.step()
    env.add_frame(pm.random_frame_bytes(env.rng, 70), 0)
    await env.run_until_empty(3000)
    env.check()


@cocotb.test()
async def test_abort_on_fcs_block(dut):
    """An error pre-block presented while the spilled FCS block is due replaces that block."""
    for pattern in ([1], ten_g(3)):
        env = await setup(dut, 56, pattern, start_clock=pattern == [1])
        for lane4, length in ((0, 64), (1, 60), (0, 62), (1, 64)):
            frame = pm.random_frame_bytes(env.rng, length)
            blocks = make_preblocks(env.rng, frame, lane4)
            assert blocks[-1]["last_lane"] >= 3
            abort = dict(blocks[-1], sof=0, eof=0, error=1, tail_only=True)
            env.queue.extend(blocks + [abort])
            env.expected.append(("E", len(blocks)))
            env.add_frame(pm.random_frame_bytes(env.rng, 60), 1 - lane4)
        await env.run_until_empty(4000)
        env.check()


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset in the middle of a frame gives idles, then the next frame goes out whole."""
    env = await setup(dut, 60)
    env.add_frame(pm.random_frame_bytes(env.rng, 400), 1)
    await env.until_pops(20)
    env.rst_n = 0
    env.resetting = True
    for _ in range(3):
        await env.step()
    env.rst_n = 1
    env.queue.clear()
    env.expected.clear()
    env.in_frame = False
    env.since_term = 64
    await env.step()
    env.resetting = False
    env.skip_blocks = 1
    env.add_frame(pm.random_frame_bytes(env.rng, 70), 0)
    await env.run_until_empty(3000)
    env.check()


async def abort_then_start(dut, pattern, seed, start_clock):
    """Aborted frames, each followed at once by the next frame, over both start
    paths and both lanes. The next start goes in the earliest block that
    leaves an idle block after the error block and meets the gap rule: the
    second block after it in lane 4, the third in lane 0."""
    env = await setup(dut, seed, pattern, start_clock=start_clock)
    cases = 0
    for bypass in (False, True):
        for next_bypass in (False, True):
            for lane4 in (0, 1):
                for next_lane4 in (0, 1):
                    for length, position in ((60, 1), (64, 4), (61, "last"), (64, "tail")):
                        frame = pm.random_frame_bytes(env.rng, length)
                        blocks = make_preblocks(env.rng, frame, lane4, bypass=bypass)
                        if position == "tail":
                            assert blocks[-1]["last_lane"] >= 3
                            abort = dict(blocks[-1], sof=0, eof=0, error=1, tail_only=True)
                            env.queue.extend(blocks + [abort])
                            env.expected.append(("E", len(blocks)))
                        else:
                            at = len(blocks) - 1 if position == "last" else position
                            env.add_frame(frame, lane4, error_at=at, bypass=bypass)
                        env.add_frame(pm.random_frame_bytes(env.rng, 60), next_lane4, bypass=next_bypass)
                        cases += 1
    await env.run_until_empty(20000)
    env.check()
    after_error = [(lane, end[1]) for lane, end in env.starts if end and end[0] == "E"]
    assert len(after_error) == cases, f"{len(after_error)} starts after an error block, {cases} aborts"
    for lane, idles in after_error:
        want = 1 if lane == 4 else 2
        assert idles == want, f"lane {lane} start {idles} idle blocks after an error block, want {want}"


@cocotb.test()
async def test_start_after_error_25g(dut):
    """One idle block at least between an error block and the next start, at 25G."""
    await abort_then_start(dut, [1], 70, start_clock=True)


@cocotb.test()
async def test_start_after_error_10g(dut):
    """One idle block at least between an error block and the next start, at 10G in every phase."""
    for phase in range(5):
        await abort_then_start(dut, ten_g(phase), 71 + phase, start_clock=phase == 0)


@cocotb.test()
async def test_abort_before_start_after_terminate(dut):
    """A frame aborted on its start pre-block right behind a frame that ends in
    lane 0 leaves no block on the wire, so that frame's terminate block is
    followed by an idle block, as a Clause 49 receiver needs."""
    for pattern in ([1], ten_g(2)):
        env = await setup(dut, 80, pattern, start_clock=pattern == [1])
        for lane4 in (0, 1):
            for aborted_lane4 in (0, 1):
                # Last FCS byte in lane 7, terminate alone in lane 0 of the next block
                length = 64 if lane4 else 60
                assert make_preblocks(env.rng, bytes(length), lane4)[-1]["last_lane"] == 3
                env.add_frame(pm.random_frame_bytes(env.rng, length), lane4)
                env.add_frame(pm.random_frame_bytes(env.rng, 60), aborted_lane4, error_at=0)
                env.add_frame(pm.random_frame_bytes(env.rng, 60), 1 - aborted_lane4)
        await env.run_until_empty(4000)
        env.check()
        ends = [end[0] for _, end in env.starts if end]
        assert "E" not in ends, "an error block reached the wire for a frame that never started"


def random_mixed(env, count):
    """Random frames on both start paths, some aborted at any block or at the FCS tail, some muted."""
    rng = env.rng
    for _ in range(count):
        length = rng.choice([60, 61, 63, 64, 67, 68, rng.randrange(60, 300)])
        lane4 = rng.randrange(2)
        bypass = rng.random() < 0.5
        frame = pm.random_frame_bytes(rng, length)
        blocks = make_preblocks(rng, frame, lane4, bypass=bypass)
        pick = rng.random()
        if pick < 0.1:
            env.queue.extend(make_preblocks(rng, frame, lane4, mute=True))
        elif pick < 0.2 and blocks[-1]["last_lane"] >= 3:
            abort = dict(blocks[-1], sof=0, eof=0, error=1, tail_only=True)
            env.queue.extend(blocks + [abort])
            env.expected.append(("E", len(blocks)))
        elif pick < 0.5:
            # The bypass carries no error, so a frame aborted on its start block starts on the pre-block path
            at = rng.randrange(len(blocks))
            env.add_frame(frame, lane4, error_at=at, bypass=bypass and at > 0)
        else:
            env.add_frame(frame, lane4, bypass=bypass)
        if rng.random() < 0.3:
            env.add_gap(rng.randrange(1, 4))


@cocotb.test()
async def test_random_mixed(dut):
    """Random frames, aborts, muted frames and both start paths at 25G and at 10G in two phases,
    every block checked by the Clause 49 receiver."""
    for index, pattern in enumerate(([1], ten_g(0), ten_g(4))):
        env = await setup(dut, 90 + index, pattern, start_clock=index == 0)
        random_mixed(env, 150)
        await env.run_until_empty(200000)
        env.check()
