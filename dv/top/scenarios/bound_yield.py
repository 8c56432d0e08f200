"""Back-to-back orders with forced yields, and the wait of every other frame against its bound."""

import cocotb

from env import regmap as rm
from env.tb import nth_take
from scenarios.ranges import covers
from scenarios.wire import WireFrame

ORDER_LENGTH = 128
# Block of a lane 0 order frame that holds its terminate character, counted from the start block
TERMINATE_BLOCK = (8 + 54 + ORDER_LENGTH + 4) // 8
ABORT_LEAD = 4
# The specification gives the start rule of a frame past its bound, not the cycles from the
# passing of the bound to the grant, so a few cycles are allowed for the pick.
START_SLACK_25G = 4
START_SLACK_10G = 8
# A segment is processed at most 32 cycles after its last block. The bench notes a frame's
# arrival when the block after its last one is built, up to one block early or late.
RX_PROCESS = 32
ARRIVAL_BLOCK = 3


def wire_cycles(tb, length):
    """Cycles a frame of length bytes (no FCS) takes on the line, with preamble, FCS and gap."""
    blocks = -(-(8 + max(length, 60) + 4 + 12) // 8)
    return blocks if tb.speed_25g else -(-blocks * 5 // 2)


def start_slack(tb):
    return START_SLACK_25G if tb.speed_25g else START_SLACK_10G


class StartFix:
    """Gives back a start that the bench gave to the waiting order when the frame is not that
    order: a host frame, or a TCP frame with other ports or another sequence number (a pure ACK
    or a retransmission). The check runs once the TCP sequence number has been taken."""

    def __init__(self, tb):
        self.tb = tb
        self.given_back = 0
        tb.on_tx_block.append(self.on_block)

    def on_block(self, index, column, cycle):
        tb = self.tb
        current = tb.tx_mac.current
        if current is None:
            return
        order = tb.frame_orders.get(current.start_block)
        if order is None:
            return
        data = bytes(current.raw[7:])
        if len(data) < 42:
            return
        session = tb.model.sessions[order.session]
        parsed = WireFrame(current, data + bytes(60))
        if parsed.ports == (session.local_port, session.peer_port) and parsed.seq == order.seq:
            return
        del tb.frame_orders[current.start_block]
        order.frame_start = None
        order.start_take = None
        tb.tx_pending.appendleft(order)
        entries = tb.latency["arm_to_start"]
        if entries and entries[-1][1]["tag"] == order.tag:
            entries.pop()
        self.given_back += 1


class OrderPump:
    """Keeps one undecided order waiting behind the order on the wire.

    Each order is committed in the cycle after its start block is taken and the next one is
    armed right after that commit, so another frame gets the line only by its bound or when a
    waiting order is aborted."""

    def __init__(self, tb, sessions):
        self.tb = tb
        self.sessions = list(sessions)
        self.running = True
        self.paused = False
        self.waiting = None
        self.current = None
        self.hold_until = 0
        self.turn = 0
        self.next_session = None
        self.arms = []
        self.orders = []
        self.yields = []

    async def run(self):
        tb = self.tb
        while self.running:
            while self.paused or tb.cycle + 1 < self.hold_until:
                await tb.cycles(1)
                if not self.running:
                    return
            if self.next_session is not None:
                session, self.next_session = self.next_session, None
            else:
                session = self.sessions[self.turn % len(self.sessions)]
                self.turn += 1
            order = tb.arm(session, 0)
            self.arms.append(order.arm_cycle)
            self.orders.append(order)
            await tb.until(lambda: order.reply is not None, 10, f"reply to arm tag {order.tag}")
            if order.reply != rm.ACCEPT:
                if session not in self.sessions:
                    self.next_session = session
                await tb.cycles(1)
                continue
            self.waiting = order
            await tb.until(lambda: order.start_take is not None or order.outcome is not None or
                           order.abort_cycle is not None, 8000, f"start of order tag {order.tag}")
            self.waiting = None
            if order.abort_cycle is not None or order.outcome is not None:
                await tb.until(lambda: order.outcome is not None, 100, f"done of order tag {order.tag}")
                continue
            self.current = order
            tb.commit(order, at=tb.cycle + 1)
            await tb.cycles(2)

    async def stop(self, task):
        self.running = False
        await self.tb.until(lambda: task.done(), 8000, "order pump to stop")

    async def force_yield(self, delay):
        """Abort the waiting order a few cycles before the order on the wire loads its terminate
        block, and arm the next one delay cycles after that load, so that a frame due meanwhile
        is picked and then meets the new order."""
        tb = self.tb

        def terminate_load():
            current = self.current
            if self.waiting is None or self.waiting.reply != rm.ACCEPT or current is None or \
                    current.start_take is None or current.start_take + 8 > tb.cycle:
                return None
            load = nth_take(tb, current.start_take, TERMINATE_BLOCK) - 1
            return load if load - ABORT_LEAD > tb.cycle + 1 else None

        await tb.until(lambda: terminate_load() is not None, 8000, "an order waiting behind one on the wire")
        load = terminate_load()
        victim = self.waiting
        at = load - ABORT_LEAD
        self.hold_until = load + delay
        tb.abort(victim, at=at)
        await tb.until(lambda: victim.outcome is not None, 200, "done of the aborted order")
        await tb.until(lambda: self.arms[-1] >= load + delay, 400, "the next arm")
        record = {"delay": delay, "abort": at, "terminate_load": load, "rearm": self.arms[-1]}
        self.yields.append(record)
        return record


def start(tb, sessions):
    pump = OrderPump(tb, sessions)
    task = cocotb.start_soon(pump.run())
    return pump, task


class BoundCheck:
    """Frames that wait for the line by a bound, and the orders around them.

    Each expected frame names its kind, a matcher, the window in which it became due and its
    bound. At the end every frame is found on the wire and judged. Once its bound has passed,
    counted from the latest cycle it can have become due, the frame on the wire may end and at
    most one more frame may start, picked as that one ended, before it starts itself. Frames
    past their own bounds may also go ahead, because the specification gives them no order.
    No frame may go ahead of an accepted order unless it can be past its bound from the
    earliest cycle it can have become due. Every committed order must start at the first block
    the gap rule allows behind the frame ahead of it, or within the start latency limit of its
    arm."""

    def __init__(self, tb, pump):
        self.tb = tb
        self.pump = pump
        self.expected = []
        self.figures = {}
        self.seen = []
        tb.on_tx_frame.append(self._frame)

    def _frame(self, rx, order):
        self.seen.append((rx, WireFrame(rx, rx.frame if rx.status == "good" else rx.data)))

    def expect(self, label, kind, match, due_min, due_max, bound, since=None):
        entry = {"label": label, "kind": kind, "match": match, "due_min": due_min, "due_max": due_max,
                 "bound": bound, "since": due_min if since is None else since, "frame": None}
        self.expected.append(entry)
        return entry

    def frames(self):
        return self.seen

    def find(self, entry, frames):
        taken = {id(e["frame"]) for e in self.expected if e["frame"] is not None and e is not entry}
        for rx, wire in frames:
            if rx.start_cycle >= entry["since"] and wire.good and id(rx) not in taken and entry["match"](wire):
                return rx
        return None

    async def wait_for(self, entry, limit):
        tb = self.tb
        state = {"count": -1}

        def found():
            if len(self.seen) != state["count"]:
                state["count"] = len(self.seen)
                entry["frame"] = self.find(entry, self.seen)
            return entry["frame"] is not None

        await tb.until(found, limit, f"{entry['label']} on the wire")
        return entry["frame"]

    def is_seen(self, entry):
        if entry["frame"] is None:
            entry["frame"] = self.find(entry, self.seen)
        return entry["frame"] is not None

    def order_frames(self):
        tb = self.tb
        frames = self.frames()
        found = {}
        for order in self.pump.orders:
            if order.outcome != rm.COMMITTED:
                continue
            session = tb.model.sessions[order.session]
            for rx, wire in frames:
                if wire.good and wire.ports == (session.local_port, session.peer_port) and \
                        wire.seq == order.seq and len(wire.payload) == ORDER_LENGTH and \
                        rx.start_cycle > order.arm_cycle:
                    found[id(rx)] = order
                    break
            else:
                tb.error(f"order tag {order.tag} (session {order.session}) committed but not seen on the wire")
        return frames, found

    def gap_block(self, frame, lane=0):
        """First block in which a start in lane may follow frame under the gap rule."""
        last = len(frame.data) - 1
        block = frame.block_of(last)
        fcs_lane = frame.lane_of(last)
        return -(-(8 * block + fcs_lane + 1 + 12 - lane) // 8)

    def judge(self):
        tb = self.tb
        frames, orders = self.order_frames()
        slack = start_slack(tb)
        rows = []
        for entry in self.expected:
            if entry["frame"] is None:
                entry["frame"] = self.find(entry, frames)

        def past_bound_at(rx, load):
            entry = next((e for e in self.expected if e["frame"] is rx), None)
            return entry is not None and load > entry["due_min"] + entry["bound"]

        # every expected frame against its bound
        for entry in self.expected:
            rx = entry["frame"]
            if rx is None:
                tb.error(f"{entry['label']}: never seen on the wire")
                continue
            passed = entry["due_max"] + entry["bound"]
            index = next(i for i, (f, _) in enumerate(frames) if f is rx)
            ahead = frames[index - 1][0] if index else None
            earlier = [f for f, _ in frames[:index]]
            chained = [f for f in earlier if f.start_cycle > passed + slack and past_bound_at(f, f.start_cycle - 1)]
            between = [f for f in earlier if f.start_cycle > passed + slack and f not in chained]
            in_progress = [f for f in earlier if f.start_cycle <= passed + slack and f.end_cycle >= passed]
            # A frame that starts after the bound has passed may only be one picked while the frame
            # before it ended, so that frame must have ended by then.
            picked_late = []
            for f in between:
                before = earlier[earlier.index(f) - 1] if earlier.index(f) else None
                if before is None or before.end_cycle > passed + slack:
                    picked_late.append(f)
            one_frame = max([wire_cycles(tb, len(f.frame)) for f in between] + [wire_cycles(tb, 54 + ORDER_LENGTH)])
            limit = max([passed] + [f.end_cycle for f in in_progress]) + one_frame + slack + \
                sum(wire_cycles(tb, len(f.frame)) for f in chained)
            row = {"label": entry["label"], "kind": entry["kind"], "due": [entry["due_min"], entry["due_max"]],
                   "start": rx.start_cycle, "wait_from_due_max": rx.start_cycle - entry["due_max"],
                   "wait_from_due_min": rx.start_cycle - entry["due_min"], "bound": entry["bound"],
                   "past_bound_by": rx.start_cycle - passed, "frames_started_after_bound": len(between),
                   "past_bound_frames_ahead": len(chained), "limit": limit}
            rows.append(row)
            if len(between) > 1 or picked_late or rx.start_cycle > limit:
                tb.error(f"{entry['label']}: started in cycle {rx.start_cycle}, its bound of {entry['bound']} passed "
                         f"by cycle {passed} (due in {entry['due_min']} to {entry['due_max']}); "
                         f"{len(between)} frames started after that (at most one, picked as the frame before it "
                         f"ended, allowed; {len(picked_late)} picked later), {len(chained)} frames past their own "
                         f"bounds went ahead, limit {limit} "
                         f"(frame ahead {ahead.start_cycle if ahead else None}-{ahead.end_cycle if ahead else None})")

        # no frame ahead of an accepted order before its bound, and order start latency
        order_rows = []
        previous = None
        for rx, wire in frames:
            order = orders.get(id(rx))
            if order is None:
                if wire.good and previous is not None:
                    load = rx.start_cycle - 1
                    for other in self.pump.orders:
                        if other.reply != rm.ACCEPT or other.arm_cycle + 2 > load:
                            continue
                        if other.abort_cycle is not None and other.abort_cycle <= load:
                            continue
                        started = next((f for f, _ in frames if orders.get(id(f)) is other), None)
                        if started is None or started.start_cycle <= rx.start_cycle:
                            continue
                        entry = next((e for e in self.expected if e["frame"] is rx), None)
                        if entry is None:
                            self.figures["unknown_frames_ahead_of_orders"] = \
                                self.figures.get("unknown_frames_ahead_of_orders", 0) + 1
                            tb.log.info("frame %s started ahead of order tag %d and is not one the test placed",
                                        wire, other.tag)
                        elif load <= entry["due_min"] + entry["bound"]:
                            tb.error(f"{entry['label']}: start block loaded in cycle {load}, ahead of order tag "
                                     f"{other.tag} armed in cycle {other.arm_cycle}, but its bound of "
                                     f"{entry['bound']} can pass no earlier than cycle "
                                     f"{entry['due_min'] + entry['bound']}")
                        break
                previous = rx
                continue
            arm = order.arm_cycle
            if tb.speed_25g:
                idle = arm + 2
                limit_take = arm + 3
            else:
                idle = tb.take_cycle_at_or_after(arm + 2)
                limit_take = tb.take_cycle_at_or_after(arm) + 3
            gap_take = None
            if previous is not None:
                block = self.gap_block(previous, 0)
                if block < len(tb.take_cycles):
                    gap_take = tb.take_cycles[block]
            expected = max(idle, gap_take or 0)
            allowed = max(limit_take, gap_take or 0)
            row = {"tag": order.tag, "arm": arm, "start": rx.start_cycle, "expected": expected,
                   "behind_frame": gap_take is not None and gap_take >= idle, "late_by": rx.start_cycle - expected}
            order_rows.append(row)
            if rx.start_lane != 0:
                tb.error(f"order tag {order.tag}: start lane {rx.start_lane}, expected 0")
            if rx.start_cycle > allowed:
                ahead = f"frame ahead ended in cycle {previous.end_cycle}" if previous is not None else "idle line"
                tb.error(f"order tag {order.tag} armed in cycle {arm}: start taken in cycle {rx.start_cycle}, "
                         f"latest allowed {allowed} ({ahead}, first block the gap rule allows taken in "
                         f"cycle {gap_take})")
            previous = rx
        behind = [r for r in order_rows if r["behind_frame"]]
        idle_rows = [r for r in order_rows if not r["behind_frame"]]
        self.figures.update(
            orders_judged=len(order_rows),
            orders_behind_a_frame=len(behind),
            orders_behind_a_frame_late_max=max((r["late_by"] for r in behind), default=None),
            orders_on_idle_line=len(idle_rows),
            orders_on_idle_line_late_max=max((r["late_by"] for r in idle_rows), default=None),
            orders_not_at_exact_start=sum(1 for r in order_rows if r["late_by"] > 0))
        return rows


def pure_ack_covering(session, end, since=0):
    ports = (session.local_port, session.peer_port)
    return lambda wire: wire.ports == ports and not wire.payload and covers(wire.ack, end)


def pure_ack_exact(session, ack):
    ports = (session.local_port, session.peer_port)
    return lambda wire: wire.ports == ports and not wire.payload and wire.ack == ack


def data_frame(session, seq):
    ports = (session.local_port, session.peer_port)
    return lambda wire: wire.ports == ports and wire.seq == seq and len(wire.payload) > 0
