"""Testbench of the decision unit: parser lines, store, output unit, request unit and registers."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from decide_model import (ALLOC, ALLOC_REQ, CFG, CHAIN, CUT, DATA, DROP, END, EVENT_NAMES, EVENTS,
                          FEEDS, FREE, HOST_CMD, LINK, LINES, OUT_CHAIN, OUT_CMD, OUT_CUT, OUT_END,
                          OUT_FLUSH, OUT_GAP, OUT_RESUME, OUT_STATUS, REQUEST, ROUTE, ROUTE_REQ, STATE, STORE, STORED,
                          VERDICT, cells_for)

CLOCK_PS = 2560
ROUTE_WAIT_MAX = 12
FIFO_FREE = 255
STORE_RESERVE = 12


def read(signal):
    text = str(signal.value)
    assert all(bit in "01" for bit in text), f"{signal._name} is {text}"
    return int(text, 2)


def part(word, layout, index):
    return (word >> (index * layout.width)) & ((1 << layout.width) - 1)


class Packet:
    def __init__(self, feed, seq, count, kind=DATA, length=None, good=True, session_ok=True,
                 answer=False):
        self.feed = feed
        self.seq = seq
        self.count = count
        self.kind = kind
        self.length = length if length is not None else 20 + 12 * max(count, 0)
        self.good = good
        self.session_ok = session_ok
        self.answer = answer
        self.route = None
        self.cells = None

    @property
    def end(self):
        return self.seq + (self.count if self.kind == DATA else 0)


class Store:
    """Cells, reservations per line, packet chains and the ownership of every cell."""

    def __init__(self, bench, cells):
        self.bench = bench
        self.free = deque(range(cells))
        self.cells = cells
        self.owner = {}
        self.link = {}
        self.packet_at = {}
        self.reserved = [deque() for _ in range(LINES)]
        self.asked = [[] for _ in range(LINES)]
        self.refuse = None
        self.answer = None

    def alloc(self, request):
        need = request["cells"]
        self.asked[request["line"]].append(request)
        refuse = self.refuse(request) if self.refuse else None
        if refuse is None and len(self.free) < need:
            refuse = "full"

        # A refusal for the reserve alone sets neither reason flag
        short = len(self.free) < need + STORE_RESERVE
        if refuse is None and short and not request["covers_expected"]:
            refuse = "reserve"
        request["refuse"] = refuse
        if refuse is None:
            taken = [self.free.popleft() for _ in range(need)]
            for cell in taken:
                self.owner[cell] = "reserved"
            self.reserved[request["line"]].append(taken)
        self.answer = dict(valid=1, grant=int(refuse is None), refuse_quota=int(refuse == "quota"),
                           refuse_full=int(refuse == "full"))

    def written(self, line, packet, good):
        taken = self.reserved[line].popleft()
        for first, second in zip(taken, taken[1:]):
            self.link[first] = second
        if good:
            for cell in taken:
                self.owner[cell] = "decide"
                self.packet_at[cell] = packet
        else:
            for cell in taken:
                self.release(cell)
        return dict(valid=1, line=line, good=int(good), head=taken[0], tail=taken[-1],
                    cells=len(taken))

    def release(self, cell):
        assert self.owner.get(cell) != "free", f"cell {cell} freed twice"
        self.owner[cell] = "free"
        self.link.pop(cell, None)
        self.packet_at.pop(cell, None)
        self.free.append(cell)

    def walk(self, head, tail, cells):
        chain = [head]
        while chain[-1] != tail:
            assert chain[-1] in self.link, f"chain from {head} breaks at {chain[-1]}"
            chain.append(self.link[chain[-1]])
            assert len(chain) <= cells, f"chain from {head} to {tail} is longer than {cells}"
        assert len(chain) == cells, f"chain from {head} to {tail} has {len(chain)} cells, not {cells}"
        return chain

    def chain_op(self, op):
        if op["op"] == LINK:
            for cell in (op["first_cell"], op["last_cell"]):
                assert self.owner.get(cell) == "decide", f"LINK of cell {cell} that decide does not own"
            assert op["first_cell"] not in self.link, f"LINK from {op['first_cell']}, not a tail"
            self.link[op["first_cell"]] = op["last_cell"]
        else:
            chain = self.walk(op["first_cell"], op["last_cell"], op["cells"])
            for cell in chain:
                assert self.owner.get(cell) == "decide", f"FREE of cell {cell} that decide does not own"
                assert self.packet_at[cell].feed == op["feed"], f"FREE of cell {cell} of another feed"
            for cell in chain:
                self.release(cell)

    def packets(self, head, tail, cells):
        chain = self.walk(head, tail, cells)
        packets = []
        for cell in chain:
            assert self.owner.get(cell) == "decide", f"chain read of cell {cell} that decide does not own"
            packet = self.packet_at[cell]
            if not packets or packets[-1] is not packet:
                packets.append(packet)
        return chain, packets


class Strategy:
    """What the strategy sees of each feed: the next message, gap markers and ends."""

    def __init__(self):
        self.next = [1] * FEEDS
        self.delivered = [[] for _ in range(FEEDS)]
        self.gaps = [[] for _ in range(FEEDS)]
        self.ends = [[] for _ in range(FEEDS)]

    def deliver(self, feed, start, end, what):
        assert start == self.next[feed], \
            f"feed {feed}: {what} delivers from {start}, strategy expects {self.next[feed]}"
        if end > start:
            self.delivered[feed].append((start, end))
            self.next[feed] = end

    def gap(self, feed, start, count):
        assert start == self.next[feed], \
            f"feed {feed}: gap marker at {start}, strategy expects {self.next[feed]}"
        self.gaps[feed].append((start, count))
        self.next[feed] = start + count

    def end(self, feed, seq):
        assert seq == self.next[feed], \
            f"feed {feed}: session end at {seq}, strategy expects {self.next[feed]}"
        self.ends[feed].append(seq)


class Output:
    """Output unit: takes commands in order, cuts live packets through and reads chains.

    A flush stops the feed's chains being read and makes the next queued CHAIN
    and GAP commands of the feed that the flush counts stale: a stale CHAIN is
    freed unread. The flush is answered flush_delay cycles later, with where
    the feed's stream stopped if a chain was stopped (its start, since this
    model delivers a chain whole) or if a command is new since the last flush
    (its sequence number, once it is taken).
    """

    def __init__(self, bench):
        self.bench = bench
        self.live = [None] * LINES
        self.reads = []
        self.commands = []
        self.ready_chance = 1.0
        self.block_cut = False
        self.stale = [0] * FEEDS
        self.stale_chains = []
        self.flushes = []
        self.flush_delay = 2
        self.done_due = []
        self.resume_wait = [None] * FEEDS

    def cut_ready(self):
        return (not self.block_cut and not self.reads
                and all(live is None for live in self.live))

    def take(self, command):
        bench = self.bench
        command["cycle"] = bench.cycle
        self.commands.append(command)
        if command["op"] == OUT_CUT:
            assert self.live[command["line"]] is None, "second CUT for a line"
            self.live[command["line"]] = command
        elif command["op"] in (OUT_CHAIN, OUT_GAP) and self.stale[command["feed"]]:
            feed = command["feed"]
            self.stale[feed] -= 1
            wait = self.resume_wait[feed]
            if wait is not None:
                if wait[1] == 0:
                    self.resume_wait[feed] = None
                    due = max(wait[0], bench.cycle + 1)
                    self.done_due.append((due, feed, command["seq"]))
                else:
                    self.resume_wait[feed] = (wait[0], wait[1] - 1)
            if command["op"] == OUT_CHAIN:
                chain, _ = bench.store.packets(command["head"], command["tail"], command["cells"])
                self.stale_chains.append(command)
                for cell in chain:
                    bench.store.release(cell)
        elif command["op"] == OUT_CHAIN:
            chain, packets = bench.store.packets(command["head"], command["tail"], command["cells"])
            assert all(packet.feed == command["feed"] for packet in packets), "chain of mixed feeds"
            assert packets[0].seq <= command["seq"], \
                f"chain starts at {packets[0].seq}, above its delivery point {command['seq']}"
            reach = packets[0].seq
            for packet in packets:
                assert packet.seq <= reach, f"chain has a hole before {packet.seq}"
                reach = max(reach, packet.end)
            bench.strategy.deliver(command["feed"], command["seq"], reach, "CHAIN")
            for cell in chain:
                bench.store.owner[cell] = "reading"
            self.reads.append([3 + len(chain), chain, command["feed"], command["seq"]])
        elif command["op"] == OUT_GAP:
            bench.strategy.gap(command["feed"], command["seq"], command["count"])
        elif command["op"] == OUT_END:
            bench.strategy.end(command["feed"], command["seq"])

    def cut_end(self, line, packet, good):
        command = self.live[line]
        assert command is not None, f"line {line} ends a cut-through packet that no CUT announced"
        self.live[line] = None
        if good:
            self.bench.strategy.deliver(packet.feed, command["seq"], packet.end, "CUT")

    def flush(self, feed, queued):
        """Stop the feed's chains here at once and mark the commands still queued."""
        due = self.bench.cycle + self.flush_delay
        self.flushes.append((self.bench.cycle, feed, queued))
        stopped = [read for read in self.reads if read[2] == feed]
        for read in stopped:
            self.reads.remove(read)
            for cell in read[1]:
                self.bench.store.release(cell)
        if stopped:
            self.done_due.append((due, feed, stopped[0][3]))
            self.bench.strategy.next[feed] = stopped[0][3]
        elif queued > self.stale[feed]:
            self.resume_wait[feed] = (due, self.stale[feed])
        else:
            self.done_due.append((due, feed, None))
        self.stale[feed] = queued

    def done(self):
        """Flush answers due in this cycle, one bit per feed, and the resume point of one."""
        due = [item for item in self.done_due if item[0] <= self.bench.cycle]
        resume = [item for item in due if item[2] is not None][:1]
        due = [item for item in due if item[2] is None] + resume
        for item in due:
            self.done_due.remove(item)
        bits = sum(1 << feed for _, feed, _ in due)
        if resume:
            return bits, OUT_RESUME.pack(valid=1, feed=resume[0][1], seq=resume[0][2])
        return bits, 0

    def step(self):
        # Chains are read one after the other, and the store frees each after its read
        if self.reads:
            self.reads[0][0] -= 1
            if self.reads[0][0] == 0:
                for cell in self.reads.pop(0)[1]:
                    self.bench.store.release(cell)


class DecideBench:
    def __init__(self, dut, seed=1, cells=512, request_max=1000, request_tries=3, gap_wait=20,
                 request_wait=40):
        self.dut = dut
        self.random = random.Random(seed)
        self.store = Store(self, cells)
        self.output = Output(self)
        self.strategy = Strategy()
        self.request_max = request_max
        self.request_tries = request_tries
        self.gap_wait = gap_wait
        self.request_wait = request_wait
        self.requests = []
        self.request_cycles = []
        self.request_ready_chance = 1.0
        self.counts = dict.fromkeys(EVENT_NAMES, 0)
        self.mismatch = [0] * FEEDS
        self.cycle = 0
        self.route_req = [0] * LINES
        self.verdict = [0] * LINES
        self.stored = [0] * LINES
        self.answers = [deque() for _ in range(LINES)]
        self.pending_stored = []
        self.host_queue = deque()
        self.host_driving = None
        self.host_ready_before = False
        self.line_busy = [False] * LINES
        self.next_alloc = None
        self.alloc_answer = None
        self.line_drivers = []
        self.verdict_cycle = None

    def config(self):
        return CFG.pack(request_max=self.request_max, request_tries=self.request_tries,
                        gap_wait=self.gap_wait, request_wait=self.request_wait, tick_period=8)

    async def reset(self, cycles=3):
        dut = self.dut
        if not hasattr(self, "clock"):
            self.clock = Clock(dut.clk, CLOCK_PS, unit="ps")
            self.clock.start()
        dut.rst_n.value = 0
        self.drive_idle()
        dut.cfg.value = self.config()
        dut.init_done.value = 1
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        if not hasattr(self, "runner"):
            self.runner = cocotb.start_soon(self.run())

    def drive_idle(self):
        dut = self.dut
        dut.route_req.value = 0
        dut.verdict.value = 0
        dut.stored.value = 0
        dut.alloc.value = 0
        dut.out_ready.value = 0
        dut.out_status.value = OUT_STATUS.pack(cut_ready=1, fifo_free=FIFO_FREE)
        dut.out_flush_done.value = 0
        dut.out_resume.value = 0
        dut.request_ready.value = 0
        dut.host_cmd.value = 0

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                continue
            self.sample()
            for driver in self.line_drivers:
                driver.step()
            self.drive()
            # The command is taken at the next edge if the unit shows ready for it now
            await ReadOnly()
            self.host_ready_before = self.host_driving is not None and bool(int(dut.host_cmd_ready.value))

    def sample(self):
        dut = self.dut
        routes = read(dut.route)
        for line in range(LINES):
            answer = ROUTE.unpack(part(routes, ROUTE, line))
            if answer["valid"]:
                self.answers[line].append((self.cycle, answer["route"]))

        alloc = ALLOC_REQ.unpack(read(dut.alloc_req))
        answer = None
        if alloc["valid"]:
            self.store.alloc(alloc)
            answer = self.store.answer
        self.next_alloc = answer

        chain = CHAIN.unpack(read(dut.chain))
        if chain["valid"]:
            self.store.chain_op(chain)

        # A flush counts the CHAIN commands still queued in this cycle
        flush = OUT_FLUSH.unpack(read(dut.out_flush))
        if flush["valid"]:
            self.output.flush(flush["feed"], flush["queued"])

        command = OUT_CMD.unpack(read(dut.out_cmd))
        self.out_take = False
        # A CUT is always taken at once, as cut_ready promises
        if command["valid"] and (command["op"] == OUT_CUT
                                 or self.random.random() < self.output.ready_chance):
            self.output.take(command)
            self.out_take = True
        self.output.step()

        request = REQUEST.unpack(read(dut.request))
        self.request_take = False
        if request["valid"] and self.random.random() < self.request_ready_chance:
            self.requests.append((request["feed"], request["seq"], request["count"], request["attempt"]))
            self.request_cycles.append(self.cycle)
            self.request_take = True

        events = EVENTS.unpack(read(dut.events))
        for name in EVENT_NAMES:
            self.counts[name] += events[name]
        state = read(dut.state)
        for feed in range(FEEDS):
            self.mismatch[feed] += STATE.unpack(part(state, STATE, feed))["mismatch"]

        # The command was taken at the last edge if the ready was high before it
        if self.host_driving is not None and self.host_ready_before:
            self.host_driving = None

    def drive(self):
        dut = self.dut
        route_word = 0
        verdict_word = 0
        stored_word = 0
        for line in range(LINES):
            route_word |= self.route_req[line] << (line * ROUTE_REQ.width)
            verdict_word |= self.verdict[line] << (line * VERDICT.width)
            self.route_req[line] = 0
            self.verdict[line] = 0
        due = [item for item in self.pending_stored if item[0] <= self.cycle]
        self.pending_stored = [item for item in self.pending_stored if item[0] > self.cycle]
        for _, line, word in due:
            stored_word |= word << (line * STORED.width)
        dut.route_req.value = route_word
        dut.verdict.value = verdict_word
        dut.stored.value = stored_word
        # The store answers in the cycle after the request
        dut.alloc.value = ALLOC.pack(**self.alloc_answer) if self.alloc_answer else 0
        self.alloc_answer = self.next_alloc
        dut.out_ready.value = int(self.out_take)
        dut.out_status.value = OUT_STATUS.pack(cut_ready=int(self.output.cut_ready()),
                                               fifo_free=FIFO_FREE)
        dut.out_flush_done.value, dut.out_resume.value = self.output.done()
        dut.request_ready.value = int(self.request_take)
        if self.host_driving is None and self.host_queue:
            self.host_driving = self.host_queue.popleft()
        if self.host_driving is not None:
            feed, cmd, value = self.host_driving
            dut.host_cmd.value = HOST_CMD.pack(valid=1, cmd=cmd, feed=feed, value=value)
        else:
            dut.host_cmd.value = 0

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    def host(self, feed, cmd, value=0):
        self.host_queue.append((feed, cmd, value))

    async def host_done(self):
        while self.host_queue or self.host_driving is not None:
            await FallingEdge(self.dut.clk)
        await self.cycles(8)

    async def ask(self, line, packet):
        """Raise the route request and wait for the answer, in time."""
        assert not self.line_busy[line], f"line {line} is busy"
        self.line_busy[line] = True
        self.answers[line].clear()
        self.route_req[line] = ROUTE_REQ.pack(valid=1, feed=packet.feed, answer=int(packet.answer),
                                              session_ok=int(packet.session_ok), kind=packet.kind,
                                              seq=packet.seq, count=packet.count,
                                              length=packet.length)
        await FallingEdge(self.dut.clk)
        asked = self.cycle
        while not self.answers[line]:
            await FallingEdge(self.dut.clk)
            assert self.cycle - asked <= ROUTE_WAIT_MAX, \
                f"line {line}: no route answer {ROUTE_WAIT_MAX} cycles after the request"
        _, packet.route = self.answers[line].popleft()
        return packet.route

    async def end(self, line, packet, good=None, store_delay=1):
        """Send the verdict, and for a STORE packet the stored pulse after it."""
        good = packet.good if good is None else good
        self.verdict[line] = VERDICT.pack(valid=1, good=int(good))
        self.verdict_cycle = self.cycle
        if packet.route == CUT:
            self.output.cut_end(line, packet, good)
        if packet.route == STORE:
            word = STORED.pack(**self.store.written(line, packet, good))
            self.pending_stored.append((self.cycle + store_delay, line, word))
        await FallingEdge(self.dut.clk)
        self.line_busy[line] = False

    async def send(self, line, packet, gap=4, good=None, store_delay=1):
        route = await self.ask(line, packet)
        await self.cycles(gap)
        await self.end(line, packet, good, store_delay)
        return route

    def state(self, feed):
        return STATE.unpack(part(read(self.dut.state), STATE, feed))

    async def settle(self, cycles=40):
        await self.cycles(cycles)

    def check_store_empty(self):
        busy = [cell for cell, owner in self.store.owner.items() if owner != "free"]
        details = [(cell, self.store.owner[cell], vars(self.store.packet_at[cell])
                    if cell in self.store.packet_at else None) for cell in busy[:4]]
        states = {feed: self.state(feed) for feed in range(FEEDS) if self.state(feed)["enabled"]}
        assert not busy, f"cells still held: {details}, feeds {states}"
        assert len(self.store.free) == self.store.cells


class LineRate:
    """One line's parser at the line rate: frames back to back, each packet's route request after
    its count beat, its verdict with its last payload word and its stored pulse a few cycles later.
    A packet's words leave one a cycle once its route is known and behind the packet ahead, so the
    next request can come before the verdict ahead of it."""

    HEADERS = 14 + 20 + 8
    FCS = 4
    WIRE_EXTRA = 8 + 12

    def __init__(self, bench, line, speed_25g=True, rng=None):
        self.bench = bench
        self.line = line
        self.speed_25g = speed_25g
        self.random = rng or random.Random(line)
        self.asked = deque()
        self.answered = deque()
        self.last_word = 0
        self.last_stored = 0
        self.waits = []
        self.done = 0

    def beat_cycle(self, start, beat):
        # At 10G a beat comes on two cycles in five
        return start + (beat if self.speed_25g else (beat * 5) // 2)

    def frame_cycles(self, packet):
        wire = max(self.HEADERS + packet.length + self.FCS, 64) + self.WIRE_EXTRA
        return wire / 8 if self.speed_25g else wire / 8 * 2.5

    async def run(self, packets, start):
        """Send the packets with frames back to back from cycle start; returns at the last end."""
        begin = float(start)
        self.pending = deque()
        for packet in packets:
            beats = -(-(self.HEADERS + packet.length + self.FCS) // 8)
            frame = int(begin)
            self.pending.append((self.beat_cycle(frame, 7) + 1, self.beat_cycle(frame, beats - 1), packet))
            begin += self.frame_cycles(packet)
        self.bench.line_drivers.append(self)
        while self.pending or self.asked or self.answered:
            await FallingEdge(self.bench.dut.clk)
        self.bench.line_drivers.remove(self)

    def step(self):
        """One cycle, after the bench has sampled the outputs and before it drives the inputs."""
        bench = self.bench
        now = bench.cycle
        while bench.answers[self.line]:
            answer_at, route = bench.answers[self.line].popleft()
            asked_at, last_beat, packet = self.asked.popleft()
            wait = answer_at - asked_at
            self.waits.append(wait)
            assert 1 <= wait <= ROUTE_WAIT_MAX, \
                f"line {self.line}: route answer {wait} cycles after the request"
            packet.route = route
            words = -(-packet.length // 8)
            end_at = max(last_beat + 3, answer_at + words, self.last_word + words)
            self.last_word = end_at
            self.answered.append((end_at, packet))
        if self.answered and self.answered[0][0] <= now:
            _, packet = self.answered.popleft()
            self.finish(packet)
        if self.pending and self.pending[0][0] <= now:
            _, last_beat, packet = self.pending.popleft()
            bench.route_req[self.line] = ROUTE_REQ.pack(
                valid=1, feed=packet.feed, answer=int(packet.answer),
                session_ok=int(packet.session_ok), kind=packet.kind, seq=packet.seq,
                count=packet.count, length=packet.length)
            self.asked.append((now, last_beat, packet))

    def finish(self, packet):
        bench = self.bench
        good = packet.good
        assert not bench.verdict[self.line], f"line {self.line}: two verdicts in a cycle"
        bench.verdict[self.line] = VERDICT.pack(valid=1, good=int(good))
        if packet.route == CUT:
            bench.output.cut_end(self.line, packet, good)
        if packet.route == STORE:
            # The writer places the last RAM word one to four cycles after the eop word
            at = max(bench.cycle + self.random.randint(1, 4), self.last_stored + 1)
            self.last_stored = at
            word = STORED.pack(**bench.store.written(self.line, packet, good))
            bench.pending_stored.append((at, self.line, word))
        self.done += 1
