"""Retransmit pool against a Python model of cell ownership and message lists."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CLOCK_PS = 2560
SESSIONS = 32
CELL_BYTES = 128
WORD_BYTES = 32
CELL_W = 9
KIND_ORDER, KIND_RETRANS, KIND_ACK, KIND_HOST = 0, 1, 2, 3
CMD_REMOVE = 4
MASK32 = (1 << 32) - 1
PREFETCH = 8
AVAIL_MAX = 15


def watchdog(cycles):
    """Fail a test that runs past its cycle budget."""
    return cocotb.test(timeout_time=cycles * CLOCK_PS, timeout_unit="ps")


def read(signal):
    text = str(signal.value)
    assert all(bit in "01" for bit in text), f"{signal._name} is {text}"
    return int(text, 2)


def seq_ge(a, b):
    return ((a - b) & MASK32) < (1 << 31)


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Message:
    def __init__(self, session, seq, length, cells, payload_sum, lane4):
        self.session = session
        self.seq = seq
        self.length = length
        self.cells = cells
        self.payload_sum = payload_sum
        self.lane4 = lane4
        self.words = {}
        self.written = False
        self.locked = False

    @property
    def end(self):
        return (self.seq + self.length) & MASK32

    def word_count(self):
        return (self.length + WORD_BYTES - 1) // WORD_BYTES


class PoolBench:
    """Drives the harness at falling edges and keeps the ownership model."""

    STROBES = (
        "op_valid", "reserve_valid", "release_valid", "commit_valid", "lookup_valid",
        "write_valid", "read_valid", "end_valid",
    )

    def __init__(self, dut, cells, seed):
        self.dut = dut
        self.cells = cells
        self.random = random.Random(seed)
        self.snd_una = [self.random.getrandbits(32) for _ in range(SESSIONS)]
        # Start some sessions just below the wrap of the sequence space.
        for session in range(0, SESSIONS, 5):
            self.snd_una[session] = (MASK32 - self.random.randrange(2000)) & MASK32
        self.snd_nxt = list(self.snd_una)
        self.lists = [[] for _ in range(SESSIONS)]
        self.owner = {}
        self.reservation = None
        self.writer = None
        self.cycle = 0
        self.lookup = None
        self.reads = []
        self.read_expect = []
        self.retrans = None
        self.lookups_present = 0
        self.lookups_hold = 0
        self.reclaimed = 0

    def idle_inputs(self):
        for name in self.STROBES:
            getattr(self.dut, name).value = 0

    async def reset(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_PS, unit="ps").start()
        dut.use_small.value = 1 if self.cells == 8 else 0
        self.idle_inputs()
        for name in ("op_cmd", "op_session", "reserve_session", "reserve_count", "commit_session",
                     "commit_seq", "commit_length", "commit_payload_sum", "commit_lane4", "commit_cells",
                     "lookup_session", "lookup_lock", "lookup_reissue", "lookup_cut", "write_generation",
                     "write_cell", "write_word", "write_last", "write_data", "read_cell", "read_word", "end_kind",
                     "end_session", "end_flushed", "end_errored", "end_committed", "end_first_cell"):
            getattr(dut, name).value = 0
        self.drive_una()
        dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(2 * self.cells + 20):
            await FallingEdge(dut.clk)
            if read(dut.ready):
                break
        assert read(dut.ready), "pool not ready after its sweep"
        assert read(dut.free_count) == self.cells
        assert read(dut.avail) == min(AVAIL_MAX, self.cells)
        assert read(dut.ready_cells) == min(PREFETCH + 1, self.cells)

    def drive_una(self):
        value = 0
        for session, una in enumerate(self.snd_una):
            value |= una << (32 * session)
        self.dut.snd_una_flat.value = value

    def covered(self, message):
        return seq_ge(self.snd_una[message.session], message.end)

    def held(self, session):
        return field(read(self.dut.cells_flat), session, 10)

    # Checks done every cycle

    def check_counts(self):
        for session in range(SESSIONS):
            held = self.held(session)
            reserved = self.reservation["count"] if self.reservation and self.reservation["session"] == session else 0
            # A reclaimed cell counts until it is in the free list, so only
            # cells handed out again leave the session count for sure.
            listed = sum(1 for m in self.lists[session] for c in m.cells if self.owner.get(c) is m)
            needed = sum(len(m.cells) for m in self.lists[session] if m.locked or not self.covered(m)
                         or not m.written)
            assert reserved + needed <= held <= reserved + listed, (
                f"cycle {self.cycle} session {session}: {held} cells held, "
                f"expected {reserved + needed} to {reserved + listed}")

    def take_cells(self, cells):
        """Cells handed out again must have been free in the model."""
        for cell in cells:
            message = self.owner.get(cell)
            if message is None:
                continue
            assert message != "reserved", f"cycle {self.cycle}: cell {cell} handed out twice"
            assert self.covered(message) and message.written and not message.locked, (
                f"cycle {self.cycle}: cell {cell} of a live message handed out")
            del self.owner[cell]
            if not any(self.owner.get(c) is message for c in message.cells):
                self.lists[message.session].remove(message)
                self.reclaimed += 1

    # Traffic

    def start_order(self, session, length):
        need = (length + CELL_BYTES - 1) // CELL_BYTES
        if read(self.dut.avail) < need:
            return False
        assert read(self.dut.ready_cells) >= need, (
            f"cycle {self.cycle}: {read(self.dut.avail)} cells free but only {read(self.dut.ready_cells)} ready")
        prefetch = read(self.dut.prefetch)
        cells = [field(prefetch, j, CELL_W) for j in range(need)]
        assert len(set(cells)) == need, f"cycle {self.cycle}: prefetch repeats a cell {cells}"
        assert all(c < self.cells for c in cells)
        self.take_cells(cells)
        for cell in cells:
            self.owner[cell] = "reserved"
        message = Message(session, self.snd_nxt[session], length, cells,
                          self.random.getrandbits(16), self.random.getrandbits(1))
        message.generation = read(self.dut.generation)
        self.reservation = {"session": session, "count": need, "message": message,
                            "decide_at": self.random.randrange(message.word_count() + 1),
                            "abort": self.random.random() < 0.3}
        # The first word follows the headers on the wire, so it never comes
        # within the pool's guard window after a release.
        self.writer = {"message": message, "next_word": 0, "gap": 8}
        dut = self.dut
        dut.reserve_valid.value = 1
        dut.reserve_session.value = session
        dut.reserve_count.value = need
        return True

    def step_writer(self):
        writer = self.writer
        if writer is None:
            return
        if writer["gap"] > 0:
            writer["gap"] -= 1
            return
        message = writer["message"]
        word = writer["next_word"]
        data = self.random.getrandbits(256)
        last = word == message.word_count() - 1
        dut = self.dut
        dut.write_valid.value = 1
        dut.write_generation.value = message.generation
        dut.write_cell.value = message.cells[word // 4]
        dut.write_word.value = word % 4
        dut.write_last.value = int(last)
        dut.write_data.value = data
        message.words[word] = data
        writer["next_word"] = word + 1
        writer["gap"] = 3 + self.random.randrange(3)
        if last:
            # The cell counts the write from the cycle after the pool's buffer.
            message.written_at = self.cycle + 2
            message.written = True
            self.writer = None

    def decide(self):
        reservation = self.reservation
        if reservation is None:
            return
        message = reservation["message"]
        written = self.writer["next_word"] if self.writer and self.writer["message"] is message else message.word_count()
        if written < reservation["decide_at"]:
            return
        dut = self.dut
        if reservation["abort"]:
            dut.release_valid.value = 1
            for cell in message.cells:
                del self.owner[cell]
            if self.writer and self.writer["message"] is message:
                self.writer = None
        else:
            dut.commit_valid.value = 1
            dut.commit_session.value = message.session
            dut.commit_seq.value = message.seq
            dut.commit_length.value = message.length
            dut.commit_payload_sum.value = message.payload_sum
            dut.commit_lane4.value = message.lane4
            dut.commit_cells.value = sum(c << (CELL_W * j) for j, c in enumerate(message.cells))
            for cell in message.cells:
                self.owner[cell] = message
            self.lists[message.session].append(message)
            self.snd_nxt[message.session] = (self.snd_nxt[message.session] + message.length) & MASK32
        # Both reach the pool at the next edge; the reservation count clears with it.
        self.reservation = None

    def ack(self, session, everything=False):
        una, nxt = self.snd_una[session], self.snd_nxt[session]
        span = (nxt - una) & MASK32
        if span == 0:
            return
        if self.lookup and self.lookup["session"] == session:
            return
        step = span if everything else self.random.randrange(1, span + 1)
        self.snd_una[session] = (una + step) & MASK32
        self.drive_una()

    def start_lookup(self, session, reissue=False, cut=False):
        dut = self.dut
        dut.lookup_valid.value = 1
        dut.lookup_session.value = session
        dut.lookup_lock.value = 1
        dut.lookup_reissue.value = int(reissue)
        dut.lookup_cut.value = int(cut)
        self.lookup = {"session": session, "reissue": reissue, "asked": self.cycle,
                       "listed": list(self.lists[session])}

    def check_answer(self):
        lookup = self.lookup
        dut = self.dut
        if not read(dut.answer_valid):
            assert self.cycle - lookup["asked"] < 20, f"cycle {self.cycle}: no lookup answer"
            return None
        self.lookup = None
        session = lookup["session"]
        present, hold = read(dut.answer_present), read(dut.answer_hold)
        live = [m for m in self.lists[session] if not self.covered(m)]
        if present:
            assert live, f"cycle {self.cycle}: session {session} answered present with all data acknowledged"
            head = live[0]
            assert read(dut.answer_seq) == head.seq, (
                f"cycle {self.cycle}: head seq {read(dut.answer_seq):#x}, expected {head.seq:#x}, "
                f"una {self.snd_una[session]:#x}, list "
                + str([(hex(m.seq), m.length, m.cells, self.covered(m), m.written, m.locked) for m in self.lists[session]]))
            assert read(dut.answer_length) == head.length
            assert read(dut.answer_payload_sum) == head.payload_sum
            assert read(dut.answer_lane4) == head.lane4
            cells = read(dut.answer_cells)
            assert [field(cells, j, CELL_W) for j in range(len(head.cells))] == head.cells
            assert head.written and getattr(head, "written_at", 0) <= self.cycle
            assert not head.locked
            head.locked = True
            self.lookups_present += 1
            return head
        if hold:
            self.lookups_hold += 1
        else:
            # A commit in the cycles after the question may miss the answer.
            unfreed = [m for m in lookup["listed"] if m in self.lists[session]
                       and not (self.covered(m) and m.written)]
            if not lookup["reissue"]:
                assert not unfreed, f"cycle {self.cycle}: session {session} dropped with data unacknowledged"
        return None

    def step_retrans(self):
        retrans = self.retrans
        if retrans is None:
            return
        dut = self.dut
        message = retrans["message"]
        if retrans["next_word"] < retrans["stop_word"] and read(dut.read_ready):
            word = retrans["next_word"]
            dut.read_valid.value = 1
            dut.read_cell.value = message.cells[word // 4]
            dut.read_word.value = word % 4
            self.read_expect.append((word, message.words[word]))
            retrans["next_word"] += 1
        elif retrans["next_word"] >= retrans["stop_word"] and not self.read_expect:
            dut.end_valid.value = 1
            dut.end_kind.value = KIND_RETRANS
            dut.end_session.value = message.session
            dut.end_flushed.value = int(retrans["flushed"])
            dut.end_errored.value = 0
            message.locked = False
            self.retrans = None

    def check_read(self):
        dut = self.dut
        if read(dut.read_data_valid):
            assert self.read_expect, f"cycle {self.cycle}: read data without a request"
            word, data = self.read_expect.pop(0)
            assert read(dut.read_data) == data, f"cycle {self.cycle}: word {word} read back wrong"

    async def cycle_end(self):
        await FallingEdge(self.dut.clk)
        self.idle_inputs()
        self.cycle += 1
        self.check_read()
        self.check_counts()

    async def run_random(self, cycles, sessions):
        rng = self.random
        for _ in range(cycles):
            if self.lookup:
                head = self.check_answer()
                if head is not None:
                    flushed = rng.random() < 0.3
                    stop = rng.randrange(head.word_count() + 1) if flushed else head.word_count()
                    self.retrans = {"message": head, "next_word": 0, "stop_word": stop, "flushed": flushed}
            self.step_writer()
            self.step_retrans()
            if self.reservation is None and self.writer is None and rng.random() < 0.3:
                session = rng.choice(sessions)
                self.start_order(session, rng.choice([32, 64, 127, 128, 129, 200, 256, 383, 384, 385, 511, 512]))
            else:
                self.decide()
            if rng.random() < 0.05:
                self.ack(rng.choice(sessions))
            if self.lookup is None and self.retrans is None and rng.random() < 0.05:
                self.start_lookup(rng.choice(sessions))
            await self.cycle_end()

    async def drain(self, sessions, removed=()):
        """Finish traffic, acknowledge or remove everything and wait for an empty pool."""
        for _ in range(400):
            if self.lookup:
                head = self.check_answer()
                if head is not None:
                    self.retrans = {"message": head, "next_word": 0, "stop_word": head.word_count(), "flushed": False}
            self.step_writer()
            self.step_retrans()
            self.decide()
            await self.cycle_end()
            if not (self.lookup or self.retrans or self.writer or self.reservation):
                break
        assert not (self.lookup or self.retrans or self.writer or self.reservation)
        for session in sessions:
            if session in removed:
                continue
            self.ack(session, everything=True)
        dut = self.dut
        for session in removed:
            dut.op_valid.value = 1
            dut.op_cmd.value = CMD_REMOVE
            dut.op_session.value = session
            # Removal frees the list whatever snd_una says.
            for message in self.lists[session]:
                message.written = True
            self.snd_una[session] = self.snd_nxt[session]
            await self.cycle_end()
        for _ in range(40 * self.cells + 200):
            await FallingEdge(dut.clk)
            if read(dut.free_count) == self.cells:
                break
        assert read(dut.free_count) == self.cells, (
            f"{read(dut.free_count)} of {self.cells} cells free at the end, held "
            + str([(s, self.held(s)) for s in range(SESSIONS) if self.held(s)]) + f" busy {read(dut.busy):#x} "
            + str([(hex(m.seq), m.length, m.cells, self.covered(m), m.written, m.locked) for s in sessions for m in self.lists[s]]))
        for session in range(SESSIONS):
            assert self.held(session) == 0, f"session {session} still holds {self.held(session)} cells"
        assert read(dut.busy) == 0, f"sessions still busy: {read(dut.busy):#x}"


async def random_run(dut, cells, seed, cycles):
    bench = PoolBench(dut, cells, seed)
    await bench.reset()
    sessions = [0, 3, 7, 30, 31]
    await bench.run_random(cycles, sessions)
    await bench.drain(sessions, removed=(7,))
    dut._log.info("cells %d: %d lookups sent, %d held, %d messages seen reclaimed",
                  cells, bench.lookups_present, bench.lookups_hold, bench.reclaimed)
    assert bench.lookups_present > 0


@watchdog(30000)
async def random_traffic_512(dut):
    """Reserve, commit, abort, ACK and locked retransmission at 512 cells."""
    await random_run(dut, 512, seed=11, cycles=20000)


@watchdog(30000)
async def random_traffic_8(dut):
    """The same traffic at 8 cells, where the pool runs dry."""
    await random_run(dut, 8, seed=23, cycles=20000)


@watchdog(3000)
async def ack_during_retransmission(dut):
    """An ACK covering a message under retransmission frees it only at the frame end."""
    bench = PoolBench(dut, 512, seed=5)
    await bench.reset()
    session = 4
    assert bench.start_order(session, 300)
    await bench.cycle_end()
    while bench.writer:
        bench.step_writer()
        await bench.cycle_end()
    bench.reservation["decide_at"] = 0
    bench.reservation["abort"] = False
    bench.decide()
    await bench.cycle_end()
    message = bench.lists[session][0]
    for _ in range(4):
        await bench.cycle_end()

    # Retransmission granted: lookup with lock
    bench.start_lookup(session)
    head = None
    for _ in range(20):
        await bench.cycle_end()
        head = bench.check_answer()
        if bench.lookup is None:
            break
    assert head is message

    # The ACK covers it while it is locked; the cells stay.
    bench.ack(session, everything=True)
    for _ in range(50):
        await bench.cycle_end()
    assert bench.held(session) == 3, "locked message freed before its frame ended"

    # Flushed before its start block: the lock goes, the reissue is dropped.
    dut.end_valid.value = 1
    dut.end_kind.value = KIND_RETRANS
    dut.end_session.value = session
    dut.end_flushed.value = 1
    message.locked = False
    await bench.cycle_end()
    bench.start_lookup(session, reissue=True)
    for _ in range(20):
        await bench.cycle_end()
        assert bench.check_answer() is None
        if bench.lookup is None:
            break
    assert bench.lookup is None
    for _ in range(50):
        await bench.cycle_end()
    assert bench.held(session) == 0
    assert read(dut.free_count) == 512


@watchdog(3000)
async def reissue_of_live_head(dut):
    """A flushed retransmission whose message is still unacknowledged is sent again."""
    bench = PoolBench(dut, 8, seed=9)
    await bench.reset()
    session = 2
    assert bench.start_order(session, 100)
    await bench.cycle_end()
    while bench.writer:
        bench.step_writer()
        await bench.cycle_end()
    bench.reservation["decide_at"] = 0
    bench.reservation["abort"] = False
    bench.decide()
    for _ in range(4):
        await bench.cycle_end()
    bench.start_lookup(session)
    for _ in range(20):
        await bench.cycle_end()
        head = bench.check_answer()
        if bench.lookup is None:
            break
    assert head is not None
    dut.end_valid.value = 1
    dut.end_kind.value = KIND_RETRANS
    dut.end_session.value = session
    dut.end_flushed.value = 1
    head.locked = False
    await bench.cycle_end()
    bench.start_lookup(session, reissue=True)
    again = None
    for _ in range(20):
        await bench.cycle_end()
        again = bench.check_answer()
        if bench.lookup is None:
            break
    assert again is head


@watchdog(4000)
async def cut_message_lookup(dut):
    """A committed order cut on the wire is looked up by its own cells, not the session head, until a
    retransmission of it ends good or it is reclaimed. An uncommitted cut order leaves nothing."""
    bench = PoolBench(dut, 512, seed=13)
    await bench.reset()
    session = 3
    for length in (200, 100, 300):
        assert bench.start_order(session, length)
        await bench.cycle_end()
        while bench.writer:
            bench.step_writer()
            await bench.cycle_end()
        bench.reservation["decide_at"] = 0
        bench.reservation["abort"] = False
        bench.decide()
        await bench.cycle_end()
    for _ in range(4):
        await bench.cycle_end()
    first, second, third = bench.lists[session]

    async def frame_end(kind, errored=False, committed=False, message=None):
        dut.end_valid.value = 1
        dut.end_kind.value = kind
        dut.end_session.value = session
        dut.end_flushed.value = 0
        dut.end_errored.value = int(errored)
        dut.end_committed.value = int(committed)
        dut.end_first_cell.value = message.cells[0] if message else 0
        await bench.cycle_end()

    async def cut_lookup():
        bench.start_lookup(session, cut=True)
        for _ in range(20):
            await bench.cycle_end()
            if read(dut.answer_valid):
                bench.lookup = None
                return read(dut.answer_present), read(dut.answer_hold), read(dut.answer_seq)
        raise AssertionError("no answer to the cut lookup")

    # An order cut before its commit point marks nothing.
    await frame_end(KIND_ORDER, errored=True, committed=False, message=second)
    assert (await cut_lookup())[:2] == (0, 0)

    # The second message cut after its commit point is answered in place of the head.
    await frame_end(KIND_ORDER, errored=True, committed=True, message=second)
    present, hold, seq = await cut_lookup()
    assert (present, hold, seq) == (1, 0, second.seq), (present, hold, hex(seq), hex(second.seq))

    # Its retransmission is cut again: it stays the cut message.
    await frame_end(KIND_RETRANS, errored=True)
    assert await cut_lookup() == (1, 0, second.seq)

    # A head lookup still finds the first message.
    await frame_end(KIND_RETRANS, errored=True)
    bench.start_lookup(session)
    head = None
    for _ in range(20):
        await bench.cycle_end()
        head = bench.check_answer()
        if bench.lookup is None:
            break
    assert head is first
    await frame_end(KIND_RETRANS)
    first.locked = False

    # A cut retransmission that ends good clears it.
    assert (await cut_lookup())[:2] == (1, 0)
    await frame_end(KIND_RETRANS)
    assert (await cut_lookup())[:2] == (0, 0)

    # A cut message that the peer acknowledges is reclaimed and forgotten.
    await frame_end(KIND_ORDER, errored=True, committed=True, message=third)
    bench.ack(session, everything=True)
    for _ in range(60):
        await bench.cycle_end()
    assert bench.held(session) == 0
    assert (await cut_lookup())[:2] == (0, 0)
    assert read(dut.free_count) == 512


@watchdog(12000)
async def reset_in_traffic(dut):
    """A reset in mid-traffic rebuilds the free list, and the first cycle after ready takes a reservation."""
    bench = PoolBench(dut, 512, seed=31)
    await bench.reset()
    await bench.run_random(2000, [1, 2, 3])
    dut.rst_n.value = 0
    bench.idle_inputs()
    for _ in range(2):
        await FallingEdge(dut.clk)
    assert read(dut.ready) == 0 and read(dut.read_ready) == 0
    dut.rst_n.value = 1
    waited = 0
    while not read(dut.ready):
        await FallingEdge(dut.clk)
        waited += 1
        assert read(dut.avail) <= AVAIL_MAX
    assert waited <= 1024, f"sweep took {waited} cycles"
    assert read(dut.free_count) == 512 and read(dut.avail) == AVAIL_MAX
    # A fresh model: everything from before the reset is gone.
    fresh = PoolBench(dut, 512, seed=32)
    assert fresh.start_order(2, 512)
    await fresh.cycle_end()
    assert fresh.held(2) == 4
    while fresh.writer:
        fresh.step_writer()
        await fresh.cycle_end()
    fresh.reservation["decide_at"] = 0
    fresh.decide()
    await fresh.cycle_end()
    await fresh.drain([2])


@watchdog(3000)
async def last_write_after_next_reserve(dut):
    """A message committed before its last pool write is freed once that write lands, even behind a new reservation."""
    bench = PoolBench(dut, 512, seed=13)
    await bench.reset()
    assert bench.start_order(5, 200)
    await bench.cycle_end()
    while bench.writer["next_word"] < 4:
        bench.step_writer()
        await bench.cycle_end()
    first_writer = bench.writer
    bench.reservation["decide_at"] = 0
    bench.reservation["abort"] = False
    bench.decide()
    await bench.cycle_end()

    # The next order reserves while the first message still has words to write.
    assert bench.start_order(9, 64)
    await bench.cycle_end()
    second = bench.reservation
    bench.writer = first_writer
    while bench.writer:
        bench.step_writer()
        await bench.cycle_end()
    bench.ack(5, everything=True)
    for _ in range(60):
        await bench.cycle_end()
    assert bench.held(5) == 0, f"session 5 still holds {bench.held(5)} cells after its ACK"

    # The second order is aborted, and every cell comes back.
    bench.reservation = second
    second["decide_at"] = 0
    second["abort"] = True
    bench.decide()
    await bench.cycle_end()
    for _ in range(40):
        await bench.cycle_end()
    assert read(dut.free_count) == 512


@watchdog(3000)
async def abort_rounds_refill_prefetch(dut):
    """Four cells reserved every other cycle, each time with the release of the four before, as arms aborted at t+2 do."""
    bench = PoolBench(dut, 512, seed=17)
    await bench.reset()
    session = 6
    rounds = 40
    assert bench.start_order(session, 512)
    bench.writer = None
    await bench.cycle_end()
    for round_index in range(rounds):
        # The next arm sees the pool in this cycle.
        assert read(dut.free_count) == 508, f"round {round_index}: {read(dut.free_count)} cells free"
        assert read(dut.avail) >= 4 and read(dut.ready_cells) >= 4, (
            f"round {round_index}: {read(dut.avail)} free, {read(dut.ready_cells)} ready")
        assert bench.held(session) == 4
        await bench.cycle_end()

        bench.reservation["decide_at"] = 0
        bench.reservation["abort"] = True
        bench.decide()
        if round_index + 1 < rounds:
            assert bench.start_order(session, 512)
            bench.writer = None
        await bench.cycle_end()

    for _ in range(10):
        await bench.cycle_end()
    assert read(dut.free_count) == 512
    assert bench.held(session) == 0


@watchdog(3000)
async def late_write_to_taken_cell(dut):
    """A word of an aborted order that arrives after its cells went to the next order is dropped."""
    bench = PoolBench(dut, 8, seed=41)
    await bench.reset()

    async def write_all(abort):
        while bench.writer:
            bench.step_writer()
            await bench.cycle_end()
        bench.reservation["decide_at"] = 0
        bench.reservation["abort"] = abort
        bench.decide()
        await bench.cycle_end()

    # Half the pool stays listed, so the other half is all an order can take.
    assert bench.start_order(1, 512)
    first = bench.reservation["message"]
    await bench.cycle_end()
    await write_all(abort=False)
    assert bench.start_order(2, 512)
    aborted = bench.reservation["message"]
    await bench.cycle_end()
    await write_all(abort=True)

    # The next order takes the same cells at once and writes its first word.
    assert bench.start_order(3, 512)
    taken = bench.reservation["message"]
    assert sorted(taken.cells) == sorted(aborted.cells) and not set(taken.cells) & set(first.cells)
    bench.writer["gap"] = 0
    await bench.cycle_end()
    bench.step_writer()
    bench.writer["gap"] = 8
    await bench.cycle_end()
    for _ in range(4):
        await bench.cycle_end()

    # A word of the aborted order for that cell comes seven cycles after the release.
    cell = taken.cells[0]
    dut.write_valid.value = 1
    dut.write_generation.value = aborted.generation
    dut.write_cell.value = cell
    dut.write_word.value = 0
    dut.write_last.value = 0
    dut.write_data.value = taken.words[0] ^ ((1 << 256) - 1)
    await bench.cycle_end()
    await write_all(abort=False)

    # The cell still holds the word of the order that owns it.
    while not read(dut.read_ready):
        await bench.cycle_end()
    dut.read_valid.value = 1
    dut.read_cell.value = cell
    dut.read_word.value = 0
    bench.read_expect.append((0, taken.words[0]))
    for _ in range(4):
        await bench.cycle_end()
    assert not bench.read_expect, "read of the taken cell never answered"
