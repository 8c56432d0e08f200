"""Unit tests of the host frame path: receive FIFOs and mux, transmit FIFOs."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

LINES = 2
FIFO_WORDS = 256            # 2 KiB per line and direction
OUT_WORDS = 5               # words that may sit between the RAM and the stream
DECISION_WAIT = 4           # cycles from a frame's last beat to its keep decision
DROP_WAIT = 8               # cycles from a frame's last beat to its drop count
TX_FRAME_MAX = 1518
WATCHDOG_CYCLES = 400000


def words_of(data):
    """Split bytes into (value, keep) words, lane 0 first."""
    return [(int.from_bytes(data[i:i + 8], "little"), (1 << len(data[i:i + 8])) - 1)
            for i in range(0, len(data), 8)]


def field(handle, low, width):
    """Bits low to low + width - 1 of a vector, other bits may be unknown."""
    bits = str(handle.value)
    return int(bits[len(bits) - low - width:len(bits) - low], 2)


def keep_ok(keep, last):
    if not last:
        return keep == 0xFF
    return keep & (keep + 1) == 0


def random_bytes(rng, length):
    return bytes(rng.getrandbits(8) for _ in range(length))


class RxFrame:
    def __init__(self, data, keep, errors=0, not_before=0):
        self.data = data
        self.keep = keep
        self.errors = errors
        self.not_before = not_before
        self.words = len(words_of(data))
        self.sof_cycle = None
        self.eof_cycle = None
        self.upper = None        # room bound when the frame started
        self.candidate = False   # kept, and started after initialization


class RxLine:
    """MAC beats of one line and the parser's decisions, in frame order."""

    def __init__(self, rng, line, frames, beat_rate=1.0, gap=(1, 6)):
        self.rng = rng
        self.line = line
        self.frames = list(frames)
        self.beat_rate = beat_rate
        self.gap = gap
        self.current = None
        self.words = []
        self.wait = 0
        self.decisions = []      # (cycle, keep)
        self.last_decision = -1
        self.sent = []

    def idle(self):
        return not self.frames and self.current is None and not self.decisions

    def drive(self, cycle):
        """Return this cycle's beat (or None) and decision (or None)."""
        beat = None
        if self.current is None and self.frames and self.wait == 0 \
                and cycle >= self.frames[0].not_before:
            self.current = self.frames.pop(0)
            self.words = words_of(self.current.data)
            self.index = 0
        if self.current is not None and self.rng.random() < self.beat_rate:
            value, keep = self.words[self.index]
            sof = self.index == 0
            eof = self.index == len(self.words) - 1
            beat = (sof, eof, keep, value, self.current.errors if eof else 0)
            if sof:
                self.current.sof_cycle = cycle
            self.index += 1
            if eof:
                frame = self.current
                frame.eof_cycle = cycle
                at = max(cycle + self.rng.randint(0, DECISION_WAIT), self.last_decision + 1)
                assert at <= cycle + DECISION_WAIT
                self.decisions.append((at, frame.keep))
                self.last_decision = at
                self.sent.append(frame)
                self.current = None
                self.wait = self.rng.randint(*self.gap)
        elif self.current is None and self.wait:
            self.wait -= 1
        decision = None
        if self.decisions and self.decisions[0][0] == cycle:
            decision = self.decisions.pop(0)[1]
        return beat, decision


class RxBook:
    """What the host must see of one line, with the room bounds of each frame."""

    def __init__(self, line):
        self.line = line
        self.committed = 0       # words of frames known to be kept
        self.unresolved = []     # candidates waiting for their drop count
        self.taken = 0           # words the host took
        self.kept = []
        self.dropped = []
        self.candidates = 0

    def started(self, frame):
        if frame.candidate:
            self.candidates += 1
            pending = sum(other.words for other in self.unresolved)
            frame.upper = self.committed + pending - self.taken + frame.words

    def ended(self, frame):
        if frame.candidate:
            self.unresolved.append(frame)

    def drop_event(self, cycle):
        assert self.unresolved, f"line {self.line}: drop count without a kept frame"
        frame = self.unresolved.pop(0)
        assert cycle - frame.eof_cycle <= DROP_WAIT, f"line {self.line}: late drop count"
        assert frame.upper > FIFO_WORDS, (
            f"line {self.line}: frame of {len(frame.data)} bytes dropped with "
            f"{FIFO_WORDS - frame.upper + frame.words} words of room")
        self.dropped.append(frame)

    def settle(self, cycle):
        while self.unresolved and cycle - self.unresolved[0].eof_cycle > DROP_WAIT:
            frame = self.unresolved.pop(0)
            lower = self.committed - self.taken - OUT_WORDS
            assert lower + frame.words <= FIFO_WORDS, (
                f"line {self.line}: frame of {len(frame.data)} bytes kept without room")
            self.committed += frame.words
            self.kept.append(frame)


class RxSink:
    """AXI4-Stream slave for received frames, random tready."""

    def __init__(self, rng, ready_rate):
        self.rng = rng
        self.ready_rate = ready_rate
        self.ready = 0
        self.frames = [[] for _ in range(LINES)]
        self.order = []
        self.current = bytearray()
        self.line = None

    def drive(self, dut):
        self.ready = int(self.rng.random() < self.ready_rate)
        dut.rx_tready.value = self.ready

    def sample(self, dut):
        """Return the line of the word taken this cycle, or None."""
        if not (self.ready and int(dut.rx_tvalid.value)):
            return None
        keep = int(dut.rx_tkeep.value)
        last = int(dut.rx_tlast.value)
        line = int(dut.rx_tuser.value)
        assert keep_ok(keep, last), f"receive word keep {keep:#x}"
        assert self.line is None or self.line == line, "frames of both lines interleaved"
        self.line = line
        self.current += int(dut.rx_tdata.value).to_bytes(8, "little")[:bin(keep).count("1")]
        if last:
            self.frames[line].append(bytes(self.current))
            self.order.append(line)
            self.current = bytearray()
            self.line = None
        return line


class TxSource:
    """Host frames to send, each word holding until taken."""

    def __init__(self, rng, frames, valid_rate=1.0):
        self.rng = rng
        self.frames = list(frames)   # (line, data)
        self.valid_rate = valid_rate
        self.word = None
        self.words = []
        self.frame = None
        self.complete = [0] * LINES  # frames of 1 to 1518 bytes fully taken
        self.expected = [[] for _ in range(LINES)]
        self.oversize = 0
        self.oversize_events = 0

    def idle(self):
        return not self.frames and not self.words and self.word is None

    def drive(self, dut):
        if self.word is None:
            if not self.words and self.frames:
                self.frame = self.frames.pop(0)
                self.words = words_of(self.frame[1]) or [(0, 0)]
            if self.words and self.rng.random() < self.valid_rate:
                value, keep = self.words.pop(0)
                self.word = (value, keep, int(not self.words))
        dut.tx_tvalid.value = int(self.word is not None)
        if self.word is not None:
            dut.tx_tdata.value = self.word[0]
            dut.tx_tkeep.value = self.word[1]
            dut.tx_tlast.value = self.word[2]
            dut.tx_tuser.value = self.frame[0]

    def sample(self, dut, init_done):
        if self.word is None:
            return
        if not init_done:
            assert not int(dut.tx_tready.value), "host tready before initialization"
        if not int(dut.tx_tready.value):
            return
        last = self.word[2]
        self.word = None
        if last:
            line, data = self.frame
            if len(data) > TX_FRAME_MAX:
                self.oversize += 1
            elif data:
                self.expected[line].append(data)
                self.complete[line] += 1


class TxSink:
    """One line's transmitter: takes words at random and checks each frame."""

    def __init__(self, rng, line, ready_rate):
        self.rng = rng
        self.line = line
        self.ready_rate = ready_rate
        self.ready = 0
        self.frames = []
        self.current = bytearray()
        self.open = False

    def drive(self):
        self.ready = int(self.rng.random() < self.ready_rate)
        return self.ready

    def sample(self, dut, source):
        valid = int(dut.word_valid.value) >> self.line & 1
        if self.open:
            assert valid, f"line {self.line}: gap inside a frame"
        if not valid:
            return
        if not self.open and not self.current:
            assert source.complete[self.line] > len(self.frames), (
                f"line {self.line}: frame offered before it was complete")
        self.open = True
        if not self.ready:
            return
        keep = field(dut.word_keep, 8 * self.line, 8)
        last = field(dut.word_last, self.line, 1)
        data = field(dut.word_data, 64 * self.line, 64)
        assert keep_ok(keep, last) and keep, f"line {self.line}: word keep {keep:#x}"
        self.current += data.to_bytes(8, "little")[:bin(keep).count("1")]
        if last:
            self.frames.append(bytes(self.current))
            self.current = bytearray()
            self.open = False


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.init_done = 0
        self.init_cycle = 0
        self.clock_started = False
        self.skip_edge = False
        self.books = {}

    def zero_inputs(self):
        dut = self.dut
        for name in ("beat_valid", "beat_sof", "beat_eof", "beat_keep", "beat_data",
                     "beat_errors", "decision_valid", "decision_keep", "rx_tready",
                     "tx_tvalid", "tx_tdata", "tx_tkeep", "tx_tlast", "tx_tuser", "word_ready"):
            getattr(dut, name).value = 0

    async def reset(self, init_done=1, cycles=3):
        dut = self.dut
        if not self.clock_started:
            cocotb.start_soon(Clock(dut.clk, 2560, unit="ps").start())
            self.clock_started = True
        dut.rst_n.value = 0
        self.zero_inputs()
        dut.init_done.value = 0
        self.init_done = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await Timer(1, "ns")
            assert not int(dut.rx_tvalid.value) and not int(dut.tx_tready.value)
            assert not int(dut.word_valid.value), "frame offered in reset"
        # The first cycle after reset is driven by the next run
        dut.rst_n.value = 1
        self.set_init(init_done)
        self.books = {line: RxBook(line) for line in range(LINES)}
        self.skip_edge = True

    def set_init(self, value):
        self.init_done = value
        self.dut.init_done.value = value
        if value:
            self.init_cycle = self.cycle

    async def run(self, rx=(), sink=None, tx=None, tx_sinks=(), limit=200000,
                  stop_at=None, init_at=None):
        """Clock the models until every frame is through, or until stop_at cycles."""
        dut = self.dut
        books = self.books
        for _ in range(limit):
            if not self.skip_edge:
                await RisingEdge(dut.clk)
                await Timer(1, "ns")
            self.skip_edge = False
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, "cycle watchdog expired"
            if init_at is not None and self.cycle == init_at:
                self.set_init(1)

            # Registered outputs of the last edge
            assert not int(dut.events_other.value), "host path drove another unit's event"
            drops = int(dut.event_rx_drop.value)
            for line, book in books.items():
                if drops >> line & 1:
                    book.drop_event(self.cycle)
                book.settle(self.cycle)
            if tx is not None:
                tx.oversize_events += int(dut.event_tx_drop.value)

            # Inputs of this cycle
            valid = sof = eof = keep = data = errors = 0
            decision_valid = decision_keep = 0
            for source in rx:
                line = source.line
                beat, decision = source.drive(self.cycle)
                if beat is not None:
                    b_sof, b_eof, b_keep, b_data, b_errors = beat
                    frame = source.current if not b_eof else source.sent[-1]
                    if b_sof:
                        frame.candidate = frame.keep and self.init_done and \
                            self.cycle >= self.init_cycle
                        books[line].started(frame)
                    if b_eof:
                        books[line].ended(frame)
                    valid |= 1 << line
                    sof |= b_sof << line
                    eof |= b_eof << line
                    keep |= b_keep << (8 * line)
                    data |= b_data << (64 * line)
                    errors |= b_errors << (4 * line)
                if decision is not None:
                    decision_valid |= 1 << line
                    decision_keep |= int(decision) << line
            if rx:
                dut.beat_valid.value = valid
                dut.beat_sof.value = sof
                dut.beat_eof.value = eof
                dut.beat_keep.value = keep
                dut.beat_data.value = data
                dut.beat_errors.value = errors
                dut.decision_valid.value = decision_valid
                dut.decision_keep.value = decision_keep
            if sink is not None:
                sink.drive(dut)
            if tx is not None:
                tx.drive(dut)
            ready = 0
            for tx_sink in tx_sinks:
                ready |= tx_sink.drive() << tx_sink.line
            if tx_sinks:
                dut.word_ready.value = ready
            await Timer(1, "ns")

            # Handshakes of this cycle
            if sink is not None:
                line = sink.sample(dut)
                if line is not None and line in books:
                    books[line].taken += 1
            for tx_sink in tx_sinks:
                tx_sink.sample(dut, tx)
            if tx is not None:
                tx.sample(dut, self.init_done)

            if stop_at is not None and self.cycle >= stop_at:
                return books
            rx_done = all(source.idle() for source in rx) and all(
                not book.unresolved for book in books.values())
            rx_drained = sink is None or (not sink.current and all(
                len(sink.frames[line]) == len(book.kept) for line, book in books.items()))
            tx_done = tx is None or (tx.idle() and all(
                len(tx_sink.frames) == len(tx.expected[tx_sink.line]) for tx_sink in tx_sinks))
            if rx_done and rx_drained and tx_done and stop_at is None:
                break
        else:
            raise AssertionError("traffic did not drain")

        # The inputs of the last cycle still need their edge
        await RisingEdge(dut.clk)
        await Timer(1, "ns")
        self.zero_inputs()
        drops = int(dut.event_rx_drop.value)
        for line, book in books.items():
            if drops >> line & 1:
                book.drop_event(self.cycle)
        if tx is not None:
            tx.oversize_events += int(dut.event_tx_drop.value)
        return books

    def check_rx(self, sink):
        for line, book in self.books.items():
            expected = [frame.data for frame in book.kept]
            got = sink.frames[line]
            assert len(got) == len(expected), (
                f"line {line}: {len(got)} frames to the host, {len(expected)} expected")
            for index, (frame, want) in enumerate(zip(got, expected)):
                assert frame == want, f"line {line}: frame {index} differs"
            assert book.candidates == len(book.kept) + len(book.dropped)

    @staticmethod
    def check_tx(tx, tx_sinks):
        for tx_sink in tx_sinks:
            want = tx.expected[tx_sink.line]
            assert tx_sink.frames == want, (
                f"line {tx_sink.line}: {len(tx_sink.frames)} frames sent, {len(want)} expected")
        assert tx.oversize_events == tx.oversize, (
            f"{tx.oversize_events} tx drops counted, {tx.oversize} expected")


def rx_frames(rng, count, keep_rate=0.6, low=60, high=1514, tiny_rate=0.0):
    frames = []
    for _ in range(count):
        if rng.random() < tiny_rate:
            # A runt or cut frame, which the parser never keeps
            frames.append(RxFrame(random_bytes(rng, rng.randint(1, 24)), False,
                                  errors=rng.choice((1, 2, 8))))
            continue
        keep = rng.random() < keep_rate
        errors = 0 if keep or rng.random() < 0.5 else rng.choice((1, 2, 4, 8))
        frames.append(RxFrame(random_bytes(rng, rng.randint(low, high)), keep, errors))
    return frames


def tx_frames(rng, count, oversize_rate=0.05, empty_rate=0.03, lines=(0, 1)):
    frames = []
    for _ in range(count):
        line = rng.choice(lines)
        draw = rng.random()
        if draw < oversize_rate:
            length = rng.randint(TX_FRAME_MAX + 1, 2000)
        elif draw < oversize_rate + empty_rate:
            length = 0
        else:
            length = rng.choice((1, 7, 8, 9, 60, TX_FRAME_MAX, rng.randint(1, TX_FRAME_MAX)))
        frames.append((line, random_bytes(rng, length)))
    return frames


@cocotb.test()
async def test_rx_both_lines(dut):
    """Frames on both lines at full rate, keep and drop decisions, random host tready."""
    bench = Bench(dut, 101)
    await bench.reset()
    rng = bench.rng
    sources = [RxLine(rng, line, rx_frames(rng, 60), beat_rate=1.0) for line in range(LINES)]
    sink = RxSink(rng, 0.7)
    await bench.run(rx=sources, sink=sink)
    bench.check_rx(sink)
    kept = sum(len(book.kept) for book in bench.books.values())
    assert kept > 40, f"only {kept} frames kept"


@cocotb.test()
async def test_rx_overflow(dut):
    """A slow host: frames that do not fit are dropped whole and counted."""
    bench = Bench(dut, 102)
    await bench.reset()
    rng = bench.rng
    sources = [RxLine(rng, line, rx_frames(rng, 50, keep_rate=0.9, low=200), beat_rate=1.0)
               for line in range(LINES)]
    sink = RxSink(rng, 0.12)
    await bench.run(rx=sources, sink=sink)
    bench.check_rx(sink)
    for line, book in bench.books.items():
        assert len(book.dropped) >= 5, f"line {line}: only {len(book.dropped)} frames dropped"
        assert len(book.kept) >= 5, f"line {line}: only {len(book.kept)} frames kept"


@cocotb.test()
async def test_rx_10g_short_frames(dut):
    """Beats two cycles in five, one-cycle gaps and runts between kept frames."""
    bench = Bench(dut, 103)
    await bench.reset()
    rng = bench.rng
    sources = [RxLine(rng, line, rx_frames(rng, 80, low=60, high=300, tiny_rate=0.4),
                      beat_rate=0.4, gap=(1, 2)) for line in range(LINES)]
    sink = RxSink(rng, 0.8)
    await bench.run(rx=sources, sink=sink)
    bench.check_rx(sink)

    # Back-to-back one-beat frames, so four decisions wait at once
    sources = [RxLine(rng, line, [RxFrame(random_bytes(rng, rng.randint(1, 8)), False, 1)
                                  for _ in range(30)]
                      + rx_frames(rng, 10, keep_rate=1.0, high=200), beat_rate=1.0, gap=(0, 0))
               for line in range(LINES)]
    await bench.run(rx=sources, sink=sink)
    bench.check_rx(sink)


@cocotb.test()
async def test_rx_alternate_lines(dut):
    """With frames waiting on both lines, the lines take turns frame by frame."""
    bench = Bench(dut, 104)
    await bench.reset()
    rng = bench.rng
    sources = [RxLine(rng, line, rx_frames(rng, 6, keep_rate=1.0, low=60, high=250))
               for line in range(LINES)]
    sink = RxSink(rng, 0.0)
    await bench.run(rx=sources, sink=sink, stop_at=bench.cycle + 600)
    assert all(source.idle() for source in sources)
    sink.ready_rate = 0.5
    await bench.run(rx=sources, sink=sink)
    bench.check_rx(sink)
    assert len(sink.order) == 12
    assert all(a != b for a, b in zip(sink.order, sink.order[1:])), f"line order {sink.order}"


@cocotb.test()
async def test_rx_before_init(dut):
    """Frames before initialization are dropped without a count, later ones arrive."""
    bench = Bench(dut, 105)
    await bench.reset(init_done=0)
    rng = bench.rng
    early = [RxLine(rng, line, rx_frames(rng, 8, keep_rate=1.0, high=400)) for line in range(LINES)]
    sink = RxSink(rng, 1.0)
    await bench.run(rx=early, sink=sink)
    assert sink.frames == [[], []], "frame received before initialization reached the host"
    assert all(not book.dropped and not book.kept for book in bench.books.values())

    # Twenty quiet cycles, then initialization, then traffic from its first cycle
    await bench.run(stop_at=bench.cycle + 20)
    late = [RxLine(rng, line, rx_frames(rng, 12, keep_rate=0.8)) for line in range(LINES)]
    await bench.run(rx=late, sink=sink, init_at=bench.cycle + 1)
    bench.check_rx(sink)


@cocotb.test()
async def test_tx_frames(dut):
    """Host frames for both lines with oversize and empty ones, backpressure both sides."""
    bench = Bench(dut, 201)
    await bench.reset()
    rng = bench.rng
    tx = TxSource(rng, tx_frames(rng, 150), valid_rate=0.8)
    sinks = [TxSink(rng, line, 0.6) for line in range(LINES)]
    await bench.run(tx=tx, tx_sinks=sinks)
    bench.check_tx(tx, sinks)
    assert tx.oversize >= 3


@cocotb.test()
async def test_tx_full_and_edges(dut):
    """Stalled transmitters fill the FIFOs; sizes around 1518 bytes and empty frames."""
    bench = Bench(dut, 202)
    await bench.reset()
    rng = bench.rng
    frames = []
    for length in (0, 1, 8, 9, 1517, 1518, 1519, 1520, 1525, 2000, 0, 60):
        for line in range(LINES):
            frames.append((line, random_bytes(rng, length)))
    frames += tx_frames(rng, 40, oversize_rate=0.1, lines=(1,))
    tx = TxSource(rng, frames, valid_rate=1.0)
    sinks = [TxSink(rng, line, 0.0) for line in range(LINES)]
    await bench.run(tx=tx, tx_sinks=sinks, stop_at=bench.cycle + 2000)
    assert not tx.idle(), "host not held off by full FIFOs"
    for sink in sinks:
        sink.ready_rate = 0.9
    await bench.run(tx=tx, tx_sinks=sinks)
    bench.check_tx(tx, sinks)
    assert tx.oversize == 2 * 4 + sum(len(d) > TX_FRAME_MAX for _, d in frames[24:])


@cocotb.test()
async def test_tx_before_init(dut):
    """tready stays low until initialization ends, then the waiting frame goes."""
    bench = Bench(dut, 203)
    await bench.reset(init_done=0)
    rng = bench.rng
    tx = TxSource(rng, tx_frames(rng, 20, oversize_rate=0.0, empty_rate=0.0))
    sinks = [TxSink(rng, line, 1.0) for line in range(LINES)]
    await bench.run(tx=tx, tx_sinks=sinks, stop_at=bench.cycle + 100)
    assert tx.complete == [0, 0]
    await bench.run(tx=tx, tx_sinks=sinks, init_at=bench.cycle + 1)
    bench.check_tx(tx, sinks)


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset in the middle of frames both ways, then traffic from the first cycle after it."""
    bench = Bench(dut, 301)
    await bench.reset()
    rng = bench.rng
    for stop in (137, 411, 905):
        sources = [RxLine(rng, line, rx_frames(rng, 20, keep_rate=0.8)) for line in range(LINES)]
        sink = RxSink(rng, 0.5)
        tx = TxSource(rng, tx_frames(rng, 30), valid_rate=0.9)
        sinks = [TxSink(rng, line, 0.5) for line in range(LINES)]
        await bench.run(rx=sources, sink=sink, tx=tx, tx_sinks=sinks, stop_at=bench.cycle + stop)
        assert any(source.current is not None for source in sources) or tx.words, \
            "reset not in mid-frame"
        await bench.reset()

        # Every transfer after the reset starts in its first cycle
        sources = [RxLine(rng, line, rx_frames(rng, 10, keep_rate=0.8)) for line in range(LINES)]
        sink = RxSink(rng, 0.8)
        tx = TxSource(rng, tx_frames(rng, 20))
        sinks = [TxSink(rng, line, 0.8) for line in range(LINES)]
        await bench.run(rx=sources, sink=sink, tx=tx, tx_sinks=sinks)
        bench.check_rx(sink)
        bench.check_tx(tx, sinks)
        assert all(source.sent[0].sof_cycle == bench.init_cycle + 1 for source in sources)
