"""Unit tests of the register block against a model of the register map."""

import pathlib
import random
import re

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

SESSIONS = 32
WATCHDOG_CYCLES = 100000
FROZEN_STATE = 4

# Register map of the interface specification: name, offset, type, reset, field mask
RW, RO, W1C, CMD = "RW", "RO", "W1C", "C"
MAP = [
    ("ID", 0x000, RO, 0x47465401, 0),
    ("LOCAL_MAC_LO", 0x010, RW, 0, 0xFFFFFFFF),
    ("LOCAL_MAC_HI", 0x014, RW, 0, 0xFFFF),
    ("LOCAL_IP", 0x018, RW, 0, 0xFFFFFFFF),
    ("IP_TTL", 0x01C, RW, 64, 0xFF),
    ("TICK_PERIOD", 0x020, RW, 3125, 0xFFFF),
    ("RX_WINDOW", 0x024, RW, 8192, 0xFFFF),
    ("ACK_DELAY_US", 0x028, RW, 40, 0xFFFF),
    ("ACK_BOUND", 0x02C, RW, 1024, 0xFFFF),
    ("RETRANS_BOUND", 0x030, RW, 4096, 0xFFFF),
    ("HOST_BOUND", 0x034, RW, 8192, 0xFFFF),
    ("LIMITS", 0x038, RW, 0x0F08, 0x0F0F),
    ("RTO_MAX", 0x03C, RW, 2000000, 0x1FFFFF),
    ("IRQ_STATUS", 0x040, W1C, 0, 0x7),
    ("IRQ_MASK", 0x044, RW, 0, 0x7),
    ("FROZEN", 0x048, W1C, 0, 0xFFFFFFFF),
    ("STG_PEER_MAC_LO", 0x100, RW, 0, 0xFFFFFFFF),
    ("STG_PEER_MAC_HI", 0x104, RW, 0, 0xFFFF),
    ("STG_PEER_IP", 0x108, RW, 0, 0xFFFFFFFF),
    ("STG_PORTS", 0x10C, RW, 0, 0xFFFFFFFF),
    ("STG_VLAN", 0x110, RW, 0, 0x1FFFF),
    ("STG_OPTIONS", 0x114, RW, 0, 0x07FF0FF1),
    ("STG_SND_NXT", 0x118, RW, 0, 0xFFFFFFFF),
    ("STG_RCV_NXT", 0x11C, RW, 0, 0xFFFFFFFF),
    ("STG_SND_WND", 0x120, RW, 0, 0xFFFFFFFF),
    ("STG_TS_RECENT", 0x124, RW, 0, 0xFFFFFFFF),
    ("STG_RTO", 0x128, RW, 0, 0x1FFFFF),
    ("STG_QUOTA", 0x12C, RW, 0, 0x3FF),
    ("SESSION_CMD", 0x140, CMD, 0, 0),
    ("SESSION_CMD_STATUS", 0x144, RO, 0, 0),
    ("SNAP_SESSION", 0x200, RO, 0, 0),
    ("SNAP_SND_UNA", 0x204, RO, 0, 0),
    ("SNAP_SND_NXT", 0x208, RO, 0, 0),
    ("SNAP_SND_WND", 0x20C, RO, 0, 0),
    ("SNAP_RCV_NXT", 0x210, RO, 0, 0),
    ("SNAP_TS_RECENT", 0x214, RO, 0, 0),
    ("SNAP_CELLS", 0x218, RO, 0, 0),
    ("TMPL_LENGTH", 0x320, RW, 0, 0x3FF),
    ("TMPL_LATE_EN", 0x324, RW, 0, 0xF),
    ("TMPL_COMP", 0x338, RW, 0, 0x1FF),
    ("TMPL_DECLARED", 0x33C, RW, 0, 0xFFFF),
    ("TMPL_CMD", 0x340, CMD, 0, 0),
    ("TMPL_STATUS", 0x344, RO, 0, 0),
    ("TMPL_VALID", 0x348, RO, 0, 0),
]
MAP += [(f"TMPL_LINE{k}", 0x300 + 4 * k, RW, 0, 0xFFFFFFFF) for k in range(8)]
MAP += [(f"TMPL_LATE{i}", 0x328 + 4 * i, RW, 0, 0x000F01FF) for i in range(4)]
REG = {name: (offset, kind, reset, mask) for name, offset, kind, reset, mask in MAP}
# Inputs reflected by read-only registers, checked separately
INPUT_REGS = {0x004, 0x04C, 0x050, 0x054}
INPUT_REGS |= {0x080 + 4 * i for i in range(32)} | {0x180 + 4 * s for s in range(SESSIONS)}

GCFG_FIELDS = [("local_mac", 48), ("local_ip", 32), ("ip_ttl", 8), ("rx_window", 16),
               ("ack_delay_us", 16), ("ack_bound", 16), ("retrans_bound", 16),
               ("host_bound", 16), ("expiry_limit", 4), ("probe_limit", 4), ("rto_max", 21)]
CFG_FIELDS = [("peer_mac", 48), ("peer_ip", 32), ("local_port", 16), ("peer_port", 16),
              ("vlan_en", 1), ("vlan_tci", 16), ("ts_en", 1), ("mss", 11), ("snd_scale", 4),
              ("rcv_scale", 4), ("rto_base", 21), ("quota", 10)]
INIT_FIELDS = [("snd_iss", 32), ("rcv_irs", 32), ("snd_wnd", 32), ("ts_recent", 32)]
SESS_FIELDS = [("cmd_valid", 1), ("cmd", 3), ("session", 5)] + CFG_FIELDS + INIT_FIELDS
TMPL_FIELDS = ([("valid", 1), ("op", 2), ("template_id", 4), ("word", 4), ("line", 256),
                ("length", 10), ("late_en", 4)]
               + [(f"late_offset{i}", 9) for i in (3, 2, 1, 0)]
               + [(f"late_size{i}", 4) for i in (3, 2, 1, 0)]
               + [("comp_offset", 9), ("declared_sum", 16)])


def unpack(value, fields):
    """Split a packed struct value, first field in the most significant bits."""
    out = {}
    shift = sum(width for _, width in fields)
    for name, width in fields:
        shift -= width
        out[name] = value >> shift & ((1 << width) - 1)
    return out


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.snap = {name: [0] * SESSIONS
                     for name in ("snd_nxt", "snd_una", "snd_wnd", "rcv_nxt", "ts_recent")}
        self.cells = [0] * SESSIONS
        self.states = [0] * SESSIONS
        self.generations = [0] * SESSIONS

    async def start(self, speed_25g=1, sweep=10, link=0):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2560, unit="ps").start())
        cocotb.start_soon(self.count_cycles())
        dut.rst_n.value = 0
        dut.cfg_speed_25g.value = speed_25g
        for name in ("pool_ready", "rxbuf_ready", "awvalid", "awaddr", "wvalid", "wdata",
                     "bready", "arvalid", "araddr", "rready", "link", "events", "sess_done",
                     "sess_refused", "slow_rx_level", "slow_tx_level", "tmpl_ready",
                     "tmpl_error", "tmpl_sum", "free_count"):
            getattr(dut, name).value = 0
        dut.wstrb.value = 0xF
        dut.link.value = link
        self.push_arrays()
        for _ in range(3):
            await RisingEdge(dut.clk)
        await Timer(1, "ns")
        dut.rst_n.value = 1
        for _ in range(sweep):
            await self.next_cycle()
            await Timer(500, "ps")
            for name in ("awready", "wready", "arready"):
                assert not int(getattr(dut, name).value), f"{name} high before the sweep ended"
        dut.pool_ready.value = 1
        dut.rxbuf_ready.value = 1

    async def count_cycles(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, "cycle watchdog expired"

    async def next_cycle(self):
        await RisingEdge(self.dut.clk)
        await Timer(1, "ns")

    def push_arrays(self):
        dut = self.dut
        for name, values in self.snap.items():
            getattr(dut, f"{name}_flat").value = sum(v << (32 * s) for s, v in enumerate(values))
        dut.cells_flat.value = sum(v << (10 * s) for s, v in enumerate(self.cells))
        dut.state_flat.value = sum(v << (3 * s) for s, v in enumerate(self.states))
        dut.generation_flat.value = sum(v << (4 * s) for s, v in enumerate(self.generations))

    async def write(self, address, data, w_lag=0, b_delay=0):
        """AXI4-Lite write; returns the cycle in which the last of AW and W was taken."""
        dut = self.dut
        dut.awaddr.value = address
        dut.awvalid.value = 1
        dut.wdata.value = data
        dut.wvalid.value = int(w_lag <= 0)
        aw_done = w_done = False
        waited = 0
        taken_cycle = None
        while not (aw_done and w_done):
            await Timer(500, "ps")
            aw_taken = int(dut.awvalid.value) and int(dut.awready.value)
            w_taken = int(dut.wvalid.value) and int(dut.wready.value)
            if aw_taken or w_taken:
                taken_cycle = self.cycle
            await self.next_cycle()
            waited += 1
            if aw_taken:
                aw_done = True
                dut.awvalid.value = 0
            if w_taken:
                w_done = True
                dut.wvalid.value = 0
            elif not w_done and waited >= w_lag:
                dut.wvalid.value = 1
        for _ in range(b_delay):
            await self.next_cycle()
        dut.bready.value = 1
        while True:
            await Timer(500, "ps")
            done = int(dut.bvalid.value)
            if done:
                assert int(dut.bresp.value) == 0, "write response not OKAY"
            await self.next_cycle()
            if done:
                break
        dut.bready.value = 0
        return taken_cycle

    async def read(self, address, r_delay=0):
        dut = self.dut
        dut.araddr.value = address
        dut.arvalid.value = 1
        while True:
            await Timer(500, "ps")
            taken = int(dut.arready.value)
            await self.next_cycle()
            if taken:
                break
        dut.arvalid.value = 0
        for _ in range(r_delay):
            await self.next_cycle()
        dut.rready.value = 1
        while True:
            await Timer(500, "ps")
            done = int(dut.rvalid.value)
            if done:
                value = int(dut.rdata.value)
                assert int(dut.rresp.value) == 0, "read response not OKAY"
            await self.next_cycle()
            if done:
                break
        dut.rready.value = 0
        return value

    async def pulse_events(self, mask):
        self.dut.events.value = mask
        await self.next_cycle()
        self.dut.events.value = 0


@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value; unmapped words read zero."""
    bench = Bench(dut, 21)
    await bench.start()
    dut.free_count.value = 512
    for offset in range(0, 0x400, 4):
        value = await bench.read(offset)
        if offset in INPUT_REGS:
            continue
        expected = 0
        for name, (reg_offset, _, reset, _) in REG.items():
            if reg_offset == offset:
                expected = reset
        assert value == expected, f"{offset:#06x} reads {value:#x}, expected {expected:#x}"
    assert await bench.read(0x050) == 512
    assert await bench.read(0x004) == 0x21  # INIT_DONE, SPEED_25G
    for i in range(32):
        assert await bench.read(0x080 + 4 * i) == 0
    gcfg = unpack(int(dut.gcfg.value), GCFG_FIELDS)
    assert gcfg == {"local_mac": 0, "local_ip": 0, "ip_ttl": 64, "rx_window": 8192,
                    "ack_delay_us": 40, "ack_bound": 1024, "retrans_bound": 4096,
                    "host_bound": 8192, "expiry_limit": 8, "probe_limit": 15,
                    "rto_max": 2000000}, gcfg


@cocotb.test()
async def test_read_write_all(dut):
    """Random values into every register: RW keep their fields, the rest ignore writes."""
    bench = Bench(dut, 22)
    await bench.start()
    rng = bench.rng
    expected = {name: reset for name, (_, _, reset, _) in REG.items()}
    for _ in range(3):
        for name, (offset, kind, _, mask) in REG.items():
            if kind in (CMD, W1C):
                continue
            value = rng.getrandbits(32)
            await bench.write(offset, value, w_lag=rng.randrange(-2, 3),
                              b_delay=rng.randrange(3))
            if kind == RW:
                expected[name] = value & mask
        # Unmapped words ignore writes
        for offset in (0x00C, 0x058, 0x130, 0x14C, 0x21C, 0x34C, 0x3FC, 0xFFFC):
            await bench.write(offset, rng.getrandbits(32))
            assert await bench.read(offset) == 0
        for name, (offset, kind, _, _) in REG.items():
            if kind in (CMD, W1C):
                continue
            value = await bench.read(offset, r_delay=rng.randrange(3))
            assert value == expected[name], f"{name} reads {value:#x}, expected {expected[name]:#x}"

    gcfg = unpack(int(dut.gcfg.value), GCFG_FIELDS)
    assert gcfg["local_mac"] == expected["LOCAL_MAC_HI"] << 32 | expected["LOCAL_MAC_LO"]
    assert gcfg["local_ip"] == expected["LOCAL_IP"]
    assert gcfg["ip_ttl"] == expected["IP_TTL"]
    assert gcfg["expiry_limit"] == expected["LIMITS"] & 0xF
    assert gcfg["probe_limit"] == expected["LIMITS"] >> 8
    assert gcfg["rto_max"] == expected["RTO_MAX"]
    assert gcfg["host_bound"] == expected["HOST_BOUND"]
    staged = unpack(int(dut.sess_req.value), SESS_FIELDS)
    assert staged["peer_mac"] == expected["STG_PEER_MAC_HI"] << 32 | expected["STG_PEER_MAC_LO"]
    assert staged["local_port"] == expected["STG_PORTS"] >> 16
    assert staged["peer_port"] == expected["STG_PORTS"] & 0xFFFF
    assert staged["vlan_en"] == expected["STG_VLAN"] >> 16
    options = expected["STG_OPTIONS"]
    assert (staged["ts_en"], staged["snd_scale"], staged["rcv_scale"], staged["mss"]) == (
        options & 1, options >> 4 & 15, options >> 8 & 15, options >> 16 & 0x7FF)
    assert staged["snd_iss"] == expected["STG_SND_NXT"]
    assert staged["ts_recent"] == expected["STG_TS_RECENT"]
    assert staged["quota"] == expected["STG_QUOTA"]


@cocotb.test()
async def test_first_cycle_after_sweep(dut):
    """An access presented in the first cycle after the sweep ends is taken in that cycle."""
    bench = Bench(dut, 23)
    cocotb.start_soon(Clock(dut.clk, 2560, unit="ps").start())
    dut.rst_n.value = 0
    for name in ("pool_ready", "rxbuf_ready", "bready", "rready", "link", "events",
                 "sess_done", "sess_refused", "tmpl_ready", "free_count", "cfg_speed_25g"):
        getattr(dut, name).value = 0
    bench.push_arrays()
    # Host holds every request from before reset is released
    dut.awvalid.value = 1
    dut.awaddr.value = 0x018
    dut.wvalid.value = 1
    dut.wdata.value = 0xC0A80001
    dut.arvalid.value = 1
    dut.araddr.value = 0x004
    for _ in range(3):
        await RisingEdge(dut.clk)
    await Timer(1, "ns")
    dut.rst_n.value = 1
    dut.pool_ready.value = 1
    for _ in range(20):
        await bench.next_cycle()
        await Timer(500, "ps")
        assert not int(dut.awready.value) and not int(dut.arready.value)
    await bench.next_cycle()
    dut.rxbuf_ready.value = 1
    await Timer(500, "ps")
    assert int(dut.awready.value) and int(dut.wready.value) and int(dut.arready.value)
    await bench.next_cycle()
    dut.awvalid.value = 0
    dut.wvalid.value = 0
    dut.arvalid.value = 0
    dut.bready.value = 1
    dut.rready.value = 1
    await Timer(500, "ps")
    assert int(dut.rvalid.value) == 0
    await bench.next_cycle()
    assert int(dut.rvalid.value) and int(dut.rdata.value) == 0x01, "STATUS with INIT_DONE only"
    assert int(dut.bvalid.value)
    await bench.next_cycle()
    dut.bready.value = 0
    dut.rready.value = 0
    assert await bench.read(0x018) == 0xC0A80001


@cocotb.test()
async def test_status(dut):
    """STATUS follows the link and the strap sampled at reset."""
    bench = Bench(dut, 24)
    await bench.start(speed_25g=0)
    dut.cfg_speed_25g.value = 1
    for link in range(32):
        dut.link.value = link
        rx_local_fault, block_lock, hi_ber, local_fault, remote_fault = (
            link >> 4 & 1, link >> 3 & 1, link >> 2 & 1, link >> 1 & 1, link & 1)
        expected = (1 | block_lock << 1 | hi_ber << 2 | local_fault << 3 | remote_fault << 4
                    | rx_local_fault << 6)
        assert await bench.read(0x004) == expected
    dut.free_count.value = 301
    dut.slow_rx_level.value = 4096
    dut.slow_tx_level.value = 2048
    assert await bench.read(0x050) == 301
    assert await bench.read(0x054) == 2048 << 16 | 4096


@cocotb.test()
async def test_counters(dut):
    """Every event bit counts; counters wrap at 32 bits."""
    bench = Bench(dut, 25)
    await bench.start()
    rng = bench.rng
    counts = [0] * 32
    for _ in range(400):
        mask = rng.getrandbits(32) if rng.random() < 0.5 else 1 << rng.randrange(32)
        await bench.pulse_events(mask)
        for i in range(32):
            counts[i] += mask >> i & 1
        if rng.random() < 0.3:
            await bench.next_cycle()
    dut.events.value = 0xFFFFFFFF
    for _ in range(7):
        await bench.next_cycle()
    dut.events.value = 0
    for i in range(32):
        counts[i] += 7
    for i in range(32):
        value = await bench.read(0x080 + 4 * i)
        assert value == counts[i], f"COUNT[{i}] is {value}, expected {counts[i]}"
    # Wrap: preset one counter near the top through the hierarchy
    counter = dut.u_dut.u_counters.counts[13]
    counter.value = 0xFFFFFFFE
    await bench.next_cycle()
    for _ in range(3):
        await bench.pulse_events(1 << 13)
    assert await bench.read(0x080 + 4 * 13) == 1


@cocotb.test()
async def test_interrupt(dut):
    """Freeze, link-fault change and host drop set IRQ_STATUS; W1C, mask and FROZEN."""
    bench = Bench(dut, 26)
    # The receiver comes out of reset with a local fault, which is no change
    await bench.start(link=0b0010)
    assert await bench.read(0x040) == 0, "link state at reset is no change"
    dut.link.value = 0
    await bench.next_cycle()
    assert await bench.read(0x040) == 0b010
    await bench.write(0x040, 0b010)
    assert not int(dut.irq.value)

    # Session 7 freezes
    bench.states[7] = 1
    bench.push_arrays()
    await bench.next_cycle()
    bench.states[7] = FROZEN_STATE
    bench.push_arrays()
    await bench.next_cycle()
    assert await bench.read(0x040) == 1
    assert await bench.read(0x048) == 1 << 7
    assert not int(dut.irq.value), "masked cause raised the interrupt"
    await bench.write(0x044, 0x1)
    await bench.next_cycle()
    assert int(dut.irq.value)
    await bench.write(0x048, 1 << 7)
    assert await bench.read(0x048) == 0
    assert await bench.read(0x040) == 1, "FROZEN clear leaves IRQ_STATUS"
    await bench.write(0x040, 0x1)
    await bench.next_cycle()
    assert await bench.read(0x040) == 0
    assert not int(dut.irq.value)

    # Link fault change and host drop
    dut.link.value = 0b0010
    await bench.next_cycle()
    await bench.pulse_events(1 << 15)
    assert await bench.read(0x040) == 0b110
    await bench.write(0x044, 0b100)
    await bench.next_cycle()
    assert int(dut.irq.value)
    await bench.write(0x040, 0b100)
    await bench.next_cycle()
    assert await bench.read(0x040) == 0b010
    assert not int(dut.irq.value)
    await bench.write(0x044, 0b111)
    await bench.next_cycle()
    assert int(dut.irq.value)
    await bench.write(0x040, 0b111)
    await bench.next_cycle()
    assert not int(dut.irq.value)

    # A cause firing in the cycle of its clear stays set. The write strobe is
    # the cycle after AW and W are taken.
    await bench.pulse_events(1 << 15)
    assert await bench.read(0x040) == 0b100
    dut.awaddr.value = 0x040
    dut.awvalid.value = 1
    dut.wdata.value = 0b100
    dut.wvalid.value = 1
    while True:
        await Timer(500, "ps")
        taken = int(dut.awready.value)
        await bench.next_cycle()
        if taken:
            break
    dut.awvalid.value = 0
    dut.wvalid.value = 0
    await bench.pulse_events(1 << 15)
    dut.bready.value = 1
    await bench.next_cycle()
    dut.bready.value = 0
    assert await bench.read(0x040) == 0b100


@cocotb.test()
async def test_us_tick(dut):
    """The tick period is TICK_PERIOD eighths of a cycle; US_COUNT counts ticks."""
    bench = Bench(dut, 27)
    await bench.start()
    for period in (3125, 100, 8, 8000):
        if period != 3125:
            await bench.write(0x020, period)
        ticks = []
        count_start = int(dut.us_count.value)
        for _ in range(period * 6 // 8 + 50):
            await bench.next_cycle()
            if int(dut.us_tick.value):
                ticks.append(bench.cycle)
        # The first tick after a change of period may come early
        ticks = ticks[2:]
        gaps = [b - a for a, b in zip(ticks, ticks[1:])]
        low, high = period // 8, -(-period // 8)
        assert gaps and all(g in (low, high) for g in gaps), f"period {period}: gaps {set(gaps)}"
        # Over whole runs the average matches the fraction exactly
        span = ticks[-1] - ticks[0]
        assert abs(span * 8 - (len(ticks) - 1) * period) < period, f"period {period} drifts"
        assert int(dut.us_count.value) - count_start in (len(ticks) + 2, len(ticks) + 3)
    value = await bench.read(0x04C)
    assert abs(value - int(dut.us_count.value)) <= 1


@cocotb.test()
async def test_session_commands(dut):
    """SESSION_CMD goes to the table as one pulse; busy, refused, and ignored writes."""
    bench = Bench(dut, 28)
    await bench.start()
    rng = bench.rng
    seen = []

    async def table(refuse, delay):
        while True:
            await RisingEdge(dut.clk)
            await Timer(500, "ps")
            fields = unpack(int(dut.sess_req.value), SESS_FIELDS)
            if fields["cmd_valid"]:
                seen.append(fields)
                # The table answers from a register, one cycle after the command
                for _ in range(delay[0] + 1):
                    await RisingEdge(dut.clk)
                await Timer(1, "ns")
                dut.sess_done.value = 1
                dut.sess_refused.value = refuse[0]
                await RisingEdge(dut.clk)
                await Timer(1, "ns")
                dut.sess_done.value = 0
                dut.sess_refused.value = 0

    refuse = [0]
    delay = [0]
    cocotb.start_soon(table(refuse, delay))
    await bench.write(0x118, 0x11223344)
    await bench.write(0x110, 0x1ABCD)
    for cmd in (1, 2, 3, 4):
        for refused in (0, 1):
            refuse[0] = refused
            session = rng.randrange(SESSIONS)
            await bench.write(0x140, session << 8 | cmd)
            for _ in range(4):
                await bench.next_cycle()
            assert await bench.read(0x144) == refused << 1
            fields = seen[-1]
            assert (fields["cmd"], fields["session"]) == (cmd, session)
            assert fields["snd_iss"] == 0x11223344 and fields["vlan_tci"] == 0xABCD
    assert len(seen) == 8

    # Busy while the table waits; a second write is ignored
    delay[0] = 60
    refuse[0] = 0
    await bench.write(0x140, 3 << 8 | 4)
    assert await bench.read(0x144) == 1
    await bench.write(0x140, 5 << 8 | 1)
    assert await bench.read(0x144) == 1
    for _ in range(60):
        await bench.next_cycle()
    assert await bench.read(0x144) == 0
    assert len(seen) == 9 and seen[-1]["cmd"] == 4

    # Codes that are not commands are refused without reaching the table
    for code in (0, 6, 7):
        await bench.write(0x140, code)
        assert await bench.read(0x144) == 2
    assert len(seen) == 9
    assert await bench.read(0x140) == 0, "SESSION_CMD reads zero"

    # Session state and generation readback
    for s in range(SESSIONS):
        bench.states[s] = rng.randrange(5)
        bench.generations[s] = rng.randrange(16)
    bench.push_arrays()
    for s in range(SESSIONS):
        assert await bench.read(0x180 + 4 * s) == bench.generations[s] << 8 | bench.states[s]


@cocotb.test()
async def test_snapshot(dut):
    """SNAPSHOT copies one session in one cycle; a change in that cycle is not seen."""
    bench = Bench(dut, 29)
    await bench.start()
    rng = bench.rng
    for name in bench.snap:
        bench.snap[name] = [rng.getrandbits(32) for _ in range(SESSIONS)]
    bench.cells = [rng.randrange(1024) for _ in range(SESSIONS)]
    bench.push_arrays()
    names = ["snd_una", "snd_nxt", "snd_wnd", "rcv_nxt", "ts_recent"]

    async def expect(session, values, cells):
        assert await bench.read(0x200) == session
        for index, name in enumerate(names):
            assert await bench.read(0x204 + 4 * index) == values[name], name
        assert await bench.read(0x218) == cells

    for session in (0, 13, 31):
        await bench.write(0x140, session << 8 | 5)
        assert await bench.read(0x144) == 0
        await expect(session, {n: bench.snap[n][session] for n in names}, bench.cells[session])

    # The write strobe is the cycle after AW and W are taken. Values that
    # change at the end of that cycle are caught as before the change.
    for change_at in (0, 1):
        session = 21 + change_at
        old = {n: bench.snap[n][session] for n in names}
        old_cells = bench.cells[session]
        dut.awaddr.value = 0x140
        dut.awvalid.value = 1
        dut.wdata.value = session << 8 | 5
        dut.wvalid.value = 1
        while True:
            await Timer(500, "ps")
            taken = int(dut.awready.value)
            await bench.next_cycle()
            if taken:
                break
        dut.awvalid.value = 0
        dut.wvalid.value = 0
        # Now in the strobe cycle
        if change_at:
            await bench.next_cycle()
        for name in names:
            bench.snap[name][session] = (bench.snap[name][session] + 1) % (1 << 32)
        bench.cells[session] = (old_cells + 1) % 1024
        bench.push_arrays()
        dut.bready.value = 1
        while not int(dut.bvalid.value):
            await bench.next_cycle()
        await bench.next_cycle()
        dut.bready.value = 0
        if change_at:
            await expect(session, old, old_cells)
        else:
            await expect(session, {n: bench.snap[n][session] for n in names},
                         bench.cells[session])


@cocotb.test()
async def test_template_commands(dut):
    """TMPL_CMD becomes a held request; status, sum and valid bits follow completions."""
    bench = Bench(dut, 30)
    await bench.start()
    rng = bench.rng
    line = [rng.getrandbits(32) for _ in range(8)]
    for k, value in enumerate(line):
        await bench.write(0x300 + 4 * k, value)
    desc = {"length": 300, "late_en": 0b1011, "comp_offset": 290, "declared_sum": 0xBEEF}
    offsets = [10, 40, 70, 100]
    sizes = [4, 8, 2, 1]
    await bench.write(0x320, desc["length"])
    await bench.write(0x324, desc["late_en"])
    for i in range(4):
        await bench.write(0x328 + 4 * i, sizes[i] << 16 | offsets[i])
    await bench.write(0x338, desc["comp_offset"])
    await bench.write(0x33C, desc["declared_sum"])
    valid = 0

    async def command(op, template, word=0, delay=5, error=0, total=0x1234):
        await bench.write(0x340, word << 8 | template << 4 | op)
        request = unpack(int(dut.tmpl_req.value), TMPL_FIELDS)
        assert request["valid"] and request["op"] == op and request["template_id"] == template
        assert request["word"] == word
        assert request["line"] == sum(v << (32 * k) for k, v in enumerate(line))
        for key, value in desc.items():
            assert request[key] == value, key
        for i in range(4):
            assert request[f"late_offset{i}"] == offsets[i]
            assert request[f"late_size{i}"] == sizes[i]
        assert await bench.read(0x344) & 1, "busy while the request waits"
        # Refilling the buffer and a second command while busy change nothing
        await bench.write(0x300, 0xDEADBEEF)
        await bench.write(0x340, 3)
        assert unpack(int(dut.tmpl_req.value), TMPL_FIELDS) == request
        await bench.write(0x300, line[0])
        for _ in range(delay):
            await bench.next_cycle()
        dut.tmpl_ready.value = 1
        dut.tmpl_error.value = error
        dut.tmpl_sum.value = total
        await bench.next_cycle()
        dut.tmpl_ready.value = 0
        dut.tmpl_error.value = 0
        assert not unpack(int(dut.tmpl_req.value), TMPL_FIELDS)["valid"]
        return await bench.read(0x344)

    status = await command(0, 3, word=9)
    assert status == 0
    status = await command(1, 3)
    assert status == 0
    status = await command(2, 3, total=0x5A5A)
    valid |= 1 << 3
    assert status == 0x5A5A << 16
    assert await bench.read(0x348) == valid
    status = await command(2, 15, total=0x0101)
    valid |= 1 << 15
    assert status == 0x0101 << 16
    status = await command(2, 3, error=1, total=0x7777)
    valid &= ~(1 << 3)
    assert status == 0x0101 << 16 | 2, "refused commit keeps the last sum"
    assert await bench.read(0x348) == valid
    status = await command(3, 15)
    valid &= ~(1 << 15)
    assert status & 3 == 2, "invalidate leaves the refused flag of the last commit"
    assert await bench.read(0x348) == valid == 0
    assert await bench.read(0x340) == 0, "TMPL_CMD reads zero"


@cocotb.test()
async def test_template_line_write_clears_valid(dut):
    """A completed line write clears the template's TMPL_VALID bit, and the next commit sets it again."""
    bench = Bench(dut, 31)
    await bench.start()

    async def command(op, template, word=0):
        await bench.write(0x340, word << 8 | template << 4 | op)
        for _ in range(3):
            await bench.next_cycle()
        dut.tmpl_ready.value = 1
        dut.tmpl_sum.value = 0x4242
        await bench.next_cycle()
        dut.tmpl_ready.value = 0
        assert not unpack(int(dut.tmpl_req.value), TMPL_FIELDS)["valid"]

    await command(2, 5)
    await command(2, 6)
    assert await bench.read(0x348) == 0x60
    await command(0, 5, word=2)
    assert await bench.read(0x348) == 0x40, "line write left TMPL_VALID set"
    await command(1, 6)
    assert await bench.read(0x348) == 0x40, "descriptor write changed TMPL_VALID"
    await command(2, 5)
    assert await bench.read(0x348) == 0x60


@cocotb.test()
async def test_concurrent_access(dut):
    """A read and a write in flight together under random response backpressure."""
    bench = Bench(dut, 31)
    await bench.start()
    rng = bench.rng
    values = {}
    names = [n for n, (_, kind, _, _) in REG.items() if kind == RW]
    for _ in range(150):
        name = rng.choice(names)
        offset, _, _, mask = REG[name]
        value = rng.getrandbits(32)
        other = rng.choice(names)
        other_offset = REG[other][0]
        before = values.get(other, REG[other][2])
        write = cocotb.start_soon(bench.write(offset, value, w_lag=rng.randrange(-2, 3),
                                              b_delay=rng.randrange(4)))
        read_task = cocotb.start_soon(bench_read_other(bench, other_offset, rng.randrange(4)))
        await write
        result = await read_task
        new = value & mask
        if other == name:
            assert result in (before, new), f"{other} read {result:#x}"
        else:
            assert result == before, f"{other} read {result:#x}, expected {before:#x}"
        values[name] = new


async def bench_read_other(bench, offset, delay):
    """Read on the AR and R channels only, alongside a write."""
    dut = bench.dut
    for _ in range(delay):
        await bench.next_cycle()
    dut.araddr.value = offset
    dut.arvalid.value = 1
    while True:
        await Timer(700, "ps")
        taken = int(dut.arready.value)
        await bench.next_cycle()
        if taken:
            break
    dut.arvalid.value = 0
    dut.rready.value = 1
    while True:
        await Timer(700, "ps")
        done = int(dut.rvalid.value)
        value = int(dut.rdata.value)
        await bench.next_cycle()
        if done:
            break
    dut.rready.value = 0
    return value


@cocotb.test()
async def test_header_matches_map(dut):
    """The software header gives the offsets and reset values of the register map."""
    header = pathlib.Path(__file__).resolve().parents[3] / "sw" / "gft_toe_regs.h"
    defines = {}
    for line in header.read_text().splitlines():
        match = re.match(r"#define\s+GFT_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\b", line)
        if match:
            defines[match.group(1)] = int(match.group(2), 0)
    for name, (offset, _, reset, _) in REG.items():
        base = name.rstrip("0123456789") if name.startswith("TMPL_L") else name
        if base != name:
            continue
        assert defines.get(name) == offset, f"header offset of {name}"
        if f"{name}_RESET" in defines:
            assert defines[f"{name}_RESET"] == reset, f"header reset of {name}"
    assert defines["ID_VALUE"] == REG["ID"][2]


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with a write response and read data pending: the port closes, state resets."""
    bench = Bench(dut, 32)
    await bench.start()
    await bench.write(0x018, 0x0A000001)
    await bench.write(0x044, 0x7)
    await bench.write(0x300, 0x12345678)
    dut.link.value = 0b0010
    await bench.pulse_events(1 << 15 | 1 << 3)
    await bench.next_cycle()
    assert int(dut.irq.value)
    # Leave a write response and read data waiting
    dut.awaddr.value = 0x01C
    dut.awvalid.value = 1
    dut.wdata.value = 99
    dut.wvalid.value = 1
    dut.araddr.value = 0x018
    dut.arvalid.value = 1
    await bench.next_cycle()
    dut.awvalid.value = 0
    dut.wvalid.value = 0
    dut.arvalid.value = 0
    for _ in range(3):
        await bench.next_cycle()
    assert int(dut.bvalid.value) and int(dut.rvalid.value)
    dut.rst_n.value = 0
    await Timer(1, "ns")
    for _ in range(3):
        for name in ("awready", "wready", "arready", "bvalid", "rvalid", "irq", "us_tick"):
            assert not int(getattr(dut, name).value), f"{name} high in reset"
        assert not unpack(int(dut.sess_req.value), SESS_FIELDS)["cmd_valid"]
        assert not unpack(int(dut.tmpl_req.value), TMPL_FIELDS)["valid"]
        await RisingEdge(dut.clk)
    # The other units still show ready: the port opens on the second cycle
    await Timer(1, "ns")
    dut.link.value = 0
    dut.rst_n.value = 1
    await Timer(1, "ns")
    assert not int(dut.awready.value)
    await bench.next_cycle()
    await Timer(500, "ps")
    assert int(dut.awready.value) and int(dut.arready.value)
    assert await bench.read(0x018) == 0
    assert await bench.read(0x01C) == 64
    assert await bench.read(0x300) == 0
    assert await bench.read(0x040) == 0
    assert await bench.read(0x044) == 0
    assert await bench.read(0x080 + 4 * 15) == 0
    assert not int(dut.irq.value)


@cocotb.test()
async def test_receive_pcs_counters_and_status(dut):
    """Counters 32 to 35 at 0x0060, reserved ones read zero, and a received local fault alone interrupts."""
    bench = Bench(dut, 31)
    await bench.start()
    rng = bench.rng
    counts = [0] * 4
    for _ in range(200):
        mask = rng.getrandbits(4)
        await bench.pulse_events(mask << 32)
        for j in range(4):
            counts[j] += mask >> j & 1
    for j in range(4):
        value = await bench.read(0x060 + 4 * j)
        assert value == counts[j], f"COUNT[{32 + j}] is {value}, expected {counts[j]}"
    for j in range(4, 8):
        assert await bench.read(0x060 + 4 * j) == 0, f"reserved COUNT[{32 + j}] not zero"
    assert await bench.read(0x080) == 0, "an event above 31 counted in COUNT[0]"

    # A received local fault alone is a link change
    assert await bench.read(0x040) == 0
    dut.link.value = 1 << 4
    await bench.next_cycle()
    assert await bench.read(0x004) >> 6 & 1
    assert await bench.read(0x040) == 0b010, "received local fault did not set IRQ_STATUS bit 1"
    await bench.write(0x040, 0b010)
    dut.link.value = 0
    await bench.next_cycle()
    assert await bench.read(0x040) == 0b010, "its clearing is a change too"
