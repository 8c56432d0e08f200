"""Feed rules of the decision unit as a transaction model, and the port layouts."""

from collections import deque
from dataclasses import dataclass, field

FEEDS = 8
LINES = 2
SEQ_MASK = (1 << 64) - 1

DROP, CUT, STORE = 0, 1, 2
DATA, HEARTBEAT, END = 0, 1, 2
GAP_NONE, GAP_WAIT, GAP_REQUEST = 0, 1, 2
OUT_CUT, OUT_CHAIN, OUT_GAP, OUT_END = 0, 1, 2, 3
LINK, FREE = 0, 1
CMD_NONE, CMD_ENABLE, CMD_DISABLE, CMD_SET_EXPECTED, CMD_LEARN = 0, 1, 2, 3, 4


class Layout:
    """A packed struct, first field in the top bits."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        values = {}
        shift = self.width
        for name, width in self.fields:
            shift -= width
            values[name] = (word >> shift) & ((1 << width) - 1)
        return values


ROUTE_REQ = Layout(("valid", 1), ("feed", 3), ("answer", 1), ("session_ok", 1), ("kind", 2),
                   ("seq", 64), ("count", 16), ("length", 11))
ROUTE = Layout(("valid", 1), ("route", 2))
VERDICT = Layout(("valid", 1), ("good", 1))
ALLOC_REQ = Layout(("valid", 1), ("line", 1), ("feed", 3), ("cells", 4), ("covers_expected", 1))
ALLOC = Layout(("valid", 1), ("grant", 1), ("refuse_quota", 1), ("refuse_full", 1))
STORED = Layout(("valid", 1), ("line", 1), ("good", 1), ("head", 9), ("tail", 9), ("cells", 4))
CHAIN = Layout(("valid", 1), ("op", 1), ("feed", 3), ("first_cell", 9), ("last_cell", 9),
               ("cells", 10))
OUT_CMD = Layout(("valid", 1), ("op", 2), ("line", 1), ("feed", 3), ("seq", 64), ("count", 64),
                 ("head", 9), ("tail", 9), ("cells", 10), ("words", 9))
OUT_STATUS = Layout(("cut_ready", 1), ("fifo_free", 9))
OUT_FLUSH = Layout(("valid", 1), ("feed", 3), ("queued", 3))
OUT_RESUME = Layout(("valid", 1), ("feed", 3), ("seq", 64))
REQUEST = Layout(("valid", 1), ("feed", 3), ("seq", 64), ("count", 16), ("attempt", 4))
HOST_CMD = Layout(("valid", 1), ("cmd", 3), ("feed", 3), ("value", 64))
STATE = Layout(("mismatch", 1), ("enabled", 1), ("ended", 1), ("learning", 1),
               ("command_pending", 1), ("in_flight", 1), ("front", 1), ("held", 1),
               ("standby", 1), ("gap", 2), ("tries", 4), ("expected", 64), ("gap_end", 64))
EVENT_NAMES = (
    "decide_cut", "decide_store", "decide_duplicate", "decide_no_cells", "decide_disabled",
    "decide_session_mismatch", "decide_session_end", "decide_heartbeat", "decide_bad_packet",
    "decide_standby_used", "decide_not_adjacent", "decide_chain_join", "decide_gap_open",
    "decide_gap_filled", "decide_gap_lost", "decide_request", "out_message", "out_cancel",
    "out_malformed", "out_gap_marker", "host_tx_drop",
)
EVENTS = Layout(*((name, 1) for name in EVENT_NAMES))
CFG = Layout(("local_mac", 48), ("local_ip", 32), ("local_port", 16), ("server_mac", 48),
             ("server_ip", 32), ("server_port", 16), ("vlan_enable", 1), ("vlan_id", 12),
             ("request_line", 1), ("request_max", 16), ("request_tries", 4), ("gap_wait", 16),
             ("request_wait", 16), ("tick_period", 16))


def words_for(length):
    return (length + 7) // 8


def cells_for(length):
    return (length + 127) // 128


@dataclass
class Chain:
    """Packets of a chain, by their head cells, with the range they cover."""
    packets: list
    start: int
    end: int


@dataclass
class Feed:
    enabled: bool = False
    ended: bool = False
    learning: bool = False
    end_due: bool = False
    expected: int = 1
    claim_end: int = 1
    in_flight: bool = False
    front: Chain = None
    held: Chain = None
    standby: Chain = None
    gap: int = GAP_NONE
    gap_end: int = 0
    tries: int = 0
    heartbeat_end: int = 0


@dataclass
class Record:
    feed: int
    seq: int
    end: int
    kind: int
    route: int = DROP
    ignore: bool = False


@dataclass
class Outputs:
    """What the model expects the unit to give for one event."""
    route: int = None
    alloc: bool = False
    covers_expected: bool = None
    out: list = field(default_factory=list)
    freed: list = field(default_factory=list)
    requests: list = field(default_factory=list)


class RuleModel:
    """The feed state of every feed, with events applied one at a time."""

    def __init__(self, request_max=1000, request_tries=3):
        self.feeds = [Feed() for _ in range(FEEDS)]
        self.records = [None] * LINES
        # STORE packets of each line from their verdict to their stored pulse, oldest first
        self.store_records = [deque() for _ in range(LINES)]
        self.request_max = request_max
        self.request_tries = request_tries
        self.counts = dict.fromkeys(EVENT_NAMES, 0)
        self.lost_pending = [False] * FEEDS

    def count(self, name):
        self.counts[name] += 1

    # Route request, before the store's answer
    def route(self, line, feed, seq, count, kind=DATA, session_ok=True, cut_ready=True):
        state = self.feeds[feed]
        end = seq + count
        record = Record(feed, seq, end, kind)
        self.records[line] = record
        result = Outputs(route=DROP)
        if not session_ok:
            record.ignore = True
            self.count("decide_session_mismatch")
            return result
        # Until its marker is sent an ended feed takes data packets below the end, unless it
        # could still learn from them
        end_taken = (state.end_due and not (state.learning and not state.in_flight)
                     and kind == DATA and end <= state.heartbeat_end)
        if not state.enabled or (state.ended and not end_taken):
            record.ignore = True
            self.count("decide_disabled")
            return result
        if kind != DATA:
            return result
        learn = state.learning and not state.in_flight
        if learn:
            state.expected = state.claim_end = seq
        duplicate = not learn and (
            end <= state.expected
            or (state.front is not None and end <= state.front.end)
            or (state.held is not None and state.held.start <= seq and end <= state.held.end))
        if duplicate:
            self.count("decide_duplicate")
            return result
        if (not state.in_flight and state.front is None and state.standby is None
                and seq <= state.claim_end < end and cut_ready):
            result.route = CUT
            result.out.append((OUT_CUT, feed, state.claim_end))
            state.in_flight = True
            state.claim_end = end
            record.route = CUT
            self.count("decide_cut")
            return result
        result.route = None
        result.alloc = True
        state.learning = False
        result.covers_expected = learn or seq <= state.expected < end
        record.route = STORE
        record.lose = not learn and (state.gap != GAP_NONE or seq > state.expected)
        return result

    # The store's answer to a STORE route
    def alloc_answer(self, line, grant, reserve_only=False):
        record = self.records[line]
        result = Outputs(route=STORE if grant else DROP)
        if grant:
            self.count("decide_store")
            return result
        record.route = DROP
        self.count("decide_no_cells")

        # The reserve is there for the packet that fills the gap, so a refusal
        # that only keeps it declares nothing
        if record.lose and not reserve_only:
            self.lost_pending[record.feed] = True
            self.after(record.feed, result)
        return result

    def verdict(self, line, good):
        record = self.records[line]
        self.records[line] = None
        result = Outputs()
        state = self.feeds[record.feed]
        if record.route == STORE:
            self.store_records[line].append(record)
            return result
        if record.route == CUT:
            state.in_flight = False
            if good:
                state.expected = state.claim_end
                self.progress(state, state.claim_end, result)
                if state.standby is not None:
                    result.freed.append(state.standby)
                    state.standby = None
                front_kept = state.front is not None and state.front.end > state.claim_end
                if state.front is not None and not front_kept:
                    result.freed.append(state.front)
                    state.front = None
                if state.held is not None and state.held.end <= state.claim_end:
                    result.freed.append(state.held)
                    state.held = None
                elif state.held is not None and state.held.start <= state.claim_end and not front_kept:
                    state.front, state.held = state.held, None
            else:
                state.claim_end = state.expected
                self.count("decide_bad_packet")
                if state.standby is not None:
                    if state.front is None:
                        state.front = state.standby
                        self.count("decide_standby_used")
                        self.join(state)
                    else:
                        result.freed.append(state.standby)
                    state.standby = None
            self.after(record.feed, result)
            return result
        if record.kind == DATA or record.ignore or not good:
            return result
        # Routed while the feed took packets, judged after it stopped
        if not state.enabled or state.ended:
            self.count("decide_disabled")
            return result
        if record.kind == HEARTBEAT:
            self.count("decide_heartbeat")
            state.heartbeat_end = max(state.heartbeat_end, record.seq)
            if record.seq > state.expected and state.held is None and state.gap != GAP_NONE:
                state.gap_end = max(state.gap_end, record.seq)
        else:
            # The end's sequence number waits in heartbeat_end until its marker is out
            self.count("decide_session_end")
            state.ended = state.end_due = True
            state.heartbeat_end = record.seq
            if state.gap != GAP_NONE:
                state.gap_end = record.seq
        self.after(record.feed, result)
        return result

    def stored(self, line, head, good):
        record = self.store_records[line].popleft()
        result = Outputs()
        if not good:
            return result
        state = self.feeds[record.feed]
        seq, end = record.seq, record.end
        packet = Chain([head], seq, end)
        if state.learning:
            result.freed.append(packet)
        elif not state.enabled or (state.ended and (not state.end_due or end > state.heartbeat_end)):
            result.freed.append(packet)
            self.count("decide_disabled")
        elif (end <= state.expected
              or (state.front is not None and end <= state.front.end)
              or (state.held is not None and state.held.start <= seq and end <= state.held.end)):
            result.freed.append(packet)
            self.count("decide_duplicate")
        elif state.in_flight and state.expected < end <= state.claim_end and seq <= state.expected:
            if state.standby is None:
                state.standby = packet
            else:
                result.freed.append(packet)
        elif state.in_flight and state.expected < end <= state.claim_end:
            result.freed.append(packet)
            self.count("decide_not_adjacent")
        elif state.front is not None and seq <= state.front.end < end:
            state.front = Chain(state.front.packets + [head], state.front.start, end)
            self.join(state)
        elif state.front is None and seq <= state.expected < end:
            state.front = packet
            self.join(state)
        elif seq > state.expected and (state.front is None or seq > state.front.end):
            held = state.held
            if held is None:
                state.held = packet
            elif seq < held.start <= end:
                state.held = Chain([head] + held.packets, seq, max(held.end, end))
            elif held.start <= seq <= held.end < end:
                state.held = Chain(held.packets + [head], held.start, end)
            else:
                result.freed.append(packet)
                self.count("decide_not_adjacent")
        else:
            result.freed.append(packet)
            self.count("decide_not_adjacent")
        self.after(record.feed, result)
        return result

    def join(self, state):
        if state.front is not None and state.held is not None and state.held.start <= state.front.end:
            state.front = Chain(state.front.packets + state.held.packets, state.front.start,
                                max(state.front.end, state.held.end))
            state.held = None
            self.count("decide_chain_join")

    def progress(self, state, new_expected, result):
        state.learning = False
        if state.gap != GAP_NONE:
            state.tries = 0
            if state.gap_end <= new_expected:
                state.gap = GAP_NONE
                self.count("decide_gap_filled")
            else:
                state.gap = GAP_WAIT

    def after(self, feed, result):
        """Gap bookkeeping and delivery that follow every decision."""
        state = self.feeds[feed]
        if state.held is not None and state.gap != GAP_NONE:
            state.gap_end = state.held.start
        # A heartbeat seen above expected is remembered until the feed gets there.
        # A learning feed owes nothing below a session end.
        above = state.heartbeat_end > state.expected and not (state.end_due and state.learning)
        if (state.gap == GAP_NONE and state.front is None and not state.in_flight
                and (state.held is not None or above)):
            end = state.held.start if state.held is not None else state.heartbeat_end
            state.gap, state.gap_end, state.tries = GAP_WAIT, end, 0
            self.count("decide_gap_open")
        if self.lost_pending[feed] and not state.in_flight and state.front is None:
            self.lost_pending[feed] = False
            if state.gap != GAP_NONE:
                self.declare_lost(feed, result)
        if state.front is not None and not state.in_flight:
            result.out.append((OUT_CHAIN, feed, state.expected))
            new_expected = state.front.end
            state.front = None
            state.expected = state.claim_end = new_expected
            self.progress(state, new_expected, result)
            self.after(feed, result)
        elif state.end_due and not state.in_flight and state.front is None:
            self.end_marker(feed, result)

    def end_marker(self, feed, result):
        """The session-end marker, once nothing below the end is missing. A gap below the end
        waits and is requested by the timer like any other."""
        state = self.feeds[feed]
        end = state.heartbeat_end
        if state.held is None and (state.learning or end <= state.expected):
            result.out.append((OUT_END, feed, end))
            state.end_due = False
            state.gap, state.tries, state.heartbeat_end = GAP_NONE, 0, 0

    def declare_lost(self, feed, result):
        state = self.feeds[feed]
        result.out.append((OUT_GAP, feed, state.expected, state.gap_end - state.expected))
        state.expected = state.claim_end = state.gap_end
        state.gap, state.tries, state.learning = GAP_NONE, 0, False
        self.count("decide_gap_lost")
        if state.held is not None:
            state.front, state.held = state.held, None

    def timer(self, feed):
        """One expiry of the feed's gap timer."""
        state = self.feeds[feed]
        result = Outputs()
        if state.gap == GAP_NONE or state.in_flight or state.front is not None:
            return result
        if (state.gap == GAP_WAIT and self.request_tries > 0) or (
                state.gap == GAP_REQUEST and state.tries < self.request_tries):
            attempt = 0 if state.gap == GAP_WAIT else state.tries
            count = min(state.gap_end - state.expected, self.request_max)
            result.requests.append((feed, state.expected, count, attempt))
            state.tries = 1 if state.gap == GAP_WAIT else state.tries + 1
            state.gap = GAP_REQUEST
            self.count("decide_request")
        else:
            self.declare_lost(feed, result)
        self.after(feed, result)
        return result

    def host(self, feed, cmd, value=0):
        state = self.feeds[feed]
        result = Outputs()
        if cmd == CMD_ENABLE:
            state.enabled, state.ended = True, False
        else:
            for chain in (state.front, state.held, state.standby):
                if chain is not None:
                    result.freed.append(chain)
            state.front = state.held = state.standby = None
            state.gap, state.tries, state.heartbeat_end = GAP_NONE, 0, 0
            if cmd == CMD_DISABLE:
                state.enabled = False
            elif cmd == CMD_SET_EXPECTED:
                state.expected = state.claim_end = value
                state.learning = False
            elif cmd == CMD_LEARN:
                state.learning = True
        self.after(feed, result)
        return result

    def readback(self, feed):
        state = self.feeds[feed]
        return dict(enabled=int(state.enabled and (not state.ended or state.end_due)),
                    ended=int(state.ended),
                    learning=int(state.learning), in_flight=int(state.in_flight),
                    front=int(state.front is not None), held=int(state.held is not None),
                    standby=int(state.standby is not None), gap=state.gap,
                    tries=state.tries, expected=state.expected)
