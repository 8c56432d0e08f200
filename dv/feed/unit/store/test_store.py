"""Packet store against a Python model of cells, chains and counts."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CLOCK_PS = 2560
CELLS = 512
CELL_BYTES = 128
FEEDS = 8
LINES = 2
RESERVE = 12
CELL_W = 9
COUNT_W = 10
PACKET_CELLS_W = 4
PAYLOAD_MIN = 20
PAYLOAD_MAX = 1472
GRANT_QUEUE = 4
LINK, FREE = 0, 1
TEN_G_STROBES = (1, 0, 1, 0, 0)


def watchdog(cycles):
    """Fail a test that runs past its cycle budget."""
    return cocotb.test(timeout_time=cycles * CLOCK_PS, timeout_unit="ps")


def read(signal):
    text = str(signal.value)
    assert all(bit in "01" for bit in text), f"{signal._name} is {text}"
    return int(text, 2)


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def cells_for(length):
    return (length + CELL_BYTES - 1) // CELL_BYTES


class Packet:
    """One STORE packet: what its line sends and what the store should make of it."""

    def __init__(self, line, feed, length, data, good, covers, cells=None, sent=None):
        self.line = line
        self.feed = feed
        self.length = length
        self.data = data
        self.good = good
        self.covers = covers
        self.cells = cells_for(length) if cells is None else cells
        # A truncated frame ends early with a bad eop word
        self.sent = length if sent is None else sent
        self.head = None
        self.tail = None

    def words(self):
        count = (self.sent + 7) // 8
        for index in range(count):
            chunk = self.data[index * 8:min(index * 8 + 8, self.sent)]
            last = index == count - 1
            yield {
                "sop": index == 0,
                "eop": last,
                "last_lane": (self.sent - 1) % 8 if last else 0,
                "good": self.good if last else 0,
                "data": int.from_bytes(chunk.ljust(8, b"\0"), "little"),
            }

    @property
    def word_count(self):
        return (self.sent + 7) // 8

    @property
    def used(self):
        return min((self.word_count + 15) // 16, self.cells)

    @property
    def stored_good(self):
        return self.good and self.word_count <= 16 * self.cells


class Chain:
    def __init__(self, feed, packet):
        self.feed = feed
        self.packets = [packet]
        self.links_pending = 0
        self.last_link_step = -10

    @property
    def cells(self):
        return sum(packet.used for packet in self.packets)


class Line:
    """Sends granted packets at the line's rhythm."""

    def __init__(self, index, bench):
        self.index = index
        self.bench = bench
        self.granted = []     # (ready step, packet), sop not yet sent
        self.current = None
        self.gap = 0
        self.strobe = 0
        self.sent = []        # sent or being sent, stored pulse not yet seen
        self.wanted = []      # packets waiting for a grant request
        self.hold_until = 0   # a refused packet still takes its time on the line

    def step(self):
        bench = self.bench
        strobe = True
        if bench.ten_g:
            strobe = TEN_G_STROBES[self.strobe % len(TEN_G_STROBES)] == 1
            self.strobe += 1
        word = None
        if strobe:
            if self.current is None and self.gap > 0:
                self.gap -= 1
            elif self.current is None and self.granted and self.granted[0][0] <= bench.step_count:
                packet = self.granted.pop(0)[1]
                self.current = packet.words()
                self.sent.append(packet)
            if self.current is not None:
                word = next(self.current)
                if word["eop"]:
                    self.current = None
                    self.gap = bench.random.randint(*bench.gap_range)
        return word


class StoreBench:
    def __init__(self, dut, seed, ten_g=False):
        self.dut = dut
        self.random = random.Random(seed)
        self.ten_g = ten_g
        self.gap_range = (0, 12)
        self.bad_rate = 0.15
        self.truncate_rate = 0.05
        self.covers_rate = 0.3
        self.free_rate = 0.15
        self.link_rate = 0.7
        self.close_rate = 0.05
        self.chain_free_rate = 0.2
        self.ready_rate = 0.8
        self.outstanding = 2
        self.length_max = PAYLOAD_MAX
        self.reading = True
        self.drop_rate = 0.0
        self.quota = [self.random.randint(60, 200) for _ in range(FEEDS)]
        self.reset_model()

    # Model
    def reset_model(self):
        self.available = CELLS
        self.feed_cells = [0] * FEEDS
        self.lines = [Line(line, self) for line in range(LINES)]
        self.open = [None] * FEEDS
        self.ready_chains = []
        self.ops = []
        self.expected = []
        self.owned = set()
        self.alloc_pending = None
        self.deferred = []
        self.step_count = 0
        self.alloc_turn = 0
        self.read_driving = None
        self.drop_next = None
        self.dropping = []
        self.counts = {"granted": 0, "refused_quota": 0, "refused_full": 0, "refused_reserve": 0, "stored_good": 0,
                       "stored_bad": 0, "words_read": 0, "chains_read": 0, "chains_freed": 0,
                       "chains_dropped": 0}

    def give_back(self, feed, cells):
        self.feed_cells[feed] -= cells
        self.available += cells
        assert self.feed_cells[feed] >= 0

    def predict(self, line, feed, cells, covers):
        quota = self.feed_cells[feed] + cells > self.quota[feed]
        room = len(self.lines[line].granted) < GRANT_QUEUE
        floor = cells if covers else cells + RESERVE
        full = self.available < cells or not room
        return (not quota and not full and self.available >= floor, quota, full)

    def new_packet(self, line, feed=None, length=None, good=None, covers=None):
        if length is None:
            if self.random.random() < 0.5:
                length = self.random.randint(PAYLOAD_MIN, 140)
            else:
                length = self.random.randint(PAYLOAD_MIN, self.length_max)
        if feed is None:
            feed = self.random.randrange(FEEDS)
        if good is None:
            good = 0 if self.random.random() < self.bad_rate else 1
        if covers is None:
            covers = self.random.random() < self.covers_rate
        data = bytes(self.random.getrandbits(8) for _ in range(length))
        sent = None
        if not good and self.random.random() < self.truncate_rate / max(self.bad_rate, 1e-9):
            sent = self.random.randint(1, length)
        return Packet(line, feed, length, data, good, covers, sent=sent)

    # Ports
    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_PS, unit="ps").start()
        self.idle_inputs()
        quota = 0
        for feed in range(FEEDS):
            quota |= self.quota[feed] << (feed * CELL_W)
        dut.quota_flat.value = quota
        await self.reset()

    def idle_inputs(self):
        dut = self.dut
        for name in ("parse_valid", "parse_sop", "parse_eop", "parse_good", "parse_last_lane",
                     "parse_data", "alloc_valid", "alloc_line", "alloc_feed", "alloc_cells",
                     "alloc_covers", "chain_valid", "chain_op", "chain_feed", "chain_first",
                     "chain_last", "chain_cells", "read_valid", "read_feed", "read_head",
                     "read_tail", "read_cells", "read_drop", "out_ready"):
            getattr(dut, name).value = 0

    async def reset(self, cycles=3):
        dut = self.dut
        self.idle_inputs()
        dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        self.reset_model()
        dut.rst_n.value = 1
        # A request in the first cycle out of reset is refused as full
        await self.alloc_during_init()
        for _ in range(CELLS + 10):
            if read(dut.init_done):
                break
            await FallingEdge(dut.clk)
        assert read(dut.init_done), "store not ready after its sweep"
        assert read(dut.free_cells) == CELLS

    async def alloc_during_init(self):
        dut = self.dut
        assert read(dut.init_done) == 0
        dut.alloc_valid.value = 1
        dut.alloc_line.value = 0
        dut.alloc_feed.value = 0
        dut.alloc_cells.value = 1
        dut.alloc_covers.value = 1
        await FallingEdge(dut.clk)
        dut.alloc_valid.value = 0
        assert read(dut.answer_valid) == 1
        assert read(dut.answer_grant) == 0 and read(dut.answer_refuse_full) == 1
        assert read(dut.read_ready) == 0

    def check_counts(self):
        dut = self.dut
        # A dropped chain is freed once the store has emptied its read buffer
        for chain, deadline in list(self.dropping):
            if read(dut.free_cells) == self.available + chain.cells:
                self.dropping.remove((chain, deadline))
                self.release_chain(chain)
            else:
                assert self.step_count < deadline, f"dropped chain of {chain.cells} cells not freed"
        assert read(dut.free_cells) == self.available, \
            f"free cells {read(dut.free_cells)}, model {self.available} at step {self.step_count}"
        flat = read(dut.feed_cells_flat)
        for feed in range(FEEDS):
            assert field(flat, feed, COUNT_W) == self.feed_cells[feed], \
                f"feed {feed} cells {field(flat, feed, COUNT_W)}, model {self.feed_cells[feed]}"

    # One cycle
    async def step(self, traffic=True):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.step_count += 1
        self.deferred = []
        self.take_stored()
        self.check_answer()
        self.check_counts()
        self.take_output()
        self.drive_read()
        self.drive_alloc(traffic)
        self.drive_lines()
        self.drive_op()
        for effect in self.deferred:
            effect()

    def take_stored(self):
        dut = self.dut
        valid = read(dut.stored_valid)
        for line in range(LINES):
            if not (valid >> line) & 1:
                continue
            assert self.lines[line].sent, f"stored pulse on line {line} with no packet sent"
            packet = self.lines[line].sent.pop(0)
            assert (read(dut.stored_line) >> line) & 1 == line
            good = (read(dut.stored_good) >> line) & 1
            cells = field(read(dut.stored_cells), line, PACKET_CELLS_W)
            head = field(read(dut.stored_head), line, CELL_W)
            tail = field(read(dut.stored_tail), line, CELL_W)
            assert good == packet.stored_good, f"line {line} packet good {good}, model {packet.stored_good}"
            assert cells == packet.used, f"line {line} packet of {cells} cells, model {packet.used}"
            released = packet.cells - packet.used if good else packet.cells
            self.give_back(packet.feed, released)
            if not good:
                self.counts["stored_bad"] += 1
                continue
            self.counts["stored_good"] += 1
            assert head not in self.owned and tail not in self.owned, \
                f"packet cells {head}..{tail} already held"
            assert (head == tail) == (cells == 1)
            self.owned |= {head, tail}
            packet.head, packet.tail = head, tail
            self.place(packet)

    def place(self, packet):
        """The decision model: free the packet, append it to its feed's chain or start one."""
        feed = packet.feed
        roll = self.random.random()
        if roll < self.free_rate:
            self.ops.append(("free", Chain(feed, packet)))
            return
        chain = self.open[feed]
        if chain is not None and self.random.random() < self.link_rate:
            chain.links_pending += 1
            self.ops.append(("link", chain, chain.packets[-1], packet))
            chain.packets.append(packet)
            return
        self.close(feed)
        self.open[feed] = Chain(feed, packet)

    def close(self, feed):
        chain = self.open[feed]
        self.open[feed] = None
        if chain is None:
            return
        if self.random.random() < self.chain_free_rate:
            self.ops.append(("free", chain))
        else:
            self.ready_chains.append(chain)

    def check_answer(self):
        dut = self.dut
        pending, self.alloc_pending = self.alloc_pending, None
        valid = read(dut.answer_valid)
        assert valid == (pending is not None)
        if pending is None:
            return
        packet, (grant, quota, full) = pending
        seen = (read(dut.answer_grant), read(dut.answer_refuse_quota), read(dut.answer_refuse_full))
        assert seen == (int(grant), int(quota), int(full)), \
            f"alloc of {packet.cells} cells feed {packet.feed}: seen {seen}, model {(grant, quota, full)}"

    def take_output(self):
        dut = self.dut
        # A drop comes in the cycle after the last word taken, as the output
        # unit gives it, and takes no word
        dut.read_drop.value = 0
        if self.drop_next is not None:
            chain, self.drop_next = self.drop_next, None
            dut.read_drop.value = 1
            dut.out_ready.value = 0
            assert all(end is None or end is chain for _, end in self.expected)
            self.expected = []
            self.dropping.append((chain, self.step_count + 12))
            self.counts["chains_dropped"] += 1
            return
        ready = self.random.random() < self.ready_rate
        dut.out_ready.value = int(ready)
        if not read(dut.out_valid) or not ready:
            return
        assert self.expected, "store sends a word with no chain read"
        word, end = self.expected.pop(0)
        seen = {"sop": read(dut.out_sop), "eop": read(dut.out_eop), "good": read(dut.out_good)}
        assert seen == {"sop": int(word["sop"]), "eop": int(word["eop"]), "good": 1}, \
            f"word flags {seen}, expected {word}"
        if word["eop"]:
            assert read(dut.out_last_lane) == word["last_lane"]
            mask = (1 << (8 * (word["last_lane"] + 1))) - 1
        else:
            mask = (1 << 64) - 1
        assert read(dut.out_data) & mask == word["data"] & mask, \
            f"data {read(dut.out_data):016x}, expected {word['data']:016x}"
        self.counts["words_read"] += 1
        if end is not None:
            self.deferred.append(lambda chain=end: self.release_chain(chain))
        elif word["eop"] and self.random.random() < self.drop_rate:
            self.drop_next = next(end for _, end in self.expected if end is not None)

    def release_chain(self, chain):
        self.give_back(chain.feed, chain.cells)
        for packet in chain.packets:
            self.owned.discard(packet.head)
            self.owned.discard(packet.tail)

    def drive_read(self):
        dut = self.dut
        # With drops, a chain is asked for only once the one before is out,
        # as the output unit does
        idle = not self.expected and self.drop_next is None and not self.dropping
        if self.read_driving is None and self.ready_chains and self.reading \
                and (idle or self.drop_rate == 0.0):
            candidate = self.ready_chains[0]
            if candidate.links_pending == 0 and self.step_count >= candidate.last_link_step + 2:
                self.read_driving = self.ready_chains.pop(0)
        chain = self.read_driving
        dut.read_valid.value = int(chain is not None)
        if chain is None:
            return
        dut.read_feed.value = chain.feed
        dut.read_head.value = chain.packets[0].head
        dut.read_tail.value = chain.packets[-1].tail
        dut.read_cells.value = chain.cells
        if read(dut.read_ready):
            # Taken at the coming edge
            self.read_driving = None
            self.counts["chains_read"] += 1
            words = []
            for packet in chain.packets:
                words += [(word, None) for word in packet.words()]
            words[-1] = (words[-1][0], chain)
            self.expected += words

    def drive_alloc(self, traffic):
        dut = self.dut
        dut.alloc_valid.value = 0
        if traffic:
            for line in self.lines:
                waiting = len(line.granted) + (line.current is not None) + len(line.wanted)
                if waiting < self.outstanding and self.step_count >= line.hold_until:
                    line.wanted.append(self.new_packet(line.index))
        for offset in range(LINES):
            line = self.lines[(self.alloc_turn + offset) % LINES]
            if line.wanted:
                self.alloc_turn = line.index + 1
                self.request(line.wanted.pop(0))
                return

    def request(self, packet):
        dut = self.dut
        dut.alloc_valid.value = 1
        dut.alloc_line.value = packet.line
        dut.alloc_feed.value = packet.feed
        dut.alloc_cells.value = packet.cells
        dut.alloc_covers.value = int(packet.covers)
        answer = self.predict(packet.line, packet.feed, packet.cells, packet.covers)
        self.alloc_pending = (packet, answer)
        grant, quota, full = answer
        if grant:
            self.counts["granted"] += 1

            def take(packet=packet):
                self.feed_cells[packet.feed] += packet.cells
                self.available -= packet.cells
                self.lines[packet.line].granted.append((self.step_count + 1, packet))

            self.deferred.append(take)
        else:
            self.counts["refused_quota" if quota else "refused_full" if full else "refused_reserve"] += 1
            line = self.lines[packet.line]
            line.hold_until = self.step_count + packet.word_count + self.random.randint(*self.gap_range)

    def drive_lines(self):
        dut = self.dut
        valid = sop = eop = good = lanes = data = 0
        for line in self.lines:
            word = line.step()
            if word is None:
                continue
            valid |= 1 << line.index
            sop |= int(word["sop"]) << line.index
            eop |= int(word["eop"]) << line.index
            good |= int(word["good"]) << line.index
            lanes |= word["last_lane"] << (3 * line.index)
            data |= word["data"] << (64 * line.index)
        dut.parse_valid.value = valid
        dut.parse_sop.value = sop
        dut.parse_eop.value = eop
        dut.parse_good.value = good
        dut.parse_last_lane.value = lanes
        dut.parse_data.value = data

    def drive_op(self):
        dut = self.dut
        dut.chain_valid.value = 0
        if not self.ops:
            return
        op = self.ops.pop(0)
        dut.chain_valid.value = 1
        if op[0] == "link":
            _, chain, before, after = op
            dut.chain_op.value = LINK
            dut.chain_feed.value = chain.feed
            dut.chain_first.value = before.tail
            dut.chain_last.value = after.head
            dut.chain_cells.value = 0
            chain.links_pending -= 1
            chain.last_link_step = self.step_count
        else:
            chain = op[1]
            dut.chain_op.value = FREE
            dut.chain_feed.value = chain.feed
            dut.chain_first.value = chain.packets[0].head
            dut.chain_last.value = chain.packets[-1].tail
            dut.chain_cells.value = chain.cells
            self.counts["chains_freed"] += 1
            self.deferred.append(lambda chain=chain: self.release_chain(chain))

    # Phases
    async def run(self, cycles):
        for _ in range(cycles):
            if self.random.random() < self.close_rate:
                self.close(self.random.randrange(FEEDS))
            await self.step()

    async def drain(self, limit=40000):
        for line in self.lines:
            line.wanted = []
        for _ in range(limit):
            busy = any(line.granted or line.current or line.sent for line in self.lines)
            if not busy:
                for feed in range(FEEDS):
                    self.close(feed)
            if not busy and not self.ops and not self.ready_chains and self.read_driving is None \
                    and not self.expected and self.alloc_pending is None and not self.dropping \
                    and self.drop_next is None:
                break
            await self.step(traffic=False)
        for _ in range(4):
            await self.step(traffic=False)
        assert not self.expected and not self.ready_chains, "chains left unread"
        assert self.available == CELLS and self.feed_cells == [0] * FEEDS
        assert read(self.dut.free_cells) == CELLS, "store does not end empty"
        assert not self.owned


async def random_run(dut, seed, ten_g, cycles, **knobs):
    bench = StoreBench(dut, seed, ten_g)
    for name, value in knobs.items():
        setattr(bench, name, value)
    await bench.start()
    await bench.run(cycles)
    await bench.drain()
    dut._log.info("counts: %s", bench.counts)
    return bench


@watchdog(60000)
async def test_single_packets(dut):
    """A few packets on each line, read back and freed."""
    bench = StoreBench(dut, 1)
    bench.free_rate = 0.0
    bench.chain_free_rate = 0.0
    bench.bad_rate = 0.0
    bench.ready_rate = 1.0
    await bench.start()
    for length in (20, 32, 33, 127, 128, 129, 1472):
        for line in range(LINES):
            bench.lines[line].wanted.append(bench.new_packet(line, feed=line, length=length, good=1))
        for _ in range(300):
            await bench.step(traffic=False)
    await bench.drain()
    assert bench.counts["stored_good"] == 14 and bench.counts["words_read"] > 0


@watchdog(200000)
async def test_random_25g(dut):
    """Both lines at full rate, good, bad and truncated packets, links, frees and backpressure."""
    bench = await random_run(dut, 25, False, 40000)
    assert bench.counts["stored_bad"] > 0 and bench.counts["chains_read"] > 20


@watchdog(200000)
async def test_random_25g_back_to_back(dut):
    """Packets with no gap between them on either line and the output always ready."""
    bench = await random_run(dut, 26, False, 20000, gap_range=(0, 0), ready_rate=1.0,
                             outstanding=3)
    assert bench.counts["stored_good"] > 100


@watchdog(200000)
async def test_random_10g(dut):
    """Both lines at the 10G rhythm with heavy output backpressure."""
    bench = await random_run(dut, 10, True, 40000, ready_rate=0.3)
    assert bench.counts["chains_read"] > 10


@watchdog(200000)
async def test_store_pressure(dut):
    """Output stalled for long stretches, so quotas and the reserve refuse requests."""
    bench = StoreBench(dut, 77)
    bench.quota = [511, 300, 200, 120, 80, 40, 20, 12]
    bench.close_rate = 0.001
    bench.free_rate = 0.02
    bench.chain_free_rate = 0.05
    await bench.start()
    for phase in range(4):
        bench.ready_rate = 0.0 if phase % 2 == 0 else 0.9
        await bench.run(8000)
    await bench.drain()
    assert bench.counts["refused_quota"] > 0 and bench.counts["refused_full"] > 0


@watchdog(60000)
async def test_quota_and_reserve(dut):
    """Grants at the exact quota and reserve edges, and a full grant queue."""
    bench = StoreBench(dut, 5)
    bench.quota = [20, 511, 511, 511, 511, 511, 511, 511]
    bench.reading = False
    bench.free_rate = 0.0
    bench.chain_free_rate = 0.0
    bench.close_rate = 0.0
    await bench.start()

    async def ask(line, feed, cells, covers, expect):
        while len(bench.lines[line].granted) > 1:
            await bench.step(traffic=False)
        packet = bench.new_packet(line, feed=feed, length=cells * CELL_BYTES, good=1, covers=covers)
        assert bench.predict(line, feed, cells, covers) == expect
        bench.lines[line].wanted.append(packet)
        await bench.step(traffic=False)
        await bench.step(traffic=False)

    # Feed 0 up to its quota of 20 exactly, then one more cell is refused
    await ask(0, 0, 12, False, (True, False, False))
    await ask(0, 0, 8, False, (True, False, False))
    await ask(0, 0, 1, True, (False, True, False))
    for _ in range(200):
        await bench.step(traffic=False)

    # Hold cells until exactly reserve + 5 are available
    feed = 1
    while bench.available > RESERVE + 5 + 12:
        await ask(feed % LINES, 1 + feed % 7, 12, False, (True, False, False))
        feed += 1
    rest = bench.available - RESERVE - 5
    if rest:
        await ask(0, 2, rest, False, (True, False, False))
    for _ in range(400):
        await bench.step(traffic=False)
    assert bench.available == RESERVE + 5
    # A refusal that only keeps the reserve is neither quota nor full
    await ask(0, 3, 6, False, (False, False, False))
    await ask(0, 3, 5, False, (True, False, False))
    for _ in range(100):
        await bench.step(traffic=False)
    # Only a packet that covers expected may use the reserve, down to no cell
    await ask(1, 4, 1, False, (False, False, False))
    await ask(1, 4, 12, True, (True, False, False))
    for _ in range(300):
        await bench.step(traffic=False)
    assert bench.available == 0
    await ask(1, 4, 1, True, (False, False, True))

    # Both refusals at once
    await ask(0, 0, 1, True, (False, True, True))
    bench.reading = True
    await bench.drain()

    # Five grants for one line with no packet sent: the fifth finds the queue full
    for index in range(GRANT_QUEUE + 1):
        packet = bench.new_packet(0, feed=5, length=40, good=1, covers=True)
        expect = (index < GRANT_QUEUE, False, index >= GRANT_QUEUE)
        assert bench.predict(0, 5, 1, True) == expect
        bench.request(packet)
        await FallingEdge(dut.clk)
        bench.step_count += 1
        bench.check_answer()
        for effect in bench.deferred:
            effect()
        bench.deferred = []
    dut.alloc_valid.value = 0
    await bench.drain()


@watchdog(30000)
async def test_overlong_packet(dut):
    """A packet with more words than its grant's cells ends bad and takes no extra cell."""
    bench = StoreBench(dut, 9)
    await bench.start()
    for line in range(LINES):
        packet = bench.new_packet(line, feed=3, length=300, good=1, covers=True)
        packet.cells = 1
        bench.lines[line].wanted.append(packet)
    for _ in range(200):
        await bench.step(traffic=False)
    assert bench.counts["stored_bad"] == 2
    await bench.drain()


@watchdog(200000)
async def test_reset_mid_traffic(dut):
    """Reset while packets are written and chains are read, then traffic again."""
    bench = StoreBench(dut, 31)
    await bench.start()
    for round_ in range(3):
        await bench.run(3000 + 1000 * round_)
        await bench.reset(cycles=1 + round_)
    await bench.run(3000)
    await bench.drain()


@watchdog(200000)
async def test_drop_mid_chain(dut):
    """The output stops chains after random packets: the rest is dropped and the whole chain freed."""
    bench = await random_run(dut, 41, False, 30000, drop_rate=0.3, link_rate=0.9, chain_free_rate=0.0)
    assert bench.counts["chains_dropped"] > 10, f"only {bench.counts['chains_dropped']} drops"
