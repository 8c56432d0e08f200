"""Top-level testbench of the feed handler: gearboxes, exchange, server, strategy, host and registers."""

import collections
import json
import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

from top.env import pcs

from . import exchange as ex
from . import mold
from . import regs
from .line import LineDriver, LineMonitor
from .stream import HostReceiver, HostSender, ReadyPolicy, StreamMonitor

CLOCK_PS = 2560
CYCLES_PER_US = 390.625
IDLE_BLOCK = pcs.pack_block(pcs.SYNC_CTRL, pcs.BT_CTRL)
BLOCK_MASK = (1 << 66) - 1
LINES = 2
FEEDS = 8
COMMAND_NAMES = {regs.CMD_ENABLE: "ENABLE", regs.CMD_DISABLE: "DISABLE", regs.CMD_SET_EXPECTED: "SET_EXPECTED",
                 regs.CMD_LEARN: "LEARN"}


class CheckError(AssertionError):
    pass


def build_dir():
    return os.environ.get("GFT_BUILD_DIR", os.getcwd())


def read_int(handle):
    """The value of a signal as an integer, raising on X or Z."""
    # The public getter builds a LogicArray on every read, which costs more than the design's own
    # cycle, so the per-cycle reads take the binary string and fall back to it only for X or Z.
    try:
        return int(handle._handle.get_signal_val_binstr(), 2)
    except ValueError:
        return int(handle.value)


def us(cycles):
    return cycles / CYCLES_PER_US


def session_words(session):
    return [int.from_bytes(session[0:4], "big"), int.from_bytes(session[4:8], "big"),
            int.from_bytes(session[8:10], "big")]


def mac_words(mac):
    return int.from_bytes(mac[2:6], "big"), int.from_bytes(mac[0:2], "big")


class FeedBench:
    def __init__(self, dut, name, seed=1, speed_25g=True, rx_phases=(0, 0), tx_phases=(0, 0),
                 rx_offsets=(3, 17), watchdog=2_000_000, vlan=None):
        self.dut = dut
        self.name = name
        self.seed = seed
        self.rng = random.Random(seed)
        self.speed_25g = speed_25g
        self.log = logging.getLogger(f"cocotb.feed.{name}")
        self.watchdog = watchdog
        self.cycle = 0
        self.errors = []
        self.in_reset = True
        self.reset_checks = True
        self.results = {"test": name, "speed": "25G" if speed_25g else "10G", "seed": seed}

        self.exchange = ex.Exchange(random.Random(seed * 7 + 1), vlan=vlan)
        self.drivers = [LineDriver(line, random.Random(seed * 11 + line), speed_25g, rx_phases[line],
                                   rx_offsets[line]) for line in range(LINES)]
        self.monitors = [LineMonitor(line, speed_25g, tx_phases[line]) for line in range(LINES)]
        self.publisher = ex.Publisher(self.exchange, self.drivers, speed_25g)
        self.server = ex.Server(self.exchange, self.drivers, random.Random(seed * 13 + 5))
        self.stream = StreamMonitor(self.errors)
        self.host_rx = HostReceiver(self.errors)
        self.host_tx = HostSender()
        self.stream_ready = ReadyPolicy(random.Random(seed * 17 + 3), 1.0)
        self.host_ready = ReadyPolicy(random.Random(seed * 19 + 3), 1.0)
        self.tx_frames = []        # (line, cycle, frame) of every good frame sent by the block
        self.tx_bad_frames = []
        self.requests = []
        self.irq_rises = 0
        self.irq_level = 0
        self.request_prev = [0, 0]
        self.request_now = [0, 0]
        self.last_drive = {}
        self.axi_write_busy = False
        self.axi_read_busy = False
        self.access_after_reset = None
        self.check_tx = True
        self.request_line = 0
        self.last_request = {}
        self.cover_hits = collections.Counter()
        for monitor in self.monitors:
            monitor.on_frame.append(self._tx_frame)
        self.h = {name: getattr(dut, name) for name in (
            "gbx_feed_tx_request", "feed_gbx_tx_block", "gbx_feed_rx_valid", "gbx_feed_rx_block",
            "feed_gbx_rx_slip", "feed_stg_tvalid", "stg_feed_tready", "feed_stg_tdata", "feed_stg_tkeep",
            "feed_stg_tlast", "feed_stg_tuser", "feed_host_rx_tvalid", "host_feed_rx_tready",
            "feed_host_rx_tdata", "feed_host_rx_tkeep", "feed_host_rx_tlast", "feed_host_rx_tuser",
            "host_feed_tx_tvalid", "feed_host_tx_tready", "host_feed_tx_tdata", "host_feed_tx_tkeep",
            "host_feed_tx_tlast", "host_feed_tx_tuser", "feed_host_irq")}

    # bookkeeping
    def error(self, text):
        self.errors.append((self.cycle, text))
        if len(self.errors) <= 50:
            self.log.error("cycle %d: %s", self.cycle, text)

    def cover(self, name, count=1):
        """Count a hit of a test-plan cover point."""
        self.cover_hits[name] += count

    def record(self, **values):
        self.results.update(values)
        for key, value in values.items():
            self.log.info("%s: %s = %s", self.name, key, value)

    def drive(self, name, value):
        if self.last_drive.get(name) != value:
            self.h[name].value = value
            self.last_drive[name] = value

    # clock, reset and the cycle loop
    async def start(self, cycles_in_reset=8):
        dut = self.dut
        # Take rst_n high and then low before the clock starts, so that every asynchronous reset sees a
        # falling edge. A reset that is low from time zero leaves the flops X in the simulator.
        dut.clk.value = 0
        dut.rst_n.value = 1
        dut.cfg_speed_25g.value = int(self.speed_25g)
        for name in ("gbx_feed_rx_valid", "gbx_feed_tx_request", "stg_feed_tready", "host_feed_rx_tready",
                     "host_feed_tx_tvalid", "host_feed_tx_tdata", "host_feed_tx_tkeep", "host_feed_tx_tlast",
                     "host_feed_tx_tuser"):
            self.drive(name, 0)
        self.drive("gbx_feed_rx_block", IDLE_BLOCK | IDLE_BLOCK << 66)
        for name in ("host_feed_awvalid", "host_feed_wvalid", "host_feed_bready", "host_feed_arvalid",
                     "host_feed_rready", "host_feed_awaddr", "host_feed_araddr", "host_feed_wdata"):
            getattr(dut, name).value = 0
        dut.host_feed_wstrb.value = 0xF
        await Timer(1, "ns")
        dut.rst_n.value = 0
        await Timer(1, "ns")
        self.clock = Clock(dut.clk, CLOCK_PS, unit="ps", impl="gpi")
        self.clock_task = cocotb.start_soon(self.clock.start())
        self.loop_task = cocotb.start_soon(self._loop())
        await self.cycles(cycles_in_reset)
        self.check_reset_outputs()
        self.dut.rst_n.value = 1
        self.in_reset = False
        for monitor in self.monitors:
            monitor.release()
        await self.cycles(1)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def until(self, predicate, limit, what):
        for _ in range(limit):
            if predicate():
                return
            await RisingEdge(self.dut.clk)
        if not predicate():
            raise CheckError(f"{what} did not happen within {limit} cycles")

    async def _loop(self):
        clk = self.dut.clk
        while True:
            await RisingEdge(clk)
            if self.cycle > self.watchdog:
                self.error(f"watchdog of {self.watchdog} cycles expired")
                raise CheckError(f"watchdog of {self.watchdog} cycles expired")
            self._sample(self.cycle)
            self.cycle += 1
            self._drive(self.cycle)

    def _sample(self, cycle):
        h = self.h
        if self.in_reset and self.reset_checks:
            self.check_reset_outputs(quiet=True)
        # transmit lines
        if self.request_prev[0] or self.request_prev[1]:
            blocks = read_int(h["feed_gbx_tx_block"])
            for line in range(LINES):
                if self.request_prev[line]:
                    self.monitors[line].take((blocks >> (66 * line)) & BLOCK_MASK, cycle)
        if not self.in_reset:
            slips = read_int(h["feed_gbx_rx_slip"])
            if slips:
                for line in range(LINES):
                    if slips >> line & 1:
                        self.drivers[line].slip()
            # message stream
            self.stream.sample(cycle, read_int(h["feed_stg_tvalid"]), self.last_drive.get("stg_feed_tready", 0),
                               self._stream_word)
            self.host_rx.sample(cycle, read_int(h["feed_host_rx_tvalid"]),
                                self.last_drive.get("host_feed_rx_tready", 0), self._host_word)
            if self.last_drive.get("host_feed_tx_tvalid") and read_int(h["feed_host_tx_tready"]):
                self.host_tx.taken()
            irq = read_int(h["feed_host_irq"])
            if irq and not self.irq_level:
                self.irq_rises += 1
            self.irq_level = irq

    def _stream_word(self):
        h = self.h
        return (read_int(h["feed_stg_tdata"]), read_int(h["feed_stg_tkeep"]), read_int(h["feed_stg_tlast"]),
                read_int(h["feed_stg_tuser"]))

    def _host_word(self):
        h = self.h
        return (read_int(h["feed_host_rx_tdata"]), read_int(h["feed_host_rx_tkeep"]),
                read_int(h["feed_host_rx_tlast"]), read_int(h["feed_host_rx_tuser"]))

    def _drive(self, cycle):
        # transmit requests
        self.request_prev = self.request_now
        self.request_now = [monitor.request(cycle) for monitor in self.monitors]
        self.drive("gbx_feed_tx_request", self.request_now[0] | self.request_now[1] << 1)
        # receive blocks; the gearbox runs in reset too
        valid = 0
        blocks = 0
        for line, driver in enumerate(self.drivers):
            block = driver.next_block(cycle)
            if block is not None:
                valid |= 1 << line
                blocks |= block << (66 * line)
            else:
                blocks |= IDLE_BLOCK << (66 * line)
        self.drive("gbx_feed_rx_valid", valid)
        if valid:
            self.drive("gbx_feed_rx_block", blocks)
        # sinks and host source
        self.drive("stg_feed_tready", self.stream_ready(cycle))
        self.drive("host_feed_rx_tready", self.host_ready(cycle))
        word = None if self.in_reset else self.host_tx.current()
        if word is not None:
            data, keep, last, line = word
            self.drive("host_feed_tx_tvalid", 1)
            self.drive("host_feed_tx_tdata", data)
            self.drive("host_feed_tx_tkeep", keep)
            self.drive("host_feed_tx_tlast", last)
            self.drive("host_feed_tx_tuser", line)
        else:
            self.drive("host_feed_tx_tvalid", 0)

    def check_reset_outputs(self, quiet=False):
        dut = self.dut
        for name in ("feed_stg_tvalid", "feed_host_rx_tvalid", "feed_host_tx_tready", "feed_host_irq",
                     "feed_host_awready", "feed_host_wready", "feed_host_arready", "feed_host_bvalid",
                     "feed_host_rvalid", "feed_gbx_rx_slip"):
            value = getattr(dut, name).value
            if not value.is_resolvable or int(value) != 0:
                if len(self.errors) < 20:
                    self.error(f"{name} is {value} in reset")
        if not quiet:
            value = self.h["feed_gbx_tx_block"].value
            if not value.is_resolvable:
                self.error(f"transmit blocks are {value} in reset")

    async def reset(self, cycles=16, access=None):
        """Reset the block in mid-traffic; access is an async callable started in the first cycle after it."""
        # The write of rst_n lands after this cycle's sampling, so the in-reset checks start one edge later.
        self.dut.rst_n.value = 0
        self.in_reset = True
        self.reset_checks = False
        await RisingEdge(self.dut.clk)
        self.reset_checks = True
        for monitor in self.monitors:
            monitor.reset()
        self.stream.reset()
        self.host_rx.reset()
        self.host_tx.reset()
        # Any access in flight is abandoned with the reset.
        for name in ("host_feed_awvalid", "host_feed_wvalid", "host_feed_arvalid", "host_feed_bready",
                     "host_feed_rready"):
            getattr(self.dut, name).value = 0
        self.axi_write_busy = self.axi_read_busy = False
        await self.cycles(cycles - 1)
        self.reset_cycle = self.cycle
        self.dut.rst_n.value = 1
        self.in_reset = False
        for monitor in self.monitors:
            monitor.release()
        if access is not None:
            return await access()
        return None

    # frames the block sends
    def _tx_frame(self, line, frame, cycle):
        if frame.status != "good":
            self.tx_bad_frames.append((line, cycle, frame.status))
            self.error(f"line {line} sent a frame with status {frame.status}")
            return
        data = frame.frame
        self.tx_frames.append((line, cycle, data))
        try:
            request = mold.parse_request(data)
        except Exception:  # noqa: BLE001
            request = None
        if request is not None and request["dst_port"] == ex.SERVER_PORT:
            self.requests.append(dict(request, line=line, cycle=cycle))
            self._cover_request(request, line)
            self.server.on_request(request, line, cycle)

    def _cover_request(self, request, line):
        feed = self.exchange.feed_by_session(request["session"])
        key = None if feed is None else feed.index
        previous = self.last_request.get(key)
        if previous is not None and previous[0] == request["seq"] and previous[1] != line:
            self.cover("request retry on the other line")
        self.last_request[key] = (request["seq"], line)
        if line != self.request_line:
            driver = self.drivers[self.request_line]
            if driver.garbage:
                self.cover("request line in local fault")
            elif driver.fault == "remote":
                self.cover("request line in remote fault")

    # registers
    async def write(self, address, value, limit=2000, first=False):
        dut = self.dut
        while self.axi_write_busy:
            await RisingEdge(dut.clk)
        self.axi_write_busy = True
        dut.host_feed_awaddr.value = address
        dut.host_feed_wdata.value = value & 0xFFFFFFFF
        dut.host_feed_wstrb.value = 0xF
        dut.host_feed_awvalid.value = 1
        dut.host_feed_wvalid.value = 1
        dut.host_feed_bready.value = 1
        address_done = data_done = False
        for _ in range(limit):
            await RisingEdge(dut.clk)
            if not address_done and int(dut.feed_host_awready.value):
                address_done = True
                dut.host_feed_awvalid.value = 0
            if not data_done and int(dut.feed_host_wready.value):
                data_done = True
                dut.host_feed_wvalid.value = 0
            if address_done and data_done and int(dut.feed_host_bvalid.value):
                dut.host_feed_bready.value = 0
                self.axi_write_busy = False
                response = int(dut.feed_host_bresp.value)
                if response:
                    self.error(f"write {address:#06x} response {response}")
                return response
        self.axi_write_busy = False
        raise CheckError(f"register write {address:#06x} got no response in {limit} cycles")

    async def read(self, address, limit=2000):
        dut = self.dut
        while self.axi_read_busy:
            await RisingEdge(dut.clk)
        self.axi_read_busy = True
        dut.host_feed_araddr.value = address
        dut.host_feed_arvalid.value = 1
        dut.host_feed_rready.value = 1
        address_done = False
        for _ in range(limit):
            await RisingEdge(dut.clk)
            if not address_done and int(dut.feed_host_arready.value):
                address_done = True
                dut.host_feed_arvalid.value = 0
            if address_done and int(dut.feed_host_rvalid.value):
                dut.host_feed_rready.value = 0
                self.axi_read_busy = False
                value = int(dut.feed_host_rdata.value)
                response = int(dut.feed_host_rresp.value)
                if response:
                    self.error(f"read {address:#06x} response {response}")
                return value
        self.axi_read_busy = False
        raise CheckError(f"register read {address:#06x} got no response in {limit} cycles")

    async def poll(self, address, mask, value, limit=5000):
        start = self.cycle
        while self.cycle - start < limit:
            data = await self.read(address)
            if data & mask == value:
                return data
        raise CheckError(f"register {address:#06x} & {mask:#x} never became {value:#x} in {limit} cycles")

    async def read64(self, low):
        return await self.read(low) | await self.read(low + 4) << 32

    async def counter(self, name):
        return await self.read(regs.count(regs.counter_names()[name]))

    async def counters(self):
        return {name: await self.read(regs.count(index)) for name, index in regs.counter_names().items()}

    async def line_counters(self, line):
        return {name: await self.read(regs.line_count(line, index))
                for name, index in regs.line_counter_names().items()}

    async def feed_state(self, feed):
        state = await self.read(regs.feed_register("STATE", feed))
        expected = await self.read64(regs.feed_register("EXPECTED_LO", feed))
        return state, expected

    async def command(self, feed, code, value=0, wait=True):
        if self.lines_busy():
            self.cover(f"{COMMAND_NAMES.get(code, code)} in mid-traffic")
        await self.write(regs.CMD_VALUE_LO, value & 0xFFFFFFFF)
        await self.write(regs.CMD_VALUE_HI, value >> 32)
        await self.write(regs.CMD, code | feed << regs.CMD_FEED_SHIFT)
        if wait:
            await self.poll(regs.CMD_STATUS, regs.CMD_STATUS_BUSY, 0, limit=20000)

    # bring-up
    async def bring_up(self, gap_wait=None, request_wait=None, tick_period=None, request_line=0, tries=None,
                       request_max=None, quota=None, feeds=range(FEEDS), enable=True):
        await self.start()
        await self.poll(regs.STATUS, regs.STATUS_INIT_DONE, regs.STATUS_INIT_DONE, limit=5000)
        identifier = await self.read(regs.ID)
        if identifier != regs.ID_VALUE:
            self.error(f"ID reads {identifier:#x}")
        await self.configure(gap_wait, request_wait, tick_period, request_line, tries, request_max, quota)
        lock = regs.STATUS_BLOCK_LOCK
        mask = lock << regs.status_line_shift(0) | lock << regs.status_line_shift(1)
        await self.poll(regs.STATUS, mask, mask, limit=60000)
        status = await self.read(regs.STATUS)
        if bool(status & regs.STATUS_SPEED_25G) != self.speed_25g:
            self.error(f"STATUS {status:#x} does not show the speed strap")
        if enable:
            for feed in feeds:
                await self.start_feed(feed)

    async def configure(self, gap_wait=None, request_wait=None, tick_period=None, request_line=0, tries=None,
                        request_max=None, quota=None):
        low, high = mac_words(ex.LOCAL_MAC)
        await self.write(regs.LOCAL_MAC_LO, low)
        await self.write(regs.LOCAL_MAC_HI, high)
        await self.write(regs.LOCAL_IP, ex.LOCAL_IP)
        await self.write(regs.LOCAL_PORT, ex.LOCAL_PORT)
        low, high = mac_words(ex.SERVER_MAC)
        await self.write(regs.SERVER_MAC_LO, low)
        await self.write(regs.SERVER_MAC_HI, high)
        await self.write(regs.SERVER_IP, ex.SERVER_IP)
        await self.write(regs.SERVER_PORT, ex.SERVER_PORT)
        vlan = self.exchange.vlan
        await self.write(regs.VLAN, 0 if vlan is None else regs.VLAN_ENABLE | vlan)
        tries = (regs.REQUEST_RESET & regs.REQUEST_TRIES_MASK) >> regs.REQUEST_TRIES_SHIFT if tries is None else tries
        self.request_line = request_line
        self.request_tries = tries
        await self.write(regs.REQUEST, (regs.REQUEST_LINE_B if request_line else 0) | tries << regs.REQUEST_TRIES_SHIFT)
        self.request_max = regs.REQUEST_MAX_RESET if request_max is None else request_max
        await self.write(regs.REQUEST_MAX, self.request_max)
        self.gap_wait = regs.GAP_WAIT_RESET if gap_wait is None else gap_wait
        self.request_wait = regs.REQUEST_WAIT_RESET if request_wait is None else request_wait
        self.tick_period = regs.TICK_PERIOD_RESET if tick_period is None else tick_period
        await self.write(regs.GAP_WAIT, self.gap_wait)
        await self.write(regs.REQUEST_WAIT, self.request_wait)
        await self.write(regs.TICK_PERIOD, self.tick_period)
        for feed in self.exchange.feeds:
            index = feed.index
            await self.write(regs.feed_register("GROUP_A", index), feed.groups[0])
            await self.write(regs.feed_register("PORT_A", index), feed.ports[0])
            await self.write(regs.feed_register("GROUP_B", index), feed.groups[1])
            await self.write(regs.feed_register("PORT_B", index), feed.ports[1])
            for word, value in enumerate(session_words(feed.session)):
                await self.write(regs.feed_register(f"SESSION_{word}", index), value)
            if quota is not None:
                await self.write(regs.feed_register("QUOTA", index), quota)

    async def start_feed(self, feed, expected=None):
        expected = self.exchange.feeds[feed].next_seq if expected is None else expected
        self.exchange.feeds[feed].first_seq = expected
        await self.command(feed, regs.CMD_SET_EXPECTED, expected)
        await self.command(feed, regs.CMD_ENABLE)

    def timer_cycles(self, microseconds):
        """Cycles of a register time in microseconds at the programmed tick."""
        return int(microseconds * self.tick_period / 8) + 1

    # waiting for the traffic to end
    def lines_busy(self):
        return any(driver.busy() for driver in self.drivers)

    async def drain(self, quiet=400, limit=2_000_000):
        """Wait until both lines have sent everything and the stream has been quiet for a while."""
        start = self.cycle
        while self.cycle - start < limit:
            await self.until(lambda: not self.lines_busy(), limit, "empty line queues")
            last = self.stream.transfers[-1].cycle if self.stream.transfers else 0
            if self.cycle - last >= quiet and not self.lines_busy():
                return
            await self.cycles(quiet // 4)
        raise CheckError(f"traffic did not drain in {limit} cycles")

    async def store_empty(self, limit=20000):
        free = await self.poll(regs.STORE_FREE, 0xFFFF, 512, limit=limit)
        for feed in range(FEEDS):
            cells = await self.read(regs.feed_register("CELLS", feed))
            if cells:
                self.error(f"feed {feed} holds {cells} cells at the end")
        return free

    def stop(self):
        for task in (getattr(self, "loop_task", None), getattr(self, "clock_task", None)):
            if task is not None and not task.done():
                task.cancel()

    def cover_traffic(self):
        """Cover points seen in the traffic as a whole, counted once the test ends."""
        if self.stream.stalls:
            self.cover("tready low with a transfer waiting", self.stream.stalls)
        for _, sent in self.publisher.records:
            starts = [record.block_cycles[0] for record in sent if record is not None and record.block_cycles]
            if len(starts) == LINES and abs(starts[0] - starts[1]) <= 4:
                self.cover(f"copies of one packet offset by {abs(starts[0] - starts[1])} cycles")

    def write_cover_points(self):
        with open(os.path.join(build_dir(), f"{self.name}_cover_points.json"), "w", encoding="utf-8") as handle:
            json.dump(dict(sorted(self.cover_hits.items())), handle, indent=1)

    def finish(self):
        self.stop()
        self.cover_traffic()
        self.write_cover_points()
        for monitor in self.monitors:
            for cycle, text in monitor.errors:
                self.errors.append((cycle, text))
        if self.errors:
            for cycle, text in self.errors[:20]:
                self.log.error("cycle %s: %s", cycle, text)
            raise CheckError(f"{len(self.errors)} errors, first at cycle {self.errors[0][0]}: {self.errors[0][1]}")
