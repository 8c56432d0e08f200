"""Receive state machine: illegal block sequences from the peer are counted and cut the frames they touch."""

import cocotb

from env import pcs
from env.frames import with_fcs
from env.tb import standard_setup
from scenarios.link import COUNT_HIGH_BASE, counter_deltas, counters, data_column
from scenarios.wire import RxWatch

IDLE = pcs.idle_column()
BAD_TYPE = pcs.SYNC_CTRL, 0x00  # block type 0x00 does not exist: a malformed E block
ERROR_CHARS = [pcs.XG_ERROR] * 8, 0xFF  # 0x1E block of error codes: an E block that is well formed


def next_state(state, kind, following):
    """Receive state machine of the specification; following is the type of the next block."""
    if kind == "T":
        kind = "T+" if following in ("S", "C") else "T-"
    if state in ("C", "T"):
        return {"C": "C", "S": "D"}.get(kind, "E")
    if state == "D":
        return {"D": "D", "T+": "T"}.get(kind, "E")
    return {"C": "C", "D": "D", "T+": "T"}.get(kind, "E")


def expected_counts(kinds):
    """Blocks of type C, S, D or T replaced with error characters, and malformed E blocks."""
    state = "C"
    illegal = malformed = 0
    for index, kind in enumerate(kinds):
        following = kinds[index + 1] if index + 1 < len(kinds) else "C"
        state = next_state(state, kind[0], following[0])
        if state == "E" and kind in ("C", "S", "D", "T"):
            illegal += 1
        if kind == "Em":
            malformed += 1
    return illegal, malformed


def cover_kinds(tb, kinds):
    """Count the rows of the state table and the block pairs that the line went through."""
    state = "C"
    rows = set()
    for index, kind in enumerate(kinds):
        following = kinds[index + 1] if index + 1 < len(kinds) else "C"
        rows.add(state)
        if kind == "T" and following[0] in ("D", "E", "T"):
            tb.cover(f"T followed by {following[0]}")
        if kind == "E":
            tb.cover("well-formed E block")
        if kind == "Em":
            tb.cover("malformed E block")
        state = next_state(state, kind[0], following[0])
    if rows >= {"C", "D", "T", "E"}:
        tb.cover("every state-table row but INIT")


class Line:
    """Columns for the receive line, each with its block type."""

    def __init__(self):
        self.columns = []
        self.kinds = []

    def add(self, column, kind):
        self.columns.append(column)
        self.kinds.append(kind)

    def idles(self, count=3):
        for _ in range(count):
            self.add(IDLE, "C")

    def frame(self, frame, upto=None):
        columns = pcs.frame_columns(with_fcs(frame))
        kinds = ["S"] + ["D"] * (len(columns) - 2) + ["T"]
        end = len(columns) if upto is None else upto
        for column, kind in zip(columns[:end], kinds[:end]):
            self.add(column, kind)

    def raw(self, block, kind):
        self.add(("raw", block), kind)


def build(tb, index):
    """The whole stimulus: good segments between every illegal case; returns the line and the good payloads."""
    peer = tb.peer
    line = Line()
    good = []
    cases = []

    def good_segment(number):
        payload = bytes((number * 41 + k) & 0xFF for k in range(90 + number))
        good.append(payload)
        line.frame(peer.send_data(index, payload))
        line.idles()

    def touched(number):
        # Same sequence number as the next good segment, so a touched frame taken by mistake shows in the stream.
        return peer.segment(index, flags="PA", payload=bytes([0xE0 + number]) * 120)

    def case(name):
        cases.append((name, len(line.kinds)))

    good_segment(0)
    case("data block between frames")
    line.add(data_column(1), "D")
    line.idles()
    good_segment(1)
    case("start inside a frame")
    line.frame(touched(1), upto=6)
    line.frame(touched(2))
    line.idles()
    good_segment(2)
    case("terminate followed by data")
    line.frame(touched(3))
    line.add(data_column(2), "D")
    line.idles()
    good_segment(3)
    case("terminate followed by a malformed block")
    line.frame(touched(4))
    line.raw(BAD_TYPE, "Em")
    line.idles()
    good_segment(4)
    case("start after an error block")
    line.frame(touched(5), upto=5)
    line.add(ERROR_CHARS, "E")
    line.frame(touched(6))
    line.idles()
    good_segment(5)
    case("malformed block between frames")
    line.raw(BAD_TYPE, "Em")
    line.idles()
    case("two data blocks between frames")
    line.add(data_column(3), "D")
    line.add(data_column(4), "D")
    line.idles()
    good_segment(6)
    case("terminate followed by a terminate")
    line.frame(touched(7))
    line.add(([pcs.XG_TERM] + [pcs.XG_IDLE] * 7, 0xFF), "T")
    line.idles()
    good_segment(7)
    line.idles(8)
    return line, good, cases


async def run(dut, speed_25g):
    name = f"rxpcs_sequence_{'25g' if speed_25g else '10g'}"
    tb = await standard_setup(dut, name, speed_25g=speed_25g, seed=71 if speed_25g else 72, rx_offset=0,
                              tick_period=256, watchdog=60_000)
    RxWatch(tb)
    names = ["pcs_illegal_sequence", "pcs_errored_block", "mac_rx_good", "pcs_lock_lost"]
    before = await counters(tb, names)
    line, good, cases = build(tb, 0)
    illegal, malformed = expected_counts(line.kinds)
    tb.rx_columns.extend(line.columns)
    await tb.until(lambda: not tb.rx_columns, 20000, "stimulus on the line")
    await tb.cycles(600)
    deltas = await counter_deltas(tb, before)
    expected = {"pcs_illegal_sequence": illegal, "pcs_errored_block": malformed, "mac_rx_good": len(good),
                "pcs_lock_lost": 0}
    for counter, value in expected.items():
        if deltas[counter] != value:
            tb.error(f"{counter} counted {deltas[counter]}, expected {value}")
    if all(deltas[counter] == expected[counter] for counter in ("pcs_illegal_sequence", "pcs_errored_block")):
        cover_kinds(tb, line.kinds)
    for number in range(35, 40):
        value = await tb.read(COUNT_HIGH_BASE + 4 * (number - 32))
        if value:
            tb.error(f"reserved counter {number} reads {value:#x}")
    stream = b"".join(d for u, d, _ in tb.payload_packets if u == 0)
    if stream != b"".join(good):
        lengths = [len(d) for u, d, _ in tb.payload_packets if u == 0]
        tb.error(f"payload stream holds segments of {lengths} bytes, expected the good ones of "
                 f"{[len(g) for g in good]} bytes")
    tb.record(counters=deltas, expected=expected, cases=[c for c, _ in cases])
    tb.finish()


@cocotb.test()
async def test_rxpcs_sequence_25g(dut):
    await run(dut, True)


@cocotb.test()
async def test_rxpcs_sequence_10g(dut):
    await run(dut, False)
