"""Receive buffer driven the way the receiver drives it, against a Python model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

CLOCK_PS = 2560
MASK32 = 0xFFFFFFFF
DISCARD, DELIVER, HOLD = 0, 1, 2
ACTIVATE, REMOVE = 1, 4
CELLS = 128
OOO_ENTRIES = 8


def watchdog(cycles):
    """Fail a test that runs past its cycle budget."""
    return cocotb.test(timeout_time=cycles * CLOCK_PS, timeout_unit="ps")


def serial(a, b):
    d = (a - b) & MASK32
    return d - (1 << 32) if d & 0x80000000 else d


def read(signal):
    text = str(signal.value)
    assert all(bit in "01" for bit in text), f"{signal._name} is {text}"
    return int(text, 2)


class Receiver:
    """Plays the TCP receiver: writes payload, gives verdicts, hands back held segments."""

    def __init__(self, dut, rx_window=65535, seed=1):
        self.dut = dut
        self.rx_window = rx_window
        self.rng = random.Random(seed)
        self.tready_rate = 1.0
        self.rcv_nxt = {}
        self.scale = {}
        self.mss = {}
        self.queued = {}
        self.held = []
        self.expected = []
        self.seen = []
        self.packet = bytearray()
        self.updates = []
        self.delivered_events = 0
        self.stats = {"deliver": 0, "hold": 0, "discard": 0, "hand_back": 0, "covered": 0,
                      "dropped_held": 0}

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_PS, unit="ps").start()
        for name in ("cfg_write", "cfg_session", "cfg_rcv_scale", "cfg_mss", "op_valid", "op_cmd",
                     "op_session", "write_valid", "write_first", "write_last", "write_keep",
                     "write_data", "finish_valid", "finish_verdict", "finish_session",
                     "finish_seq", "finish_seq_end", "finish_length", "finish_trim",
                     "probe_valid", "probe_session", "probe_seq", "probe_seq_end",
                     "advance_valid", "advance_session", "advance_bytes", "rcv_nxt_value",
                     "release_grant", "release_done_valid", "release_done_covered",
                     "release_done_trim", "rx_tready", "read_session", "end_valid", "end_session",
                     "end_errored", "end_right_edge", "end_ack", "duplicate_valid",
                     "duplicate_session"):
            getattr(dut, name).value = 0
        dut.rx_window.value = self.rx_window
        dut.rst_n.value = 0
        await self.tick(3)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.count_events())
        for _ in range(200):
            await self.tick()
            if read(dut.ready):
                assert read(dut.free_cells) == CELLS
                return
        raise AssertionError("initialization sweep did not end")

    async def tick(self, count=1):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def count_events(self):
        """The event follows the inputs of the same cycle, so read it once they settle."""
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            self.delivered_events += read(self.dut.delivered_event)

    async def monitor(self):
        dut = self.dut
        last_offer = None
        while True:
            await FallingEdge(dut.clk)
            if read(dut.window_update):
                self.updates.append(read(dut.window_update_session))
            ready = int(self.rng.random() < self.tready_rate)
            dut.rx_tready.value = ready
            if not read(dut.rx_tvalid):
                assert last_offer is None, "tvalid fell before the transfer"
                continue
            offer = (read(dut.rx_tdata), read(dut.rx_tkeep), read(dut.rx_tlast), read(dut.rx_tuser))
            if last_offer is not None:
                assert offer == last_offer, "stream changed while waiting for tready"
            last_offer = None if ready else offer
            if ready:
                data, keep, last, user = offer
                count = bin(keep).count("1")
                assert keep == (1 << count) - 1 and (last or count == 8), f"tkeep {keep:#x}"
                self.packet += data.to_bytes(8, "little")[:count]
                self.queued[user] -= count
                if last:
                    self.seen.append((user, bytes(self.packet)))
                    self.packet = bytearray()

    async def activate(self, session, rcv_nxt, scale=0, mss=1460):
        dut = self.dut
        await self.tick()
        dut.cfg_write.value = 1
        dut.cfg_session.value = session
        dut.cfg_rcv_scale.value = scale
        dut.cfg_mss.value = mss
        await self.tick()
        dut.cfg_write.value = 0
        dut.op_valid.value = 1
        dut.op_cmd.value = ACTIVATE
        dut.op_session.value = session
        dut.rcv_nxt_value.value = rcv_nxt
        await self.tick()
        dut.op_valid.value = 0
        self.rcv_nxt[session] = rcv_nxt
        self.scale[session], self.mss[session] = scale, mss
        self.queued.setdefault(session, 0)
        self.held = [h for h in self.held if h[0] != session]

    async def remove(self, session):
        dut = self.dut
        dut.op_valid.value = 1
        dut.op_cmd.value = REMOVE
        dut.op_session.value = session
        await self.tick()
        dut.op_valid.value = 0
        self.stats["dropped_held"] += sum(h[0] == session for h in self.held)
        self.held = [h for h in self.held if h[0] != session]

    async def write(self, payload):
        dut = self.dut
        words = [payload[i:i + 8] for i in range(0, len(payload), 8)]
        for index, word in enumerate(words):
            dut.write_valid.value = 1
            dut.write_first.value = int(index == 0)
            dut.write_last.value = int(index == len(words) - 1)
            dut.write_keep.value = (1 << len(word)) - 1
            dut.write_data.value = int.from_bytes(word.ljust(8, b"\0"), "little")
            await self.tick()
        dut.write_valid.value = 0
        dut.write_first.value = 0
        dut.write_last.value = 0

    async def segment(self, session, seq, payload, expect_ok=None, hand_back=True):
        """Receive one segment; returns the verdict given."""
        dut = self.dut
        seq &= MASK32
        end = (seq + len(payload)) & MASK32
        rcv = self.rcv_nxt[session]
        await self.write(payload)
        in_order = serial(seq, rcv) <= 0 < serial(end, rcv)
        out_of_order = serial(seq, rcv) > 0
        room_ok = None
        if out_of_order:
            dut.probe_valid.value = 1
            dut.probe_session.value = session
            dut.probe_seq.value = seq
            dut.probe_seq_end.value = end
            await self.tick()
            dut.probe_valid.value = 0
            await self.tick()
            overlap = any(h[0] == session and serial(seq, h[2]) < 0 and serial(h[1], end) < 0
                          for h in self.held)
            room_ok = len(self.held) < OOO_ENTRIES and not overlap
            assert read(dut.ooo_ok) == int(room_ok), \
                f"ooo_ok {read(dut.ooo_ok)} with {len(self.held)} held, overlap {overlap}"
        else:
            await self.tick(2)
        ok = read(dut.segment_ok) and read(dut.room)
        if expect_ok is not None:
            assert ok == expect_ok, f"segment_ok {ok} expected {expect_ok}"
        verdict = DISCARD
        if ok and in_order:
            verdict = DELIVER
        elif ok and out_of_order and room_ok:
            verdict = HOLD
        trim = serial(rcv, seq) if verdict == DELIVER else 0
        self.stats[("discard", "deliver", "hold")[verdict]] += 1
        dut.finish_valid.value = 1
        dut.finish_verdict.value = verdict
        dut.finish_session.value = session
        dut.finish_seq.value = seq
        dut.finish_seq_end.value = end
        dut.finish_length.value = len(payload)
        dut.finish_trim.value = trim
        if verdict == DELIVER:
            self.advance(session, end, serial(end, rcv))
            self.expected.append((session, bytes(payload[trim:])))
        elif verdict == HOLD:
            self.held.append((session, seq, end, bytes(payload)))
        await self.tick()
        dut.finish_valid.value = 0
        dut.advance_valid.value = 0
        if hand_back:
            await self.hand_back()
        return verdict

    def advance(self, session, end, count):
        dut = self.dut
        dut.advance_valid.value = 1
        dut.advance_session.value = session
        dut.advance_bytes.value = count
        dut.rcv_nxt_value.value = end
        self.rcv_nxt[session] = end
        self.queued[session] += count

    async def hand_back(self, done_delay=1):
        """Grant every held segment that rcv_nxt has reached; returns them in grant order."""
        dut = self.dut
        granted = []
        quiet = 0
        while quiet < 4:
            await self.tick()
            if not read(dut.release_valid):
                quiet += 1
                continue
            quiet = 0
            session = read(dut.release_session)
            seq, end = read(dut.release_seq), read(dut.release_seq_end)
            match = [h for h in self.held if h[:3] == (session, seq, end)]
            assert match, f"hand-back of unknown segment {session} {seq:#x} {end:#x}"
            assert serial(seq, self.rcv_nxt[session]) <= 0, "hand-back before rcv_nxt reached it"
            self.held.remove(match[0])
            granted.append(match[0])
            dut.release_grant.value = 1
            await self.tick()
            dut.release_grant.value = 0

            # Only one hand-back may be in flight
            for _ in range(done_delay):
                assert not read(dut.release_valid), "hand-back requested while one is in flight"
                await self.tick()
            assert not read(dut.release_valid), "hand-back requested while one is in flight"

            rcv = self.rcv_nxt[session]
            covered = serial(end, rcv) <= 0
            trim = serial(rcv, seq)
            self.stats["covered" if covered else "hand_back"] += 1
            dut.release_done_valid.value = 1
            dut.release_done_covered.value = int(covered)
            dut.release_done_trim.value = trim & 0x7FF
            if not covered:
                self.advance(session, end, serial(end, rcv))
                self.expected.append((session, match[0][3][trim:]))
            await self.tick()
            dut.release_done_valid.value = 0
            dut.advance_valid.value = 0
        return granted

    async def drain(self):
        self.tready_rate = 1.0
        for _ in range(20000):
            if len(self.seen) == len(self.expected) and not read(self.dut.rx_tvalid):
                break
            await self.tick()
        await self.tick(10)

    async def window(self, session):
        self.dut.read_session.value = session
        await self.tick()
        return read(self.dut.read_window), read(self.dut.read_avail)

    async def duplicate(self, session):
        """The receiver owes the session a duplicate ACK."""
        self.dut.duplicate_valid.value = 1
        self.dut.duplicate_session.value = session
        await self.tick()
        self.dut.duplicate_valid.value = 0

    async def check(self, sessions):
        await self.drain()
        assert self.seen == self.expected, f"stream {self.seen} expected {self.expected}"
        assert self.delivered_events == len(self.expected)
        for s in sessions:
            avail = max(0, self.rx_window - self.queued[s])
            assert await self.window(s) == (min(0xFFFF, avail >> self.scale[s]), avail)
        assert read(self.dut.busy) == 0


@watchdog(400000)
async def test_random_segments(dut):
    """Random in-order, held, old and overlapping segments under backpressure."""
    rx = Receiver(dut, seed=21)
    await rx.start()
    rx.tready_rate = 0.5
    rng = random.Random(21)
    sessions = [0, 3, 17, 31]
    for s in sessions:
        await rx.activate(s, rng.randrange(1 << 32))
    for step in range(400):
        s = rng.choice(sessions)
        rcv = rx.rcv_nxt[s]
        length = rng.choice([1, 5, 8, 31, 32, 33, 127, 128, 129, 300, 700, 1460])
        offset = rng.choice([0, 0, 0, -rng.randrange(1, 200), rng.randrange(1, 3000)])
        payload = bytes(rng.randrange(256) for _ in range(length))
        await rx.segment(s, rcv + offset, payload)
        if step % 97 == 96:
            victim = rng.choice(sessions)
            await rx.drain()
            await rx.remove(victim)
            await rx.activate(victim, rng.randrange(1 << 32))
            rx.tready_rate = 0.5
        while sum(rx.queued.values()) > 6000:
            await rx.tick(20)
    for s in sessions:
        await rx.remove(s)
    await rx.check(sessions)
    dut._log.info("segments: %s", rx.stats)
    assert min(rx.stats.values()) > 0, rx.stats
    # Dropped held segments free their cells through the delivery queue
    await rx.tick(200)
    assert read(dut.free_cells) == CELLS, "cells lost"


@watchdog(100000)
async def test_full_buffer(dut):
    """With the stream stalled, sixteen segments of eight cells fill the buffer."""
    rx = Receiver(dut, seed=22)
    await rx.start()
    rx.tready_rate = 0.0
    await rx.activate(1, 1000)
    rng = random.Random(22)
    for index in range(16):
        await rx.segment(1, rx.rcv_nxt[1], bytes(rng.randrange(256) for _ in range(1024)),
                         expect_ok=True)
    assert read(dut.free_cells) == 0
    await rx.segment(1, rx.rcv_nxt[1], b"no room", expect_ok=False)
    assert read(dut.free_cells) == 0
    await rx.drain()
    assert read(dut.free_cells) == CELLS
    await rx.segment(1, rx.rcv_nxt[1], b"room again", expect_ok=True)
    await rx.check([1])


@watchdog(100000)
async def test_window_scale(dut):
    """Windows at receive scale 0 and 14, window updates on the rounded window and a change of size."""
    rx = Receiver(dut, rx_window=40000, seed=23)
    await rx.start()
    rx.tready_rate = 0.0
    await rx.activate(2, 0xFFFFF000, scale=0, mss=536)
    await rx.activate(9, 0x10, scale=14, mss=1460)
    rng = random.Random(23)
    for _ in range(12):
        for s in (2, 9):
            await rx.segment(s, rx.rcv_nxt[s], bytes(rng.randrange(256) for _ in range(1000)))
    for s in (2, 9):
        avail = rx.rx_window - rx.queued[s]
        assert await rx.window(s) == (avail >> rx.scale[s], avail)
        await send_frame_end(rx, s)
    assert rx.updates == []
    # At scale 14 the told edge moves from one unit to two only once 32,768 bytes are free
    await rx.drain()
    assert 2 in rx.updates and rx.updates.count(9) == 1, f"updates {rx.updates.count(2)} for 2, {rx.updates.count(9)} for 9"
    for s in (2, 9):
        assert await rx.window(s) == (40000 >> rx.scale[s], 40000)
    rx.rx_window = 20000
    dut.rx_window.value = 20000
    await rx.tick(3)
    await rx.check([2, 9])


@watchdog(30000)
async def test_window_update_threshold(dut):
    """A window update follows a drain of exactly min(MSS, RX_WINDOW / 2) bytes, not less."""
    rx = Receiver(dut, rx_window=8000, seed=24)
    await rx.start()
    rx.tready_rate = 0.0
    await rx.activate(5, 0x100, scale=0, mss=96)
    await rx.segment(5, rx.rcv_nxt[5], bytes(range(88)))
    await rx.drain()
    assert rx.updates == [], rx.updates
    await rx.segment(5, rx.rcv_nxt[5], bytes(range(96)))
    await rx.drain()
    assert rx.updates == [5], rx.updates
    await rx.check([5])


@watchdog(20000)
async def test_hand_back_in_flight(dut):
    """Two held segments come due together and the first hand-back is slow to complete."""
    rx = Receiver(dut, seed=25)
    await rx.start()
    session = 6
    base = 0xFFFFFF40
    await rx.activate(session, base)
    rng = random.Random(25)
    stream = bytes(rng.randrange(256) for _ in range(320))

    # Hold two adjacent segments past a gap
    first = (session, (base + 100) & MASK32, (base + 200) & MASK32, stream[100:200])
    second = (session, (base + 200) & MASK32, (base + 320) & MASK32, stream[200:320])
    for held in (first, second):
        assert await rx.segment(session, held[1], held[3]) == HOLD
    assert rx.held == [first, second]
    assert read(dut.held) == 1 << session
    assert not read(dut.release_valid)

    # The fill reaches past the start of the second, so both are due at once
    assert await rx.segment(session, base, stream[:230], hand_back=False) == DELIVER
    granted = await rx.hand_back(done_delay=6)
    assert sorted(granted) == sorted([first, second]), granted
    assert rx.held == []
    assert rx.stats["covered"] == 1 and rx.stats["hand_back"] == 1, rx.stats
    assert rx.rcv_nxt[session] == (base + 320) & MASK32

    await rx.check([session])
    assert b"".join(payload for _, payload in rx.seen) == stream
    assert read(dut.held) == 0
    assert read(dut.free_cells) == CELLS


async def take_packets(rx, count):
    """Let the strategy take this many more packets, then hold tready low again."""
    target = len(rx.seen) + count
    rx.tready_rate = 1.0
    for _ in range(5000):
        await rx.tick()
        if len(rx.seen) >= target:
            break
    rx.tready_rate = 0.0
    await rx.tick(30)


async def send_frame_end(rx, session, errored=False, window=None, ack=None):
    """A frame of the session ends carrying the ACK number and window field of this moment, or the given ones."""
    dut = rx.dut
    if window is None:
        window = max(0, rx.rx_window - rx.queued[session]) >> rx.scale[session]
    ack = rx.rcv_nxt[session] if ack is None else ack
    edge = (ack + (window << rx.scale[session])) & MASK32
    dut.end_ack.value = ack
    dut.end_valid.value = 1
    dut.end_session.value = session
    dut.end_errored.value = int(errored)
    dut.end_right_edge.value = edge
    await rx.tick()
    dut.end_valid.value = 0
    dut.end_errored.value = 0
    await rx.tick(4)


@watchdog(60000)
async def test_window_update_against_sent_edge(dut):
    """Updates are judged against the edge the last sent frame carried, not the last arrival."""
    rx = Receiver(dut, rx_window=8192, seed=26)
    await rx.start()
    rx.tready_rate = 0.0
    session = 3
    await rx.activate(session, 0x7000, mss=1460)
    rng = random.Random(26)

    async def segments(count):
        for _ in range(count):
            await rx.segment(session, rx.rcv_nxt[session], bytes(rng.randrange(256) for _ in range(500)))

    # The ACK for 4,000 bytes carries a window of 4,192.
    await segments(8)
    await send_frame_end(rx, session)
    assert rx.updates == []

    # 1,000 bytes taken, then an arrival, then 1,000 more: 2,000 beyond the sent edge.
    await take_packets(rx, 2)
    assert rx.updates == [], "update after 1,000 bytes"
    await segments(1)
    await take_packets(rx, 2)
    assert rx.updates == [session], f"no update 2,000 bytes past the sent edge: {rx.updates}"
    await send_frame_end(rx, session)

    # An arrival, 1,000 bytes taken, a frame carrying that edge, 1,000 more taken: no update.
    rx.updates.clear()
    await segments(1)
    await take_packets(rx, 2)
    await send_frame_end(rx, session)
    await take_packets(rx, 2)
    assert rx.updates == [], f"update only 1,000 bytes past the sent edge: {rx.updates}"

    # A frame ended in an error block moves nothing: 1,000 after a good frame, an errored
    # frame, then 1,000 more makes 2,000.
    await segments(4)
    await send_frame_end(rx, session)
    await take_packets(rx, 2)
    await send_frame_end(rx, session, errored=True)
    await take_packets(rx, 2)
    assert rx.updates == [session], f"errored frame moved the edge: {rx.updates}"
    await rx.check([session])


@watchdog(30000)
async def test_window_update_rounded_base(dut):
    """At scale 4 an arrival leaves the base off the unit grid, and the rounded gain is then negative.

    The first words taken after the arrival must not make an update due, and the whole packet
    makes exactly one.
    """
    rx = Receiver(dut, rx_window=8192, seed=27)
    await rx.start()
    rx.tready_rate = 0.0
    session = 5
    await rx.activate(session, 0x2000, scale=4, mss=536)
    await rx.segment(session, rx.rcv_nxt[session], bytes(k & 0xFF for k in range(636)))
    await rx.tick(10)
    assert rx.updates == []
    await take_packets(rx, 1)
    assert rx.updates == [session], f"updates for one packet of 636 bytes: {rx.updates}"
    await rx.check([session])


@watchdog(60000)
async def test_window_held_for_duplicates(dut):
    """While a duplicate ACK is owed, the field is the one of the last frame sent, and no update is judged."""
    rx = Receiver(dut, rx_window=8192, seed=28)
    await rx.start()
    rx.tready_rate = 0.0
    session = 6
    await rx.activate(session, 0x4000, mss=1460)
    for number in range(8):
        await rx.segment(session, rx.rcv_nxt[session], bytes((number + k) & 0xFF for k in range(500)))
    assert await rx.window(session) == (4192, 4192)
    await send_frame_end(rx, session)

    # 1,000 bytes taken are short of the threshold: the field follows them, no update
    await take_packets(rx, 2)
    assert rx.updates == []
    assert await rx.window(session) == (5192, 5192)

    # A held segment owes a duplicate ACK: the field goes back to the last frame's
    hole = rx.rcv_nxt[session]
    assert await rx.segment(session, hole + 500, bytes((7 * k) & 0xFF for k in range(500))) == HOLD
    await rx.duplicate(session)
    assert await rx.window(session) == (4192, 5192)

    # 2,000 more bytes taken make no update and leave the field. A frame built before the
    # hold with the field 5192 ends in it, and later frames follow that one.
    await take_packets(rx, 4)
    assert rx.updates == [], f"update while a duplicate ACK is owed: {rx.updates}"
    assert await rx.window(session) == (4192, 7192)
    await send_frame_end(rx, session, window=5192)
    assert await rx.window(session) == (5192, 7192)
    await send_frame_end(rx, session, window=5192)
    await rx.duplicate(session)
    assert await rx.window(session) == (5192, 7192)

    # The hole fills: the field follows the window again and updates are judged again
    assert await rx.segment(session, hole, bytes((3 * k) & 0xFF for k in range(500))) == DELIVER
    assert await rx.window(session) == (6192, 6192)
    await send_frame_end(rx, session)
    await take_packets(rx, 2)
    assert rx.updates == []
    await take_packets(rx, 2)
    assert rx.updates == [session], f"no update 2,000 bytes past the edge once the hole filled: {rx.updates}"

    # The last frame carried an older ACK number, so the first duplicate is a new ACK and the
    # field of the moment the hold starts is kept
    rx.updates.clear()
    await rx.segment(session, rx.rcv_nxt[session], bytes(300))
    field = (await rx.window(session))[0]
    assert await rx.segment(session, rx.rcv_nxt[session] + 300, bytes(300)) == HOLD
    await rx.duplicate(session)
    await take_packets(rx, 1)
    assert await rx.window(session) == (field, field + 300)
    assert rx.updates == []
    assert await rx.segment(session, rx.rcv_nxt[session], bytes(300)) == DELIVER
    await rx.check([session])


async def rounded_left_case(dut, scale, rx_window, seed):
    """One 100-byte segment while the stream stalls, a pure ACK carrying it, then a drain.

    Returns the receiver, the session and the updates seen after the drain.
    """
    rx = Receiver(dut, rx_window=rx_window, seed=seed)
    await rx.start()
    rx.tready_rate = 0.0
    session = 4
    start = 0x9000
    await rx.activate(session, start, scale=scale, mss=1460)
    await rx.segment(session, start, bytes((5 * k) & 0xFF for k in range(100)))
    field = (rx_window - 100) >> scale
    assert await rx.window(session) == (field, rx_window - 100)
    await send_frame_end(rx, session)
    assert rx.updates == []
    await take_packets(rx, 1)
    return rx, session, list(rx.updates)


@watchdog(30000)
async def test_window_update_rounded_left(dut):
    """At scale 13 the pure ACK of 100 bytes carries a field of 0, so its right edge lies left of
    the activation's. Once the strategy takes the bytes, the told edge is 8,192 past the one the
    frame carried, and an update is due.

    A frame built before the update and ending after it carries the older edge. It must not make
    the next words taken due again, and the update's own frame replaces the reference.
    """
    rx, session, updates = await rounded_left_case(dut, 13, 8192, 29)
    assert updates == [session], f"updates after the drain at scale 13: {updates}"
    assert await rx.window(session) == (1, 8192)
    start = rx.rcv_nxt[session] - 100

    rx.updates.clear()
    await send_frame_end(rx, session, window=0, ack=start + 100)
    await rx.segment(session, rx.rcv_nxt[session], bytes(100))
    await take_packets(rx, 1)
    assert rx.updates == [], f"second update from a frame built before the first: {rx.updates}"

    # The update's frame carries field 1 at ack start+100, a later frame field 1 at start+200
    await send_frame_end(rx, session, window=1, ack=start + 100)
    await send_frame_end(rx, session)
    await rx.segment(session, rx.rcv_nxt[session], bytes(1460))
    await send_frame_end(rx, session)
    await take_packets(rx, 1)
    assert rx.updates == [session], f"updates after 1,460 bytes taken at scale 13: {rx.updates}"
    await rx.check([session])


@watchdog(30000)
async def test_window_update_rounded_left_scale14(dut):
    """The same case at scale 14 with RX_WINDOW 16384: the drain opens the field from 0 to 1."""
    rx, session, updates = await rounded_left_case(dut, 14, 16384, 30)
    assert updates == [session], f"updates after the drain at scale 14: {updates}"
    assert await rx.window(session) == (1, 16384)
    await rx.check([session])


@watchdog(30000)
async def test_window_update_rounded_left_scale0(dut):
    """At scale 0 the carried edge never moves left: 100 bytes taken make no update, 1,460 do."""
    rx, session, updates = await rounded_left_case(dut, 0, 8192, 31)
    assert updates == [], f"update after 100 bytes taken at scale 0: {updates}"
    await rx.segment(session, rx.rcv_nxt[session], bytes(1360))
    await send_frame_end(rx, session)
    await take_packets(rx, 1)
    assert rx.updates == [], f"update 1,360 bytes past the carried edge: {rx.updates}"
    await rx.segment(session, rx.rcv_nxt[session], bytes(1460))
    await send_frame_end(rx, session)
    await take_packets(rx, 1)
    assert rx.updates == [session], f"updates 1,460 bytes past the carried edge: {rx.updates}"
    await rx.check([session])
