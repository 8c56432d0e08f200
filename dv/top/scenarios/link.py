"""Link-level stimulus and watches: fault ordered sets, the transmit line's block kinds and payload words."""

from env import pcs
from env import regmap as rm

FAULT_DATA = {"local": (0, 0, 1), "remote": (0, 0, 2)}
# cycles from a fault's change in STATUS to the transmitter's reaction
REACTION = 16


def fault_column(kind):
    """An ordered-set column of local or remote fault (sequence 0x9C with data 0x00, 0x00, 0x01 or 0x02)."""
    return [pcs.XG_SEQ, *FAULT_DATA[kind]] + [pcs.XG_IDLE] * 4, 0xF1


def send_fault_sets(tb, kind, count, spacing=0):
    """Queue count fault ordered sets, each followed by spacing idle columns."""
    for _ in range(count):
        tb.rx_columns.append(fault_column(kind))
        tb.rx_columns.extend([pcs.idle_column()] * spacing)


def data_column(seed=0):
    return [(seed * 37 + lane * 11) & 0xFF for lane in range(8)], 0


def start_column():
    """A start block with preamble bytes after the start character."""
    return [pcs.XG_START] + [0x55] * 7, 0x01


class TxWatch:
    """Notes the kind of every block the engine transmits, from the far-end decoder."""

    def __init__(self, tb):
        self.tb = tb
        self.blocks = []  # (take cycle, kind, fault)
        tb.on_tx_block.append(self._block)

    def _block(self, index, column, cycle):
        self.blocks.append((cycle, column.kind, column.fault))

    def between(self, first, last):
        return [b for b in self.blocks if first <= b[0] <= last]

    def fault_sets(self, kind, since=0):
        return [cycle for cycle, _, fault in self.blocks if fault == kind and cycle >= since]

    def starts(self, since=0):
        return [cycle for cycle, block_kind, _ in self.blocks if block_kind == "S" and cycle >= since]


class PayloadWords:
    """Notes every word the strategy takes from the payload stream, and can stop it after a packet."""

    def __init__(self, tb):
        self.tb = tb
        self.words = []  # (cycle, session, bytes, last)
        self.stop_after = None
        original = tb._payload_packet

        def packet(data, last, user):
            self.words.append((tb.cycle, user, len(data), bool(last)))
            original(data, last, user)
            if last and self.stop_after is not None and len(tb.payload_packets) >= self.stop_after:
                # Drop tready before the next cycle is driven, so that no word of the next packet moves.
                tb.payload_ready = 0.0
                self.stop_after = None

        tb._payload_packet = packet

    def taken(self, session, until=None):
        return sum(n for cycle, user, n, _ in self.words if user == session and (until is None or cycle <= until))

    def crossing(self, session, amount, since=0):
        """Cycle of the word with which the bytes taken by session since cycle since reach amount."""
        total = 0
        for cycle, user, n, _ in self.words:
            if user != session or cycle < since:
                continue
            total += n
            if total >= amount:
                return cycle
        return None

    async def drain_packets(self, count, limit=20000):
        """Let the strategy take count more packets, then stop."""
        target = len(self.tb.payload_packets) + count
        self.stop_after = target
        self.tb.payload_ready = 1.0
        await self.tb.until(lambda: len(self.tb.payload_packets) >= target, limit, f"{count} payload packets taken")


async def status_until(tb, mask, value, limit=20000):
    """Poll STATUS until its masked bits read value; returns the cycle of that read's return."""
    await tb.poll(rm.STATUS, mask, value, limit=limit)
    return tb.cycle


async def session_quiet(tb, index, limit=20000):
    """Wait until the engine has acknowledged everything the peer sent on session index."""
    peer = tb.peer.sessions[index]
    await tb.until(lambda: peer.last_engine_ack == peer.snd_nxt, limit, f"session {index}: ACK of all peer data")


# Registers added with the Clause 49 receive work, kept here until the shared map has them
RX_LOCAL_FAULT = getattr(rm, "RX_LOCAL_FAULT", 1 << 6)
COUNT_HIGH_BASE = 0x0060
HIGH_COUNTERS = ["pcs_illegal_sequence", "pcs_hi_ber", "pcs_rx_local_fault"]


def counter_address(name):
    if name in rm.COUNTERS:
        return rm.count(name)
    return COUNT_HIGH_BASE + 4 * HIGH_COUNTERS.index(name)


async def counters(tb, names):
    return {name: await tb.read(counter_address(name)) for name in names}


async def counter_deltas(tb, before):
    after = await counters(tb, list(before))
    return {name: (after[name] - before[name]) & 0xFFFFFFFF for name in before}


async def status_edge(tb, mask, value, limit=20000):
    """Poll STATUS until its masked bits read value.

    Returns the cycle in which the last read that did not match was asked and the cycle in which
    the first matching read was asked, so the change lies between them (give or take the read latency).
    """
    start = tb.cycle
    before = None
    while tb.cycle - start < limit:
        asked = tb.cycle
        data = await tb.read(rm.STATUS)
        if data & mask == value:
            return before, asked
        before = asked
    raise AssertionError(f"STATUS & {mask:#x} never became {value:#x} in {limit} cycles")


async def column_status_cycle(tb, index, limit=20000):
    """Cycle in which a fault decided by a column of receive block index changes in STATUS.

    That is u + 3, with u the cycle of the next valid block. It needs tb.rx_block_log.
    """
    await tb.until(lambda: len(tb.rx_block_log) > index + 1, limit, f"receive block {index + 1}")
    return tb.rx_block_log[index + 1][0] + 3


async def remote_fault(tb, label, sets=300):
    """The peer sends remote fault ordered sets. Needs tb.rx_block_log.

    Returns the last cycle a read saw the fault and the cycle in which it fell in STATUS, from the 128th
    column without a set, which is in the 64th block after the last set.
    """
    await tb.until(lambda: not tb.rx_columns, 5000, f"{label}: empty receive queue")
    last_set = len(tb.rx_block_log) + sets - 1
    send_fault_sets(tb, "remote", sets)
    await tb.poll(rm.STATUS, rm.REMOTE_FAULT, rm.REMOTE_FAULT, limit=2000)
    tb.model.link_fault = True
    last_fault, _ = await status_edge(tb, rm.REMOTE_FAULT | rm.LOCAL_FAULT, 0, limit=20000)
    tb.model.link_fault = False
    fell = await column_status_cycle(tb, last_set + 64)
    return last_fault, fell


def max_frame_cycles(tb):
    """Cycles of one longest frame (1,522 bytes with preamble and minimum gap) at the line rate."""
    blocks = -(-(1522 + 8 + 12) // 8)
    return blocks if tb.speed_25g else -(-blocks * 5 // 2)
