"""Random stress of the whole feed handler, with the end checks of stream, store, counters and feed state."""

import collections
import json
import os
import random
from dataclasses import dataclass, field

import cocotb

from . import regs
from .model import Jump, maybe_not_adjacent
from .mold import HEADER_BYTES, payload_offset
from .scenario import FAST_TICK, recovery_cycles, setup
from .scoreboard import Scoreboard
from .stream import KIND_END, KIND_GAP, KIND_MESSAGE
from .tb import FEEDS, LINES, CheckError

SKEW_MOST = 90
SEGMENT_PAUSE = 2 * SKEW_MOST + 20
DAMAGE_KINDS = ("fcs", "udp")
PROFILES = ("single", "forty", "tiny", "mixed", "long")
SHORT_PROFILES = ("single", "forty", "tiny")
COMMAND_KINDS = ("forward", "back", "learn", "disable", "enable")
COMMAND_WEIGHTS = (3, 2, 2, 3, 1)
CLOSING_KINDS = ("forward", "back", "learn", "disable")
LEARN_WINDOW = 40000
LEARN_SLACK = 200
ROUTE_LATENCY = 20
ARRIVAL_SLACK = 2000
REQUEST_LAG = 100
JUDGE_SLACK = 100
READY_CHOICES = (1.0, 1.0, 0.9, 0.6, (1, 0, 0, 0), (1, 1, 0), "stall")

# A feed that gets every shortest packet while its gap waits for a silent server stores about one cell
# every 8 cycles, so the timers are short and the quota high enough that no seed meets a refusal.
GAP_WAIT = 4
REQUEST_WAIT = 12
TRIES = 2
QUOTA = 200
WATCHDOG_MARGIN = 100_000


@dataclass
class Segment:
    index: int
    start: int = 0
    end: int = 0
    skew: int = 0
    profiles: tuple = ()
    load: float = 1.0
    feeds: tuple = ()
    loss: tuple = (0.0, 0.0)
    both_loss: float = 0.0
    damage: tuple = (0.0, 0.0)
    heartbeat: float = 0.0
    ready: object = 1.0
    stall: int = 0
    server_drop: float = 0.0
    server_mode: str = "split"
    packets: int = 0
    ends: list = field(default_factory=list)


@dataclass
class Command:
    feed: int
    kind: str
    issued: int
    applied: int = None
    value: int = None
    jump: Jump = None


class Stress:
    """Plans and runs random traffic on the bench, with host commands and backpressure on the way.

    Everything is drawn from one generator seeded by the test, so a seed gives
    the same run. Segments differ in skew (line B -90 to +90 cycles from A),
    packet sizes, load, the feeds they use, per-line loss and damage, losses on
    both lines, heartbeats, the server's behaviour and the strategy's tready.
    """

    def __init__(self, bench, board, seed, segment_cycles=(3000, 9000), stall_most=1000):
        self.bench = bench
        self.board = board
        self.rng = random.Random(seed * 1009 + 17)
        # The losses on one line just before a session end are drawn apart, so that a seed's other
        # traffic is what it was before they were added.
        self.end_rng = random.Random(seed * 2003 + 29)
        self.end_plans = []
        self.segment_cycles = segment_cycles
        self.stall_most = stall_most if bench.speed_25g else int(stall_most * 2.5)
        self.segments = []
        self.commands = []
        self.active = list(range(FEEDS))
        self.ended = []
        self.reserved = set()          # feeds that end later and get no commands
        self.disabled = set()
        self.tasks = []
        self.heartbeat_copies = 0
        self.data_due = collections.defaultdict(list)
        self.cut_packet = None           # the stream packet a reset cut, if any
        self.with_commands = False
        self.commanding = False
        self.command_until = 0

    # traffic plan
    def sizes(self, profile):
        exchange = self.bench.exchange
        rng = self.rng
        if profile == "single":
            return [rng.randint(0, 40)]
        if profile == "forty":
            return [40] * rng.randint(1, 7)
        if profile == "tiny":
            return [rng.randint(0, 5) for _ in range(rng.randint(1, 3))]
        if profile == "mixed":
            return exchange.fit(12, 512)
        return exchange.fit(200, 1400)

    def fates(self, segment):
        rng = self.rng
        if rng.random() < segment.both_loss:
            return ("lost", "lost")
        fates = []
        for line in range(LINES):
            draw = rng.random()
            if draw < segment.loss[line]:
                fates.append("lost")
            elif draw < segment.loss[line] + segment.damage[line]:
                fates.append(rng.choice(DAMAGE_KINDS))
            else:
                fates.append("good")
        return tuple(fates)

    def draw_segment(self, index):
        rng = self.rng
        segment = Segment(index)
        segment.skew = rng.randint(-SKEW_MOST, SKEW_MOST)
        short = rng.random() < 0.4
        if short:
            segment.profiles = tuple(rng.sample(SHORT_PROFILES, rng.randint(1, 3)))
            segment.load = rng.uniform(0.7, 1.3)
            # Mostly one or two feeds at the line rate, sometimes all of them with their chains and timers
            count = rng.choice((1, 1, 2, 2, 4, FEEDS))
            segment.feeds = tuple(rng.sample(self.active, min(len(self.active), count)))
        else:
            segment.profiles = tuple(rng.sample(PROFILES, rng.randint(1, 4)))
            segment.load = rng.uniform(0.4, 0.95)
            segment.feeds = tuple(rng.sample(self.active, rng.randint(1, len(self.active))))
        pattern = rng.choice(("clean", "lossA", "lossB", "both", "all"))
        loss = [0.0, 0.0]
        damage = [0.0, 0.0]
        if pattern in ("lossA", "all"):
            loss[0] = rng.uniform(0.01, 0.08)
        if pattern in ("lossB", "all"):
            loss[1] = rng.uniform(0.01, 0.08)
        if pattern in ("both", "all"):
            segment.both_loss = rng.uniform(0.005, 0.03)
        if rng.random() < 0.6:
            damage = [rng.uniform(0.0, 0.1) for _ in range(LINES)]
        segment.loss = tuple(loss)
        segment.damage = tuple(damage)
        segment.heartbeat = rng.choice((0.0, 0.02, 0.1))
        segment.server_drop = rng.choice((0.0, 0.0, 0.3, 1.0))
        segment.server_mode = rng.choice(("split", "same"))
        ready = rng.choice(READY_CHOICES)
        if short and isinstance(ready, tuple):
            ready = 0.9
        if ready == "stall":
            segment.stall = rng.randint(self.stall_most // 4, self.stall_most)
            ready = 1.0
        segment.ready = ready
        return segment

    def plan(self, segments, ends=0):
        """Queue segments of traffic; ends feeds finish their session, each at the end of a random segment."""
        bench = self.bench
        publisher = bench.publisher
        exchange = bench.exchange
        rng = self.rng
        end_at = collections.defaultdict(list)
        for feed in rng.sample(self.active, ends):
            end_at[rng.randint(1, segments - 1)].append(feed)
            self.reserved.add(feed)
        for index in range(segments):
            segment = self.draw_segment(len(self.segments))
            publisher.offsets = [max(0, segment.skew), max(0, -segment.skew)]
            publisher.load = segment.load
            segment.start = publisher.time
            span = rng.randint(*self.segment_cycles)
            if not bench.speed_25g:
                span = int(span * 2.5)
            while publisher.time < segment.start + span:
                feed = rng.choice(segment.feeds)
                packet = exchange.packet(feed, self.sizes(rng.choice(segment.profiles)))
                self.data_due[feed].append(publisher.time)
                publisher.publish(packet, fates=self.fates(segment))
                segment.packets += 1
                if segment.heartbeat and rng.random() < segment.heartbeat:
                    fates = self.fates(segment)
                    self.heartbeat_copies += sum(fate != "lost" for fate in fates)
                    publisher.publish(exchange.heartbeat(rng.choice(segment.feeds)), fates=fates)
            for feed in end_at[index]:
                self.end_feed(segment, feed)
            segment.end = publisher.time
            self.segments.append(segment)
            # The cycle watchdog: the traffic, then one recovery of the last gap and a drain with margin
            bench.watchdog = max(bench.watchdog, segment.end + WATCHDOG_MARGIN)
            bench.log.info("segment %d: cycles %d to %d, %d packets, skew %d, %s, load %.2f, feeds %s, loss %s, "
                           "both %.3f, damage %s, heartbeat %.2f, tready %s, stall %d, server drop %.1f %s, ends %s",
                           segment.index, segment.start, segment.end, segment.packets, segment.skew,
                           "/".join(segment.profiles), segment.load, segment.feeds,
                           tuple(round(value, 3) for value in segment.loss), segment.both_loss,
                           tuple(round(value, 3) for value in segment.damage), segment.heartbeat, segment.ready,
                           segment.stall, segment.server_drop, segment.server_mode, segment.ends)
            publisher.wait(SEGMENT_PAUSE)

    def end_feed(self, segment, feed):
        """A few packets, the last one maybe lost on both lines, then the session end with one good copy at least.

        In the first end of a run and half of the others, the last packets that are not lost on both lines
        are lost on the leading line alone, and the other line sends its copies and its end 20 to 250 cycles
        behind, so that they come after the leading line's session end, within GAP_WAIT or after it.
        """
        rng = self.rng
        exchange = self.bench.exchange
        publisher = self.bench.publisher
        packets = []
        for _ in range(rng.randint(1, 3)):
            packet = exchange.packet(feed, self.sizes(rng.choice(("single", "mixed"))))
            fates = ("lost", "lost") if rng.random() < 0.4 else self.fates(segment)
            packets.append([packet, fates])
        end_fates = rng.choice((("good", "good"), ("good", "lost"), ("lost", "good"), ("udp", "good"),
                                ("good", "fcs")))

        # One line ahead and the other behind
        offsets = list(publisher.offsets)
        if not self.ended or self.end_rng.random() < 0.5:
            if offsets[0] != offsets[1]:
                lead = offsets.index(min(offsets))
            else:
                lead = self.end_rng.randrange(LINES)
            late = 1 - lead
            lost = self.end_rng.randint(1, len(packets))
            lag = self.end_rng.randint(20, 250)
            for entry in packets[-lost:]:
                if entry[1] != ("lost", "lost"):
                    fates = ["good", "good"]
                    fates[lead] = "lost"
                    entry[1] = tuple(fates)
            end_fates = tuple("good" if line == lead else end_fates[line] for line in range(LINES))
            publisher.offsets = list(offsets)
            publisher.offsets[late] = max(offsets[late], offsets[lead] + lag)
            self.end_plans.append(dict(feed=feed, lead=lead, lost=lost, lag=publisher.offsets[late] - offsets[lead]))
            self.bench.log.info("feed %d ends with its last %d packets lost on line %s, line %s %d cycles behind",
                                feed, lost, "AB"[lead], "AB"[late], publisher.offsets[late] - offsets[lead])
        for packet, fates in packets:
            publisher.publish(packet, fates=fates)
        publisher.publish(exchange.end_session(feed), fates=end_fates)
        publisher.offsets = offsets
        segment.ends.append(feed)
        self.active.remove(feed)
        self.ended.append(feed)

    def close(self):
        """A good heartbeat on both lines for every feed still running, so that a loss at the tail shows."""
        for feed in self.active:
            self.bench.publisher.publish(self.bench.exchange.heartbeat(feed), fates=("good", "good"))
            self.heartbeat_copies += 2

    # run-time actions
    def start(self, commands=False, command_until=0.7):
        self.with_commands = commands
        first = self.segments[0].start
        self.command_until = first + command_until * (self.segments[-1].end - first)
        self.tasks.append(cocotb.start_soon(self._conditions()))
        if os.environ.get("GFT_STRESS_PROBE"):
            cocotb.start_soon(self._probe(int(os.environ["GFT_STRESS_PROBE"])))
        if commands:
            self.tasks.append(cocotb.start_soon(self._commands()))

    def stop(self):
        for task in self.tasks:
            if not task.done():
                task.cancel()
        self.tasks = []

    async def _conditions(self):
        """tready and the server's behaviour follow the segment whose traffic is on the lines."""
        bench = self.bench
        server = bench.server
        for segment in self.segments:
            await bench.until(lambda: bench.cycle >= segment.start, 10**8, "segment start")
            server.drop = segment.server_drop
            server.mode = segment.server_mode
            server.delay = self.rng.randint(100, 450)
            if segment.stall:
                bench.stream_ready.set(0.0)
                # A command in the middle of a stall meets chains that wait for the output
                if self.with_commands and self.rng.random() < 0.6:
                    self.tasks.append(cocotb.start_soon(self._command_soon(segment.stall // 2)))
                await bench.cycles(segment.stall)
            bench.stream_ready.set(segment.ready)
        await bench.until(lambda: bench.cycle >= self.segments[-1].end, 10**8, "traffic end")
        bench.stream_ready.set(1.0)
        server.drop = 0.0

    async def _probe(self, period):
        """Store use per feed every period cycles, for finding where a run went wrong."""
        bench = self.bench
        while True:
            await bench.cycles(period)
            free = await bench.read(regs.STORE_FREE)
            cells = [await bench.read(regs.feed_register("CELLS", feed)) for feed in range(FEEDS)]
            states = [await bench.read(regs.feed_register("STATE", feed)) for feed in range(FEEDS)]
            refused = await bench.counter("DECIDE_NO_CELLS")
            bench.log.info("probe: free %d, cells %s, states %s, refusals %d", free, cells,
                           [hex(state) for state in states], refused)

    async def _commands(self):
        bench = self.bench
        rng = self.rng
        while bench.cycle < self.command_until:
            await bench.cycles(rng.randint(2000, 6000) if bench.speed_25g else rng.randint(4000, 12000))
            await self._one_command()

    async def _command_soon(self, delay):
        await self.bench.cycles(delay)
        await self._one_command()

    async def _one_command(self):
        """A random command on a random feed, unless another is under way or the time for them is over."""
        bench = self.bench
        rng = self.rng
        if self.commanding or bench.cycle >= self.command_until:
            return
        # Only a feed with packets still to come can show where a command put it
        soon = bench.cycle + 3000
        choices = [feed for feed in self.active if feed not in self.reserved
                   and sum(due > soon for due in self.data_due[feed]) >= 3]
        if not choices:
            return
        self.commanding = True
        try:
            await self.command(rng.choice(choices), rng.choices(COMMAND_KINDS, COMMAND_WEIGHTS)[0])
        finally:
            self.commanding = False

    async def command(self, feed, kind):
        """One host command on a feed as software gives it: CMD_VALUE, CMD, BUSY, then the state."""
        bench = self.bench
        rng = self.rng
        exchange = bench.exchange.feeds[feed]
        code = {"forward": regs.CMD_SET_EXPECTED, "back": regs.CMD_SET_EXPECTED, "learn": regs.CMD_LEARN,
                "disable": regs.CMD_DISABLE, "enable": regs.CMD_ENABLE}[kind]
        value = 0
        if kind in ("forward", "back"):
            _, expected = await bench.feed_state(feed)
            # The message at value must exist, or the stream could not show the jump
            if kind == "forward" and exchange.next_seq - 1 > expected:
                value = min(exchange.next_seq - 1, expected + rng.randint(20, 200))
            elif kind == "back" and expected > exchange.first_seq:
                value = max(exchange.first_seq, expected - rng.randint(1, 60))
            else:
                kind = "learn"
                code = regs.CMD_LEARN
        if kind in ("forward", "back"):
            await bench.write(regs.CMD_VALUE_LO, value & 0xFFFFFFFF)
            await bench.write(regs.CMD_VALUE_HI, value >> 32)
        command = Command(feed, kind, bench.cycle, value=value)
        self.commands.append(command)
        if kind in ("forward", "back"):
            command.jump = Jump(command.issued, value, strict=True)
            self.board.jumps[feed].append(command.jump)
        elif kind == "learn":
            command.jump = Jump(command.issued, strict=True, candidates=set())
            self.board.jumps[feed].append(command.jump)
        await bench.write(regs.CMD, code | feed << regs.CMD_FEED_SHIFT)
        await bench.poll(regs.CMD_STATUS, regs.CMD_STATUS_BUSY, 0, limit=20000)
        state = await bench.poll(regs.feed_register("STATE", feed), regs.STATE_COMMAND_PENDING, 0, limit=200000)
        command.applied = bench.cycle
        bench.log.info("cycle %d: %s on feed %d (value %d), applied by %d, FEED_STATE %#x", command.issued, kind,
                       feed, value, command.applied, state)
        if kind == "disable":
            if state & regs.STATE_ENABLED:
                bench.error(f"FEED_STATE {state:#x} after DISABLE of feed {feed} was applied")
            self.disabled.add(feed)
            await bench.cycles(rng.randint(500, 6000))
            await self.command(feed, "enable")
        elif kind == "enable":
            self.disabled.discard(feed)
            if not state & regs.STATE_ENABLED:
                bench.error(f"FEED_STATE {state:#x} after ENABLE of feed {feed} was applied")

    async def run(self, quiet=None):
        """Wait for the traffic to end and the stream to go quiet."""
        bench = self.bench
        await bench.until(lambda: bench.cycle >= self.segments[-1].end, 10**8, "traffic")
        await bench.until(lambda: not self.tasks or all(task.done() for task in self.tasks), 10**7,
                          "commands")
        self.stop()
        await bench.drain(quiet=recovery_cycles(bench) if quiet is None else quiet)


class StressCheck:
    """End checks of a stress run against the reference model and the register map."""

    def __init__(self, stress):
        self.stress = stress
        self.bench = stress.bench
        self.board = stress.board

    def command_cycles(self, feed, closing=False):
        """Cycles of the host commands on a feed, or only of those that close its gap."""
        return sorted(command.issued for command in self.stress.commands if command.feed == feed
                      and (not closing or command.kind in CLOSING_KINDS))

    def excused(self, feed, arrival, cycle):
        """A good copy before the feed's last command ahead of cycle may be wanted again by then."""
        last = [issued for issued in self.command_cycles(feed) if issued <= cycle]
        return bool(last) and arrival <= last[-1] + ARRIVAL_SLACK

    def disable_pairs(self, feed):
        """(DISABLE, the ENABLE after it or None) of every time the host disabled the feed."""
        pairs = []
        disable = None
        for command in sorted(self.stress.commands, key=lambda entry: entry.issued):
            if command.feed != feed:
                continue
            if command.kind == "disable" and disable is None:
                disable = command
            elif command.kind == "enable" and disable is not None:
                pairs.append((disable, command))
                disable = None
        if disable is not None:
            pairs.append((disable, None))
        return pairs

    def disabled_windows(self, feed):
        """(write of DISABLE, ENABLE applied) of every time the host disabled the feed."""
        return [(disable.issued, enable.applied if enable is not None else 10**12)
                for disable, enable in self.disable_pairs(feed)]

    def declared_after(self, feed):
        """A function giving, per message of the feed, a cycle before which no gap over it can have been
        declared lost without a store refusal.

        A gap is declared when the wait of its last try ends, and its REQUEST.TRIES tries all ask for
        its first message, so the bound is the earliest such try for a message at or below, seen as a
        frame up to REQUEST_LAG after it was sent, plus one REQUEST_WAIT less a tick."""
        bench = self.bench
        if not bench.request_tries:
            return lambda seq: -1
        wait = bench.timer_cycles(bench.request_wait - 1) - REQUEST_LAG
        tries = collections.Counter()
        lasts = []
        for request in sorted(bench.requests, key=lambda entry: entry["cycle"]):
            owner = bench.exchange.feed_by_session(request["session"])
            if owner is None or owner.index != feed:
                continue
            tries[request["seq"]] += 1
            if tries[request["seq"]] >= bench.request_tries:
                lasts.append((request["seq"], request["cycle"] + wait))
        return lambda seq: min((cycle for first, cycle in lasts if first <= seq), default=10**12)

    def disabled_bounds(self, refused=False):
        """Copies that DECIDE_DISABLED must count and copies it may count, as sets of record ids, and the
        good heartbeat copies, each of which counts once in DECIDE_HEARTBEAT or DECIDE_DISABLED.

        Times are those of the line's blocks, and a copy's header or verdict reaches the decision up to
        JUDGE_SLACK later than its block, so a copy counts for sure only clear of that slack. On a feed
        that ended, from the first good end copy's last block on:

        * every other good end copy counts, at its header or at its end,
        * a heartbeat or end copy counts at its header, good or bad, and a good one at its end,
        * any copy whose header comes after the session-end marker left the stream counts,
        * a good data copy that ends after the marker was not cut through, since the marker waits for
          that, and counts at its end if it was stored (see stored),
        * a data copy before the marker may be taken, and a copy with a bit flipped under its FCS
          may show any header, so these are only allowed.

        While a feed is disabled (DISABLE seen applied to the write of ENABLE) every copy with its header
        whole counts at its header, and a good copy stored before counts at its end. A copy that ends
        from the write of DISABLE on and whose header comes before ENABLE was seen applied may count.
        """
        slack = JUDGE_SLACK
        copies = collections.defaultdict(list)
        heartbeats = set()
        for record in self.board.records():
            packet = record.packet
            if packet is None or record.end_cycle is None:
                continue
            header = record.byte_cycle(payload_offset(record.vlan) + HEADER_BYTES - 1)
            copies[packet.feed].append((record, header))
            if packet.heartbeat and record.good:
                heartbeats.add(id(record))
        markers = {}
        for item in self.board.assembler.items:
            if item.kind == KIND_END:
                markers.setdefault(item.feed, item.cycle)
        declared = {feed: self.declared_after(feed) for feed in copies}

        def whole(record, header):
            return record.fate in ("good", "udp") and not record.hit and header is not None

        def stored(feed, record, header):
            """A good data copy that was not cut through was stored if no refusal dropped it and one of its
            messages was still new at its header: no other good copy of it had ended, no gap over it can
            have been declared lost, and no SET_EXPECTED or LEARN can have put expected above it."""
            if refused or not record.good or not record.packet.messages or header is None:
                return False
            before = [command for command in self.stress.commands
                      if command.feed == feed and command.issued <= header + slack]
            if any(command.kind == "learn" for command in before):
                return False
            for seq in range(record.packet.seq, record.packet.last):
                if declared[feed](seq) <= header + slack:
                    continue
                if any(command.kind == "forward" and command.value > seq for command in before):
                    continue
                if any(other is not record and other.good and other.packet.seq <= seq < other.packet.last
                       and other.end_cycle < header + slack for other, _ in copies[feed]):
                    continue
                return True
            return False

        sure = set()
        maybe = set()

        # Ended feeds
        for feed in self.stress.ended:
            ends = sorted((record.end_cycle, id(record)) for record, _ in copies[feed]
                          if record.packet.end and record.good)
            if not ends:
                continue
            first, ender = ends[0]
            marker = markers.get(feed)
            for record, header in copies[feed]:
                key = id(record)
                if key == ender or record.end_cycle < first - slack:
                    continue
                maybe.add(key)
                stray = record.packet.end or record.packet.heartbeat
                if record.packet.end and record.good:
                    sure.add(key)
                elif stray and record.good and record.end_cycle > first + slack:
                    sure.add(key)
                elif stray and whole(record, header) and header > first + slack:
                    sure.add(key)
                elif whole(record, header) and marker is not None and header > marker:
                    sure.add(key)
                elif (marker is not None and header is not None and header <= marker < record.end_cycle
                      and stored(feed, record, header)):
                    sure.add(key)

        # Disabled feeds
        for feed in list(copies):
            commands = [command for command in self.stress.commands if command.feed == feed]
            pairs = self.disable_pairs(feed)
            for index, (disable, enable) in enumerate(pairs):
                enabled = enable.applied if enable is not None and enable.applied is not None else 10**12
                closing = enable.issued - slack if enable is not None else 10**12
                reopened = pairs[index - 1][1].applied if index else 0
                for record, header in copies[feed]:
                    if record.end_cycle < disable.issued - slack or (header is not None and header > enabled):
                        continue
                    key = id(record)
                    maybe.add(key)
                    if disable.applied is None or reopened is None:
                        continue
                    if whole(record, header) and disable.applied <= header <= closing:
                        sure.add(key)
                    elif (header is not None and reopened <= header <= disable.issued - slack
                          and disable.applied <= record.end_cycle <= closing
                          and not any(other is not disable and other.issued <= record.end_cycle + slack
                                      and (other.applied is None or other.applied >= header - slack)
                                      for other in commands)
                          and stored(feed, record, header)):
                        sure.add(key)
        return sure, maybe, heartbeats

    def learn_candidates(self):
        """The packets a LEARN may land on: any copy whose header came in after the write of CMD, up to the
        first good one after the command was applied, which ends learning whether it is cut through or
        stored. A packet is routed once its MoldUDP64 header has passed the receive path and the parser,
        so a header block up to that latency before the write still counts."""
        records = self.board.records()
        for command in self.stress.commands:
            if command.kind != "learn":
                continue
            headers = []
            for record in records:
                packet = record.packet
                if packet is None or packet.feed != command.feed or packet.end or packet.heartbeat:
                    continue
                header = record.byte_cycle(payload_offset(record.vlan) + HEADER_BYTES - 1)
                if header is not None:
                    headers.append((header, record))
            # A packet that comes while the feed is disabled is dropped and leaves it learning
            disabled = self.disabled_windows(command.feed)
            first_good = [header for header, record in headers if record.good and header > command.applied
                          and not any(low <= header <= high for low, high in disabled)]
            last = min(first_good) + LEARN_SLACK if first_good else command.applied + LEARN_WINDOW
            for header, record in headers:
                if command.issued - ROUTE_LATENCY <= header <= last:
                    command.jump.candidates.add(record.packet.seq)

    def good_copies(self):
        """Per (feed, seq) the cycles at which a good copy ended, and whether it came from the server."""
        copies = collections.defaultdict(list)
        for record in self.board.records():
            packet = record.packet
            if packet is None or packet.end or not record.good:
                continue
            for seq in range(packet.seq, packet.last):
                copies[(packet.feed, seq)].append((record.end_cycle, record.source, record.line))
        return copies

    def check_requested(self):
        """With no store refusal a gap is declared lost only after requests for the marker's first message:
        REQUEST.TRIES of them, the last one at least a REQUEST_WAIT before the marker. Gaps below a session
        end are no exception. A marker can wait in the output FIFO past a host command that starts a new
        gap at the same message, so around such a command only the first try is required. Returns per
        marker the cycle of its last try where the whole rule was checked."""
        bench = self.bench
        # The wait starts when the decision sends the try, up to REQUEST_LAG before its frame is seen, and
        # can end a tick early.
        wait = bench.timer_cycles(bench.request_wait - 1) - REQUEST_LAG
        asked = collections.defaultdict(list)
        for request in bench.requests:
            feed = bench.exchange.feed_by_session(request["session"])
            if feed is not None:
                asked[(feed.index, request["seq"])].append(request["cycle"])
        last_tries = {}
        problems = 0
        for feed, markers in self.board.gaps.items():
            closing = self.command_cycles(feed, closing=True)
            for first, count, cycle in markers:
                tries = sorted(asked_at for asked_at in asked[(feed, first)] if asked_at < cycle)
                commanded = bool(tries) and any(tries[0] - REQUEST_LAG < issued < cycle for issued in closing)
                wrong = None
                if not tries:
                    wrong = f"no request for {first} before it"
                elif commanded:
                    pass
                elif len(tries) < bench.request_tries:
                    wrong = f"{len(tries)} requests for {first} before it, where REQUEST.TRIES is {bench.request_tries}"
                elif cycle < tries[-1] + wait:
                    wrong = f"{cycle - tries[-1]} cycles after the last request for {first}"
                else:
                    last_tries[(feed, first, cycle)] = tries[-1]
                if wrong:
                    problems += 1
                    if problems <= 10:
                        bench.error(f"feed {feed}: gap marker for {first}+{count} in cycle {cycle} with {wrong}")
        return last_tries

    def check_below_ends(self, last_tries):
        """Gap markers of the feeds that ended their session, against every good copy below the end.

        A copy that ended good while its gap was still being requested, up to one REQUEST_WAIT after the
        last try, must have been taken, unless the chain rules may have freed it (maybe_not_adjacent).
        Returns the number of copies so checked and of those the rules may have freed."""
        bench = self.bench
        wait = bench.timer_cycles(bench.request_wait - 1) - REQUEST_LAG - JUDGE_SLACK
        checked = excused = problems = 0
        for feed in self.stress.ended:
            exchange = bench.exchange.feeds[feed]
            copies = []
            damaged = []
            for record in self.board.records():
                packet = record.packet
                if packet is None or packet.feed != feed or packet.end or record.end_cycle is None:
                    continue
                if record.good and packet.messages:
                    copies.append((record.end_cycle, packet.seq, packet.last, id(record)))
                elif not record.good and record.block_cycles:
                    damaged.append((record.block_cycles[0], record.end_cycle))
            markers = self.board.gaps.get(feed, [])
            freed = maybe_not_adjacent(copies, damaged, markers, exchange.first_seq, JUDGE_SLACK)
            for first, count, cycle in markers:
                last_try = last_tries.get((feed, first, cycle))
                if last_try is None:
                    continue
                bound = last_try + wait
                for end_cycle, seq, last, key in copies:
                    if end_cycle >= bound or last <= first or seq >= first + count:
                        continue
                    checked += 1
                    if key in freed:
                        excused += 1
                        continue
                    problems += 1
                    if problems <= 10:
                        bench.error(f"feed {feed} (session end at {exchange.end_seq}): gap marker for {first}+{count} "
                                    f"in cycle {cycle} covers [{seq}, {last}), of which a good copy ended in cycle "
                                    f"{end_cycle}, before the last request for {first} in cycle {last_try} had "
                                    f"waited its REQUEST_WAIT")
        return checked, excused

    def copies_after_ends(self):
        """Good copies of messages below a session end that ended after the end's first good copy."""
        records = self.board.records()
        late = 0
        for feed in self.stress.ended:
            ends = [record.end_cycle for record in records if record.packet is not None and record.packet.feed == feed
                    and record.packet.end and record.good]
            if ends:
                late += sum(1 for record in records if record.packet is not None and record.packet.feed == feed
                            and not record.packet.end and record.packet.messages and record.good
                            and record.end_cycle > min(ends))
        return late

    def check_retries(self):
        """Requests of one gap: first on REQUEST.LINE, then alternating, at most TRIES, REQUEST_WAIT apart.

        Requests of a feed for the same first message with no host command between them belong to one
        gap, since only a rise of expected starts a new count. A request never reaches past what the
        exchange had sent, because a gap ends at a held packet or a heartbeat.
        """
        bench = self.bench
        # Timers count ticks of the free-running microsecond, so a wait of N can end a tick early
        wait = bench.timer_cycles(bench.request_wait - 1) - 20
        by_feed = collections.defaultdict(list)
        for request in bench.requests:
            feed = bench.exchange.feed_by_session(request["session"])
            if feed is not None:
                by_feed[feed.index].append(request)
        problems = 0
        for feed, requests in by_feed.items():
            run = []
            for request in sorted(requests, key=lambda entry: entry["cycle"]):
                wrong = []
                last = bench.exchange.feeds[feed].next_seq
                if request["seq"] + request["count"] > last:
                    wrong.append(f"reaches past {last - 1}, the last message sent")
                previous = run[-1] if run else None
                # A request is seen when its frame has left, up to two short frame times after the decision
                # sent it, so a command just before that still splits the two
                if (previous is not None and previous["seq"] == request["seq"]
                        and not any(previous["cycle"] - REQUEST_LAG < issued <= request["cycle"]
                                    for issued in self.command_cycles(feed, closing=True))):
                    run.append(request)
                else:
                    run = [request]
                wanted_line = (bench.request_line + len(run) - 1) % LINES
                if request["line"] != wanted_line:
                    wrong.append(f"try {len(run)} of its gap on line {request['line']}")
                if len(run) > bench.request_tries:
                    wrong.append(f"try {len(run)} where REQUEST.TRIES is {bench.request_tries}")
                if previous is not None and len(run) > 1 and request["cycle"] - previous["cycle"] < wait:
                    wrong.append(f"{request['cycle'] - previous['cycle']} cycles after the try before it")
                if wrong:
                    problems += 1
                    if problems <= 10:
                        bench.error(f"request in cycle {request['cycle']} for {request['seq']}+{request['count']} "
                                    f"of feed {feed}: {', '.join(wrong)}")
        return problems

    def check_cancels(self):
        """Every cancelled packet needs a copy of its feed that a line damaged, begun before the packet's first
        transfer and ended before its last.

        The copies are matched by time rather than by range, because a bit flipped under a bad FCS can
        change the sequence number or count that the header shows.
        """
        bench = self.bench
        damaged = collections.defaultdict(list)
        for record in self.board.records():
            packet = record.packet
            if (packet is not None and record.fate in DAMAGE_KINDS and record.block_cycles
                    and record.end_cycle is not None):
                damaged[packet.feed].append([record.block_cycles[0], record.end_cycle, False])
        problems = 0
        for packet in self.board.assembler.packets:
            if not packet.bad or packet.index == self.stress.cut_packet:
                continue
            fitting = [copy for copy in damaged[packet.feed]
                       if not copy[2] and copy[0] <= packet.start_cycle and copy[1] <= packet.end_cycle]
            match = max(fitting, key=lambda copy: copy[1]) if fitting else None
            if match is None:
                problems += 1
                if problems <= 10:
                    first = packet.items[0].seq if packet.items else None
                    bench.error(f"feed {packet.feed}: packet from message {first} cancelled in cycle "
                                f"{packet.end_cycle}, and no damaged copy of the feed explains it")
            else:
                match[2] = True
        return problems

    def check(self, feeds, counters, end_open=False):
        bench = self.bench
        board = self.board
        self.learn_candidates()
        summary = board.check(feeds=feeds, allow_refused_gaps=True, end_open=end_open, strict_requests=False)
        dropped_good = counters["DECIDE_NO_CELLS"] + counters["DECIDE_NOT_ADJACENT"]

        # Gap markers. A copy that the server sent is always adjacent to what the feed waits for, so only a
        # store refusal excuses a marker over it. A line's copy may also have been freed as not adjacent.
        copies = self.good_copies()
        over_line = over_answer = 0
        for feed, markers in board.gaps.items():
            for first, count, cycle in markers:
                for seq in range(first, first + count):
                    for end_cycle, source, line in copies.get((feed, seq), []):
                        if end_cycle + ARRIVAL_SLACK >= cycle or self.excused(feed, end_cycle, cycle):
                            continue
                        if source == "answer" and not counters["DECIDE_NO_CELLS"]:
                            over_answer += 1
                            if over_answer <= 10:
                                bench.error(f"feed {feed}: gap marker in cycle {cycle} covers message {seq}, which "
                                            f"the server's answer brought good in cycle {end_cycle}")
                        elif source != "answer" and not dropped_good:
                            over_line += 1
                            if over_line <= 10:
                                bench.error(f"feed {feed}: gap marker in cycle {cycle} covers message {seq}, which "
                                            f"line {line} brought good in cycle {end_cycle}")
                        break

        # Requests for what came good well before them, unless a copy was dropped on purpose
        if not dropped_good:
            for request in bench.requests:
                feed = bench.exchange.feed_by_session(request["session"])
                if feed is None:
                    continue
                for end_cycle, source, line in copies.get((feed.index, request["seq"]), []):
                    if end_cycle + ARRIVAL_SLACK < request["cycle"] and not self.excused(feed.index, end_cycle,
                                                                                         request["cycle"]):
                        bench.error(f"request in cycle {request['cycle']} for {request['seq']}+{request['count']} "
                                    f"of feed {feed.index}: line {line} brought it good in cycle {end_cycle}")
                        break
        summary["copies_after_ends"] = self.copies_after_ends()
        if not counters["DECIDE_NO_CELLS"]:
            last_tries = self.check_requested()
            summary["below_ends_checked"], summary["below_ends_excused"] = self.check_below_ends(last_tries)
        self.check_retries()
        self.check_cancels()
        for jumps in board.jumps_left.values():
            for jump in jumps:
                if jump.strict and jump.value is None:
                    bench.log.info("LEARN in cycle %d was not seen as a jump (candidates %s)", jump.cycle,
                                   sorted(jump.candidates)[:5])
        return summary

    async def registers(self, feeds, counters):
        """Counters, interrupt causes, store and feed state against the stream, the lines and the model."""
        bench = self.bench
        board = self.board
        stress = self.stress
        assembler = board.assembler

        def equal(name, value, wanted):
            if value != wanted:
                bench.error(f"{name} is {value}, {wanted} expected")

        def within(name, value, low, high):
            if not low <= value <= high:
                bench.error(f"{name} is {value}, {low} to {high} expected")

        items = assembler.items
        markers = sum(item.kind == KIND_GAP for item in items)
        ends = sum(item.kind == KIND_END for item in items)
        cancels = sum(packet.bad for packet in assembler.packets) + assembler.empty_bad_ends
        packets = len(assembler.packets) + assembler.empty_bad_ends

        # A message group that ends in an empty transfer with packet_bad is either a message cut short or
        # an empty message that closes a bad packet, and the register map does not say whether
        # OUT_MESSAGE counts the first, so such groups give a range.
        whole = cut = 0
        group = []
        for transfer in bench.stream.transfers:
            group.append(transfer)
            if not transfer.last:
                continue
            if group[0].kind == KIND_MESSAGE:
                if transfer.keep == 0 and transfer.packet_bad:
                    cut += 1
                else:
                    whole += 1
            group = []
        within("OUT_MESSAGE", counters["OUT_MESSAGE"], whole, whole + cut)
        equal("OUT_GAP_MARKER", counters["OUT_GAP_MARKER"], markers)
        equal("OUT_CANCEL", counters["OUT_CANCEL"], cancels)
        equal("OUT_MALFORMED", counters["OUT_MALFORMED"], 0)
        equal("HOST_TX_DROP", counters["HOST_TX_DROP"], 0)
        equal("DECIDE_REQUEST", counters["DECIDE_REQUEST"], len(bench.requests))
        within("DECIDE_GAP_LOST", counters["DECIDE_GAP_LOST"], markers,
               markers + sum(command.kind in CLOSING_KINDS for command in stress.commands))
        equal("DECIDE_BAD_PACKET", counters["DECIDE_BAD_PACKET"], cancels)
        equal("DECIDE_SESSION_END", counters["DECIDE_SESSION_END"], ends)
        within("DECIDE_STANDBY_USED", counters["DECIDE_STANDBY_USED"], 0, counters["DECIDE_BAD_PACKET"])
        within("DECIDE_CUT", counters["DECIDE_CUT"], cancels, packets)
        within("DECIDE_HEARTBEAT", counters["DECIDE_HEARTBEAT"], 0, stress.heartbeat_copies)
        # Every gap is closed by now. A host command closes one without a marker and drops the feed's
        # markers that wait for the output, and the register map does not say whether such a gap counts
        # as filled, so each command that can do so widens the range by one.
        closing = sum(command.kind in CLOSING_KINDS for command in stress.commands)
        closed = counters["DECIDE_GAP_FILLED"] + counters["DECIDE_GAP_LOST"]
        within("DECIDE_GAP_OPEN", counters["DECIDE_GAP_OPEN"], closed, closed + closing)
        # A packet of an ended or disabled feed counts once, so the copies that arrived in those states
        # bound DECIDE_DISABLED, and every good heartbeat counts there or in DECIDE_HEARTBEAT.
        sure, maybe, heartbeats = self.disabled_bounds(refused=counters["DECIDE_NO_CELLS"] > 0)
        disabled = counters["DECIDE_DISABLED"]
        self.disabled_figures = dict(value=disabled, low=len(sure), high=len(maybe),
                                     with_heartbeats=len(sure | heartbeats), heartbeats=counters["DECIDE_HEARTBEAT"])
        bench.log.info("DECIDE_DISABLED %d, %d to %d expected; with DECIDE_HEARTBEAT %d, at least %d expected",
                       disabled, len(sure), len(maybe), disabled + counters["DECIDE_HEARTBEAT"],
                       len(sure | heartbeats))
        if not any(command.kind == "disable" for command in stress.commands) and not stress.ended:
            equal("DECIDE_DISABLED", disabled, 0)
        within("DECIDE_DISABLED", disabled, len(sure), len(maybe))
        if disabled + counters["DECIDE_HEARTBEAT"] < len(sure | heartbeats):
            bench.error(f"DECIDE_DISABLED {disabled} and DECIDE_HEARTBEAT {counters['DECIDE_HEARTBEAT']} count "
                        f"fewer than the {len(heartbeats)} good heartbeat copies and the other "
                        f"{len(sure - heartbeats)} packets of ended or disabled feeds")

        fcs_frames = 0
        for line in range(LINES):
            line_counters = await bench.line_counters(line)
            sent = [record for record in bench.drivers[line].sent if record.end_cycle is not None]
            good = sum(record.fate in ("good", "udp") for record in sent)
            fcs = sum(record.fate == "fcs" for record in sent)
            udp = sum(record.fate == "udp" for record in sent)
            requests = sum(request["line"] == line for request in bench.requests)
            fcs_frames += fcs
            name = "AB"[line]
            equal(f"MAC_RX_GOOD {name}", line_counters["MAC_RX_GOOD"], good)
            equal(f"MAC_RX_CRC_ERROR {name}", line_counters["MAC_RX_CRC_ERROR"], fcs)
            for zero in ("MAC_RX_RUNT", "MAC_RX_OVERSIZE", "MAC_RX_CODE_ERROR", "PARSE_TO_HOST", "HOST_RX_DROP",
                         "TX_HOST_FRAME", "TX_FAULT_FLUSH", "PCS_ERRORED_BLOCK", "PCS_HI_BER", "PCS_LOCK_LOST",
                         "PCS_RX_LOCAL_FAULT"):
                equal(f"{zero} {name}", line_counters[zero], 0)
            equal(f"TX_REQUEST_FRAME {name}", line_counters["TX_REQUEST_FRAME"], requests)
            within(f"PARSE_FEED_PACKET {name}", line_counters["PARSE_FEED_PACKET"], good, good + fcs)
            within(f"PARSE_UDP_CHECKSUM_ERROR {name}", line_counters["PARSE_UDP_CHECKSUM_ERROR"], udp, udp + fcs)
            within(f"PARSE_IP_CHECKSUM_ERROR {name}", line_counters["PARSE_IP_CHECKSUM_ERROR"], 0, fcs)
            within(f"PARSE_LENGTH_ERROR {name}", line_counters["PARSE_LENGTH_ERROR"], 0, fcs)
        within("DECIDE_SESSION_MISMATCH", counters["DECIDE_SESSION_MISMATCH"], 0, fcs_frames)

        # Interrupt causes that follow a counter
        status = await bench.read(regs.IRQ_STATUS)
        for bit, name in ((regs.IRQ_GAP_LOST, "DECIDE_GAP_LOST"), (regs.IRQ_SESSION_END, "DECIDE_SESSION_END"),
                          (regs.IRQ_STORE_FULL, "DECIDE_NO_CELLS"), (regs.IRQ_MALFORMED, "OUT_MALFORMED"),
                          (regs.IRQ_SESSION_MISMATCH, "DECIDE_SESSION_MISMATCH")):
            if bool(status & bit) != bool(counters[name]):
                bench.error(f"IRQ_STATUS {status:#x} bit {bit:#x} with {name} {counters[name]}")
        if status & regs.IRQ_HOST_RX_DROP:
            bench.error(f"IRQ_STATUS {status:#x} shows HOST_RX_DROP")
        for mask in (status & -status, ~status & 0xFF, 0xFF):
            await bench.write(regs.IRQ_MASK, mask)
            await bench.cycles(3)
            if bench.irq_level != bool(status & mask):
                bench.error(f"feed_host_irq is {bench.irq_level} with IRQ_STATUS {status:#x} and IRQ_MASK {mask:#x}")
        await bench.write(regs.IRQ_MASK, 0)
        mismatch = await bench.read(regs.SESSION_MISMATCH)
        if bool(mismatch) != bool(counters["DECIDE_SESSION_MISMATCH"]):
            bench.error(f"SESSION_MISMATCH {mismatch:#x} with DECIDE_SESSION_MISMATCH "
                        f"{counters['DECIDE_SESSION_MISMATCH']}")

        # Store and feed state
        free = await bench.read(regs.STORE_FREE)
        equal("STORE_FREE", free, 512)
        states = {}
        for feed in feeds:
            state, expected = await bench.feed_state(feed)
            cells = await bench.read(regs.feed_register("CELLS", feed))
            states[feed] = (hex(state), expected, cells)
            equal(f"FEED_CELLS of feed {feed}", cells, 0)
            exchange = bench.exchange.feeds[feed]
            if feed in stress.ended:
                equal(f"FEED_STATE of ended feed {feed}", state, regs.STATE_ENDED)
                equal(f"FEED_EXPECTED of ended feed {feed}", expected, exchange.end_seq)
            else:
                equal(f"FEED_STATE of feed {feed}", state, regs.STATE_ENABLED)
                equal(f"FEED_EXPECTED of feed {feed}", expected, exchange.next_seq)
        return states


def scaled(segments):
    return max(2, int(segments * float(os.environ.get("GFT_TEST_SCALE", "1.0"))))


def stress_seed(seed):
    """The test's fixed seed, moved by GFT_STRESS_SEED_OFFSET for runs outside CI that look for new cases."""
    return seed + 1000 * int(os.environ.get("GFT_STRESS_SEED_OFFSET", "0"))


async def stress_setup(dut, name, speed_25g, seed, watchdog, quota=QUOTA, vlan=None, request_line=0,
                       request_max=None):
    bench, board = await setup(dut, name, speed_25g, seed=seed, watchdog=watchdog, vlan=vlan,
                               bring_up=dict(tick_period=FAST_TICK, gap_wait=GAP_WAIT, request_wait=REQUEST_WAIT,
                                             tries=TRIES, quota=quota, request_line=request_line,
                                             request_max=request_max))
    return bench, board


async def finish_stress(stress, end_open=False):
    """The end checks; returns the summary and the counters."""
    bench = stress.bench
    check = StressCheck(stress)
    counters = await bench.counters()
    feeds = [feed.index for feed in bench.exchange.feeds]
    summary = check.check(feeds, counters, end_open=end_open)
    states = await check.registers(feeds, counters)
    summary["disabled_bounds"] = check.disabled_figures
    summary["counters"] = {name: value for name, value in counters.items() if value}
    summary["feed_state"] = states
    summary["commands"] = collections.Counter(command.kind for command in stress.commands)
    summary["ends_behind"] = stress.end_plans
    summary["segments"] = len(stress.segments)
    summary["stalls"] = bench.stream.stalls
    bench.record(summary=summary, cycles=bench.cycle)
    if os.environ.get("GFT_STRESS_DUMP"):
        dump(stress, os.environ["GFT_STRESS_DUMP"].replace(".json", f"_{bench.name}.json"))
    return summary, counters


def dump(stress, path):
    """Stream, copies, requests and commands of a run as JSON, for reducing a failure to a short case."""
    board = stress.board
    bench = stress.bench
    items = [dict(kind=item.kind, feed=item.feed, seq=item.seq, count=item.count, first=item.first_cycle,
                  cycle=item.cycle, packet=item.packet, size=len(item.data)) for item in board.assembler.items]
    packets = [dict(index=packet.index, feed=packet.feed, bad=packet.bad, start=packet.start_cycle,
                    end=packet.end_cycle) for packet in board.assembler.packets]
    copies = [dict(line=record.line, feed=record.packet.feed, seq=record.packet.seq, last=record.packet.last,
                   end_packet=record.packet.end, sizes=[len(message) for message in record.packet.messages],
                   source=record.source, fate=record.fate, start=record.start_cycle,
                   first_block=record.block_cycles[0] if record.block_cycles else None, end=record.end_cycle)
              for record in board.records() if record.packet is not None]
    commands = [dict(feed=command.feed, kind=command.kind, issued=command.issued, applied=command.applied,
                     value=command.value) for command in stress.commands]
    requests = [dict(line=request["line"], cycle=request["cycle"], seq=request["seq"], count=request["count"],
                     session=request["session"].decode()) for request in bench.requests]
    with open(path, "w") as output:
        json.dump(dict(items=items, packets=packets, copies=copies, commands=commands, requests=requests), output)


def new_board(bench):
    """A fresh scoreboard after a reset, with the line records and requests of before it dropped."""
    bench.stream.transfers.clear()
    board = Scoreboard(bench)
    bench.stream.on_transfer[:] = [board.assembler.push]
    for driver in bench.drivers:
        driver.sent.clear()
    bench.requests.clear()
    bench.server.requests.clear()
    bench.server.answers.clear()
    return board


__all__ = ["Stress", "StressCheck", "stress_setup", "finish_stress", "new_board", "scaled", "stress_seed", "CheckError"]
