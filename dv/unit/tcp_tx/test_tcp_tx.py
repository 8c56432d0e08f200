"""Strategy port and TCP transmit state against a Python model of the port rules."""

import os
import random

import cocotb
import cocotb.utils
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, First, ReadOnly, RisingEdge, Timer

CLOCK_PS = 2560
SESSIONS = 32
TEMPLATES = 16
MASK32 = (1 << 32) - 1
# The full-range timer run takes about an hour on the simulator, so it runs on request only.
LONG_RUNS = os.environ.get("GFT_LONG_RUNS") == "1"

ACCEPT, BUSY, NOT_READY, LINK_FAULT, SESSION, TEMPLATE, MSS, WINDOW, POOL, QUOTA = range(10)
COMMITTED, ABORTED, LATE_MISS, NO_COMMIT, OUT_LINK_FAULT, OUT_SESSION = range(6)
FREE, ACTIVE, DRAINING, DRAINED, FROZEN = range(5)
CMD_ACTIVATE, CMD_DRAIN, CMD_FREEZE, CMD_REMOVE = 1, 2, 3, 4
KIND_ORDER, KIND_RETRANS, KIND_ACK, KIND_HOST = range(4)

# Counter numbers of doc/interface.rst, "Counters"
EVENT_BITS = {
    "tcp_tx_freeze": 1, "pure_ack_frame": 2, "retransmit_frame": 3, "window_probe": 4,
    "fast_retransmit": 5, "rto_expiry": 6, "stray_command": 8, "order_late_miss": 9,
    "order_abort": 10, "order_commit": 11, "arm_refuse": 12, "arm_accept": 13,
}
ORDER_EVENTS = ("stray_command", "order_late_miss", "order_abort", "order_commit", "arm_refuse", "arm_accept")


def watchdog(cycles):
    """Fail a test that runs past its cycle budget."""
    return cocotb.test(timeout_time=cycles * CLOCK_PS, timeout_unit="ps")


def read(signal):
    text = str(signal.value)
    assert all(bit in "01" for bit in text), f"{signal._name} is {text}"
    return int(text, 2)


def seq_lt(a, b):
    return a != b and ((b - a) & MASK32) < (1 << 31)


def pack(values, width):
    return sum((v & ((1 << width) - 1)) << (width * i) for i, v in enumerate(values))


class Inputs:
    """Strategy-port and side inputs of one cycle."""

    def __init__(self):
        self.arm = None
        self.late = None
        self.commit = False
        self.abort = False
        self.op = None
        self.late_miss = None
        self.no_commit = None
        self.order_start = None
        self.frame_end = None
        self.tick = False
        self.ack_event = None
        self.ack_request = None
        self.window_update = None
        self.grant = None
        self.other_end = None


class Model:
    """The strategy port rules of doc/interface.rst, one call per cycle."""

    def __init__(self, bench):
        self.bench = bench
        self.und = None
        self.orders = []
        self.snd_nxt = [0] * SESSIONS
        self.decision = None
        self.expect = self.quiet()

    @staticmethod
    def quiet():
        return {"order": None, "reply": None, "done": None, "frame_commit": None, "frame_abort": None,
                "pool_commit": None, "release": False, "events": set()}

    def summary(self, arm, inputs):
        bench = self.bench
        session, template = arm["session"], arm["template"]
        length = bench.template_length[template]
        need = (length + 127) // 128
        layout = bench.layout[session]
        teardown = inputs.op is not None and inputs.op[1] == session and inputs.op[0] != 5
        # The window and quota rooms are registered, so the arm sees the peer
        # window and the cell counts of the cycle before it, plus its own
        # bypass of a reservation made in that cycle. Cells of an abort count
        # as free from the cycle after it, in the pool and in the quota. An arm
        # right after its session's activation is refused.
        before = bench.previous
        activated = before["op"] is not None and before["op"] == (CMD_ACTIVATE, session)
        right = (before["snd_una"][session] + before["snd_wnd"][session]) & MASK32
        end = (self.snd_nxt[session] + length) & MASK32
        reserved = before["need"] if before["session"] == session else 0
        released = before["released"][1] if before["released"] and before["released"][0] == session else 0
        releasing = before["releasing"]
        freed = releasing[1] if releasing else 0
        if releasing and releasing[0] == session:
            released += releasing[1]
        return {
            **arm,
            "length": length, "need": need,
            "lane4": (bench.template_lane4[template] >> layout) & 1,
            "sum": bench.template_sum[template],
            "late_en": bench.template_late[template],
            "not_ready": not bench.ready,
            "link": bench.fault,
            "inactive": bench.state[session] != ACTIVE or teardown or activated,
            "template_bad": not bench.template_valid[template],
            "mss_bad": length > bench.mss[session],
            "window_bad": seq_lt(right, end),
            "pool_bad": need > bench.avail + freed,
            "quota_bad": before["cells"][session] + reserved - released + need > before["quota"][session],
        }

    def decide(self, s0):
        busy = self.und is not None or any(not o["ended"] and not o.get("started") for o in self.orders)
        checks = [(BUSY, busy), (NOT_READY, s0["not_ready"]), (LINK_FAULT, s0["link"]),
                  (SESSION, s0["inactive"]), (TEMPLATE, s0["template_bad"]), (MSS, s0["mss_bad"]),
                  (WINDOW, s0["window_bad"]), (POOL, s0["pool_bad"]), (QUOTA, s0["quota_bad"])]
        code = next((c for c, failed in checks if failed), ACCEPT)
        return {**s0, "code": code}

    def step(self, inputs):
        """Apply cycle n and return the expected outputs of cycle n+1."""
        bench = self.bench
        expect = self.quiet()
        decision = self.decision

        # Undecided order before this cycle
        und = self.und
        outcome = None
        if und is not None:
            late_now = (1 << inputs.late) & und["late_en"] if inputs.late is not None else 0
            late_seen = und["late_seen"] | late_now
            commit_seen = und["commit_seen"] or inputs.commit
            causes = []
            if und["pending"] is not None:
                causes.append(und["pending"])
            if inputs.abort:
                causes.append(ABORTED)
            if inputs.late_miss == und["bank"]:
                causes.append(LATE_MISS)
            if inputs.no_commit == und["bank"]:
                causes.append(NO_COMMIT)
            if bench.fault:
                causes.append(OUT_LINK_FAULT)
            if inputs.op is not None and inputs.op[1] == und["session"] and inputs.op[0] in (CMD_DRAIN, CMD_FREEZE):
                causes.append(OUT_SESSION)
            if causes:
                outcome = causes[0]
            elif commit_seen and late_seen == und["late_en"]:
                outcome = COMMITTED
            und["late_seen"], und["commit_seen"] = late_seen, commit_seen
        elif inputs.commit or inputs.abort:
            expect["events"].add("stray_command")

        # The order whose start block this cycle's report marks
        start_target = None
        if inputs.order_start is not None:
            start_target = next((o for o in self.orders
                                 if not o.get("started") and o["bank"] == inputs.order_start), None)

        if outcome is not None:
            expect["done"] = (und["tag"], outcome)
            order = next(o for o in self.orders if o["und"] is und)
            order["decided"] = True
            self.last_decided = order
            # An order aborted before its start block no longer holds its slot
            if outcome != COMMITTED and not order.get("started") and order is not start_target:
                order["ended"] = True
                order["dropped"] = True
                self.orders = [o for o in self.orders if not o["ended"]]
            if outcome == COMMITTED:
                self.snd_nxt[und["session"]] = (self.snd_nxt[und["session"]] + und["length"]) & MASK32
                order["committed"] = True
                expect["frame_commit"] = und["bank"]
                expect["pool_commit"] = (und["session"], und["seq"], und["length"], und["sum"], und["lane4"],
                                         und["cells"])
                expect["events"].add("order_commit")
            else:
                expect["release"] = True
                expect["events"].add("order_abort")
                if outcome == LATE_MISS:
                    expect["events"].add("order_late_miss")
                if outcome not in (LATE_MISS, NO_COMMIT):
                    expect["frame_abort"] = und["bank"]
            self.und = None

        # Accept of the arm from the cycle before
        if decision is not None:
            expect["reply"] = (decision["tag"], decision["code"])
            expect["events"].add("arm_accept" if decision["code"] == ACCEPT else "arm_refuse")
            if decision["code"] == ACCEPT:
                pending = None
                if bench.fault:
                    pending = OUT_LINK_FAULT
                elif inputs.op is not None and inputs.op[1] == decision["session"] and inputs.op[0] in (CMD_DRAIN, CMD_FREEZE):
                    pending = OUT_SESSION
                self.und = {"session": decision["session"], "tag": decision["tag"], "length": decision["length"],
                            "seq": decision["seq"], "bank": decision["bank"], "late_en": decision["late_en"],
                            "late_seen": 0, "commit_seen": False, "pending": pending, "sum": decision["sum"],
                            "lane4": decision["lane4"], "cells": pack(bench.prefetch, 9)}
                self.orders.append({"und": self.und, "bank": decision["bank"], "session": decision["session"],
                                    "decided": False, "committed": False, "ended": False})

        # Frame ends from the frame builder
        if inputs.frame_end is not None:
            for order in self.orders:
                if order is inputs.frame_end:
                    order["ended"] = True
            self.orders = [o for o in self.orders if not o["ended"]]

        # Start blocks loaded by the frame builder
        if inputs.order_start is not None:
            for order in self.orders:
                if not order.get("started") and order["bank"] == inputs.order_start:
                    order["started"] = True
                    break

        if inputs.op is not None and inputs.op[0] == CMD_ACTIVATE:
            self.snd_nxt[inputs.op[1]] = bench.snd_iss

        # Arm of this cycle, decided in the next one
        self.decision = None
        if inputs.arm is not None:
            self.decision = self.decide(self.summary(inputs.arm, inputs))
            if self.decision["code"] == ACCEPT:
                self.decision["seq"] = self.snd_nxt[self.decision["session"]]
                # the bank the oldest live order does not hold, 0 on an empty builder
                self.decision["bank"] = self.orders[0]["bank"] ^ 1 if self.orders else 0
                expect["order"] = self.decision
        self.expect = expect
        return expect


class TcpTxBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        rng = self.rng
        self.cycle = 0
        self.ready = True
        self.fault = False
        self.state = [FREE] * SESSIONS
        self.mss = [1460] * SESSIONS
        self.quota = [512] * SESSIONS
        self.layout = [0] * SESSIONS
        self.rto = [100] * SESSIONS
        self.snd_iss = 0
        self.snd_una = [0] * SESSIONS
        self.snd_wnd = [65535] * SESSIONS
        self.rcv_nxt = [0] * SESSIONS
        self.template_valid = [True] * TEMPLATES
        self.template_length = [rng.choice([32, 64, 100, 128, 129, 256, 300, 384, 511, 512]) for _ in range(TEMPLATES)]
        self.template_late = [rng.randrange(16) for _ in range(TEMPLATES)]
        self.template_lane4 = [rng.randrange(16) for _ in range(TEMPLATES)]
        self.template_sum = [rng.getrandbits(16) for _ in range(TEMPLATES)]
        self.avail = 8
        self.prefetch = [1, 2, 3, 4]
        self.cells = [0] * SESSIONS
        self.messages = [[] for _ in range(SESSIONS)]
        self.model = Model(self)
        self.dirty = True
        self.builder = []
        self.release_now = None
        self.reserve_now = None
        self.accept_now = None
        self.ack_delay_us = 40
        self.expiry_limit = 8
        self.probe_limit = 15
        self.rto_max = 2000000
        self.event_counts = {name: 0 for name in EVENT_BITS}
        self.mismatches = []
        self.counts = {"accept": 0, "commit": 0, "abort": 0, "refuse": {}}
        self.previous = self.snapshot(Inputs())

    # Driving

    def drive_static(self):
        dut = self.dut
        dut.pool_ready.value = int(self.ready)
        dut.rxbuf_ready.value = 1
        dut.local_fault.value = int(self.fault)
        dut.remote_fault.value = 0
        if not self.dirty:
            return
        self.dirty = False
        dut.state_flat.value = pack(self.state, 3)
        dut.mss_flat.value = pack(self.mss, 11)
        dut.quota_flat.value = pack(self.quota, 10)
        dut.layout_flat.value = pack(self.layout, 2)
        dut.rto_flat.value = pack(self.rto, 21)
        dut.snd_iss.value = self.snd_iss
        dut.template_valid.value = pack([int(v) for v in self.template_valid], 1)
        dut.template_length_flat.value = pack(self.template_length, 10)
        dut.template_late_flat.value = pack(self.template_late, 4)
        dut.template_lane4_flat.value = pack(self.template_lane4, 4)
        dut.template_sum_flat.value = pack(self.template_sum, 16)
        dut.snd_una_flat.value = pack(self.snd_una, 32)
        dut.snd_wnd_flat.value = pack(self.snd_wnd, 32)
        dut.rcv_nxt_flat.value = pack(self.rcv_nxt, 32)
        dut.pool_avail.value = self.avail
        dut.pool_prefetch.value = pack(self.prefetch, 9)
        dut.pool_cells_flat.value = pack(self.cells, 10)

    def drive(self, inputs):
        dut = self.dut
        self.drive_static()
        dut.arm_valid.value = int(inputs.arm is not None)
        if inputs.arm is not None:
            dut.arm_session.value = inputs.arm["session"]
            dut.arm_template.value = inputs.arm["template"]
            dut.arm_tag.value = inputs.arm["tag"]
        dut.late_valid.value = int(inputs.late is not None)
        dut.late_index.value = inputs.late or 0
        dut.strategy_commit.value = int(inputs.commit)
        dut.strategy_abort.value = int(inputs.abort)
        dut.op_valid.value = int(inputs.op is not None)
        if inputs.op is not None:
            dut.op_cmd.value, dut.op_session.value = inputs.op
        dut.late_miss_valid.value = int(inputs.late_miss is not None)
        dut.late_miss_bank.value = inputs.late_miss or 0
        dut.no_commit_valid.value = int(inputs.no_commit is not None)
        dut.no_commit_bank.value = inputs.no_commit or 0
        dut.order_start_valid.value = int(inputs.order_start is not None)
        dut.order_start_bank.value = inputs.order_start or 0
        end = inputs.frame_end
        dut.end_valid.value = int(end is not None or inputs.other_end is not None)
        if end is not None:
            dut.end_kind.value = KIND_ORDER
            dut.end_session.value = end["session"]
            dut.end_flushed.value = int(not end["committed"] and not end.get("started"))
            dut.end_errored.value = 0
            dut.end_ack.value = end.get("ack", 0)
        elif inputs.other_end is not None:
            kind, session, flushed, errored, ack = inputs.other_end
            dut.end_kind.value = kind
            dut.end_session.value = session
            dut.end_flushed.value = int(flushed)
            dut.end_errored.value = int(errored)
            dut.end_ack.value = ack
        dut.us_tick.value = int(inputs.tick)
        dut.ack_event_valid.value = int(inputs.ack_event is not None)
        if inputs.ack_event is not None:
            session, new_data, dup = inputs.ack_event
            dut.ack_event_session.value = session
            dut.ack_event_new_data.value = int(new_data)
            dut.ack_event_dup.value = int(dup)
        dut.ack_request_valid.value = int(inputs.ack_request is not None)
        if inputs.ack_request is not None:
            session, immediate, data, *duplicate = inputs.ack_request
            dut.ack_request_session.value = session
            dut.ack_request_immediate.value = int(immediate)
            dut.ack_request_data.value = int(data)
            dut.ack_request_duplicate.value = int(bool(duplicate and duplicate[0]))
        dut.window_update.value = int(inputs.window_update is not None)
        dut.window_session.value = inputs.window_update or 0
        dut.grant_valid.value = int(inputs.grant is not None)
        if inputs.grant is not None:
            dut.grant_kind.value, dut.grant_session.value, dut.grant_probe.value = inputs.grant

    async def reset(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_PS, unit="ps").start()
        dut.pool_busy.value = 0
        dut.tick_every_cycle.value = 0
        dut.ack_delay_us.value = self.ack_delay_us
        dut.expiry_limit.value = self.expiry_limit
        dut.probe_limit.value = self.probe_limit
        dut.rto_max.value = self.rto_max
        self.drive(Inputs())
        self.previous = self.snapshot(Inputs())
        dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    # Checking

    def check(self, expect):
        dut = self.dut
        cycle = self.cycle

        def same(name, got, want):
            if got != want:
                self.mismatches.append(f"cycle {cycle}: {name} {got}, expected {want}")

        order = expect["order"]
        same("order_valid", read(dut.order_valid), int(order is not None))
        same("reserve_valid", read(dut.reserve_valid), int(order is not None))
        if order is not None:
            same("order fields",
                 (read(dut.order_kind), read(dut.order_session), read(dut.order_template), read(dut.order_tag),
                  read(dut.order_lane4), read(dut.order_bank), read(dut.order_seq), read(dut.order_length),
                  read(dut.order_payload_sum), read(dut.order_cells), read(dut.order_bounded), read(dut.order_probe)),
                 (KIND_ORDER, order["session"], order["template"], order["tag"], order["lane4"], order["bank"],
                  order["seq"], order["length"], order["sum"], pack(self.prefetch, 9), 0, 0))
            same("reserve", (read(dut.reserve_session), read(dut.reserve_count)), (order["session"], order["need"]))
        reply = expect["reply"]
        same("reply_valid", read(dut.reply_valid), int(reply is not None))
        if reply is not None and read(dut.reply_valid):
            same("reply", (read(dut.reply_tag), read(dut.reply_code)), reply)
        done = expect["done"]
        same("done_valid", read(dut.done_valid), int(done is not None))
        if done is not None and read(dut.done_valid):
            same("done", (read(dut.done_tag), read(dut.done_outcome)), done)
        for name in ("frame_commit", "frame_abort"):
            want = expect[name]
            same(f"{name}_valid", read(getattr(dut, f"{name}_valid")), int(want is not None))
            if want is not None:
                same(f"{name}_bank", read(getattr(dut, f"{name}_bank")), want)
        commit = expect["pool_commit"]
        same("pool_commit_valid", read(dut.pool_commit_valid), int(commit is not None))
        if commit is not None and read(dut.pool_commit_valid):
            same("pool_commit",
                 (read(dut.pool_commit_session), read(dut.pool_commit_seq), read(dut.pool_commit_length),
                  read(dut.pool_commit_payload_sum), read(dut.pool_commit_lane4), read(dut.pool_commit_cells)),
                 commit)
        same("release_valid", read(dut.release_valid), int(expect["release"]))
        events = read(dut.events)
        for name, bit in EVENT_BITS.items():
            self.event_counts[name] += (events >> bit) & 1
        for name in ORDER_EVENTS:
            same(f"event {name}", (events >> EVENT_BITS[name]) & 1, int(name in expect["events"]))
        nxt = read(dut.snd_nxt_flat)
        for session in range(SESSIONS):
            same(f"snd_nxt[{session}]", (nxt >> (32 * session)) & MASK32, self.model.snd_nxt[session])
        assert len(self.mismatches) < 20, "\n".join(self.mismatches)

    def snapshot(self, inputs, expect=None):
        order = None if expect is None else expect["order"]
        return {"snd_una": list(self.snd_una), "snd_wnd": list(self.snd_wnd), "cells": list(self.cells),
                "quota": list(self.quota), "op": inputs.op, "released": None, "releasing": None,
                "session": None if order is None else order["session"],
                "need": 0 if order is None else order["need"]}

    async def run_cycle(self, inputs):
        """Drive cycle n, then check the outputs of cycle n+1."""
        self.drive(inputs)
        driven = self.snapshot(inputs)
        expect = self.model.step(inputs)
        # The next arm sees the cells driven now and the reservation of the
        # accept in this cycle, which the model announced a step ago.
        self.previous = {**driven, "session": None, "need": 0}
        if self.accept_now is not None:
            self.previous["session"] = self.accept_now["session"]
            self.previous["need"] = self.accept_now["need"]
        self.accept_now = expect["order"]
        self.after_cycle(inputs, expect)
        self.previous["released"] = self.applied_release
        self.previous["releasing"] = self.release_now
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.check(expect)

    def after_cycle(self, inputs, expect):
        """Side models: the pool's cell counts and the frame builder."""
        # The pool takes a reservation at the end of the accept cycle, which
        # is the cycle whose outputs are checked next.
        if self.reserve_now is not None:
            session, need = self.reserve_now
            self.cells[session] += need
            self.reserve_now = None
            self.dirty = True
        if expect["order"] is not None:
            order = expect["order"]
            self.reserve_now = (order["session"], order["need"])
            self.counts["accept"] += 1
        # The pool takes the release a cycle after the outcome.
        self.applied_release = None
        if self.release_now is not None:
            session, need = self.release_now
            self.cells[session] -= need
            self.applied_release = self.release_now
            self.release_now = None
            self.dirty = True
        if expect["done"] is not None:
            order = self.model.last_decided
            order["ending"] = True
            need = (order["und"]["length"] + 127) // 128
            if order["committed"]:
                self.messages[order["session"]].append((order["und"]["seq"], order["und"]["length"], need))
                self.counts["commit"] += 1
            else:
                self.release_now = (order["session"], need)
                self.counts["abort"] += 1
            self.builder.append((self.cycle + 1 + self.rng.randrange(4), order))
        if expect["reply"] is not None and expect["reply"][1] != ACCEPT:
            code = expect["reply"][1]
            self.counts["refuse"][code] = self.counts["refuse"].get(code, 0) + 1

    def builder_end(self):
        for index, (when, order) in enumerate(self.builder):
            if when <= self.cycle:
                del self.builder[index]
                return order
        return None

    def ack(self, session):
        nxt = self.model.snd_nxt[session]
        span = (nxt - self.snd_una[session]) & MASK32
        if span:
            self.snd_una[session] = (self.snd_una[session] + self.rng.randrange(1, span + 1)) & MASK32
            kept = []
            for seq, length, need in self.messages[session]:
                if seq_lt(self.snd_una[session], (seq + length) & MASK32) or self.snd_una[session] == seq:
                    kept.append((seq, length, need))
                else:
                    self.cells[session] -= need
            self.messages[session] = kept
            self.dirty = True


def activate(bench, session, iss):
    """An ACTIVATE op for the cycle being built; the state flips a cycle later."""
    inputs = Inputs()
    inputs.op = (CMD_ACTIVATE, session)
    bench.snd_iss = iss
    bench.snd_una[session] = iss
    bench.dirty = True
    return inputs


async def setup_sessions(bench, sessions, iss_of=lambda s: 0):
    for session in sessions:
        await bench.run_cycle(activate(bench, session, iss_of(session)))
        bench.state[session] = ACTIVE
        bench.dirty = True
    await bench.run_cycle(Inputs())


def arm(session, template, tag):
    inputs = Inputs()
    inputs.arm = {"session": session, "template": template, "tag": tag}
    return inputs


@watchdog(40000)
async def random_orders(dut):
    """Random arms, late words, commits, aborts, faults and teardown against the model."""
    bench = TcpTxBench(dut, seed=101)
    rng = bench.rng
    bench.template_valid[15] = False
    for session in range(SESSIONS):
        bench.mss[session] = rng.choice([64, 600, 1460, 1460])
        bench.quota[session] = rng.choice([2, 4, 8, 100])
        bench.layout[session] = rng.randrange(4)
    await bench.reset()
    bench.ready = False
    for _ in range(10):
        await bench.run_cycle(arm(0, 0, 7))
    bench.ready = True
    sessions = [0, 1, 2, 9, 17, 31]
    await setup_sessions(bench, sessions, iss_of=lambda s: (MASK32 - 700 * s) & MASK32)
    tag = 0
    fault_left = 0
    for _ in range(12000):
        inputs = Inputs()
        if rng.random() < 0.35:
            tag = (tag + 1) & 0xFF
            inputs.arm = {"session": rng.choice(sessions + [5]), "template": rng.randrange(TEMPLATES), "tag": tag}
        und = bench.model.und
        if rng.random() < 0.3:
            missing = [i for i in range(4) if und and (und["late_en"] >> i) & 1 and not (und["late_seen"] >> i) & 1]
            inputs.late = rng.choice(missing) if missing and rng.random() < 0.7 else rng.randrange(4)
        roll = rng.random()
        if roll < 0.15:
            inputs.commit = True
        elif roll < 0.17:
            inputs.abort = True
        elif roll < 0.175:
            inputs.commit = inputs.abort = True
        if und is not None and rng.random() < 0.01:
            inputs.late_miss = und["bank"]
        elif und is not None and rng.random() < 0.01:
            inputs.no_commit = und["bank"]
        end = bench.builder_end()
        if end is not None:
            inputs.frame_end = end
        if fault_left:
            fault_left -= 1
            bench.fault = fault_left > 0
        elif rng.random() < 0.003:
            fault_left = rng.randrange(1, 4)
            bench.fault = True
        if rng.random() < 0.003:
            session = rng.choice(sessions)
            if bench.state[session] == ACTIVE:
                inputs.op = (rng.choice([CMD_DRAIN, CMD_FREEZE]), session)
        if rng.random() < 0.05:
            bench.ack(rng.choice(sessions))
        if rng.random() < 0.02:
            session = rng.choice(sessions)
            bench.snd_wnd[session] = rng.choice([0, 100, 300, 600, 2000, 65535])
            bench.dirty = True
        if rng.random() < 0.02:
            bench.avail = rng.choice([0, 1, 2, 3, 4, 8, 8, 8])
            bench.prefetch = [rng.randrange(512) for _ in range(4)]
            bench.dirty = True
        op = inputs.op
        await bench.run_cycle(inputs)
        if op is not None:
            bench.state[op[1]] = DRAINING if op[0] == CMD_DRAIN else FROZEN
            bench.dirty = True
        # Bring torn-down sessions back with a fresh sequence start.
        for session in sessions:
            if bench.state[session] in (DRAINING, FROZEN) and rng.random() < 0.01 and bench.model.und is None \
                    and not bench.model.orders:
                bench.state[session] = FREE
                bench.cells[session] = 0
                bench.messages[session] = []
                bench.dirty = True
                await bench.run_cycle(activate(bench, session, rng.getrandbits(32)))
                bench.state[session] = ACTIVE
                bench.dirty = True
                break
    dut._log.info("accepted %d, committed %d, aborted %d, refused %s", bench.counts["accept"],
                  bench.counts["commit"], bench.counts["abort"], sorted(bench.counts["refuse"].items()))
    assert not bench.mismatches, "\n".join(bench.mismatches)
    assert bench.counts["commit"] > 100 and bench.counts["abort"] > 50
    assert set(bench.counts["refuse"]) == {BUSY, NOT_READY, LINK_FAULT, SESSION, TEMPLATE, MSS, WINDOW, POOL, QUOTA}


async def directed_bench(dut, seed=1, sessions=(1, 2)):
    bench = TcpTxBench(dut, seed=seed)
    bench.template_length[0] = 200
    bench.template_late[0] = 0b0101
    bench.template_length[1] = 64
    bench.template_late[1] = 0
    await bench.reset()
    await setup_sessions(bench, sessions, iss_of=lambda s: 1000 * s)
    return bench


async def idle(bench, cycles=1, **fields):
    for _ in range(cycles):
        inputs = Inputs()
        for name, value in fields.items():
            setattr(inputs, name, value)
        await bench.run_cycle(inputs)


async def finish_orders(bench):
    for _ in range(20):
        inputs = Inputs()
        inputs.frame_end = bench.builder_end()
        await bench.run_cycle(inputs)
        if not bench.model.orders and bench.model.und is None:
            return
    assert False, "orders did not end"


@watchdog(3000)
async def refusal_priority(dut):
    """Every refusal, peeled off one check at a time in the specified order."""
    bench = await directed_bench(dut)
    await bench.run_cycle(arm(1, 1, 1))
    await idle(bench, 2)
    assert bench.model.und is not None
    # Every later check fails too for session 2. A link fault would abort the
    # undecided order in the arm's own cycle, so it comes after the BUSY arm.
    bench.ready = False
    bench.state[2] = DRAINING
    bench.template_valid[3] = False
    bench.template_length[3] = 512
    bench.mss[2] = 100
    bench.snd_wnd[2] = 10
    bench.avail = 1
    bench.quota[2] = 1
    bench.dirty = True
    seen = []

    async def try_arm(tag):
        await bench.run_cycle(arm(2, 3, tag))
        await idle(bench, 1)
        reply = (read(bench.dut.reply_tag), read(bench.dut.reply_code))
        assert read(bench.dut.reply_valid) and reply[0] == tag, f"no reply for tag {tag}"
        seen.append(reply[1])

    await try_arm(10)
    bench.fault = True
    await idle(bench, 1, abort=True)
    await finish_orders(bench)
    for tag, lift in enumerate([
            lambda: setattr(bench, "ready", True),
            lambda: setattr(bench, "fault", False),
            lambda: bench.state.__setitem__(2, ACTIVE),
            lambda: bench.template_valid.__setitem__(3, True),
            lambda: bench.mss.__setitem__(2, 1460),
            lambda: bench.snd_wnd.__setitem__(2, 65535),
            lambda: setattr(bench, "avail", 8),
            lambda: bench.quota.__setitem__(2, 100)], start=11):
        await try_arm(tag)
        lift()
        bench.dirty = True
        await idle(bench, 1)
    await try_arm(20)
    assert seen == [BUSY, NOT_READY, LINK_FAULT, SESSION, TEMPLATE, MSS, WINDOW, POOL, QUOTA, ACCEPT], seen
    assert not bench.mismatches, "\n".join(bench.mismatches)


@watchdog(2000)
async def abort_with_commit(dut):
    """Abort and commit in one cycle end as an abort, and snd_nxt stays."""
    bench = await directed_bench(dut)
    before = bench.model.snd_nxt[1]
    await bench.run_cycle(arm(1, 1, 5))
    await idle(bench, 1)
    await idle(bench, 1, commit=True, abort=True)
    assert read(dut.done_valid) and read(dut.done_outcome) == ABORTED
    await idle(bench, 3)
    assert (read(dut.snd_nxt_flat) >> 32) & MASK32 == before
    assert bench.model.snd_nxt[1] == before
    assert not bench.mismatches, "\n".join(bench.mismatches)


@watchdog(2000)
async def stray_commands(dut):
    """Commits and aborts with nothing undecided, or in the accept cycle, are counted."""
    bench = await directed_bench(dut)
    await idle(bench, 1, commit=True)
    await idle(bench, 1, abort=True)
    await bench.run_cycle(arm(1, 1, 6))
    # Accept cycle t+1: too early for this order
    await idle(bench, 1, commit=True)
    assert bench.model.und is not None
    await idle(bench, 1, commit=True)
    assert bench.model.und is None
    # After the commit point nothing is undecided.
    await idle(bench, 1, abort=True)
    await idle(bench, 2)
    assert not bench.mismatches, "\n".join(bench.mismatches)


@watchdog(2000)
async def late_fields_around_commit(dut):
    """The commit point waits for every late field, whether they come before or after the commit."""
    bench = await directed_bench(dut)
    start = bench.model.snd_nxt[1]

    # Late words first, commit last
    await bench.run_cycle(arm(1, 0, 1))
    await idle(bench, 1)
    await idle(bench, 1, late=0)
    await idle(bench, 1, late=1)
    await idle(bench, 1, late=2)
    assert bench.model.und is not None
    await idle(bench, 1, commit=True)
    assert bench.model.und is None
    assert read(dut.done_valid) and read(dut.done_outcome) == COMMITTED
    await finish_orders(bench)

    # Commit first, the last late field reaches the commit point
    await bench.run_cycle(arm(1, 0, 2))
    await idle(bench, 1)
    await idle(bench, 1, commit=True)
    await idle(bench, 1, late=2)
    await idle(bench, 1, late=2)
    assert bench.model.und is not None
    await idle(bench, 1, late=0)
    assert bench.model.und is None
    await finish_orders(bench)
    assert bench.model.snd_nxt[1] == (start + 400) & MASK32
    assert not bench.mismatches, "\n".join(bench.mismatches)


@watchdog(3000)
async def sequence_wrap(dut):
    """snd_nxt and the order sequence numbers wrap past 2^32."""
    bench = await directed_bench(dut, sessions=())
    await setup_sessions(bench, [3], iss_of=lambda s: MASK32 - 150)
    bench.snd_una[3] = (MASK32 - 150) & MASK32
    bench.dirty = True
    seqs = []
    for tag in range(4):
        await bench.run_cycle(arm(3, 1, tag))
        seqs.append(read(dut.order_seq) if read(dut.order_valid) else None)
        await idle(bench, 1)
        await idle(bench, 1, commit=True)
        await finish_orders(bench)
    start = MASK32 - 150
    assert seqs == [(start + 64 * i) & MASK32 for i in range(4)], [hex(s) for s in seqs]
    assert (read(dut.snd_nxt_flat) >> 96) & MASK32 == (start + 256) & MASK32
    assert not bench.mismatches, "\n".join(bench.mismatches)


@watchdog(2000)
async def arm_at_commit_point(dut):
    """An arm in the cycle of the previous commit point: BUSY before its start block is loaded, accepted after."""
    bench = await directed_bench(dut)

    # The previous order has not started: BUSY.
    await bench.run_cycle(arm(1, 1, 1))
    await idle(bench, 1)
    inputs = arm(2, 1, 2)
    inputs.commit = True
    await bench.run_cycle(inputs)
    await idle(bench, 1)
    assert read(dut.reply_valid) and read(dut.reply_code) == BUSY
    await finish_orders(bench)

    # The previous order's start block was loaded (the frame builder is
    # sending it and reports its end later): the arm is accepted.
    await bench.run_cycle(arm(1, 1, 3))
    await idle(bench, 1)
    inputs = Inputs()
    inputs.order_start = bench.model.orders[-1]["bank"]
    await bench.run_cycle(inputs)
    await idle(bench, 1)
    inputs = arm(2, 1, 4)
    inputs.commit = True
    await bench.run_cycle(inputs)
    await idle(bench, 1)
    assert read(dut.reply_valid) and read(dut.reply_tag) == 4
    assert read(dut.reply_code) == ACCEPT, f"reply {read(dut.reply_code)}: expected ACCEPT after the start block"



class TimerWatch:
    """Runs idle cycles with a µs tick every period and records the timer outputs."""

    def __init__(self, bench, period=40):
        self.bench = bench
        self.period = period
        self.ticks = 0
        self.retrans = []
        self.probes = []
        self.freezes = []

    async def run(self, cycles, session, **fields):
        bench = self.bench
        dut = bench.dut
        for _ in range(cycles):
            inputs = Inputs()
            for name, value in fields.items():
                setattr(inputs, name, value)
            fields = {}
            if bench.cycle % self.period == 0:
                inputs.tick = True
                self.ticks += 1
            await bench.run_cycle(inputs)
            if (read(dut.retrans_set) >> session) & 1:
                self.retrans.append(self.ticks)
            if (read(dut.probe_set) >> session) & 1:
                self.probes.append(self.ticks)
            if read(dut.freeze_valid) and read(dut.freeze_session) == session:
                self.freezes.append(self.ticks)

    async def until_ticks(self, ticks, session):
        while self.ticks < ticks:
            await self.run(1, session)


def near(got, want, slack=1):
    return want <= got <= want + slack


async def committed_data(bench, session, template=1):
    """Commit one order so that data is outstanding."""
    await bench.run_cycle(arm(session, template, 0x11))
    await idle(bench, 1)
    await idle(bench, 1, commit=True)
    await finish_orders(bench)


async def timer_bench(dut, **settings):
    bench = TcpTxBench(dut, seed=2)
    bench.template_length[1] = 64
    bench.template_late[1] = 0
    for name, value in settings.items():
        if name in ("rto", "snd_wnd"):
            getattr(bench, name)[1] = value
        else:
            setattr(bench, name, value)
    bench.dirty = True
    await bench.reset()
    await setup_sessions(bench, (1,), iss_of=lambda s: 5000)
    return bench


@watchdog(20000)
async def rto_backoff_and_freeze(dut):
    """RTO expiries double the timeout up to the maximum and freeze at the limit."""
    bench = await timer_bench(dut, rto=5, rto_max=12, expiry_limit=3)
    await committed_data(bench, 1)
    watch = TimerWatch(bench)
    start = watch.ticks
    await watch.until_ticks(start + 40, 1)
    assert len(watch.retrans) == 2 and len(watch.freezes) == 1, (watch.retrans, watch.freezes)
    first, second = watch.retrans[0] - start, watch.retrans[1] - watch.retrans[0]
    third = watch.freezes[0] - watch.retrans[1]
    assert near(first, 5) and near(second, 10) and near(third, 12), (first, second, third)
    assert bench.event_counts["rto_expiry"] == 3 and bench.event_counts["tcp_tx_freeze"] == 1
    await idle(bench, 2)
    assert not (read(dut.open) >> 1) & 1


@watchdog(20000)
async def new_data_restarts_rto(dut):
    """A partial ACK in recovery resends the new head and restarts the RTO from its base."""
    bench = await timer_bench(dut, rto=6)
    await committed_data(bench, 1)
    await committed_data(bench, 1)
    watch = TimerWatch(bench)
    start = watch.ticks
    while not watch.retrans:
        await watch.run(1, 1)
    assert near(watch.retrans[0] - start, 6)
    await watch.run(100, 1)
    bench.snd_una[1] = 5064
    bench.dirty = True
    acked_at = watch.ticks
    await watch.run(3, 1, ack_event=(1, True, False))
    assert watch.retrans[-1] == acked_at, "partial ACK in recovery did not resend the head"
    while len(watch.retrans) < 3:
        await watch.run(1, 1)
    assert near(watch.retrans[2] - acked_at, 6), watch.retrans
    assert bench.event_counts["rto_expiry"] == 2


@watchdog(10000)
async def fast_retransmit(dut):
    """The third duplicate ACK resends the head once; recovery ends at the recovery point."""
    bench = await timer_bench(dut, rto=100000)
    await committed_data(bench, 1)
    await committed_data(bench, 1)
    watch = TimerWatch(bench)
    for count in range(4):
        await watch.run(3, 1, ack_event=(1, False, True))
        assert len(watch.retrans) == (1 if count >= 2 else 0), (count, watch.retrans)
    assert bench.event_counts["fast_retransmit"] == 1
    bench.snd_una[1] = 5064
    bench.dirty = True
    await watch.run(3, 1, ack_event=(1, True, False))
    assert len(watch.retrans) == 2, "partial ACK did not resend"
    bench.snd_una[1] = 5128
    bench.dirty = True
    await watch.run(3, 1, ack_event=(1, True, False))
    assert len(watch.retrans) == 2, "full ACK resent"
    await committed_data(bench, 1)
    bench.snd_una[1] = 5160
    bench.dirty = True
    await watch.run(3, 1, ack_event=(1, True, False))
    assert len(watch.retrans) == 2, "recovery did not end at the recovery point"


@watchdog(30000)
async def persist_probes(dut):
    """A closed window with nothing outstanding sends probes with backoff, and unanswered ones freeze."""
    bench = await timer_bench(dut, rto=4, rto_max=8, probe_limit=3, expiry_limit=1, snd_wnd=10)
    watch = TimerWatch(bench)
    start = watch.ticks
    await watch.until_ticks(start + 16, 1)
    # Any ACK clears the count of unanswered probes.
    await watch.run(1, 1, ack_event=(1, False, False))
    await watch.until_ticks(start + 60, 1)
    steps = [b - a for a, b in zip([start] + watch.probes, watch.probes)]
    dut._log.info("probes at %s, freeze at %s", watch.probes, watch.freezes)
    assert near(steps[0], 4) and near(steps[1], 8) and near(steps[2], 8), steps
    assert len(watch.probes) == 5 and len(watch.freezes) == 1, (watch.probes, watch.freezes)
    assert near(watch.freezes[0] - watch.probes[-1], 8)
    assert bench.event_counts["window_probe"] == 5 and bench.event_counts["rto_expiry"] == 0
    ack_seq = (read(dut.ack_seq_flat) >> 32) & MASK32
    assert ack_seq == 5000


@watchdog(10000)
async def delayed_and_immediate_acks(dut):
    """Pure ACK schedule: delayed, second segment, immediate, and what clears it."""
    bench = await timer_bench(dut, ack_delay_us=3)
    watch = TimerWatch(bench)

    def due():
        return (read(dut.ack_due) >> 1) & 1

    bench.rcv_nxt[1] = 700
    bench.dirty = True
    await watch.run(1, 1, ack_request=(1, False, True))
    asked = watch.ticks
    while not due():
        await watch.run(1, 1)
        assert watch.ticks - asked <= 5
    assert near(watch.ticks - asked, 3, 2), watch.ticks - asked

    # A frame carrying an older ACK number leaves it due; one at rcv_nxt clears it.
    await watch.run(2, 1, other_end=(KIND_RETRANS, 1, False, False, 600))
    assert due()
    await watch.run(2, 1, other_end=(KIND_ACK, 1, False, False, 700))
    assert not due()

    # Second segment: due at once
    bench.rcv_nxt[1] = 800
    bench.dirty = True
    await watch.run(1, 1, ack_request=(1, False, True))
    assert not due()
    bench.rcv_nxt[1] = 900
    bench.dirty = True
    await watch.run(3, 1, ack_request=(1, False, True))
    assert due()

    # An aborted order that carried the ACK leaves it due.
    await watch.run(2, 1, other_end=(KIND_ORDER, 1, True, False, 900))
    await watch.run(2, 1, other_end=(KIND_ORDER, 1, False, True, 900))
    assert due()
    await watch.run(2, 1, other_end=(KIND_ACK, 1, False, False, 900))
    assert not due()

    # Immediate
    bench.rcv_nxt[1] = 950
    bench.dirty = True
    await watch.run(3, 1, ack_request=(1, True, False))
    assert due()
    await watch.run(2, 1, other_end=(KIND_ACK, 1, False, False, 950))
    assert not due()
    assert bench.event_counts["pure_ack_frame"] == 3


@watchdog(5000)
async def window_update_and_ack_sequence(dut):
    """A window update needs a pure ACK granted after it; a pure ACK carries a waiting order's sequence."""
    bench = await timer_bench(dut)
    watch = TimerWatch(bench)

    def due():
        return (read(dut.ack_due) >> 1) & 1

    await watch.run(3, 1, window_update=1)
    assert due()
    await watch.run(2, 1, other_end=(KIND_ACK, 1, False, False, 0))
    assert due(), "a pure ACK granted before the update cleared it"
    await watch.run(2, 1, grant=(KIND_ACK, 1, 0))
    await watch.run(2, 1, other_end=(KIND_ACK, 1, True, False, 0))
    assert due(), "a flushed pure ACK cleared it"
    await watch.run(2, 1, grant=(KIND_ACK, 1, 0))
    await watch.run(2, 1, other_end=(KIND_ACK, 1, False, False, 0))
    assert not due()

    def ack_seq():
        return (read(dut.ack_seq_flat) >> 32) & MASK32

    assert ack_seq() == 5000
    await bench.run_cycle(arm(1, 1, 0x22))
    await idle(bench, 1)
    await idle(bench, 1, commit=True)
    assert bench.model.snd_nxt[1] == 5064
    assert ack_seq() == 5000, "pure ACK skips a committed order that has not started"
    await finish_orders(bench)
    assert ack_seq() == 5064


@watchdog(3000)
async def reset_in_traffic(dut):
    """A reset with an order undecided drops it; the first arm after ready is accepted."""
    bench = await directed_bench(dut)
    await bench.run_cycle(arm(1, 1, 1))
    await idle(bench, 2)
    assert bench.model.und is not None
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    assert not read(dut.reply_valid) and not read(dut.done_valid) and not read(dut.order_valid)
    dut.rst_n.value = 1
    fresh = TcpTxBench(dut, seed=3)
    fresh.template_length[1] = 64
    fresh.template_late[1] = 0
    fresh.ready = False
    fresh.dirty = True
    await fresh.run_cycle(arm(1, 1, 2))
    await idle(fresh, 1)
    await setup_sessions(fresh, (1,))
    fresh.ready = True
    await fresh.run_cycle(arm(1, 1, 3))
    await idle(fresh, 1)
    assert read(dut.reply_valid) and read(dut.reply_tag) == 3 and read(dut.reply_code) == ACCEPT
    assert not fresh.mismatches, "\n".join(fresh.mismatches)


@watchdog(2000)
async def arm_at_reset_release(dut):
    """An arm sampled at the edge that releases the reset gets no reply; the next one does."""
    bench = TcpTxBench(dut, seed=4)
    await bench.reset()
    dut.rst_n.value = 0
    bench.drive(arm(1, 1, 7))
    await FallingEdge(dut.clk)
    # Release right after the rising edge, as the reset synchronizer does.
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    bench.drive(arm(1, 1, 8))
    await FallingEdge(dut.clk)
    bench.drive(Inputs())
    replies = []
    for _ in range(4):
        if read(dut.reply_valid):
            replies.append(read(dut.reply_tag))
        await FallingEdge(dut.clk)
    assert replies == [8], f"replies {replies}, expected only the arm after the release"


@watchdog(3000)
async def window_for_two_messages_at_commit(dut):
    """An arm in the commit cycle of a 512-byte order fits a window of exactly two messages."""
    bench = TcpTxBench(dut, seed=5)
    bench.template_length[2] = 512
    bench.template_late[2] = 0
    bench.snd_wnd[1] = 1024
    bench.dirty = True
    await bench.reset()
    await setup_sessions(bench, (1,), iss_of=lambda s: 7000)
    await bench.run_cycle(arm(1, 2, 1))
    await idle(bench, 1)
    inputs = Inputs()
    inputs.order_start = bench.model.orders[-1]["bank"]
    await bench.run_cycle(inputs)
    inputs = arm(1, 2, 2)
    inputs.commit = True
    await bench.run_cycle(inputs)
    await idle(bench, 1)
    assert read(dut.reply_valid) and read(dut.reply_tag) == 2
    assert read(dut.reply_code) == ACCEPT, f"reply {read(dut.reply_code)}: expected ACCEPT with 1,024 bytes of room"
    assert not bench.mismatches, "\n".join(bench.mismatches)


@watchdog(2000)
async def window_for_one_message_at_commit(dut):
    """A window of one message: an arm in that message's commit cycle, after its start block, is refused WINDOW."""
    bench = TcpTxBench(dut, seed=6)
    bench.template_length[2] = 512
    bench.template_late[2] = 0
    bench.snd_wnd[1] = 512
    bench.dirty = True
    await bench.reset()
    await setup_sessions(bench, (1,), iss_of=lambda s: 7000)
    await bench.run_cycle(arm(1, 2, 1))
    inputs = Inputs()
    inputs.order_start = 0
    await bench.run_cycle(inputs)
    inputs = arm(1, 2, 2)
    inputs.commit = True
    await bench.run_cycle(inputs)
    await idle(bench, 1)
    assert read(dut.reply_valid) and read(dut.reply_tag) == 2
    assert read(dut.reply_code) == WINDOW, f"reply {read(dut.reply_code)}: expected WINDOW, the first message fills it"
    assert not bench.mismatches, "\n".join(bench.mismatches)


@watchdog(2000)
async def window_for_one_message_after_commit(dut):
    """An arm in the cycle after the commit of a message that fills the window is refused WINDOW.

    The window room is registered, so the commit is not yet in it; the arm adds the committed length itself."""
    bench = TcpTxBench(dut, seed=7)
    bench.template_length[2] = 512
    bench.template_late[2] = 0
    bench.snd_wnd[1] = 512
    bench.dirty = True
    await bench.reset()
    await setup_sessions(bench, (1,), iss_of=lambda s: 7000)
    await bench.run_cycle(arm(1, 2, 1))
    inputs = Inputs()
    inputs.order_start = 0
    await bench.run_cycle(inputs)
    inputs = Inputs()
    inputs.commit = True
    await bench.run_cycle(inputs)
    await bench.run_cycle(arm(1, 2, 2))
    await idle(bench, 1)
    assert read(dut.reply_valid) and read(dut.reply_tag) == 2
    assert read(dut.reply_code) == WINDOW, f"reply {read(dut.reply_code)}: expected WINDOW, the first message fills it"
    assert not bench.mismatches, "\n".join(bench.mismatches)


async def quota_after_reservation(dut, gap):
    bench = TcpTxBench(dut, seed=8)
    bench.template_length[2] = 128
    bench.template_late[2] = 0
    bench.quota[1] = 1
    bench.dirty = True
    await bench.reset()
    await setup_sessions(bench, (1,), iss_of=lambda s: 3000)
    await bench.run_cycle(arm(1, 2, 1))
    inputs = Inputs()
    inputs.order_start = 0
    await bench.run_cycle(inputs)
    inputs = arm(1, 2, 2) if gap == 0 else Inputs()
    inputs.commit = True
    await bench.run_cycle(inputs)
    if gap:
        await idle(bench, gap - 1)
        await bench.run_cycle(arm(1, 2, 2))
    await idle(bench, 1)
    assert read(dut.reply_valid) and read(dut.reply_tag) == 2
    assert read(dut.reply_code) == QUOTA, f"reply {read(dut.reply_code)}: expected QUOTA, the first message holds it"
    assert not bench.mismatches, "\n".join(bench.mismatches)


@watchdog(2000)
async def quota_arm_next_to_reservation(dut):
    """Two arms in a row, the second in the commit cycle of the first, one cell of quota: the second is refused.

    The quota room is registered, so the first order's reservation, made in the cycle before the second arm, is
    not yet in it; the arm adds it itself."""
    await quota_after_reservation(dut, 0)


@watchdog(2000)
async def quota_arm_after_commit(dut):
    """The same with the second arm in the cycle after the commit, when the room register holds the reservation."""
    await quota_after_reservation(dut, 1)


async def arm_after_abort(dut, quota, avail):
    """Arm, abort, and a second arm of the same one-cell message in the cycle after the abort."""
    bench = TcpTxBench(dut, seed=9)
    bench.template_length[2] = 128
    bench.template_late[2] = 0
    bench.quota[1] = quota
    bench.avail = avail
    bench.dirty = True
    await bench.reset()
    await setup_sessions(bench, (1,), iss_of=lambda s: 5000)
    await bench.run_cycle(arm(1, 2, 1))
    await idle(bench, 1)
    assert read(dut.reply_code) == ACCEPT
    # The pool shows the reservation from the cycle after the accept, and the
    # release from the second cycle after the abort.
    bench.avail = avail - 1
    bench.dirty = True
    await idle(bench, 1, abort=True)
    await bench.run_cycle(arm(1, 2, 2))
    bench.avail = avail
    bench.dirty = True
    await idle(bench, 1)
    assert read(dut.reply_valid) and read(dut.reply_tag) == 2
    assert read(dut.reply_code) == ACCEPT, f"reply {read(dut.reply_code)}: expected ACCEPT, the abort freed the cell"
    assert not bench.mismatches, "\n".join(bench.mismatches)


@watchdog(2000)
async def quota_arm_after_abort(dut):
    """One cell of quota, held by an order aborted in the cycle before the next arm: the arm is accepted.

    The pool applies the release a cycle after the abort, so the arm adds the release in flight to the quota
    room itself."""
    await arm_after_abort(dut, 1, 8)


@watchdog(2000)
async def pool_arm_after_abort(dut):
    """The last free cell, held by an order aborted in the cycle before the next arm: the arm is accepted."""
    await arm_after_abort(dut, 100, 1)


@watchdog(2000)
async def quota_arm_two_after_abort(dut):
    """The same quota case with the arm two cycles after the abort, when the pool has applied the release."""
    bench = TcpTxBench(dut, seed=10)
    bench.template_length[2] = 128
    bench.template_late[2] = 0
    bench.quota[1] = 1
    bench.dirty = True
    await bench.reset()
    await setup_sessions(bench, (1,), iss_of=lambda s: 5000)
    await bench.run_cycle(arm(1, 2, 1))
    await idle(bench, 2)
    await idle(bench, 1, abort=True)
    await idle(bench, 1)
    await bench.run_cycle(arm(1, 2, 2))
    await idle(bench, 1)
    assert read(dut.reply_valid) and read(dut.reply_tag) == 2
    assert read(dut.reply_code) == ACCEPT, f"reply {read(dut.reply_code)}: expected ACCEPT, the abort freed the cell"
    assert not bench.mismatches, "\n".join(bench.mismatches)


@watchdog(30000)
async def rto_after_ack_empties_session(dut):
    """After an ACK covers everything, new data starts the RTO again at its base value."""
    bench = await timer_bench(dut, rto=6)
    await committed_data(bench, 1)
    watch = TimerWatch(bench)
    start = watch.ticks
    while not watch.retrans:
        await watch.run(1, 1)
    assert near(watch.retrans[0] - start, 6), watch.retrans
    await watch.run(100, 1)

    # ACK of everything: no timer while nothing is outstanding
    bench.snd_una[1] = bench.model.snd_nxt[1]
    bench.ack(1)
    bench.dirty = True
    await watch.run(3, 1, ack_event=(1, True, False))
    quiet = len(watch.retrans)
    await watch.until_ticks(watch.ticks + 30, 1)
    assert len(watch.retrans) == quiet, "retransmission with nothing outstanding"

    # new data and a silent peer: expiry after the base RTO, not the backed-off one
    await committed_data(bench, 1)
    start = watch.ticks
    while len(watch.retrans) == quiet:
        await watch.run(1, 1)
        assert watch.ticks - start < 40, "no retransmission of the new data"
    # One tick of slack either way: the timer loads on its sweep visit, not on the commit.
    assert 5 <= watch.retrans[-1] - start <= 7, (start, watch.retrans)


@watchdog(2000)
async def start_in_accept_cycle(dut):
    """A start block loaded in the accept cycle itself ends BUSY for the next arm."""
    bench = await directed_bench(dut)
    await bench.run_cycle(arm(1, 1, 1))
    inputs = Inputs()
    inputs.order_start = 0
    await bench.run_cycle(inputs)
    inputs = arm(2, 1, 2)
    inputs.commit = True
    await bench.run_cycle(inputs)
    await idle(bench, 1)
    assert read(dut.reply_valid) and read(dut.reply_tag) == 2
    assert read(dut.reply_code) == ACCEPT, f"reply {read(dut.reply_code)}: expected ACCEPT after the start block"
    assert not bench.mismatches, "\n".join(bench.mismatches)


@watchdog(2000)
async def bank_after_flushed_order(dut):
    """An order aborted before its start frees its bank, but the next one avoids the bank on the wire."""
    bench = await directed_bench(dut)
    await bench.run_cycle(arm(1, 1, 1))
    await idle(bench, 1)
    inputs = Inputs()
    inputs.order_start = bench.model.orders[-1]["bank"]
    inputs.commit = True
    await bench.run_cycle(inputs)
    on_wire = bench.model.orders[0]

    await bench.run_cycle(arm(1, 1, 2))
    await idle(bench, 1)
    flushed = next(o for o in bench.model.orders if o is not on_wire)
    await idle(bench, 1, abort=True)
    await idle(bench, 1, frame_end=flushed)
    await idle(bench, 2)

    await bench.run_cycle(arm(2, 1, 3))
    assert read(dut.order_valid) and read(dut.order_tag) == 3
    assert read(dut.order_bank) != on_wire["bank"], "order took the bank of the order on the wire"
    assert not bench.mismatches, "\n".join(bench.mismatches)


@watchdog(30000)
async def rto_waits_for_granted_retransmission(dut):
    """No second expiry while a granted retransmission waits to go out; the backed-off RTO runs from its end."""
    bench = await timer_bench(dut, rto=5)
    await committed_data(bench, 1)
    watch = TimerWatch(bench)
    while not watch.retrans:
        await watch.run(1, 1)
    await watch.run(1, 1, grant=(KIND_RETRANS, 1, 0))

    # held back, as behind a link fault, for many RTOs
    held_from = watch.ticks
    await watch.until_ticks(held_from + 60, 1)
    assert len(watch.retrans) == 1, f"expiries while the retransmission waited: {watch.retrans}"

    ended = watch.ticks
    await watch.run(1, 1, other_end=(KIND_RETRANS, 1, False, False, 0))
    while len(watch.retrans) == 1:
        await watch.run(1, 1)
        assert watch.ticks - ended < 40, "no expiry after the retransmission ended"
    assert 9 <= watch.retrans[1] - ended <= 11, (ended, watch.retrans)


@watchdog(3000)
async def ack_need_follows_gap_fill(dut):
    """A second immediate request while an ACK is due raises what the ACK must cover."""
    bench = await timer_bench(dut)
    watch = TimerWatch(bench)

    def due():
        return (read(dut.ack_due) >> 1) & 1

    bench.rcv_nxt[1] = 1000
    bench.dirty = True
    await watch.run(2, 1, ack_request=(1, True, False))
    assert due()
    bench.rcv_nxt[1] = 1500
    bench.dirty = True
    await watch.run(2, 1, ack_request=(1, True, False))
    await watch.run(2, 1, other_end=(KIND_ACK, 1, False, False, 1000))
    assert due(), "an ACK of the older rcv_nxt cleared the later need"
    await watch.run(2, 1, other_end=(KIND_ACK, 1, False, False, 1500))
    assert not due()


@watchdog(5000)
async def duplicate_ack_per_held_segment(dut):
    """Every out-of-order segment is owed its own pure ACK; orders do not settle them."""
    bench = await timer_bench(dut)
    watch = TimerWatch(bench)

    def due():
        return (read(dut.ack_due) >> 1) & 1

    async def pure_ack(ack):
        await watch.run(2, 1, other_end=(KIND_ACK, 1, False, False, ack))

    bench.rcv_nxt[1] = 1000
    bench.dirty = True
    for _ in range(3):
        await watch.run(2, 1, ack_request=(1, True, False, True))
    assert due()

    # An order carrying the ACK number is no duplicate ACK.
    await watch.run(2, 1, other_end=(KIND_ORDER, 1, False, False, 1000))
    assert due(), "an order frame settled the duplicate ACKs"
    for left in (2, 1, 0):
        await pure_ack(1000)
        assert due() == (left > 0), f"{left} duplicate ACKs should be left"
    assert bench.event_counts["pure_ack_frame"] == 3

    # A flushed or errored ACK frame sends nothing.
    await watch.run(2, 1, ack_request=(1, True, False, True))
    await watch.run(2, 1, other_end=(KIND_ACK, 1, True, False, 1000))
    await watch.run(2, 1, other_end=(KIND_ACK, 1, False, True, 1000))
    assert due()
    await pure_ack(1000)
    assert not due()

    # rcv_nxt moving on drops the owed duplicates; one ACK of the new number settles it.
    for _ in range(2):
        await watch.run(2, 1, ack_request=(1, True, False, True))
    bench.rcv_nxt[1] = 1500
    bench.dirty = True
    await watch.run(2, 1, ack_request=(1, True, False, False))
    await pure_ack(1500)
    assert not due(), "duplicate ACKs of the old rcv_nxt still owed"

    # At most 15 are kept.
    for _ in range(20):
        await watch.run(2, 1, ack_request=(1, True, False, True))
    for sent in range(1, 16):
        await pure_ack(1500)
        assert due() == (sent < 15), f"due after {sent} pure ACKs"

    # An ACK frame of another session or an older number does not count.
    await watch.run(2, 1, ack_request=(1, True, False, True))
    await watch.run(2, 1, other_end=(KIND_ACK, 2, False, False, 1500))
    await pure_ack(1400)
    assert due()
    await pure_ack(1500)
    assert not due()


async def expiries_free_running(bench, session, count, limit_cycles):
    """Let the tick run in every cycle with no per-cycle bench work; return the cycles of the expiries."""
    dut = bench.dut
    bench.drive(Inputs())
    dut.tick_every_cycle.value = 1
    start = int(cocotb.utils.get_sim_time("ps")) // CLOCK_PS
    seen = []
    while len(seen) < count:
        now = int(cocotb.utils.get_sim_time("ps")) // CLOCK_PS
        left = limit_cycles - (now - start)
        assert left > 0, f"expiries at cycles {seen}, {count} expected within {limit_cycles}"
        await First(dut.retrans_set.value_change, Timer(left * CLOCK_PS, "ps"))
        await ReadOnly()
        if (read(dut.retrans_set) >> session) & 1:
            seen.append(int(cocotb.utils.get_sim_time("ps")) // CLOCK_PS - start)
        await FallingEdge(dut.clk)
    dut.tick_every_cycle.value = 0
    return seen


SWEEP = 32


async def check_top_of_range(dut, rto):
    """One full count at the top of the range with the tick in every cycle, then the reload is clamped."""
    bench = await timer_bench(dut, rto=rto, rto_max=rto, expiry_limit=0)
    await committed_data(bench, 1)
    # The sweep visits a session once every 32 cycles, so ticks in every cycle count once per visit.
    (first,) = await expiries_free_running(bench, 1, 1, (rto + 100) * SWEEP)
    dut._log.info("expiry after %d cycles, %d sweeps", first, first // SWEEP)
    assert abs(first - rto * SWEEP) <= 2 * SWEEP, first
    # The reload after the expiry keeps the backoff at zero and starts again from RTO_MAX.
    # A second full count would take as long again, so its start is read from the timer.
    timer = dut.u_tcp_tx.u_timer
    await ClockCycles(dut.clk, 3 * SWEEP)
    backoff, remaining = int(timer.backoff[1].value), int(timer.remaining[1].value)
    assert backoff == 0, f"backoff {backoff} at RTO_MAX"
    assert rto - 4 <= remaining <= rto, f"reloaded to {remaining}, RTO_MAX {rto}"


async def rto_range_top_every_cycle_tick(dut):
    """RTO_MAX and a base RTO of 2,000,000 µs with the µs tick in every cycle (64 million cycles)."""
    await check_top_of_range(dut, 2_000_000)


# Registered only for a long run, so that a plain run never starts it by name.
if LONG_RUNS:
    rto_range_top_every_cycle_tick = cocotb.test(timeout_time=70_000_000 * CLOCK_PS,
                                                 timeout_unit="ps")(rto_range_top_every_cycle_tick)


@watchdog(400_000)
async def rto_clamp_every_cycle_tick(dut):
    """The same run with RTO_MAX and the base RTO at 5,000 µs, short enough for every test run."""
    await check_top_of_range(dut, 5_000)


@watchdog(200_000)
async def rto_range_bottom_every_cycle_tick(dut):
    """A base RTO of 20 µs with the µs tick in every cycle doubles per expiry up to RTO_MAX."""
    bench = await timer_bench(dut, rto=20, rto_max=160, expiry_limit=0)
    await committed_data(bench, 1)
    seen = await expiries_free_running(bench, 1, 6, 2000 * SWEEP)
    steps = [b - a for a, b in zip([0] + seen, seen)]
    dut._log.info("expiries at %s cycles, steps %s", seen, steps)
    for step, ticks in zip(steps, (20, 40, 80, 160, 160, 160)):
        assert abs(step - ticks * SWEEP) <= 2 * SWEEP, (steps, ticks)



@watchdog(3000)
async def owed_acks_against_frames_in_flight(dut):
    """A pure ACK is asked for while more are owed than are granted and not yet ended."""
    bench = await timer_bench(dut)
    watch = TimerWatch(bench)

    def due():
        return (read(dut.ack_due) >> 1) & 1

    bench.rcv_nxt[1] = 2000
    bench.dirty = True
    await watch.run(2, 1, ack_request=(1, True, False, True))
    await watch.run(2, 1, ack_request=(1, True, False, True))
    await watch.run(2, 1, grant=(KIND_ACK, 1, 0))
    assert due(), "two owed and one granted"
    await watch.run(2, 1, grant=(KIND_ACK, 1, 0))
    assert not due(), "two owed and two granted"
    await watch.run(2, 1, other_end=(KIND_ACK, 1, False, False, 2000))
    assert not due(), "one owed and one granted"
    await watch.run(2, 1, other_end=(KIND_ACK, 1, True, False, 2000))
    assert due(), "a flushed frame leaves its duplicate owed"
    await watch.run(2, 1, grant=(KIND_ACK, 1, 0))
    await watch.run(2, 1, other_end=(KIND_ACK, 1, False, False, 2000))
    assert not due()

    # An ordinary due ACK is not asked for again while one is granted.
    bench.rcv_nxt[1] = 2100
    bench.dirty = True
    await watch.run(2, 1, ack_request=(1, True, False))
    assert due()
    await watch.run(2, 1, grant=(KIND_ACK, 1, 0))
    assert not due()
    await watch.run(2, 1, other_end=(KIND_ACK, 1, False, False, 2100))
    assert not due()
