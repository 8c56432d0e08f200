"""Transmit arbiter against the scheduling rules of doc/interface.rst."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

CLOCK_PS = 2560
SESSIONS = 32
MASK32 = (1 << 32) - 1
KIND_ORDER, KIND_RETRANS, KIND_ACK, KIND_HOST = range(4)


def watchdog(cycles):
    """Fail a test that runs past its cycle budget."""
    return cocotb.test(timeout_time=cycles * CLOCK_PS, timeout_unit="ps")


def read(signal):
    text = str(signal.value)
    assert all(bit in "01" for bit in text), f"{signal._name} is {text}"
    return int(text, 2)


class ArbBench:
    """Stands in for the strategy port, the pool and the frame builder."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.ack_due = [False] * SESSIONS
        self.ack_since = [None] * SESSIONS
        self.ack_seq = [self.rng.getrandbits(32) for _ in range(SESSIONS)]
        self.open = [True] * SESSIONS
        self.retrans_set = set()
        self.probe_set = set()
        self.host_pending = False
        self.dup_acks = [0] * SESSIONS
        self.ack_flight = [0] * SESSIONS
        self.host_frames = 0
        # As the host FIFO: not pending while the builder reads a granted frame
        self.host_reading = False
        self.host_yields = 0
        self.host_starts = []
        self.messages = {}
        self.cut_messages = {}
        self.cut_lookups = []
        self.cut_next_retrans = False
        self.acked = set()
        self.held = set()
        self.lookup_cycles = []
        self.answers = []
        self.lookups = []
        self.order = None
        self.grants = []
        self.ends = []
        self.ready_override = None
        # Frame builder
        self.waiting = None
        self.wire_until = 0
        self.orders_queued = []
        self.orders_taken = 0
        self.order_length = 20
        self.frame_length = 10
        self.start_delay = 3
        self.ack_waits = []
        self.wire_log = []

    async def reset(self, ack_bound=1024, retrans_bound=4096, host_bound=8192):
        dut = self.dut
        Clock(dut.clk, CLOCK_PS, unit="ps").start()
        dut.ack_bound.value = ack_bound
        dut.retrans_bound.value = retrans_bound
        dut.host_bound.value = host_bound
        self.drive()
        dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    def ready(self):
        if self.ready_override is not None:
            return self.ready_override
        return self.waiting is None

    def drive(self):
        dut = self.dut
        dut.open.value = sum(1 << s for s in range(SESSIONS) if self.open[s])
        # As the timer: asked for while more pure ACKs are owed than are in flight
        owed = [max(self.dup_acks[s], int(self.ack_due[s])) for s in range(SESSIONS)]
        dut.ack_due.value = sum(1 << s for s in range(SESSIONS) if owed[s] > self.ack_flight[s])
        dut.ack_seq_flat.value = sum(v << (32 * s) for s, v in enumerate(self.ack_seq))
        dut.retrans_set.value = sum(1 << s for s in self.retrans_set)
        dut.probe_set.value = sum(1 << s for s in self.probe_set)
        self.retrans_set, self.probe_set = set(), set()
        dut.host_pending.value = int(self.host_pending and not self.host_reading)
        dut.frame_ready.value = int(self.ready())
        dut.order_valid.value = int(self.order is not None)
        dut.order_waiting.value = int(bool(self.orders_queued))
        if self.order is not None:
            dut.order_session.value, dut.order_tag.value, dut.order_seq.value = self.order
        answer = self.answers[0] if self.answers and self.answers[0][0] <= self.cycle else None
        dut.answer_valid.value = int(answer is not None)
        if answer is not None:
            self.answers.pop(0)
            _, present, hold, seq, length = answer
            dut.answer_present.value, dut.answer_hold.value = int(present), int(hold)
            dut.answer_seq.value, dut.answer_length.value = seq, length
        end = self.ends.pop(0) if self.ends and self.ends[0][0] <= self.cycle else None
        dut.end_valid.value = int(end is not None)
        if end is not None:
            _, kind, session, flushed, *rest = end
            errored, committed = (list(rest) + [False, False])[:2]
            dut.end_kind.value, dut.end_session.value = kind, session
            dut.end_flushed.value, dut.end_errored.value = int(flushed), int(errored)
            dut.end_committed.value = int(committed)
            if kind == KIND_ACK:
                self.ack_flight[session] -= 1
            if kind == KIND_ACK and not flushed and self.ack_due[session]:
                self.ack_waits.append(self.cycle - self.ack_since[session])
                # Owed duplicate ACKs keep the session due, one frame each.
                if self.dup_acks[session] > 1:
                    self.dup_acks[session] -= 1
                else:
                    self.dup_acks[session] = 0
                    self.ack_due[session] = False
            if kind == KIND_HOST:
                self.host_reading = False
            if kind == KIND_HOST and not flushed:
                self.host_frames -= 1
                self.host_pending = self.host_frames > 0

    def sample(self):
        """Read the arbiter's outputs of the cycle just driven."""
        dut = self.dut
        taken = None
        if read(dut.cmd_valid) and (read(dut.order_valid) or self.ready()):
            taken = {"kind": read(dut.cmd_kind), "session": read(dut.cmd_session), "seq": read(dut.cmd_seq),
                     "probe": read(dut.cmd_probe), "bounded": read(dut.cmd_bounded), "cycle": self.cycle}
        if read(dut.lookup_valid):
            session = read(dut.lookup_session)
            reissue = read(dut.lookup_reissue)
            assert read(dut.lookup_lock)
            cut = read(dut.lookup_cut)
            self.lookups.append((session, reissue))
            self.cut_lookups.append(cut)
            self.lookup_cycles.append(self.cycle)
            head = (self.cut_messages if cut else self.messages).get(session)
            if session in self.held:
                self.answers.append((self.cycle + 2, 0, 1, 0, 0))
            elif head is None or (reissue and session in self.acked):
                self.answers.append((self.cycle + 2, 0, 0, 0, 0))
            else:
                self.answers.append((self.cycle + 2, 1, 0, head[0], head[1]))
        return taken

    def builder(self, taken):
        """Frame builder: one granted frame waits, orders make it yield unless bounded."""
        if taken is not None:
            if taken["kind"] == KIND_ORDER:
                assert taken["bounded"] == 0
                self.orders_queued.append(taken)
                self.orders_taken += 1
                if self.waiting is not None and not self.waiting["bounded"]:
                    w = self.waiting
                    self.ends.append((self.cycle + 1, w["kind"], w["session"], True))
                    self.waiting = None
                    if w["kind"] == KIND_HOST:
                        # The FIFO rewinds the frame and shows it pending again.
                        self.host_reading = False
                        self.host_yields += 1
            else:
                self.grants.append(taken)
                if taken["kind"] == KIND_ACK:
                    self.ack_flight[taken["session"]] += 1
                if taken["kind"] == KIND_HOST:
                    self.host_reading = True
                assert self.waiting is None, "command presented without frame_arb_ready"
                self.waiting = dict(taken, start_at=self.cycle + self.start_delay)
        if self.cycle >= self.wire_until:
            # Orders wait behind a frame granted past its bound.
            if self.waiting is not None and self.waiting["bounded"]:
                if self.cycle >= self.waiting["start_at"]:
                    w = self.waiting
                    self.waiting = None
                    self.wire_until = self.cycle + self.frame_length
                    self.ends.append(self.wire_end(w))
                    self.wire_log.append((w["kind"], w["bounded"]))
            elif self.orders_queued:
                self.orders_queued.pop(0)
                self.wire_until = self.cycle + self.order_length
                self.ends.append((self.wire_until, KIND_ORDER, 0, False))
                self.wire_log.append((KIND_ORDER, 0))
            elif self.waiting is not None and self.cycle >= self.waiting["start_at"]:
                w = self.waiting
                self.waiting = None
                self.wire_until = self.cycle + self.frame_length
                self.ends.append(self.wire_end(w))
                self.wire_log.append((w["kind"], w["bounded"]))
        self.ends.sort(key=lambda e: e[0])

    def wire_end(self, frame):
        """End report of a frame put on the wire; the next retransmission may be cut."""
        if frame["kind"] == KIND_HOST:
            self.host_starts.append((self.cycle, frame["bounded"]))
        errored = frame["kind"] == KIND_RETRANS and self.cut_next_retrans
        if errored:
            self.cut_next_retrans = False
        return (self.wire_until, frame["kind"], frame["session"], False, errored)

    async def run(self, cycles=1):
        """Advance, feeding the builder with what the arbiter presented."""
        for _ in range(cycles):
            self.drive()
            await ReadOnly()
            taken = self.sample()
            self.builder(taken)
            self.order = None
            await FallingEdge(self.dut.clk)
            self.cycle += 1

    def due(self, session):
        if not self.ack_due[session]:
            self.ack_due[session] = True
            self.ack_since[session] = self.cycle


@watchdog(2000)
async def class_priority_and_round_robin(dut):
    """Pure ACKs, then retransmissions, then host frames, round-robin within a class."""
    bench = ArbBench(dut)
    await bench.reset()
    bench.ready_override = False
    for session in (9, 3, 20):
        bench.due(session)
    bench.messages[5] = (0x1234, 300)
    bench.retrans_set = {5}
    bench.host_pending = True
    bench.host_frames = 1
    await bench.run(5)
    bench.ready_override = None
    await bench.run(200)
    kinds = [(g["kind"], g["session"]) for g in bench.grants]
    assert kinds == [(KIND_ACK, 3), (KIND_ACK, 9), (KIND_ACK, 20), (KIND_RETRANS, 5), (KIND_HOST, 0)], kinds
    assert all(not g["bounded"] for g in bench.grants)
    assert bench.grants[0]["seq"] == bench.ack_seq[3]
    assert bench.grants[3]["seq"] == 0x1234

    # Round-robin continues past the last grant: 20 was last, so 3 goes before 20 again.
    bench.ready_override = False
    for session in (20, 3):
        bench.due(session)
    await bench.run(3)
    bench.ready_override = None
    await bench.run(100)
    kinds = [(g["kind"], g["session"]) for g in bench.grants[5:]]
    assert kinds == [(KIND_ACK, 3), (KIND_ACK, 20)], kinds


@watchdog(2000)
async def held_head_pauses_lookups(dut):
    """A head the pool holds is asked for again only after a pause, then retransmitted."""
    bench = ArbBench(dut)
    await bench.reset()
    bench.messages[5] = (0x4321, 200)
    bench.held = {5}
    bench.retrans_set = {5}
    await bench.run(120)
    assert not bench.grants, bench.grants
    asked = bench.lookup_cycles
    assert len(asked) >= 2, asked
    gaps = [later - earlier for earlier, later in zip(asked, asked[1:])]
    assert min(gaps) > 3, f"lookups of a held head in cycles {asked}"
    bench.held = set()
    await bench.run(150)
    kinds = [(g["kind"], g["session"], g["seq"]) for g in bench.grants]
    assert kinds == [(KIND_RETRANS, 5, 0x4321)], kinds


@watchdog(2000)
async def bound_goes_first(dut):
    """A retransmission past its bound goes ahead of a fresh ACK and is marked bounded."""
    bench = ArbBench(dut)
    await bench.reset(ack_bound=1000, retrans_bound=30)
    bench.ready_override = False
    bench.messages[7] = (0x55, 64)
    bench.retrans_set = {7}
    await bench.run(40)
    bench.due(2)
    await bench.run(2)
    bench.ready_override = None
    await bench.run(100)
    kinds = [(g["kind"], g["session"], g["bounded"]) for g in bench.grants]
    assert kinds == [(KIND_RETRANS, 7, 1), (KIND_ACK, 2, 0)], kinds


@watchdog(2000)
async def probe_sequence(dut):
    """A window probe is a pure ACK with the probe flag and sequence one below."""
    bench = ArbBench(dut)
    await bench.reset()
    bench.probe_set = {12}
    await bench.run(60)
    grants = [(g["kind"], g["session"], g["probe"], g["seq"]) for g in bench.grants]
    assert grants == [(KIND_ACK, 12, 1, (bench.ack_seq[12] - 1) & MASK32)], grants


@watchdog(3000)
async def yield_and_request_again(dut):
    """A flushed retransmission asks again with reissue; an acknowledged one is dropped."""
    bench = ArbBench(dut)
    await bench.reset()
    bench.messages[4] = (0x100, 128)
    bench.retrans_set = {4}
    for _ in range(20):
        await bench.run(1)
        if bench.grants:
            break
    assert bench.grants and bench.grants[0]["kind"] == KIND_RETRANS
    # An order arrives before the start block: the retransmission yields.
    bench.order = (1, 0x42, 0x999)
    await bench.run(60)
    assert bench.lookups[:2] == [(4, 0), (4, 1)], bench.lookups
    assert [g["kind"] for g in bench.grants] == [KIND_RETRANS, KIND_RETRANS]

    # Again, but the message is acknowledged while it waits: dropped.
    bench.acked.add(4)
    bench.retrans_set = {4}
    for _ in range(20):
        await bench.run(1)
        if len(bench.grants) == 3:
            break
    bench.order = (1, 0x43, 0x999)
    await bench.run(100)
    assert bench.lookups[2:] == [(4, 0), (4, 1)], bench.lookups
    assert len(bench.grants) == 3


@watchdog(3000)
async def order_passes_through(dut):
    """An order reaches the frame builder in its accept cycle, even over a presented command."""
    bench = ArbBench(dut)
    await bench.reset()
    bench.ready_override = True
    bench.due(6)
    for _ in range(10):
        bench.drive()
        if read(dut.cmd_valid):
            break
        await FallingEdge(dut.clk)
        bench.cycle += 1
    assert read(dut.cmd_valid) and read(dut.cmd_kind) == KIND_ACK
    bench.order = (9, 0x77, 0xABCDEF01)
    bench.drive()
    await ReadOnly()
    assert read(dut.cmd_valid) and read(dut.cmd_kind) == KIND_ORDER
    assert (read(dut.cmd_session), read(dut.cmd_tag), read(dut.cmd_seq)) == (9, 0x77, 0xABCDEF01)
    await FallingEdge(dut.clk)
    bench.order = None
    bench.drive()
    await ReadOnly()
    assert read(dut.cmd_valid) and read(dut.cmd_kind) == KIND_ACK and read(dut.cmd_session) == 6


@watchdog(30000)
async def ack_bound_under_orders(dut):
    """Orders arrive whenever they can; a due ACK still goes out within its bound plus a frame."""
    bench = ArbBench(dut, seed=3)
    ack_bound = 300
    await bench.reset(ack_bound=ack_bound)
    rng = bench.rng
    bench.start_delay = 4
    for _ in range(20000):
        # The strategy port keeps at most one order waiting (BUSY).
        if rng.random() < 0.3 and bench.order is None and not bench.orders_queued:
            bench.order = (rng.randrange(SESSIONS), rng.getrandbits(8), rng.getrandbits(32))
        # One ACK due at a time, so the bound plus one frame holds for it.
        if rng.random() < 0.02 and not any(bench.ack_due):
            bench.due(rng.choice([1, 8, 30]))
        await bench.run(1)
    limit = ack_bound + bench.order_length + bench.frame_length + bench.start_delay + 10
    dut._log.info("%d orders, %d ACKs, longest ACK wait %d cycles (limit %d)", bench.orders_taken,
                  len(bench.ack_waits), max(bench.ack_waits), limit)
    assert len(bench.ack_waits) > 50
    assert max(bench.ack_waits) <= limit
    assert any(g["bounded"] for g in bench.grants), "no ACK waited past its bound"


@watchdog(20000)
async def ack_bound_with_orders_back_to_back(dut):
    """A new order is accepted as soon as the last one starts; a due ACK waits its bound plus one frame."""
    bench = ArbBench(dut, seed=5)
    ack_bound = 100
    await bench.reset(ack_bound=ack_bound, retrans_bound=3000)
    rng = bench.rng
    bench.order_length = 70
    # A retransmission below its own bound must not hold up the ACKs meanwhile.
    bench.messages[2] = (0x5000, 200)
    bench.retrans_set.add(2)
    for _ in range(12000):
        if bench.order is None and not bench.orders_queued:
            bench.order = (1, rng.getrandbits(8), rng.getrandbits(32))
        if rng.random() < 0.01 and not any(bench.ack_due):
            bench.due(0)
        await bench.run(1)
    limit = ack_bound + bench.order_length + bench.start_delay + 10
    dut._log.info("%d orders, %d ACKs, longest ACK wait %d cycles (limit %d)", bench.orders_taken,
                  len(bench.ack_waits), max(bench.ack_waits), limit)
    assert len(bench.ack_waits) > 20
    assert max(bench.ack_waits) <= limit, f"ACK waited {max(bench.ack_waits)} cycles, limit {limit}"
    retrans = [g for g in bench.grants if g["kind"] == KIND_RETRANS]
    assert len(retrans) == 1 and retrans[0]["bounded"], retrans


@watchdog(30000)
async def mixed_traffic(dut):
    """ACKs, probes, retransmissions, host frames and orders with flushes; everything is served."""
    bench = ArbBench(dut, seed=7)
    await bench.reset(ack_bound=400, retrans_bound=600, host_bound=800)
    rng = bench.rng
    sessions = [0, 4, 5, 17, 31]
    for session in sessions:
        bench.messages[session] = (rng.getrandbits(32), rng.randrange(32, 513))
    asked = {"retrans": 0, "probe": 0}
    for cycle in range(15000):
        draining = cycle >= 12000
        if not draining:
            if rng.random() < 0.15 and bench.order is None and not bench.orders_queued:
                bench.order = (rng.randrange(SESSIONS), rng.getrandbits(8), rng.getrandbits(32))
            if rng.random() < 0.01:
                bench.due(rng.choice(sessions))
            if rng.random() < 0.005:
                bench.retrans_set.add(rng.choice(sessions))
                asked["retrans"] += 1
            if rng.random() < 0.003:
                bench.probe_set.add(rng.choice(sessions))
                asked["probe"] += 1
            if rng.random() < 0.003:
                bench.host_frames += 1
                bench.host_pending = True
        await bench.run(1)
    arb = dut.u_tx_arb
    kinds = [g["kind"] for g in bench.grants]
    dut._log.info("asked %s; granted %d ACK, %d retransmissions, %d host; %d orders", asked,
                  kinds.count(KIND_ACK), kinds.count(KIND_RETRANS), kinds.count(KIND_HOST), bench.orders_taken)
    assert not any(bench.ack_due), "pure ACK left due"
    assert bench.host_frames == 0, "host frame left waiting"
    assert read(arb.retrans_pending) == 0 and read(arb.probe_pending) == 0
    for grant in bench.grants:
        if grant["kind"] == KIND_RETRANS:
            assert grant["probe"] == 0 and grant["seq"] == bench.messages[grant["session"]][0]
        if grant["kind"] == KIND_HOST:
            assert grant["session"] == 0 and grant["probe"] == 0
    assert kinds.count(KIND_HOST) >= 1 and kinds.count(KIND_RETRANS) >= 1


@watchdog(20000)
async def duplicate_acks_one_frame_each(dut):
    """Owed duplicate ACKs go out one frame each; past the bound the rest go ahead of orders."""
    bench = ArbBench(dut, seed=7)
    ack_bound = 100
    await bench.reset(ack_bound=ack_bound)
    rng = bench.rng
    bench.order_length = 70
    rounds = 0
    for _ in range(12000):
        if bench.order is None and not bench.orders_queued:
            bench.order = (1, rng.getrandbits(8), rng.getrandbits(32))
        if rng.random() < 0.005 and not any(bench.ack_due):
            bench.due(4)
            bench.dup_acks[4] = 3
            rounds += 1
        await bench.run(1)
    grants = [g for g in bench.grants if g["kind"] == KIND_ACK]
    # The k-th duplicate of a round waits at most the bound plus k frames.
    frame = bench.order_length + bench.frame_length + bench.start_delay + 10
    dut._log.info("%d rounds of 3, %d ACK frames, waits %s", rounds, len(grants), bench.ack_waits[:9])
    assert rounds > 5 and len(grants) >= 3 * (rounds - 1)
    for index, wait in enumerate(bench.ack_waits):
        assert wait <= ack_bound + (index % 3 + 1) * frame, f"duplicate {index % 3} waited {wait}"
    # Once the first of a round is past its bound, the others are granted past it too and
    # follow it on the wire with no order between.
    for first in range(0, len(grants) - 2, 3):
        if grants[first]["bounded"]:
            assert grants[first + 1]["bounded"] and grants[first + 2]["bounded"], grants[first:first + 3]
    text = "".join("O" if kind == KIND_ORDER else ("A" if bounded else "a") for kind, bounded in bench.wire_log)
    assert "AOA" not in text and "AA" in text, text


@watchdog(4000)
async def order_cut_by_fault_retransmits(dut):
    """A committed order frame cut on the wire asks at once for its own message, not the session's head.
    An order cut before its commit point asks for nothing."""
    bench = ArbBench(dut)
    await bench.reset()
    bench.messages[6] = (0x700, 256)
    bench.cut_messages[6] = (0x900, 128)

    # Errored before its commit point (abort, late miss, no commit, a fault): nothing is asked.
    bench.ends.append((bench.cycle + 1, KIND_ORDER, 6, False, True, False))
    await bench.run(40)
    assert bench.lookups == [] and bench.grants == []

    # Cut after its commit point: the pool is asked for the cut message.
    bench.ends.append((bench.cycle + 1, KIND_ORDER, 6, False, True, True))
    await bench.run(60)
    assert bench.lookups[:1] == [(6, 0)] and bench.cut_lookups[:1] == [1], (bench.lookups, bench.cut_lookups)
    assert [(g["kind"], g["session"], g["seq"]) for g in bench.grants] == [(KIND_RETRANS, 6, 0x900)], bench.grants
    assert bench.grants[0]["cycle"] < 60, "retransmission waited"

    # A cut retransmission that ends errored asks for the cut message again.
    await bench.run(20)
    bench.cut_next_retrans = True
    bench.ends.append((bench.cycle + 1, KIND_ORDER, 6, False, True, True))
    await bench.run(80)
    assert bench.cut_lookups[1:] == [1, 1], bench.cut_lookups
    assert [g["seq"] for g in bench.grants] == [0x900, 0x900, 0x900], bench.grants

    # A flushed order (dropped before its start) asks for nothing.
    asked = len(bench.lookups)
    bench.ends.append((bench.cycle + 1, KIND_ORDER, 6, True, False, True))
    await bench.run(40)
    assert len(bench.lookups) == asked and len(bench.grants) == 3

    # An RTO request and a cut in the same cycle: the cut message goes first, then the head.
    bench.ends.append((bench.cycle + 1, KIND_ORDER, 6, False, True, True))
    await bench.run(1)
    bench.retrans_set.add(6)
    await bench.run(80)
    assert [g["seq"] for g in bench.grants][3:] == [0x900, 0x700], bench.grants
    assert bench.cut_lookups[-2:] == [1, 0], bench.cut_lookups


@watchdog(20000)
async def host_bound_after_yield(dut):
    """A granted host frame that yields to an order keeps its wait and goes ahead once past its bound."""
    bench = ArbBench(dut, seed=11)
    host_bound = 200
    await bench.reset(host_bound=host_bound)
    rng = bench.rng
    bench.order_length = 70
    arm_at = None

    async def step(cycles):
        # The next order is armed a few cycles after the last one started, often after
        # the host frame has been granted in the gap, so that the host frame yields.
        nonlocal arm_at
        for _ in range(cycles):
            if bench.order is None and not bench.orders_queued:
                if arm_at is None:
                    arm_at = bench.cycle + rng.randrange(2, 12)
                if bench.cycle >= arm_at:
                    bench.order = (1, rng.getrandbits(8), rng.getrandbits(32))
                    arm_at = None
            await bench.run(1)

    await step(200)
    waits = []
    for _ in range(6):
        bench.host_frames = 1
        bench.host_pending = True
        since = bench.cycle
        starts = len(bench.host_starts)
        while len(bench.host_starts) == starts and bench.cycle - since < 1500:
            await step(1)
        assert len(bench.host_starts) > starts, f"host frame not sent in 1500 cycles ({bench.host_yields} yields)"
        waits.append(bench.host_starts[-1][0] - since)
        await step(rng.randrange(100, 200))
    limit = host_bound + bench.order_length + bench.start_delay + 10
    dut._log.info("%d orders, %d host yields, host waits %s (limit %d)", bench.orders_taken, bench.host_yields,
                  waits, limit)
    assert bench.host_yields >= 6, "too few host frames yielded"
    assert all(bounded for _, bounded in bench.host_starts), bench.host_starts
    assert max(waits) <= limit, f"host frame waited {max(waits)} cycles, limit {limit}"
