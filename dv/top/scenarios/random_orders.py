"""Random order traffic that arms only when the model says the arm can be accepted."""

import collections
import time

from env import regmap as rm
from env.model import Template, cells_for, serial_gt
from env.tb import TRACE, check_error_block

SHAPES = [
    (32, [(0, 2)], 30),
    (64, [(10, 4)], 60),
    (128, [(5, 8), (40, 3), (77, 1)], 101),
    (200, [(190, 8)], 198),
    (512, [(1, 8), (100, 4), (300, 8), (500, 8)], 509),
    (96, [], None),
]

# Distance kept from every resource limit, because the model frees cells and moves the
# window when an ACK is sent and the engine only once it has processed that ACK.
CELL_MARGIN = 8
WINDOW_MARGIN = 4096


def templates(rng):
    return {index: Template(bytes(rng.randrange(256) for _ in range(length)), late, comp, rng.randrange(0x10000))
            for index, (length, late, comp) in enumerate(SHAPES)}


def header_options(index):
    """Plain, VLAN, timestamps, or both, in turn."""
    config = {}
    if index % 2:
        config["vlan"] = 0x0100 + index
    if index // 2 % 2:
        config["timestamps"] = True
    return config


class RandomOrders:
    """Arms orders on random sessions and templates, 30 % of them with an abort at a random cycle.

    An arm is placed only when, at the end of its own cycle, no order is undecided and no
    committed order waits for its start block, no command of an earlier order comes after
    the cycle that follows the arm, and the model accepts the session and template with
    room to spare. So an arm can share its cycle with the abort of the order before it,
    and a left-over word, commit or abort of an earlier order can fall in the arm cycle or
    the next. A refusal is counted apart and the strategy tries again.
    """

    def __init__(self, tb, sessions, target, abort_rate=0.3, late_stray_rate=0.03, own_frame_end=False,
                 near_commands=True):
        self.tb = tb
        self.rng = tb.rng
        self.sessions = list(sessions)
        self.target = target
        self.late_stray_rate = late_stray_rate
        flags = [True] * round(target * abort_rate) + [False] * (target - round(target * abort_rate))
        self.rng.shuffle(flags)
        self.abort_flags = flags
        self.accepted = 0
        self.abort_issued = 0
        self.refused = collections.Counter()
        self.orders = []
        self.excluded = set()
        self.paused = False
        self.last_stimulus = 0
        self.started = time.monotonic()
        self.own_frame_end = own_frame_end
        self.near_commands = near_commands
        self.near = collections.Counter()

    # arm decision
    def line_free(self, arm_cycle):
        tb = self.tb
        if self.near_commands:
            # Words and commands from t+2 on belong to the new order.
            if self.last_stimulus > arm_cycle + 1:
                return False
            seen = arm_cycle
        else:
            if self.last_stimulus >= arm_cycle:
                return False
            for other in self.orders[-2:]:
                if other.abort_cycle is not None and other.abort_cycle >= arm_cycle - 2:
                    return False
            seen = tb.cycle
        recent = self.orders[-4:] if self.own_frame_end else []
        for other in list(tb.accepted) + list(tb.tx_pending) + recent:
            decided = other.outcome if other.outcome is not None else tb.decided_by(other, seen)
            if decided in ("undecided", None) and self.near_commands and self.aborted_in(other, arm_cycle):
                # The abort is still in the schedule, so the order does not show it yet.
                decided = rm.ABORTED
            if decided in ("undecided", None):
                return False
            if decided == rm.COMMITTED and (other.start_take is None or other.start_take - 1 > seen):
                return False
            # With retransmissions about, the start block seen may be another frame's, which
            # shows only when that frame ends, so the fault runs wait for the order's own end.
            if decided == rm.COMMITTED and self.own_frame_end and other.frame is None:
                return False
        return True

    def aborted_in(self, order, cycle):
        return order.abort_cycle is None and any(kind == "abort" and other is order
                                                 for kind, other, _ in self.tb.schedule.get(cycle, ()))

    def room(self, session_index, template_index):
        model = self.tb.model
        session = model.sessions[session_index]
        template = model.templates[template_index]
        if model.arm_code(session_index, template_index) != rm.ACCEPT:
            return False
        need = cells_for(template.length)
        if model.pool_free < need + CELL_MARGIN or session.cells + need + CELL_MARGIN > session.quota:
            return False
        edge = (session.snd_una + session.snd_wnd - WINDOW_MARGIN) & 0xFFFFFFFF
        return not serial_gt((session.snd_nxt + template.length) & 0xFFFFFFFF, edge)

    def choose(self):
        choices = [(s, t) for s in self.sessions if s not in self.excluded
                   for t in range(len(SHAPES)) if self.room(s, t)]
        return self.rng.choice(choices) if choices else None

    # one order
    def stimulus(self, order, abort):
        tb = self.tb
        rng = self.rng
        template = order.template
        t = order.arm_cycle
        frame_cycles = (template.length + 80) // 8 * (1 if tb.speed_25g else 3)
        last = t + 2
        used = set()
        order.command_cycles = used
        for index in range(len(template.late)):
            if rng.random() < self.late_stray_rate:
                at = t + 2 + rng.randrange(0, frame_cycles)
            else:
                at = t + 2 + rng.randrange(0, 6)
            # One word a cycle: a second word in a cycle would be pushed past the planned end.
            while at in used:
                at += 1
            used.add(at)
            value = rng.getrandbits(64)
            tb.late(order, index, value, at=at)
            if TRACE:
                tb.log.info("order tag %d field %d value %#018x at %d", order.tag, index, value, at)
            last = max(last, at)
        if abort:
            at = t + 2 + rng.randrange(0, frame_cycles)
            tb.abort(order, at=at)
            used.add(at)
            last = max(last, at)
            if rng.random() < 0.2:
                at = t + 2 + rng.randrange(0, frame_cycles)
                tb.commit(order, at=at)
                used.add(at)
                last = max(last, at)
        else:
            at = max(t + 2, last - 2 + rng.randrange(0, 5))
            tb.commit(order, at=at)
            used.add(at)
            last = max(last, at)
        self.last_stimulus = max(self.last_stimulus, last)

    def note_near(self, order):
        """Count the arms that meet an abort or a left-over command of an earlier order."""
        t = order.arm_cycle
        for other in self.orders[-4:]:
            cycles = getattr(other, "command_cycles", ())
            for offset in (0, 1):
                if t + offset in cycles:
                    self.near[f"command of an earlier order at t+{offset}"] += 1
            if other.abort_cycle is not None and 0 <= t - other.abort_cycle <= 2 \
                    and self.tb.predict_outcome(other)[0] == rm.ABORTED:
                self.near[f"arm {t - other.abort_cycle} cycles after an abort"] += 1

    async def run(self, stop=None):
        """Arm until target orders are accepted, or until stop() is true."""
        tb = self.tb
        while self.accepted < self.target and not (stop and stop()):
            arm_cycle = tb.cycle + 1
            pick = None if self.paused or not self.line_free(arm_cycle) else self.choose()
            # Holding back now and then spreads the arms over the cycles after an abort.
            if pick is None or (self.near_commands and self.rng.random() < 0.4):
                await tb.cycles(1)
                continue
            session, template_index = pick
            abort = self.abort_flags[self.accepted]
            order = tb.arm(session, template_index)
            self.stimulus(order, abort)
            await tb.until(lambda: order.reply is not None, 10, f"reply to arm tag {order.tag}")
            if order.reply != rm.ACCEPT:
                self.refused[order.reply] += 1
                continue
            self.accepted += 1
            self.abort_issued += int(abort)
            self.note_near(order)
            self.orders.append(order)
            if self.rng.random() < 0.3:
                await tb.cycles(self.rng.randrange(1, 6))
            elif self.rng.random() < 0.02:
                await tb.cycles(self.rng.randrange(50, 400))

    async def quiet(self, limit=20000):
        """Pause the strategy and wait until another arm could be accepted."""
        self.paused = True
        await self.tb.until(lambda: self.line_free(self.tb.cycle + 1), limit, "strategy pause")

    async def victim(self, session, template_index, commit_at=None, skip_field=None):
        """One order placed by hand while the strategy is paused; returns it once replied."""
        tb = self.tb
        order = tb.arm(session, template_index)
        t = order.arm_cycle
        last = t + 2
        for index in range(len(order.template.late)):
            if index != skip_field:
                tb.late(order, index, self.rng.getrandbits(64), at=t + 2 + index)
                last = t + 2 + index
        if commit_at is not None:
            tb.commit(order, at=t + commit_at)
            last = max(last, t + commit_at)
        self.last_stimulus = max(self.last_stimulus, last)
        await tb.until(lambda: order.reply is not None, 10, f"reply to arm tag {order.tag}")
        if order.reply == rm.ACCEPT:
            self.accepted += 1
            self.orders.append(order)
        else:
            self.refused[order.reply] += 1
        return order

    async def probe(self, session, template_index):
        """An arm that the model expects to be refused, counted with the refusals."""
        order = self.tb.arm(session, template_index)
        await self.tb.until(lambda: order.reply is not None, 10, f"reply to arm tag {order.tag}")
        if order.reply == rm.ACCEPT:
            self.accepted += 1
            self.orders.append(order)
        else:
            self.refused[order.reply] += 1
        return order

    # figures and checks at the end
    def outcomes(self):
        counts = collections.Counter(rm.outcome_name(order.outcome) for order in self.orders)
        return {name: counts.get(name, 0) for name in rm.OUTCOME_NAMES}

    def check_frames(self, cut_allowed=lambda order: False):
        """Every committed order went out with a good FCS, every other one ended in an error block or never started."""
        tb = self.tb
        on_wire = dropped = good = cut = 0
        for order in self.orders:
            if order.outcome is None:
                tb.error(f"order tag {order.tag} has no done")
                continue
            if order.outcome == rm.COMMITTED:
                if order.frame is None:
                    tb.error(f"committed order tag {order.tag} (seq {order.seq:#x}) has no frame of its own")
                elif order.frame.status == "good":
                    good += 1
                elif not cut_allowed(order):
                    tb.error(f"committed order tag {order.tag}: frame ended {order.frame.status}")
                else:
                    cut += 1
                continue
            if order.frame is None:
                dropped += 1
                continue
            on_wire += 1
            if not cut_allowed(order):
                check_error_block(tb, order)
            elif order.frame.status == "good":
                tb.error(f"order tag {order.tag} ({rm.outcome_name(order.outcome)}) ended with a terminate")
        bad = [frame for frame in tb.tx_frames if frame.status in ("crc", "preamble", "code")]
        for frame in bad[:10]:
            tb.error(f"frame at take {frame.start_cycle} ended {frame.status}")
        return {"committed_good_frames": good, "committed_cut_by_fault": cut, "uncommitted_cut_on_wire": on_wire,
                "uncommitted_dropped_before_start": dropped, "bad_frames": len(bad)}

    def figures(self):
        return {"accepted": self.accepted, "abort_issued": self.abort_issued,
                "near_commands": dict(sorted(self.near.items())),
                "outcomes": self.outcomes(),
                "refused": {rm.REPLY_NAMES[code]: count for code, count in sorted(self.refused.items())},
                "wall_seconds": round(time.monotonic() - self.started, 1)}
