"""Unit tests of the feed handler registers against a model of the register map."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

from feed_map import (BY_NAME, CFG_FIELDS, CMD, CMD_FIELDS, COUNTERS, FEED_CFG_FIELDS, FEEDS,
                      H, IRQ_BITS, LINE_COUNTERS, LINK_FIELDS, REGISTERS, RO, RW, STATE_FIELDS,
                      W1C, CELLS_W, RegisterModel, pack, unpack, width)

LINES = 2
WATCHDOG_CYCLES = 200000
READ_LATENCY_MAX = 4       # cycles from the read address to the read data
EVENT_DELAY = 1            # an event counts and sets its interrupt one cycle after its pulse
OKAY = 0


def offset(name):
    return BY_NAME[name][0]


class Op:
    def __init__(self, kind, address, data=0, aw_delay=0, w_delay=0):
        self.kind = kind
        self.address = address
        self.data = data
        self.aw_delay = aw_delay
        self.w_delay = w_delay
        self.start = None
        self.aw_cycle = None
        self.w_cycle = None
        self.expected = None
        self.result = None
        self.done = None
        self.data_cycle = None


class AxiMaster:
    """AXI4-Lite master with one read and one write in flight and random response stalls."""

    def __init__(self, rng):
        self.rng = rng
        self.writes = deque()
        self.reads = deque()
        self.write = None
        self.read = None
        self.bready_rate = 1.0
        self.rready_rate = 1.0
        self.bready = 0
        self.rready = 0

    def idle(self):
        return not self.writes and not self.reads and self.write is None and self.read is None

    def drive(self, dut, cycle):
        if self.write is None and self.writes:
            self.write = self.writes.popleft()
            self.write.start = cycle
        if self.read is None and self.reads:
            self.read = self.reads.popleft()
            self.read.start = cycle
        op = self.write
        aw = op is not None and op.aw_cycle is None and cycle >= op.start + op.aw_delay
        w = op is not None and op.w_cycle is None and cycle >= op.start + op.w_delay
        dut.awvalid.value = int(aw)
        dut.wvalid.value = int(w)
        if op is not None:
            dut.awaddr.value = op.address
            dut.wdata.value = op.data
            dut.wstrb.value = self.rng.randrange(16)
        op = self.read
        ar = op is not None and op.aw_cycle is None and cycle >= op.start + op.aw_delay
        dut.arvalid.value = int(ar)
        if op is not None:
            dut.araddr.value = op.address
        self.bready = int(self.rng.random() < self.bready_rate)
        self.rready = int(self.rng.random() < self.rready_rate)
        dut.bready.value = self.bready
        dut.rready.value = self.rready

    def sample(self, dut, cycle):
        """Handshakes of this cycle; returns the finished operations."""
        finished = []
        op = self.write
        if op is not None:
            if int(dut.awvalid.value) and int(dut.awready.value):
                op.aw_cycle = cycle
            if int(dut.wvalid.value) and int(dut.wready.value):
                op.w_cycle = cycle
            if self.bready and int(dut.bvalid.value):
                assert op.aw_cycle is not None and op.w_cycle is not None, "early write response"
                assert int(dut.bresp.value) == OKAY
                op.done = cycle
                finished.append(op)
                self.write = None
        op = self.read
        if op is not None:
            if int(dut.arvalid.value) and int(dut.arready.value):
                op.aw_cycle = cycle
            if int(dut.rvalid.value) and op.data_cycle is None:
                assert op.aw_cycle is not None, "read data before its address"
                op.data_cycle = cycle
                assert cycle - op.aw_cycle <= READ_LATENCY_MAX, "read data too late"
            if self.rready and int(dut.rvalid.value):
                assert int(dut.rresp.value) == OKAY
                op.result = int(dut.rdata.value)
                op.done = cycle
                finished.append(op)
                self.read = None
        return finished


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.axi = AxiMaster(self.rng)
        self.cycle = 0
        self.clock_started = False
        self.skip_edge = False

        # Inputs, driven every cycle
        self.store_init = 1
        self.links = [0, 0]
        self.states = [dict.fromkeys((name for name, _ in STATE_FIELDS), 0) for _ in range(FEEDS)]
        self.free_cells = 0
        self.feed_cells = [0] * FEEDS
        self.cmd_ready_rate = 1.0
        self.event_rate = 0.0
        self.pending_events = deque()   # (cycle to apply, line events, events, mismatches)
        self.commands = []
        self.irq_history = deque([0, 0], maxlen=2)
        self.check_irq = True
        self.inject = {}                # cycle: (line events, events, mismatches)

    def zero_inputs(self):
        dut = self.dut
        for name in ("awvalid", "awaddr", "wvalid", "wdata", "wstrb", "bready", "arvalid",
                     "araddr", "rready", "link", "cmd_ready", "state", "free_cells",
                     "feed_cells", "line_events", "events", "init_done"):
            getattr(dut, name).value = 0

    async def reset(self, speed_25g=1, link=None, cycles=3):
        dut = self.dut
        if not self.clock_started:
            cocotb.start_soon(Clock(dut.clk, 2560, unit="ps").start())
            self.clock_started = True
        dut.rst_n.value = 0
        dut.cfg_speed_25g.value = speed_25g
        self.zero_inputs()
        if link is not None:
            self.links = list(link)
            dut.link.value = self.links[1] << 5 | self.links[0]
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await Timer(1, "ns")
            for name in ("awready", "wready", "arready", "bvalid", "rvalid", "irq"):
                assert not int(getattr(dut, name).value), f"{name} high in reset"
        self.model = RegisterModel(speed_25g)
        self.axi = AxiMaster(self.rng)
        self.pending_events.clear()
        self.irq_history = deque([0, 0], maxlen=2)
        self.since_reset = 0
        self.link_seen = None
        self.cmd_output = 0
        dut.rst_n.value = 1
        self.skip_edge = True

    def link_value(self, line):
        return pack(self.model.links[line], LINK_FIELDS)

    def irq_level(self):
        status = self.model.values["IRQ_STATUS"]
        return int(status & self.model.values["IRQ_MASK"] != 0)

    async def step(self):
        """One clock cycle of every model and the DUT."""
        dut = self.dut
        model = self.model
        if not self.skip_edge:
            await RisingEdge(dut.clk)
            await Timer(1, "ns")
        self.skip_edge = False
        self.cycle += 1
        self.since_reset += 1
        assert self.cycle < WATCHDOG_CYCLES, "cycle watchdog expired"

        # Registered outputs
        if self.check_irq:
            assert int(dut.irq.value) == self.irq_history[0], (
                f"irq {int(dut.irq.value)}, expected {self.irq_history[0]}")
        self.check_outputs()

        # Inputs of this cycle
        model.init_done = int(self.store_init and self.since_reset >= 2)
        for line in range(LINES):
            model.links[line] = unpack(self.links[line], LINK_FIELDS)
        dut.link.value = self.links[1] << 5 | self.links[0]
        dut.init_done.value = self.store_init
        dut.free_cells.value = self.free_cells
        model.free_cells = self.free_cells
        cells = 0
        for f in reversed(range(FEEDS)):
            cells = cells << CELLS_W | self.feed_cells[f]
        dut.feed_cells.value = cells
        model.feed_cells = list(self.feed_cells)
        injected_lines, injected_events, mismatches = self.inject.pop(self.cycle, ([0, 0], 0, 0))
        if self.event_rate and self.rng.random() < 0.05:
            mismatches |= 1 << self.rng.randrange(FEEDS)
        state = 0
        for f in reversed(range(FEEDS)):
            values = dict(self.states[f], mismatch=mismatches >> f & 1)
            state = state << width(STATE_FIELDS) | pack(values, STATE_FIELDS)
        dut.state.value = state
        for f in range(FEEDS):
            model.states[f] = dict(self.states[f])
        line_events = list(injected_lines)
        events = injected_events
        if self.event_rate:
            for line in range(LINES):
                for i in range(LINE_COUNTERS):
                    if self.rng.random() < self.event_rate:
                        line_events[line] |= 1 << i
            for i in range(COUNTERS):
                if self.rng.random() < self.event_rate:
                    events |= 1 << i
        dut.line_events.value = line_events[1] << LINE_COUNTERS | line_events[0]
        dut.events.value = events
        self.pending_events.append((self.cycle + EVENT_DELAY, line_events, events, mismatches))
        cmd_ready = int(self.rng.random() < self.cmd_ready_rate)
        dut.cmd_ready.value = cmd_ready
        self.axi.drive(dut, self.cycle)
        await Timer(1, "ns")

        # Handshakes, then the model in the order the registers change
        command = unpack(int(dut.cmd.value), CMD_FIELDS)
        finished = self.axi.sample(dut, self.cycle)
        read = self.axi.read
        for op in finished + ([read] if read is not None else []):
            if op.kind == "read" and op.aw_cycle == self.cycle - 1:
                op.expected = None if op.address & 0xFFFC == offset("US_COUNT") \
                    else model.read(op.address)
        for op in finished:
            if op.kind == "read" and op.expected is not None:
                assert op.result == op.expected, (
                    f"read {op.address:#06x}: {op.result:#010x}, expected {op.expected:#010x}")
        write = self.axi.write
        for op in finished + ([write] if write is not None else []):
            if op.kind == "write" and op.aw_cycle is not None and op.w_cycle is not None \
                    and max(op.aw_cycle, op.w_cycle) + 1 == self.cycle:
                taken = model.write(op.address, op.data)
                if taken is not None:
                    self.commands.append(taken)
        if command["valid"] and cmd_ready:
            model.busy = 0

        # Interrupt causes of this cycle; a cause beats a clear in the same cycle
        status = model.values["IRQ_STATUS"]
        for line in range(LINES):
            value = self.links[line]
            if self.link_seen is not None and value != self.link_seen[line]:
                status |= 1 << IRQ_BITS["LINK_A" if line == 0 else "LINK_B"]
        self.link_seen = list(self.links)
        while self.pending_events and self.pending_events[0][0] == self.cycle:
            _, line_events, events, mismatches = self.pending_events.popleft()
            for line in range(LINES):
                for i in range(LINE_COUNTERS):
                    model.line_counts[line][i] += line_events[line] >> i & 1
            for i in range(COUNTERS):
                model.counts[i] += events >> i & 1
            if any(line_events[line] >> H["LC_HOST_RX_DROP"] & 1 for line in range(LINES)):
                status |= 1 << IRQ_BITS["HOST_RX_DROP"]
            for name, counter in (("GAP_LOST", "C_DECIDE_GAP_LOST"),
                                  ("SESSION_END", "C_DECIDE_SESSION_END"),
                                  ("STORE_FULL", "C_DECIDE_NO_CELLS"),
                                  ("MALFORMED", "C_OUT_MALFORMED")):
                if events >> H[counter] & 1:
                    status |= 1 << IRQ_BITS[name]
            if mismatches:
                status |= 1 << IRQ_BITS["SESSION_MISMATCH"]
                model.values["SESSION_MISMATCH"] |= mismatches
        model.values["IRQ_STATUS"] = status
        self.irq_history.append(self.irq_level())
        return finished

    def check_outputs(self):
        """Configuration and command outputs against the model."""
        dut = self.dut
        model = self.model
        cfg = unpack(int(dut.cfg.value), CFG_FIELDS)
        assert cfg == model.cfg(), f"configuration {cfg} differs from {model.cfg()}"
        feed_cfg = int(dut.feed_cfg.value)
        for f in range(FEEDS):
            got = unpack(feed_cfg >> (f * width(FEED_CFG_FIELDS)), FEED_CFG_FIELDS)
            assert got == model.feed_cfg(f), f"feed {f} table {got} differs"
        command = unpack(int(dut.cmd.value), CMD_FIELDS)
        assert command["valid"] == model.busy, f"command valid {command['valid']}"
        if command["valid"]:
            code, feed, value = self.commands[-1]
            assert (command["cmd"], command["feed"], command["value"]) == (code, feed, value), (
                f"command {command}, expected {self.commands[-1]}")

    async def run(self, cycles=None):
        """Clock until every queued access is done, or for a number of cycles."""
        count = 0
        while (cycles is None and not self.axi.idle()) or (cycles is not None and count < cycles):
            await self.step()
            count += 1
            assert cycles is not None or count < 5000, "accesses did not finish"

    async def write(self, name_or_address, data, aw_delay=0, w_delay=0):
        address = name_or_address if isinstance(name_or_address, int) else offset(name_or_address)
        self.axi.writes.append(Op("write", address, data, aw_delay, w_delay))
        await self.run()

    async def read(self, name_or_address, delay=0):
        address = name_or_address if isinstance(name_or_address, int) else offset(name_or_address)
        op = Op("read", address, aw_delay=delay)
        self.axi.reads.append(op)
        await self.run()
        return op.result


async def start(dut, seed, **kwargs):
    bench = Bench(dut, seed)
    await bench.reset(**kwargs)
    return bench


@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value; configuration outputs match the model."""
    bench = await start(dut, 1)
    bench.store_init = 0
    await bench.run(4)
    assert await bench.read("STATUS") == H["STATUS_SPEED_25G"]
    assert await bench.read("STORE_FREE") == 0
    bench.store_init = 1
    bench.free_cells = 512
    for name, address, access, reset, _ in REGISTERS:
        if name == "US_COUNT":
            continue
        value = await bench.read(address)
        if reset is not None:
            assert value == reset, f"{name} resets to {value:#x}, expected {reset:#x}"
    assert await bench.read("STATUS") == H["STATUS_INIT_DONE"] | H["STATUS_SPEED_25G"]
    assert await bench.read("STORE_FREE") == 512


@cocotb.test()
async def test_access_types(dut):
    """Read-write fields, read-only registers, commands and unmapped addresses."""
    bench = await start(dut, 2)
    rng = bench.rng
    for name, address, access, reset, mask in REGISTERS:
        if name == "US_COUNT":
            continue
        data = rng.getrandbits(32)
        before = await bench.read(address)
        await bench.write(address, data)
        after = await bench.read(address)
        if access == RW:
            assert after == data & mask, f"{name}: wrote {data:#x}, read {after:#x}"
            await bench.write(address, ~data & 0xFFFFFFFF)
            assert await bench.read(address) == ~data & mask
        elif access == RO:
            assert after == before, f"{name}: read-only register changed by a write"
        elif access == CMD:
            assert after == 0
            await bench.run(4)

    # Addresses outside the map, and the two low address bits
    known = {address for _, address, _, _, _ in REGISTERS}
    holes = [a for a in range(0, 0x800, 4) if a not in known]
    holes += [0x0800, 0x1000, 0x4000, 0x8000, 0xFFFC, 0x0700, 0x0480 - 4, 0x0500]
    for address in holes + rng.sample(range(0x800, 0x10000, 4), 40):
        if address in known:
            continue
        await bench.write(address, 0xFFFFFFFF)
        assert await bench.read(address) == 0, f"unmapped {address:#06x} reads non-zero"
    for name in ("LOCAL_IP", "ID", "FEED7_QUOTA"):
        assert await bench.read(offset(name) + 3) == await bench.read(name)
    await bench.write(offset("LOCAL_PORT") + 2, 0x1234)
    assert await bench.read("LOCAL_PORT") == 0x1234


@cocotb.test()
async def test_feed_table_and_settings(dut):
    """Random feed table and request settings reach the configuration outputs."""
    bench = await start(dut, 3)
    rng = bench.rng
    names = [name for name, _, access, _, _ in REGISTERS if access == RW]
    for _ in range(300):
        name = rng.choice(names)
        await bench.write(name, rng.getrandbits(32))
    for name in names:
        await bench.read(name)


@cocotb.test()
async def test_status_and_readback(dut):
    """Link status bits, speed strap, free cells and per-feed state readback."""
    for speed in (0, 1):
        bench = await start(dut, 4 + speed, speed_25g=speed)
        rng = bench.rng
        for _ in range(20):
            bench.links = [rng.getrandbits(5), rng.getrandbits(5)]
            bench.free_cells = rng.randrange(513)
            bench.feed_cells = [rng.randrange(1024) for _ in range(FEEDS)]
            for f in range(FEEDS):
                for field, bits in STATE_FIELDS:
                    if field != "mismatch":
                        bench.states[f][field] = rng.getrandbits(bits)
            await bench.read("STATUS")
            await bench.read("STORE_FREE")
            for f in rng.sample(range(FEEDS), 3):
                for field in ("STATE", "CELLS", "EXPECTED_LO", "EXPECTED_HI", "GAP_END_LO",
                              "GAP_END_HI"):
                    await bench.read(f"FEED{f}_{field}")


@cocotb.test()
async def test_latched_halves(dut):
    """EXPECTED_HI and GAP_END_HI return the high half sampled with the last LO read."""
    bench = await start(dut, 6)
    rng = bench.rng
    for _ in range(30):
        feeds = rng.sample(range(FEEDS), 2)
        for f in feeds:
            bench.states[f]["expected"] = rng.getrandbits(64)
            bench.states[f]["gap_end"] = rng.getrandbits(64)
            low = await bench.read(f"FEED{f}_EXPECTED_LO")
            gap_low = await bench.read(f"FEED{f}_GAP_END_LO")
            first = (f, low, gap_low, bench.states[f]["expected"], bench.states[f]["gap_end"])
            if f == feeds[0]:
                kept = first
        # Both values move on before the high halves are read
        for f in feeds:
            bench.states[f]["expected"] = rng.getrandbits(64)
            bench.states[f]["gap_end"] = rng.getrandbits(64)
        f, low, gap_low, expected, gap_end = kept
        high = await bench.read(f"FEED{f}_EXPECTED_HI")
        gap_high = await bench.read(f"FEED{f}_GAP_END_HI")
        assert high << 32 | low == expected, "EXPECTED halves from different samples"
        assert gap_high << 32 | gap_low == gap_end, "GAP_END halves from different samples"

    # A value that moves in every cycle still reads as one sample
    for f in range(FEEDS):
        for _ in range(5):
            base = rng.getrandbits(64)
            bench.states[f]["expected"] = base
            op_low = await bench.read(f"FEED{f}_EXPECTED_LO")
            bench.states[f]["expected"] = base + (1 << 32) * rng.randrange(1, 100)
            op_high = await bench.read(f"FEED{f}_EXPECTED_HI")
            assert op_high << 32 | op_low == base


@cocotb.test()
async def test_counters(dut):
    """Random event pulses on every line and block counter, read while counting."""
    bench = await start(dut, 7)
    rng = bench.rng
    bench.check_irq = False
    counters = [name for name, _, _, _, _ in REGISTERS if "COUNT_" in name]
    bench.event_rate = 0.3
    for _ in range(200):
        await bench.read(rng.choice(counters))
        await bench.run(rng.randrange(10))
    bench.event_rate = 0.0
    await bench.run(4)
    for name in counters:
        await bench.read(name)
    assert min(bench.model.counts) > 50 and min(min(c) for c in bench.model.line_counts) > 50


@cocotb.test()
async def test_interrupts(dut):
    """Each cause sets its bit, the mask drives irq, W1C clears, a cause beats its clear."""
    bench = await start(dut, 8, link=[0b00011, 0b10101])
    rng = bench.rng
    await bench.run(5)
    assert await bench.read("IRQ_STATUS") == 0, "the link state at reset counted as a change"

    # One cause at a time
    causes = {
        "GAP_LOST": ("events", H["C_DECIDE_GAP_LOST"]),
        "SESSION_END": ("events", H["C_DECIDE_SESSION_END"]),
        "STORE_FULL": ("events", H["C_DECIDE_NO_CELLS"]),
        "MALFORMED": ("events", H["C_OUT_MALFORMED"]),
        "HOST_RX_DROP": ("line", H["LC_HOST_RX_DROP"]),
    }
    for name, (kind, index) in causes.items():
        for line in range(LINES if kind == "line" else 1):
            bit = 1 << IRQ_BITS[name]
            await bench.write("IRQ_MASK", bit)
            line_events = [0, 0]
            events = 0
            if kind == "line":
                line_events[line] = 1 << index
            else:
                events = 1 << index
            bench.inject[bench.cycle + 1] = (line_events, events, 0)
            await bench.run(4)
            assert await bench.read("IRQ_STATUS") == bit, f"{name} did not set its bit"
            assert int(dut.irq.value) == 1
            await bench.write("IRQ_MASK", 0)
            await bench.run(3)
            assert int(dut.irq.value) == 0
            await bench.write("IRQ_STATUS", bit)
            assert await bench.read("IRQ_STATUS") == 0
    for line in range(LINES):
        for bit in range(5):
            bench.links[line] ^= 1 << bit
            await bench.run(2)
            want = 1 << IRQ_BITS["LINK_A" if line == 0 else "LINK_B"]
            assert await bench.read("IRQ_STATUS") == want
            await bench.write("IRQ_STATUS", want)

    # Sticky session mismatch bits
    for f in range(FEEDS):
        bench.inject[bench.cycle + 1 + f] = ([0, 0], 0, 1 << f)
    await bench.run(12)
    assert await bench.read("SESSION_MISMATCH") == 0xFF
    await bench.write("SESSION_MISMATCH", 0x0F)
    assert await bench.read("SESSION_MISMATCH") == 0xF0
    assert await bench.read("IRQ_STATUS") & 1 << IRQ_BITS["SESSION_MISMATCH"]

    # Random causes, masks and clears, irq checked every cycle
    bench.event_rate = 0.02
    for _ in range(150):
        choice = rng.random()
        if choice < 0.3:
            await bench.write("IRQ_MASK", rng.getrandbits(8))
        elif choice < 0.6:
            await bench.write("IRQ_STATUS", rng.getrandbits(8))
        elif choice < 0.7:
            bench.links[rng.randrange(LINES)] = rng.getrandbits(5)
            await bench.run(1)
        else:
            await bench.read(rng.choice(("IRQ_STATUS", "IRQ_MASK", "SESSION_MISMATCH")))
    bench.event_rate = 0.0

    # A clear in every cycle offset around a cause. The write is taken in the
    # cycle it starts and acts in the next; a cause acts one cycle after its pulse.
    bit = 1 << IRQ_BITS["GAP_LOST"]
    for shift in range(-3, 4):
        await bench.write("IRQ_STATUS", 0xFF)
        await bench.run(3)
        start_cycle = bench.cycle + 1
        bench.inject[start_cycle + shift] = ([0, 0], 1 << H["C_DECIDE_GAP_LOST"], 0)
        op = Op("write", offset("IRQ_STATUS"), bit)
        bench.axi.writes.append(op)
        await bench.run()
        await bench.run(4)
        assert op.aw_cycle == op.w_cycle == start_cycle
        value = await bench.read("IRQ_STATUS")
        assert value == (bit if shift >= 0 else 0), f"cause at offset {shift} gives {value:#x}"


@cocotb.test()
async def test_commands(dut):
    """CMD sends its command with CMD_VALUE, BUSY holds until taken, writes while busy are lost."""
    bench = await start(dut, 9)
    rng = bench.rng
    for _ in range(40):
        bench.cmd_ready_rate = rng.choice((0.0, 0.1, 0.5, 1.0))
        await bench.write("CMD_VALUE_LO", rng.getrandbits(32))
        await bench.write("CMD_VALUE_HI", rng.getrandbits(32))
        code = rng.randrange(8)
        feed = rng.randrange(FEEDS)
        await bench.write("CMD", rng.getrandbits(21) << 11 | feed << H["CMD_FEED_SHIFT"] | code)
        busy = await bench.read("CMD_STATUS")
        if bench.cmd_ready_rate == 0.0 and 1 <= code <= 4:
            assert busy == H["CMD_STATUS_BUSY"]
            # Ignored while busy, even with other values
            await bench.write("CMD_VALUE_LO", rng.getrandbits(32))
            await bench.write("CMD", (feed ^ 1) << H["CMD_FEED_SHIFT"] | H["CMD_DISABLE"])
            bench.cmd_ready_rate = 1.0
        await bench.run(30)
        assert await bench.read("CMD_STATUS") == 0 or bench.cmd_ready_rate < 1.0
    assert len(bench.commands) > 15


@cocotb.test()
async def test_us_count(dut):
    """US_COUNT follows TICK_PERIOD in eighths of a cycle."""
    bench = await start(dut, 10)
    for period, cycles in ((3125, 4000), (80, 400), (12, 300), (4, 100), (1000, 1000)):
        await bench.write("TICK_PERIOD", period)
        first = await bench.read("US_COUNT")
        start_cycle = bench.cycle
        await bench.run(cycles)
        last = await bench.read("US_COUNT")
        elapsed = bench.cycle - start_cycle
        expected = elapsed * 8 / max(period, 8)
        assert abs((last - first) - expected) <= 2, (
            f"period {period}: {last - first} ticks in {elapsed} cycles, expected {expected:.1f}")


@cocotb.test()
async def test_axi_random(dut):
    """Overlapping reads and writes with address, data and response stalls."""
    bench = await start(dut, 11)
    rng = bench.rng
    bench.axi.bready_rate = 0.5
    bench.axi.rready_rate = 0.5
    bench.cmd_ready_rate = 0.3
    bench.event_rate = 0.05
    rw = [address for name, address, access, _, _ in REGISTERS if access in (RW, W1C)]
    readable = [address for name, address, _, _, _ in REGISTERS if name != "US_COUNT"]
    for _ in range(400):
        if rng.random() < 0.5:
            bench.axi.writes.append(Op("write", rng.choice(rw), rng.getrandbits(32),
                                       rng.randrange(4), rng.randrange(4)))
        else:
            bench.axi.reads.append(Op("read", rng.choice(readable), aw_delay=rng.randrange(3)))
    await bench.run()


@cocotb.test()
async def test_reset_mid_access(dut):
    """Reset with a read and a write in flight, then accesses from the first cycle after it."""
    bench = await start(dut, 12)
    rng = bench.rng
    for delay in range(4):
        bench.axi.bready_rate = 0.0
        bench.axi.rready_rate = 0.0
        bench.axi.writes.append(Op("write", offset("LOCAL_IP"), rng.getrandbits(32), 0, delay))
        bench.axi.reads.append(Op("read", offset("ID")))
        await bench.run(delay + 1)
        await bench.reset(cycles=rng.randrange(1, 4))

        # Both channels presented in the first cycle after reset
        data = rng.getrandbits(32)
        bench.axi.writes.append(Op("write", offset("LOCAL_IP"), data))
        read = Op("read", offset("ID"))
        bench.axi.reads.append(read)
        await bench.run()
        assert read.result == H["ID_VALUE"]
        assert await bench.read("LOCAL_IP") == data
