"""Message output unit against the reference model, with the parser and store driven from Python."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from out_model import (OP_CHAIN, OP_CUT, OP_END, OP_GAP, PAYLOAD_MAX, Chain, Cut, End,
                       Gap, cells, expected, payload, to_words, words)

CLOCK_PS = 2560
FIFO_WORDS = 256
LIVE_LATENCY_MAX = 5


def watchdog(cycles):
    """Fail a test that runs past its cycle budget."""
    return cocotb.test(timeout_time=cycles * CLOCK_PS, timeout_unit="ps")


def read(signal):
    text = str(signal.value)
    assert all(bit in "01" for bit in text), f"{signal._name} is {text}"
    return int(text, 2)


class Bench:
    """Drives commands, the live lines and the store at falling edges and collects the stream."""

    def __init__(self, dut, seed, tready=1.0, live_idle=0.0, store_idle=0.0, read_idle=0.0,
                 command_idle=0.0):
        self.dut = dut
        self.random = random.Random(seed)
        self.tready = tready
        self.live_idle = live_idle
        self.store_idle = store_idle
        self.read_idle = read_idle
        self.command_idle = command_idle
        self.cycle = 0
        self.clear()

    def clear(self):
        self.commands = []
        self.next_command = 0
        self.live = [[] for _ in range(2)]
        self.live_cycles = {}
        self.chains = {}
        self.store_words = []
        self.received = []
        self.events = {"message": 0, "cancel": 0, "malformed": 0, "gap_marker": 0}
        self.fifo_level_max = 0
        self.next_head = 0
        self.reading = None
        self.flush_next = None
        self.flushes = []
        self.flush_done = []
        self.drops = []

    def idle_inputs(self):
        dut = self.dut
        for name in ("cmd_valid", "cmd_op", "cmd_line", "cmd_feed", "cmd_seq", "cmd_count",
                     "cmd_head", "cmd_tail", "cmd_cells", "cmd_words", "live_valid", "live_sop",
                     "live_eop", "live_last_lane", "live_good", "live_data", "read_ready",
                     "store_valid", "store_sop", "store_eop", "store_last_lane", "store_good",
                     "store_data", "tready", "flush_valid", "flush_feed", "flush_queued"):
            getattr(dut, name).value = 0

    async def start(self):
        Clock(self.dut.clk, CLOCK_PS, unit="ps").start()
        await self.reset()

    async def reset(self, cycles=3):
        self.dut.rst_n.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            assert read(self.dut.tvalid) == 0, "stream valid in reset"
            assert read(self.dut.cmd_ready) == 0, "command taken in reset"
            assert read(self.dut.store_ready) == 0, "store word taken in reset"
            assert read(self.dut.read_valid) == 0, "chain read in reset"
        self.dut.rst_n.value = 1
        self.clear()

    def add(self, commands):
        self.commands.extend(commands)

    # One cycle: sample the outputs, set the inputs for the next edge
    def step(self):
        dut = self.dut
        self.cycle += 1

        # Events of the last edge
        for name in self.events:
            self.events[name] += read(getattr(dut, f"event_{name}"))
        done = read(dut.flush_done)
        if done:
            resume = (read(dut.resume_feed), read(dut.resume_seq)) if read(dut.resume_valid) else None
            self.flush_done.append((self.cycle, done, resume))

        # A flush counts the feed's CHAIN and GAP commands not yet taken, the
        # one offered in this cycle included. The store stays idle in that cycle.
        flush = self.flush_next
        self.flush_next = None
        dut.flush_valid.value = int(flush is not None)
        if flush is not None:
            queued = sum(1 for command in self.commands[self.next_command:]
                         if isinstance(command, (Chain, Gap)) and command.feed == flush)
            dut.flush_feed.value = flush
            dut.flush_queued.value = queued
            self.flushes.append((self.cycle, flush, queued, len(self.commands),
                                 self.reading["taken"] if self.reading else None))

        # Stream
        tready = 1 if self.random.random() < self.tready else 0
        dut.tready.value = tready
        if read(dut.tvalid) and tready:
            keep = read(dut.tkeep)
            size = bin(keep).count("1")
            self.received.append((
                read(dut.tdata).to_bytes(16, "little")[:size], keep, bool(read(dut.tlast)),
                read(dut.user_feed), read(dut.user_seq), read(dut.user_kind), bool(read(dut.user_start)),
                bool(read(dut.user_end)), bool(read(dut.user_bad)), self.cycle))

        # Commands
        cut_ready = read(dut.status_cut_ready)
        fifo_free = read(dut.status_fifo_free)
        self.fifo_level_max = max(self.fifo_level_max, read(dut.u_out.fifo_level))
        dut.cmd_valid.value = 0
        if self.next_command < len(self.commands) and self.random.random() >= self.command_idle:
            command = self.commands[self.next_command]
            if not isinstance(command, Cut) or (cut_ready and fifo_free >= command.reserve):
                self.drive_command(command)
                if read(dut.cmd_ready):
                    self.command_taken(command)

        # Live lines, written as whole vectors once a cycle
        valid = sop = eop = good = lanes = data = 0
        for line in range(2):
            queue = self.live[line]
            if queue and queue[0][0] <= self.cycle and self.random.random() >= self.live_idle:
                _, packet_id, index, word = queue.pop(0)
                self.live_cycles[(packet_id, index)] = self.cycle
                word_sop, word_eop, last_lane, word_good, value = word
                valid |= 1 << line
            else:
                word_sop, word_eop = 0, 0
                last_lane, word_good = self.random.randrange(8), self.random.randrange(2)
                value = self.random.getrandbits(64)
            sop |= int(word_sop) << line
            eop |= int(word_eop) << line
            good |= int(word_good) << line
            lanes |= last_lane << (3 * line)
            data |= value << (64 * line)
        dut.live_valid.value = valid
        dut.live_sop.value = sop
        dut.live_eop.value = eop
        dut.live_good.value = good
        dut.live_last_lane.value = lanes
        dut.live_data.value = data

        # Store: a drop ends the chain being read, then read requests and words
        # with backpressure
        dut.read_ready.value = 0
        dut.store_valid.value = 0
        if read(dut.store_drop):
            assert self.reading is not None, "drop with no chain being read"
            self.drops.append((self.cycle, self.reading["command"], self.reading["taken"]))
            self.store_words.clear()
            self.reading = None
            return
        if flush is not None:
            return
        if read(dut.read_valid) and self.random.random() >= self.read_idle:
            dut.read_ready.value = 1
            head = read(dut.read_head)
            assert head in self.chains, f"read of unknown chain at cell {head}"
            chain = self.chains.pop(head)
            assert read(dut.read_cells) == chain["cells"], "chain read with other cell count"
            assert read(dut.read_tail) == chain["tail"], "chain read with other tail"
            assert read(dut.read_feed) == chain["feed"], "chain read with other feed"
            for data in chain["packets"]:
                self.store_words.extend(to_words(data))
            self.reading = {"command": chain["command"], "taken": 0}
            chain["command"].accepted = self.cycle
        store_valid = 0
        if self.store_words and self.random.random() >= self.store_idle:
            store_valid = 1
            sop, eop, last_lane, good, value = self.store_words[0]
            dut.store_sop.value = sop
            dut.store_eop.value = eop
            dut.store_last_lane.value = last_lane
            dut.store_good.value = good
            dut.store_data.value = value
            if read(dut.store_ready):
                self.store_words.pop(0)
                self.reading["taken"] += 1
                if not self.store_words:
                    self.reading = None
        dut.store_valid.value = store_valid

    def drive_command(self, command):
        dut = self.dut
        dut.cmd_valid.value = 1
        dut.cmd_feed.value = command.feed
        dut.cmd_seq.value = command.seq
        dut.cmd_line.value = 0
        dut.cmd_count.value = 0
        dut.cmd_head.value = 0
        dut.cmd_tail.value = 0
        dut.cmd_cells.value = 0
        dut.cmd_words.value = 0
        if isinstance(command, Cut):
            dut.cmd_op.value = OP_CUT
            dut.cmd_line.value = command.line
            dut.cmd_words.value = command.reserve
        elif isinstance(command, Chain):
            dut.cmd_op.value = OP_CHAIN
            if not hasattr(command, "head"):
                command.head = self.next_head
                command.tail = (self.next_head + 37) % 512
                self.next_head = (self.next_head + 1) % 512
            dut.cmd_head.value = command.head
            dut.cmd_tail.value = command.tail
            dut.cmd_cells.value = sum(cells(data) for data in command.packets)
        elif isinstance(command, Gap):
            dut.cmd_op.value = OP_GAP
            dut.cmd_count.value = command.count
        else:
            dut.cmd_op.value = OP_END

    def command_taken(self, command):
        index = self.next_command
        self.next_command += 1
        if isinstance(command, Cut):
            assert not self.live[command.line], "CUT given while a live packet is still queued"
            start = self.cycle + command.delay
            for number, word in enumerate(to_words(command.data, command.good)):
                self.live[command.line].append((start, (index, 0), number, word))
        elif isinstance(command, Chain):
            self.chains[command.head] = {"cells": sum(cells(data) for data in command.packets),
                                         "tail": command.tail, "feed": command.feed,
                                         "packets": command.packets, "command": command}

    def busy(self):
        return (self.next_command < len(self.commands) or any(self.live) or self.chains
                or self.store_words)

    async def run(self, limit=None, settle=40):
        """Run until every command is done and the stream has gone quiet."""
        want = expected(self.commands)
        limit = self.cycle + (limit or 40 * len(want.transfers) + 20000)
        quiet = 0
        while quiet < settle:
            await FallingEdge(self.dut.clk)
            self.step()
            if self.cycle >= limit:
                self.dump()
            assert self.cycle < limit, (f"run did not finish: {len(self.received)} of "
                                        f"{len(want.transfers)} transfers")
            done = not self.busy() and len(self.received) >= len(want.transfers)
            quiet = quiet + 1 if done else 0
        self.check(want)
        return want

    def dump(self):
        """Log the unit's state when a run stalls."""
        top = self.dut.u_out
        for path in ("u_source.state_q", "u_source.reserved_q", "u_split.state_q", "u_split.written_q",
                     "u_split.base_q", "u_split.pos_q", "u_split.left_q", "u_split.end_valid_q",
                     "u_split.end_length_q", "u_split.job_started_q", "u_split.item_empty",
                     "u_split.desc_empty", "u_split.fifo_empty", "u_split.job_empty", "u_split.take",
                     "u_stream.cur_valid_q", "u_stream.cur_word_q", "u_stream.cur_left_q",
                     "u_stream.free_base_q", "u_stream.out_valid_q", "u_stream.out_wait_q",
                     "u_stream.cancel_done_q"):
            node = top
            for part in path.split("."):
                node = getattr(node, part)
            self.dut._log.info(f"{path} = {node.value}")
        self.dut._log.info(f"live {[len(q) for q in self.live]} {[q[:1] for q in self.live]} chains {list(self.chains)} "
                           f"store words {len(self.store_words)} cut_ready {read(self.dut.status_cut_ready)} "
                           f"free {read(self.dut.status_fifo_free)} cmd_ready {read(self.dut.cmd_ready)} "
                           f"read_valid {read(self.dut.read_valid)} cycle {self.cycle}")
        self.dut._log.info(f"next command {self.next_command} of {len(self.commands)}: "
                           f"{self.commands[self.next_command - 1]}")

    def check(self, want):
        got = self.received
        for index, (transfer, seen) in enumerate(zip(want.transfers, got)):
            fields = (transfer.data, transfer.keep, transfer.last, transfer.feed, transfer.seq,
                      transfer.kind, transfer.start, transfer.end, transfer.bad)
            if fields != seen[:9]:
                context = "\n".join(t.describe() for t in want.transfers[max(0, index - 3):index + 2])
                raise AssertionError(
                    f"transfer {index}: expected {transfer.describe()}, got "
                    f"kind {seen[5]} feed {seen[3]} seq {seen[4]} keep {seen[1]:04x} "
                    f"start {seen[6]} end {seen[7]} bad {seen[8]} last {seen[2]} "
                    f"data {seen[0].hex()}\nexpected around it:\n{context}")
        assert len(got) == len(want.transfers), (
            f"{len(got)} transfers, expected {len(want.transfers)}")
        assert self.events["message"] == want.messages, (
            f"out_message {self.events['message']}, expected {want.messages}")
        assert self.events["cancel"] == want.cancels, (
            f"out_cancel {self.events['cancel']}, expected {want.cancels}")
        assert self.events["malformed"] == want.malformed, (
            f"out_malformed {self.events['malformed']}, expected {want.malformed}")
        assert self.events["gap_marker"] == want.gap_markers, (
            f"out_gap_marker {self.events['gap_marker']}, expected {want.gap_markers}")

    def latencies(self, want):
        """Cycles from each live word to the transfer that ends with its last byte."""
        result = []
        for transfer, seen in zip(want.transfers, self.received):
            if transfer.origin is None or transfer.origin[1] is None:
                continue
            packet_id, last_byte = transfer.origin
            key = (packet_id, last_byte // 8)
            if key in self.live_cycles and transfer.last:
                result.append(seen[9] - self.live_cycles[key])
        return result


# Stimulus
def messages(rng, count, low=0, high=40):
    return [bytes(rng.getrandbits(8) for _ in range(rng.randint(low, high))) for _ in range(count)]


def fit(bodies, limit=PAYLOAD_MAX):
    """The leading messages that fit in one payload."""
    size = 20
    for index, body in enumerate(bodies):
        size += 2 + len(body)
        if size > limit:
            return bodies[:index]
    return bodies


def fill_packet(rng, seq, low, high, limit=PAYLOAD_MAX):
    """Messages of random length up to the payload limit."""
    bodies = []
    size = 20
    while True:
        body = bytes(rng.getrandbits(8) for _ in range(rng.randint(low, high)))
        if size + 2 + len(body) > limit or len(bodies) == 0xFFFE:
            break
        bodies.append(body)
        size += 2 + len(body)
    return payload(seq, bodies)


def malform(rng, data):
    """A packet whose message blocks disagree with its length or count."""
    seq, count = int.from_bytes(data[10:18], "big"), int.from_bytes(data[18:20], "big")
    way = rng.randrange(4)
    if way == 0:
        return data + bytes(rng.randint(1, 30))
    if way == 1 and len(data) > 22:
        return data[:rng.randrange(21, len(data))]
    if way == 2:
        return data[:18] + (count + rng.randint(1, 3)).to_bytes(2, "big") + data[20:]
    position = 20
    blocks = []
    while position + 2 <= len(data):
        blocks.append(position)
        position += 2 + int.from_bytes(data[position:position + 2], "big")
    if not blocks:
        return data + b"\x01"
    at = rng.choice(blocks)
    length = int.from_bytes(data[at:at + 2], "big") + rng.choice([1, 7, 300, 60000])
    return data[:at] + min(length, 0xFFFF).to_bytes(2, "big") + data[at + 2:]


def overlapping_chain(rng, feed, first, total, low=0, high=40):
    """Stored copies of the range [first, first + total) with other boundaries and overlaps."""
    stream = messages(rng, total + 8, low, high)
    packets = []
    seq = first
    while seq < first + total:
        back = rng.choice([0, 0, 0, 1, 3])
        start = max(first - 2, seq - back)
        count = rng.randint(1, 12)
        bodies = fit(stream[start - first + 2:start - first + 2 + count], PAYLOAD_MAX - 40)
        packets.append(payload(start, bodies))
        seq = max(seq, start + max(1, len(bodies)))
        if rng.random() < 0.15:
            stale = max(first - 2, start - rng.randint(2, 6))
            packets.append(payload(stale, stream[stale - first + 2:stale - first + 2 + 2]))
    return Chain(feed, first, packets)


def random_command(rng, seq, live_only=False):
    """One random command and the sequence number after it."""
    feed = rng.randrange(8)
    pick = rng.random()
    if live_only or pick < 0.5:
        bodies = fit(messages(rng, rng.randint(0, 30), 0, rng.choice([16, 40, 200])), PAYLOAD_MAX - 40)
        count = len(bodies)
        data = payload(seq, bodies)
        good = rng.random() > 0.15
        reserve = words(data)
        if rng.random() < 0.1:
            data = malform(rng, data)
            reserve = max(reserve, words(data))
        elif rng.random() < 0.1 and len(data) > 21:
            data = data[:rng.randrange(20, len(data))]
            good = False
        threshold = seq + rng.randint(0, max(0, count - 1)) if rng.random() < 0.3 else seq
        return Cut(rng.randrange(2), feed, threshold, data, good, reserve, rng.randint(1, 6)), seq + count
    if pick < 0.8:
        total = rng.randint(1, 40)
        chain = overlapping_chain(rng, feed, seq, total, 0, rng.choice([16, 40, 120]))
        if rng.random() < 0.15:
            index = rng.randrange(len(chain.packets))
            chain.packets[index] = malform(rng, chain.packets[index])
        return chain, seq + total
    if pick < 0.93:
        count = rng.randint(1, 1000)
        return Gap(feed, seq, count), seq + count
    return End(feed, seq), seq


async def start(dut, seed, **options):
    bench = Bench(dut, seed, **options)
    await bench.start()
    return bench


# Tests
@watchdog(400000)
async def test_every_message_length(dut):
    """Every length 0 to 40 and long ones to 1400, live and stored, with and without backpressure."""
    bench = await start(dut, 11)
    rng = random.Random(11)
    seq = 1000
    lengths = list(range(41)) + [47, 63, 64, 65, 100, 127, 128, 129, 255, 256, 257, 511, 700, 1000,
                                  1399, 1400]
    for length in lengths:
        for repeat in range(2):
            count = max(1, min(6, 1400 // max(1, length + 2)))
            data = payload(seq, [bytes(rng.getrandbits(8) for _ in range(length))
                                 for _ in range(count)])
            if repeat == 0:
                bench.add([Cut(length % 2, length % 8, seq, data)])
            else:
                bench.add([Chain(length % 8, seq, [data])])
            seq += count
    await bench.run()
    bench.tready = 0.4
    bench.received.clear()
    for name in bench.events:
        bench.events[name] = 0
    bench.commands, bench.next_command = [], 0
    for length in lengths:
        count = max(1, min(6, 1400 // max(1, length + 2)))
        data = payload(seq, [bytes(rng.getrandbits(8) for _ in range(length)) for _ in range(count)])
        bench.add([Cut(0, 1, seq, data), Chain(2, seq, [data])])
        seq += count
    await bench.run()


@watchdog(300000)
async def test_full_rate(dut):
    """12, 17 and 25-byte messages back to back on a full line: no backlog, cycles measured."""
    bench = await start(dut, 12)
    rng = random.Random(12)
    for length in (12, 17, 25):
        bench.received.clear()
        bench.commands, bench.next_command = [], 0
        for name in bench.events:
            bench.events[name] = 0
        seq = 1 << 40
        for _ in range(6):
            data = fill_packet(rng, seq, length, length)
            # Ethernet, IPv4, UDP, FCS, preamble and gap take 8 cycles of the line
            bench.add([Cut(0, 3, seq, data, delay=8)])
            seq += int.from_bytes(data[18:20], "big")
        first = bench.cycle
        want = await bench.run(settle=20)
        latencies = bench.latencies(want)
        line_words = sum(words(c.data) + 8 for c in bench.commands)
        last = max(seen[9] for seen in bench.received)
        dut._log.info(f"{length}-byte messages: {len(latencies)} messages, {line_words} line "
                      f"cycles, output done {last - first} cycles after the first command, "
                      f"latency {min(latencies)} to {max(latencies)} cycles, "
                      f"FIFO level up to {bench.fifo_level_max} words")
        assert max(latencies) <= LIVE_LATENCY_MAX, (
            f"{length}-byte messages fell behind the line: latency up to {max(latencies)} cycles")
        assert bench.fifo_level_max <= 2, f"FIFO backed up to {bench.fifo_level_max} words"
        bench.fifo_level_max = 0


@watchdog(200000)
async def test_live_latency(dut):
    """Live packets on an empty FIFO with tready high: at most 5 cycles from word to transfer."""
    bench = await start(dut, 13)
    rng = random.Random(13)
    seq = 77
    for _ in range(60):
        data = payload(seq, messages(rng, rng.randint(1, 12), 0, 60))
        bench.add([Cut(rng.randrange(2), 5, seq, data, delay=rng.randint(1, 4))])
        seq += int.from_bytes(data[18:20], "big")
    want = await bench.run()
    latencies = bench.latencies(want)
    dut._log.info(f"live latency over {len(latencies)} messages: {min(latencies)} to "
                  f"{max(latencies)} cycles")
    assert max(latencies) <= LIVE_LATENCY_MAX, f"live latency up to {max(latencies)} cycles"


@watchdog(600000)
async def test_backpressure(dut):
    """Random tready, live gaps at 10G spacing and store stalls."""
    for seed, tready in ((21, 0.3), (22, 0.7), (23, 0.9)):
        bench = await start(dut, seed, tready=tready, live_idle=0.6, store_idle=0.3,
                            read_idle=0.5, command_idle=0.3)
        rng = random.Random(seed)
        seq = rng.getrandbits(48)
        for _ in range(50):
            command, seq = random_command(rng, seq)
            bench.add([command])
        await bench.run()


@watchdog(300000)
async def test_live_verdicts(dut):
    """Live packets that end good and bad, with thresholds inside and past them."""
    bench = await start(dut, 31, tready=0.8)
    rng = random.Random(31)
    seq = 5000
    for index in range(40):
        count = rng.randint(1, 10)
        data = payload(seq, messages(rng, count, 0, 50))
        threshold = seq + [0, rng.randrange(count), count, count + 3][index % 4]
        bench.add([Cut(index % 2, 2, threshold, data, good=index % 3 != 0)])
        seq += count
    await bench.run()


@watchdog(300000)
async def test_truncated(dut):
    """Live packets whose frame ends early, cut at every byte after the header."""
    bench = await start(dut, 41, tready=0.9)
    rng = random.Random(41)
    seq = 90
    data = payload(seq, [bytes(range(length)) for length in (3, 0, 17, 33, 5)])
    for end in range(20, len(data)):
        threshold = seq + rng.choice([0, 0, 1, 3])
        bench.add([Cut(end % 2, 6, threshold, data[:end], good=False, reserve=words(data))])
    await bench.run()


@watchdog(400000)
async def test_chain_overlap(dut):
    """Chains with stale copies, overlaps and other packet boundaries."""
    bench = await start(dut, 51, tready=0.7, store_idle=0.2)
    rng = random.Random(51)
    seq = 300
    for _ in range(25):
        total = rng.randint(1, 60)
        bench.add([overlapping_chain(rng, rng.randrange(8), seq, total, 0, rng.choice([12, 40, 150]))])
        seq += total
    await bench.run()


@watchdog(400000)
async def test_malformed(dut):
    """Malformed packets live and stored: cancel, gap marker, and the next packet is right."""
    bench = await start(dut, 61, tready=0.8)
    rng = random.Random(61)
    seq = 10 ** 6
    for index in range(60):
        count = rng.randint(0, 8)
        data = payload(seq, messages(rng, count, 0, 45))
        bad = malform(rng, data)
        threshold = seq + (rng.randint(0, count) if index % 3 == 0 else 0)
        if index % 2:
            bench.add([Cut(index % 2, 4, threshold, bad, reserve=max(words(data), words(bad)))])
        else:
            after = payload(seq + count, messages(rng, 3, 0, 30))
            bench.add([Chain(4, threshold, [bad, after])])
            count += 3
        seq += count + 1
    await bench.run()


@watchdog(300000)
async def test_markers_in_order(dut):
    """GAP and END markers queued behind live packets and chains come out in command order."""
    bench = await start(dut, 71, tready=0.6)
    rng = random.Random(71)
    seq = 1
    for _ in range(30):
        data = payload(seq, messages(rng, 4, 0, 30))
        bench.add([Cut(0, 1, seq, data), Gap(1, seq + 4, 9), End(2, seq + 13),
                   Chain(3, seq + 13, [payload(seq + 13, messages(rng, 3, 0, 20))]),
                   Gap(3, (1 << 64) - 5, (1 << 64) - 1), End(4, (1 << 63) + seq)])
        seq += 16
    await bench.run()


@watchdog(600000)
async def test_reset_mid_traffic(dut):
    """Reset at random points of a random run, then a command in the first cycle after it."""
    bench = await start(dut, 81, tready=0.7, live_idle=0.3, store_idle=0.2)
    rng = random.Random(81)
    for round_ in range(4):
        seq = rng.getrandbits(40)
        for _ in range(20):
            command, seq = random_command(rng, seq)
            bench.add([command])
        for _ in range(rng.randint(30, 600)):
            await FallingEdge(dut.clk)
            bench.step()
        await bench.reset(rng.randint(1, 4))
        seq = rng.getrandbits(40)
        data = payload(seq, messages(rng, 5, 0, 30))
        bench.add([Cut(round_ % 2, 1, seq, data, delay=1), Gap(1, seq + 5, 2)])
        await bench.run()


@watchdog(1500000)
async def test_random(dut):
    """A long random mix of every command, verdict, malformed packet and stall."""
    bench = await start(dut, 91, tready=0.85, live_idle=0.2, store_idle=0.1, command_idle=0.2)
    rng = random.Random(91)
    seq = 1 << 20
    for _ in range(300):
        command, seq = random_command(rng, seq)
        bench.add([command])
    await bench.run()


@watchdog(400000)
async def test_short_messages_back_up(dut):
    """Messages under 6 bytes at full rate back up into the FIFO, and a stalled stream fills it."""
    bench = await start(dut, 101)
    rng = random.Random(101)
    seq = 400
    for _ in range(4):
        data = fill_packet(rng, seq, 0, 5)
        bench.add([Cut(1, 0, seq, data, delay=8)])
        seq += int.from_bytes(data[18:20], "big")
    await bench.run()
    dut._log.info(f"0 to 5-byte messages: FIFO level up to {bench.fifo_level_max} words")
    assert bench.fifo_level_max > 8, "short messages did not back up into the FIFO"

    # A long chain behind a stalled stream fills the FIFO and holds the store
    bench.tready = 0.05
    bench.received.clear()
    bench.commands, bench.next_command = [], 0
    for name in bench.events:
        bench.events[name] = 0
    bench.fifo_level_max = 0
    packets = [fill_packet(rng, seq + 200 * index, 100, 400) for index in range(3)]
    bench.add([Chain(7, seq, packets)])
    await bench.run()
    assert bench.fifo_level_max == FIFO_WORDS, f"FIFO level only reached {bench.fifo_level_max}"


def after_flush(commands, flushed, feed, words_taken):
    """The commands as the stream must show them after a flush of feed.

    The feed's chains given before the flush and not read by then are left
    out, and the chain being read keeps only the packets that had started.
    The feed's GAP commands given before the flush are left out too, because
    the tests give them behind a chain of the feed that is still being read.
    """
    result = []
    for index, command in enumerate(commands):
        if index < flushed and isinstance(command, Gap) and command.feed == feed:
            continue
        if index >= flushed or not isinstance(command, Chain) or command.feed != feed:
            result.append(command)
            continue
        accepted = getattr(command, "accepted", None)
        if accepted is None or accepted >= words_taken[0]:
            continue
        if command is words_taken[1]:
            kept, total = [], 0
            for data in command.packets:
                if total >= words_taken[2]:
                    break
                kept.append(data)
                total += words(data)
            if kept:
                result.append(Chain(command.feed, command.seq, kept))
            continue
        result.append(command)
    return result


def reach(chain, kept):
    """The first message after the kept packets of a chain, as the splitter's threshold moves."""
    threshold = chain.seq
    for data in kept:
        seq, count = int.from_bytes(data[10:18], "big"), int.from_bytes(data[18:20], "big")
        threshold = max(threshold, seq + count)
    return threshold


async def flush_run(bench, commands, feed, when):
    """Give the commands, flush feed once when() holds, and run until the stream is complete.

    Returns the flush record (cycle, feed, queued, commands given, words
    taken of the chain being read).
    """
    dut = bench.dut
    bench.received.clear()
    bench.commands, bench.next_command = [], 0
    for name in bench.events:
        bench.events[name] = 0
    bench.flushes, bench.flush_done, bench.drops = [], [], []
    bench.add(commands)
    limit = bench.cycle + 60000
    while not when():
        await FallingEdge(dut.clk)
        bench.step()
        assert bench.cycle < limit, "flush point never reached"
    bench.flush_next = feed
    await FallingEdge(dut.clk)
    bench.step()
    return bench.flushes[0]


async def flush_finish(bench, want):
    quiet = 0
    limit = bench.cycle + 60000
    while quiet < 40:
        await FallingEdge(bench.dut.clk)
        bench.step()
        assert bench.cycle < limit, "flush run did not finish"
        done = not bench.busy() and len(bench.received) >= len(want.transfers)
        quiet = quiet + 1 if done else 0
    bench.check(want)
    source = bench.dut.u_out.u_source
    assert all(int(source.stale_q[feed].value) == 0 for feed in range(8)), "stale count left over"
    assert all(int(source.resume_wait_q[feed].value) == 0 for feed in range(8)), "flush still waits"


@watchdog(800000)
async def test_flush_stops_chain(dut):
    """A flush stops the chain being read at its next packet boundary, drops the feed's queued CHAIN
    and GAP commands, and answers with where the feed's stream stopped."""
    rng = random.Random(131)
    bench = await start(dut, 131, tready=0.25)

    # Flush points in words of the chain being read: before its first word, at
    # the end of its second packet and inside its third
    for case, point in enumerate(("start", "boundary", "inside")):
        seq = 1000 * (case + 1)
        packets = [fill_packet(rng, seq + 6 * index, 150, 200) for index in range(6)]
        first = Chain(1, seq, packets)
        boundary = sum(words(data) for data in packets[:2])
        target = {"start": 0, "boundary": boundary, "inside": boundary + 7}[point]
        commands = [first, Chain(1, seq + 40, [fill_packet(rng, seq + 40, 150, 200)]), Gap(2, seq, 5),
                    Chain(3, seq, [fill_packet(rng, seq, 20, 60) for _ in range(2)]), Gap(1, seq + 46, 4),
                    Chain(1, seq + 50, [fill_packet(rng, seq + 50, 150, 200)]),
                    Chain(1, seq + 60, [fill_packet(rng, seq + 60, 150, 200)])]

        def at_target():
            return (bench.reading is not None and bench.reading["command"] is first
                    and bench.reading["taken"] == target)

        flush_cycle, _, queued, flushed, taken = await flush_run(bench, commands, 1, at_target)
        assert taken == target
        bench.add([Chain(1, seq + 80, [fill_packet(rng, seq + 80, 150, 200)]), Gap(1, seq + 90, 3)])
        kept = after_flush(bench.commands, flushed, 1, (flush_cycle, first, target))
        await flush_finish(bench, expected(kept))

        # The stopped chain and every stale chain were dropped in the store,
        # and the flush was answered once, after the last word of the feed was
        # taken, with the first message the strategy did not get
        stale = sum(1 for command in bench.commands[:flushed]
                    if isinstance(command, Chain) and command.feed == 1 and command is not first)
        dropped = [command for _, command, _ in bench.drops]
        assert first in dropped, "the chain being read was not dropped"
        assert len(dropped) == stale + 1, f"{len(dropped)} drops, expected {stale + 1}"
        assert [bits for _, bits, _ in bench.flush_done] == [0b10], f"flush answers {bench.flush_done}"
        done_cycle, _, resume = bench.flush_done[0]
        first_drop = min(cycle for cycle, command, _ in bench.drops if command is first)
        assert done_cycle <= first_drop + 2, "flush answered late"
        stopped = [packet for packet in kept if packet is not first and isinstance(packet, Chain)
                   and packet.feed == 1 and packet.seq == seq]
        assert resume == (1, reach(first, stopped[0].packets if stopped else [])), \
            f"resume {resume}, expected {reach(first, stopped[0].packets if stopped else [])}"
        dut._log.info(f"flush at {point}: queued {queued}, {len(dropped)} chains dropped, "
                      f"resume at {resume[1]}, {len(bench.received)} transfers")

    # Nothing of the feed being read: the answer waits for the first command of
    # the feed given since the last flush and carries its sequence number
    other = Chain(3, 9000, [fill_packet(rng, 9000 + 8 * index, 150, 200) for index in range(4)])
    waiting = [Gap(1, 5000, 2), Chain(1, 5002, [fill_packet(rng, 5002, 150, 200)])]

    def other_reading():
        return bench.reading is not None and bench.reading["command"] is other and bench.reading["taken"] > 20

    flush_cycle, _, queued, flushed, _ = await flush_run(bench, [other] + waiting, 1, other_reading)
    kept = [command for command in bench.commands if command not in waiting]
    await flush_finish(bench, expected(kept))
    assert [(bits, resume) for _, bits, resume in bench.flush_done] == [(0b10, (1, 5000))], \
        f"flush answers {bench.flush_done}"
    assert bench.flush_done[0][0] > flush_cycle + 20, "flush answered before the queued commands ran"
    assert len(bench.drops) == 1, f"{len(bench.drops)} drops, expected 1"

    # A second flush while only stale commands of the feed wait, and a third
    # with nothing of the feed left: both are answered at once, without a position
    other = Chain(3, 9100, [fill_packet(rng, 9100 + 8 * index, 150, 200) for index in range(4)])
    later = Chain(3, 9200, [fill_packet(rng, 9200 + 8 * index, 150, 200) for index in range(4)])
    waiting = [Chain(1, 6000, [fill_packet(rng, 6000, 150, 200)]),
               Chain(1, 6010, [fill_packet(rng, 6010, 150, 200)])]
    await flush_run(bench, [other, waiting[0], later, waiting[1]], 1, other_reading)
    limit = bench.cycle + 60000
    while not (bench.reading is not None and bench.reading["command"] is later):
        await FallingEdge(dut.clk)
        bench.step()
        assert bench.cycle < limit, "second chain never read"
    bench.flush_next = 1
    await FallingEdge(dut.clk)
    bench.step()
    await flush_finish(bench, expected([other, later]))
    answers = [(bits, resume) for _, bits, resume in bench.flush_done]
    assert answers == [(0b10, (1, 6000)), (0b10, None)], f"flush answers {answers}"
    assert len(bench.drops) == 2, f"{len(bench.drops)} drops, expected 2"
    await flush_run(bench, [], 1, lambda: True)
    await flush_finish(bench, expected([]))
    assert [(bits, resume) for _, bits, resume in bench.flush_done] == [(0b10, None)]
