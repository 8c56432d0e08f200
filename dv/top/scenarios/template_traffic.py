"""Template commands, order traffic near the pool and quota limits, and host frames, all at once."""

import collections

from env import regmap as rm
from env.model import Template, cells_for

from .random_orders import RandomOrders

LINE_BYTES = 32
LINES = 16
PEER_MAC_FIRST_BYTE = 0x02
HOST_ETHERTYPE = bytes([0x88, 0xB5])
# A command with no order of its template in flight completes within 2,000 cycles. With one,
# it also waits for that frame, which at 10G is at most about 500 cycles long.
COMMAND_LIMIT = 3000
NO_HOLDER_LIMIT = 2000
# Both ends of the host frame range come early in every run, the rest is drawn.
FIRST_HOST_LENGTHS = (1, 1518, 16, 59, 60, 2, 1517)


def random_shape(rng, lengths=None):
    """A valid descriptor: length, late fields (offset, size) and compensation offset."""
    while True:
        length = rng.choice(lengths) if lengths else rng.choice(
            (32, 33, 48, 64, 100, 127, 128, 129, 200, 255, 256, 300, 384, 450, 511, 512))
        count = rng.randrange(0, 5)
        spans = []
        for _ in range(count):
            size = rng.randrange(1, 9)
            if size + 2 > length:
                continue
            offset = rng.randrange(0, length - size + 1)
            if all(offset + size <= start or end <= offset for start, end in spans):
                spans.append((offset, offset + size))
        spans.sort()
        late = [(start, end - start) for start, end in spans]
        # The compensation field mostly sits in the trailer, after the last late field.
        tail = spans[-1][1] if spans else 0
        if rng.random() < 0.7 and tail + 2 <= length:
            comp = rng.randrange(tail, length - 1)
        else:
            comp = rng.randrange(0, length - 1)
        template = Template(bytes(length), late, comp, 0)
        if template.valid():
            return length, late, comp, rng.randrange(0x10000)


def bad_shape(rng):
    """A descriptor that the commit must refuse, and what is wrong with it."""
    kind = rng.choice(("short", "long", "overlap", "comp outside", "field outside", "size 0", "size 9"))
    if kind == "short":
        return kind, (rng.randrange(0, 32), [], 0, 0)
    if kind == "long":
        return kind, (rng.randrange(513, 1024), [], 0, 0)
    if kind == "overlap":
        return kind, (128, [(20, 8), (24, 4)], 100, 0)
    if kind == "comp outside":
        return kind, (64, [(10, 4)], 63, 0)
    if kind == "field outside":
        return kind, (64, [(60, 8)], 2, 0)
    if kind == "size 0":
        return kind, (64, [(10, 0)], 40, 0)
    return kind, (64, [(10, 9)], 40, 0)


class TemplateBank:
    """What the engine holds for each template, as the specification says it must.

    For every template we keep the stored lines, the staged descriptor and the template of
    the last commit, and a history of what an arm may see: valid with a given template,
    invalid, or either of the two while a command is on its way."""

    def __init__(self, tb, indices):
        self.tb = tb
        self.indices = list(indices)
        self.stored = {i: bytearray(LINES * LINE_BYTES) for i in self.indices}
        self.written = {i: set() for i in self.indices}
        self.staged = {i: None for i in self.indices}
        self.last = {i: None for i in self.indices}
        self.history = {i: [(0, "invalid", None)] for i in self.indices}
        self.commit_window = {i: False for i in self.indices}
        self.judged = collections.Counter()

    def state_at(self, index, cycle):
        for start, kind, template in reversed(self.history[index]):
            if start <= cycle:
                return kind, template
        return "invalid", None

    def mark(self, index, cycle, kind, template):
        cycle = max(cycle, self.history[index][-1][0])
        self.history[index].append((cycle, kind, template))
        if len(self.history[index]) > 64:
            del self.history[index][:32]
        self.tb.model.templates[index] = template if kind == "valid" else None

    def current(self, index):
        return self.tb.model.templates[index]

    def for_order(self, index):
        """The template an order of index carries in the model: the valid one, else the last committed."""
        return self.tb.model.templates[index] or self.last[index]

    def valid_mask(self):
        return sum(1 << i for i, template in enumerate(self.tb.model.templates) if template is not None)


class TemplateCommands:
    """Writes lines and descriptors, commits and invalidates, some while an order holds the template."""

    def __init__(self, tb, bank, gap=(300, 1500), hold_wait=1500):
        self.tb = tb
        self.rng = tb.rng
        self.bank = bank
        self.gap = gap
        self.hold_wait = hold_wait
        self.stop = False
        self.counts = collections.Counter()
        self.busy_cycles = []
        self.hold_mode = None

    # register steps
    async def write_lines(self, index, lines):
        tb = self.tb
        for line in lines:
            data = bytes(self.rng.randrange(256) for _ in range(LINE_BYTES))
            for k in range(8):
                await tb.write(rm.tmpl_line(k), int.from_bytes(data[4 * k:4 * k + 4], "little"))
            await self.command(index, rm.TMPL_WRITE_LINE, line)
            self.bank.stored[index][line * LINE_BYTES:(line + 1) * LINE_BYTES] = data
            self.bank.written[index].add(line)

    async def write_descriptor(self, index, shape):
        tb = self.tb
        length, late, comp, declared = shape
        await tb.write(rm.TMPL_LENGTH, length)
        await tb.write(rm.TMPL_LATE_EN, (1 << len(late)) - 1)
        for i in range(4):
            offset, size = late[i] if i < len(late) else (0, 0)
            await tb.write(rm.tmpl_late(i), offset | size << 16)
        await tb.write(rm.TMPL_COMP, comp)
        await tb.write(rm.TMPL_DECLARED, declared)
        await self.command(index, rm.TMPL_WRITE_DESCRIPTOR)
        self.bank.staged[index] = shape

    async def commit(self, index):
        return await self.command(index, rm.TMPL_COMMIT)

    async def invalidate(self, index):
        await self.command(index, rm.TMPL_INVALIDATE)

    def holders(self, index):
        """Orders of the template that are accepted, or armed and not yet replied, and not yet through."""
        tb = self.tb
        found = []
        arms = [o for o in tb.arms.values() if self.bank.state_at(index, o.arm_cycle)[0] != "invalid"]
        for order in list(tb.accepted) + list(tb.tx_pending) + arms:
            if getattr(order, "template_index", None) != index or order in found:
                continue
            found.append(order)
        for order in tb.frame_orders.values():
            if order.template_index == index and order not in found:
                found.append(order)
        return found

    def holder_kind(self, order):
        if order.reply is None or order.outcome is None and self.tb.decided_by(order, self.tb.cycle) in (
                "undecided", None):
            return "armed"
        if order.frame_start is not None and order.frame is None:
            return "on the wire"
        return "waiting"

    async def wait_for_holder(self, index):
        """Hold the command back until an order of the template is armed (or any holds it)."""
        tb = self.tb
        for _ in range(self.hold_wait):
            kinds = {self.holder_kind(order) for order in self.holders(index)}
            if "armed" in kinds or (kinds and self.hold_mode == "any"):
                return
            await tb.cycles(1)

    async def command(self, index, op, line=0):
        """One TMPL_CMD, waited on until busy clears, with the model following the specification."""
        tb = self.tb
        bank = self.bank
        name = ("write line", "write descriptor", "commit", "invalidate")[op]
        previous_sum = None
        if op == rm.TMPL_COMMIT:
            previous_sum = (await tb.read(rm.TMPL_STATUS)) >> 16
        if self.hold_mode is not None and bank.current(index) is not None and self.rng.random() < 0.5:
            await self.wait_for_holder(index)
        before_kind, before_template = bank.state_at(index, tb.cycle)
        start = tb.cycle
        # From here an arm of the template may or may not see the command.
        if op in (rm.TMPL_WRITE_LINE, rm.TMPL_INVALIDATE, rm.TMPL_COMMIT):
            if op == rm.TMPL_COMMIT:
                bank.commit_window[index] = True
            bank.mark(index, start - 2, "either" if before_kind != "invalid" else "invalid",
                      before_template if before_kind != "invalid" else None)
        holders = self.holders(index)
        held = sorted({self.holder_kind(order) for order in holders})
        for kind in held:
            self.counts[f"{name} while an order of the template is {kind}"] += 1
        if "armed" in held or "on the wire" in held:
            tb.cover("template commands while an order of the template is armed or on the wire")
        self.counts[name] += 1
        await tb.write(rm.TMPL_CMD, op | index << 4 | line << 8)
        written = tb.cycle
        status = None
        while tb.cycle - written < COMMAND_LIMIT:
            status = await tb.read(rm.TMPL_STATUS)
            if not status & 1:
                break
        done = tb.cycle
        self.busy_cycles.append(done - written)
        if status is None or status & 1:
            tb.error(f"template {index} {name}: TMPL_STATUS still busy {done - written} cycles after the write "
                     f"(holders {held})")
        elif not holders and not self.holders(index) and done - written > NO_HOLDER_LIMIT:
            tb.error(f"template {index} {name} with no order of the template in flight took {done - written} "
                     f"cycles (limit {NO_HOLDER_LIMIT})")
        result = None
        if op in (rm.TMPL_WRITE_LINE, rm.TMPL_INVALIDATE):
            bank.mark(index, done + 1, "invalid", None)
        elif op == rm.TMPL_COMMIT:
            shape = bank.staged[index]
            length, late, comp, declared = shape
            template = Template(bytes(bank.stored[index][:length]) if length <= 512 else bytes(length),
                                late, comp, declared)
            should_refuse = not template.valid()
            refused = bool(status & 2)
            if refused != should_refuse:
                tb.error(f"template {index} commit of {shape} {'refused' if refused else 'accepted'}, "
                         f"the descriptor is {'invalid' if should_refuse else 'valid'}")
            engine_sum = status >> 16
            if refused:
                if engine_sum != previous_sum:
                    tb.error(f"template {index}: a refused commit changed the sum in TMPL_STATUS from "
                             f"{previous_sum:#06x} to {engine_sum:#06x}")
                bank.mark(index, done + 1, "invalid", None)
                self.counts["commit refused"] += 1
            else:
                if engine_sum != template.template_sum():
                    tb.error(f"template {index} commit: sum {engine_sum:#06x}, model {template.template_sum():#06x}")
                bank.mark(index, done + 1, "valid", template)
                bank.last[index] = template
                result = template
            bank.commit_window[index] = False
        valid = await tb.read(rm.TMPL_VALID)
        if valid & 0xFFFF != bank.valid_mask():
            tb.error(f"template {index} {name}: TMPL_VALID {valid & 0xFFFF:#06x} once busy cleared, "
                     f"model {bank.valid_mask():#06x}")
        return result

    # actions
    def missing_lines(self, index, length):
        return [line for line in range((length + LINE_BYTES - 1) // LINE_BYTES) if line not in self.bank.written[index]]

    async def load(self, index, shape):
        """First load: every line the message covers, the descriptor and a commit."""
        await self.write_lines(index, self.missing_lines(index, shape[0]))
        await self.write_descriptor(index, shape)
        return await self.commit(index)

    async def pause(self, low, high):
        await self.tb.cycles(self.rng.randrange(low, high))

    async def action(self, index):
        rng = self.rng
        bank = self.bank
        choice = rng.random()
        length = bank.staged[index][0]
        if choice < 0.35:
            # Lines, then arms meet a template that is written and not yet committed.
            lines = rng.sample(range((length + LINE_BYTES - 1) // LINE_BYTES),
                               min(rng.randrange(1, 4), (length + LINE_BYTES - 1) // LINE_BYTES))
            await self.write_lines(index, lines)
            await self.pause(0, 800)
            if rng.random() < 0.3:
                await self.bad_commit(index)
            if rng.random() < 0.4:
                shape = random_shape(rng)
                await self.write_lines(index, self.missing_lines(index, shape[0]))
                await self.write_descriptor(index, shape)
            await self.commit(index)
        elif choice < 0.6:
            # A new descriptor is staged while the template stays valid with the old one.
            shape = random_shape(rng)
            await self.write_lines(index, self.missing_lines(index, shape[0]))
            await self.write_descriptor(index, shape)
            await self.pause(0, 800)
            await self.commit(index)
        elif choice < 0.85:
            await self.invalidate(index)
            await self.pause(100, 1200)
            if rng.random() < 0.3:
                await self.bad_commit(index)
            await self.commit(index)
        else:
            # Commit again with nothing changed.
            await self.commit(index)

    async def bad_commit(self, index):
        """On an invalid template only, so that the refusal leaves it as it was."""
        if self.bank.current(index) is not None:
            return
        good = self.bank.staged[index]
        kind, shape = bad_shape(self.rng)
        self.counts[f"bad descriptor: {kind}"] += 1
        await self.write_descriptor(index, shape)
        await self.commit(index)
        await self.pause(0, 400)
        await self.write_descriptor(index, good)

    async def run(self):
        rng = self.rng
        while not self.stop:
            await self.pause(*self.gap)
            if self.stop:
                break
            # Most actions hold their commands back until an order of the template is armed,
            # or armed or on the wire, so that the commands meet orders that hold the template.
            draw = rng.random()
            self.hold_mode = "armed" if draw < 0.4 else "any" if draw < 0.7 else None
            await self.action(rng.choice(self.bank.indices))
            self.hold_mode = None


class MixedOrders(RandomOrders):
    """Random orders over the template bank, with arms the model expects to be refused.

    A share of the arms is picked among the session and template pairs that the model refuses
    (TEMPLATE, MSS, POOL, QUOTA), and some orders get no commit, so that they end NO_COMMIT."""

    def __init__(self, tb, bank, sessions, target, refuse_rate=0.15, no_commit_rate=0.05, **options):
        super().__init__(tb, sessions, target, **options)
        self.bank = bank
        self.refuse_rate = refuse_rate
        self.no_commit_rate = no_commit_rate
        self.no_commit = 0
        self.arms = 0
        self.only_refused_since = None
        self.low_free = 512
        self.codes_picked = collections.Counter()

    def choose(self):
        model = self.tb.model
        accepted = []
        refused = collections.defaultdict(list)
        for session in self.sessions:
            if session in self.excluded:
                continue
            for index in self.bank.indices:
                if self.bank.commit_window[index] or self.bank.for_order(index) is None:
                    continue
                code = model.arm_code(session, index)
                if code == rm.ACCEPT:
                    accepted.append((session, index))
                else:
                    refused[code].append((session, index))
        if accepted:
            self.only_refused_since = None
        elif self.only_refused_since is None:
            self.only_refused_since = self.tb.cycle
        if refused and (not accepted or self.rng.random() < self.refuse_rate):
            code = self.rng.choice(sorted(refused))
            self.codes_picked[rm.REPLY_NAMES[code]] += 1
            return self.rng.choice(refused[code])
        return self.rng.choice(accepted) if accepted else None

    def stimulus(self, order, abort):
        self.arms += 1
        self.low_free = min(self.low_free, self.tb.model.pool_free)
        super().stimulus(order, abort)
        if abort or self.rng.random() >= self.no_commit_rate:
            return
        # Drop the commit, so that the order runs to its terminate block and ends there.
        for cycle, actions in self.tb.schedule.items():
            actions[:] = [action for action in actions if not (action[0] == "commit" and action[1] is order)]
        self.no_commit += 1

    def figures(self):
        figures = super().figures()
        figures.update(arms=self.arms, commit_left_out=self.no_commit, lowest_model_pool_free=self.low_free,
                       refusal_kinds_picked=dict(sorted(self.codes_picked.items())))
        return figures


def install_template_checks(tb, bank):
    """Judge each arm against the template state of its own cycle, and give orders of an
    invalid template the last committed one, so that an arm accepted all the same is checked."""
    plain_reply = tb.expected_reply
    plain_arm = tb.arm

    def expected_reply(order, cycle):
        index = order.template_index
        if index not in bank.indices:
            return plain_reply(order, cycle)
        kind, template = bank.state_at(index, cycle)
        bank.judged[kind] += 1
        saved = tb.model.templates[index]
        try:
            tb.model.templates[index] = template if kind != "invalid" else None
            codes = set(plain_reply(order, cycle))
            if kind == "either":
                tb.model.templates[index] = None
                codes |= set(plain_reply(order, cycle))
        finally:
            tb.model.templates[index] = saved
        if rm.ACCEPT in codes and template is not None and order.template is not template:
            tb.error(f"arm tag {order.tag}: the order carries another template than the one valid in its cycle")
        return codes

    def arm(session, template, at=None, tag=None):
        saved = tb.model.templates[template]
        tb.model.templates[template] = bank.for_order(template)
        try:
            return plain_arm(session, template, at=at, tag=tag)
        finally:
            tb.model.templates[template] = saved

    tb.expected_reply = expected_reply
    tb.arm = arm


def is_order_frame(frame):
    """A TCP frame of ours (IPv4, with or without a VLAN tag)."""
    if frame[12:14] == b"\x81\x00":
        frame = frame[:12] + frame[16:]
    return frame[12:14] == b"\x08\x00" and len(frame) > 23 and frame[23] == 6


class HostTraffic:
    """Host frames of random lengths from 1 to 1518 bytes, each told apart by its first bytes.

    Byte 0 is never the first byte of a peer MAC, so the block after a start tells a host
    frame from an order frame. The bench gives a start to the waiting order when it sees it,
    and here that is put right as soon as the first frame byte shows a host frame."""

    def __init__(self, tb, mean_gap, limit):
        self.tb = tb
        self.limit = limit
        self.waits = []
        self.rng = tb.rng
        self.mean_gap = mean_gap
        self.sent = []
        self.seen = []
        self.stop = False
        self.reattributed = 0
        self.complete_base = len(tb.host_tx_complete)
        self.previous_end = None
        tb.on_tx_block.append(self.on_block)
        tb.on_tx_frame.append(self.on_frame)

    def frame(self, number, length):
        first = 0x0A + 4 * (number % 60)
        header = bytes([first, (number >> 8) & 0xFF, number & 0xFF, 0x99, 0x04, 0x00]) + \
            self.tb.model.local_mac + HOST_ETHERTYPE
        body = bytes(self.rng.randrange(256) for _ in range(max(0, length - len(header))))
        return (header + body)[:length]

    def length(self):
        rng = self.rng
        draw = rng.random()
        if draw < 0.25:
            return rng.randrange(1, 60)
        if draw < 0.35:
            return rng.choice((1, 2, 7, 8, 9, 16, 17, 59, 60, 61, 64))
        if draw < 0.45:
            return rng.randrange(1500, 1519)
        return rng.randrange(60, 1519)

    async def run(self):
        tb = self.tb
        while not self.stop:
            await tb.cycles(1 + int(self.rng.expovariate(1 / self.mean_gap)))
            if self.stop:
                break
            number = len(self.sent)
            length = FIRST_HOST_LENGTHS[number] if number < len(FIRST_HOST_LENGTHS) else self.length()
            frame = self.frame(number, length)
            self.sent.append(frame)
            tb.host_send(frame)

    def on_block(self, index, column, cycle):
        tb = self.tb
        order = tb.frame_orders.get(index - 1)
        if order is None or column.kind != "D":
            return
        lane = getattr(order, "start_lane_seen", 0)
        if column.chars[lane] == PEER_MAC_FIRST_BYTE:
            return
        # A host frame took the start that the bench gave to the waiting order.
        del tb.frame_orders[index - 1]
        order.frame_start = None
        order.start_take = None
        tb.tx_pending.appendleft(order)
        entries = tb.latency["arm_to_start"]
        if entries and entries[-1][1]["tag"] == order.tag:
            entries.pop()
        self.reattributed += 1

    def on_frame(self, frame, order):
        if order is not None:
            return
        if frame.status == "good" and not is_order_frame(frame.frame):
            self.seen.append(frame.frame)
            self.check_wait(frame)

    def check_wait(self, frame):
        """A host frame starts within the bound, counted from the later of the cycle its last word was
        taken and the end of the host frame before it."""
        tb = self.tb
        number = len(self.seen) - 1
        if number >= len(tb.host_tx_complete) - self.complete_base:
            return
        ready = tb.host_tx_complete[self.complete_base + number]
        if self.previous_end is not None:
            ready = max(ready, self.previous_end)
        wait = frame.start_cycle - ready
        self.waits.append(wait)
        self.previous_end = frame.end_cycle
        if wait > self.limit:
            between = [(f.start_cycle, f.end_cycle, len(f.frame), f.status) for f in tb.tx_frames
                       if f.end_cycle >= ready and f.start_cycle < frame.start_cycle]
            tb.error(f"host frame {number} of {len(self.sent[number]) if number < len(self.sent) else '?'} bytes "
                     f"started in cycle {frame.start_cycle}, {wait} cycles after it was ready in cycle {ready}, "
                     f"limit {self.limit} (frames on the wire meanwhile, start, end, bytes: {between})")

    def pending(self):
        return len(self.seen) < len(self.sent)

    async def check(self):
        tb = self.tb
        expected = [frame.ljust(60, b"\0") for frame in self.sent]
        if self.seen != expected:
            sent_lengths = [len(frame) for frame in self.sent]
            index = next((i for i, (a, b) in enumerate(zip(self.seen, expected)) if a != b),
                         min(len(self.seen), len(expected)))
            tb.error(f"host frames on the wire: {len(self.seen)} seen, {len(expected)} sent, first difference at "
                     f"frame {index} (lengths sent around it {sent_lengths[max(0, index - 2):index + 3]})")
        counted = await tb.counter("host_tx_frame")
        if counted != len(self.sent):
            tb.error(f"host_tx_frame counted {counted}, {len(self.sent)} host frames sent")
        drops = await tb.counter("host_tx_drop")
        if drops:
            tb.error(f"host_tx_drop counted {drops}")
        level = (await tb.read(rm.HOST_LEVEL) >> 16) & 0xFFF
        if level:
            tb.error(f"HOST_LEVEL 27:16 reads {level:#x} once every host frame was sent")
        lengths = [len(frame) for frame in self.sent]
        return {"host_frames": len(self.sent), "host_frames_under_60": sum(1 for n in lengths if n < 60),
                "host_frames_of_1500_or_more": sum(1 for n in lengths if n >= 1500),
                "host_shortest": min(lengths, default=None), "host_longest": max(lengths, default=None),
                "host_starts_given_back": self.reattributed, "host_wait_max": max(self.waits, default=None)}


class AckDrains:
    """The peer holds its ACKs, so cells move only by accepts and aborts and every arm is judged
    exactly. Once the pool has stayed near full for a while, the strategy pauses, every session
    is acknowledged, and the run goes on when POOL_FREE is back to the model's count."""

    def __init__(self, tb, strategy, near_free=6, linger_arms=40, period=40000, keep=()):
        self.tb = tb
        self.keep = set(keep)
        self.strategy = strategy
        self.near_free = near_free
        self.linger_arms = linger_arms
        self.period = period
        self.drains = 0
        self.near_full_periods = 0
        self.stop = False
        tb.peer.ack_policy = "none"

    def arms(self):
        strategy = self.strategy
        return strategy.accepted + sum(strategy.refused.values())

    async def run(self):
        tb = self.tb
        last = tb.cycle
        near_since = None
        while not self.stop:
            await tb.cycles(20)
            if tb.model.pool_free <= self.near_free:
                if near_since is None:
                    near_since = self.arms()
                    self.near_full_periods += 1
            stuck = self.strategy.only_refused_since is not None and tb.cycle - self.strategy.only_refused_since > 3000
            if (near_since is not None and self.arms() - near_since >= self.linger_arms) or stuck or \
                    tb.cycle - last > self.period:
                await self.drain()
                near_since = None
                last = tb.cycle

    async def drain(self):
        tb = self.tb
        strategy = self.strategy
        await strategy.quiet()
        # An arm still waiting for its reply is judged with the cells of the model, which the
        # ACKs below return at once, so it must have its reply first.
        await tb.until(lambda: not tb.arms and not tb.accepted and not tb.tx_pending and not tb.frame_orders
                       and not tb.schedule, 20000, "orders through before the ACKs")
        for index, peer in tb.peer.sessions.items():
            if tb.model.sessions[index].messages and index not in self.keep:
                tb.peer.send_ack(index)
        await tb.until(lambda: not tb.rx_columns, 20000, "ACKs sent")
        await tb.poll(rm.POOL_FREE, 0x3FF, tb.model.pool_free, limit=4000)
        for index in tb.peer.sessions:
            await tb.check_snapshot(index)
        self.drains += 1
        strategy.only_refused_since = None
        strategy.paused = False


async def hold_cells(tb, session, template_index, cells):
    """Committed, unacknowledged orders of one session until it holds about cells pool cells."""
    tb.peer.ack_policy = "none"
    need = cells_for(tb.model.templates[template_index].length)
    while tb.model.sessions[session].cells + need <= cells:
        order = tb.arm(session, template_index)
        tb.commit(order, at=order.arm_cycle + 2)
        await tb.until(lambda: order.reply is not None, 10, f"reply to arm tag {order.tag}")
        if order.reply != rm.ACCEPT:
            tb.error(f"arm of a held order refused {rm.REPLY_NAMES[order.reply]} with {tb.model.pool_free} cells free")
            return
        await tb.until(lambda: order.start_take is not None, 4000, "start of a held order")
    await tb.quiesce()
