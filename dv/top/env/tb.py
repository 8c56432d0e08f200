"""Top-level testbench of the engine: gearbox, strategy, host and register models."""

import collections
import json
import logging
import os
import random
import re

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from . import pcs
from . import regmap as rm
from .frames import MacReceiver, PcapWriter, tshark_check, with_fcs
from .model import Model, Order, Template, cells_for
from .peer import Peer

CLOCK_PS = 2560
TEN_G_PATTERN = (1, 0, 1, 0, 0)
IDLE_BLOCK = pcs.pack_block(pcs.SYNC_CTRL, pcs.BT_CTRL)
TRACE = bool(os.environ.get("GFT_TRACE"))


def scale():
    """Length factor of the long runs, from GFT_TEST_SCALE (1.0 gives the full figures)."""
    return float(os.environ.get("GFT_TEST_SCALE", "1.0"))


def build_dir():
    return os.environ.get("GFT_BUILD_DIR", os.getcwd())


class CheckError(AssertionError):
    pass


class Testbench:
    def __init__(self, dut, name, seed=1, speed_25g=True, tx_phase=0, rx_phase=0,
                 rx_offset=0, watchdog=200_000):
        self.dut = dut
        self.name = name
        self.log = logging.getLogger(f"cocotb.tb.{name}")
        self.rng = random.Random(seed)
        self.seed = seed
        self.speed_25g = speed_25g
        self.tx_phase = tx_phase
        self.rx_phase = rx_phase
        self.watchdog = watchdog
        self.cycle = 0
        self.model = Model()
        self.peer = Peer(self)
        self.errors = []
        self.cover_hits = collections.Counter()
        self.cover_sessions = set()
        self.cover_cells_held = 0
        self.results = {"test": name, "seed": seed, "speed": "25G" if speed_25g else "10G"}
        self.in_reset = True

        # transmit gearbox and far-end receiver
        self.req_prev = 0
        self.req_now = 0
        self.take_cycles = []
        self.tx_descrambler = pcs.Descrambler()
        self.tx_checker = pcs.SequenceChecker()
        self.tx_receiver = pcs.ReceiveStateMachine()
        self.tx_mac = MacReceiver()
        self.tx_blocks = 0
        self.tx_frames = []
        self.tx_frame_start = None
        self.tx_warmup = 2
        self.on_tx_frame = []
        self.on_tx_block = []

        # receive gearbox and far-end transmitter
        self.rx_scrambler = pcs.Scrambler(seed * 0x9E3779B97F4A7 & pcs.MASK58)
        self.rx_bits = 0
        self.rx_nbits = 0
        self.rx_offset = rx_offset
        self.rx_columns = collections.deque()
        self.rx_frames_sent = []
        self.rx_faults = []  # per-block corruptions: ("sync"|"bit"|"slip")
        self.rx_enabled = True
        self.rx_slips = 0
        self.rx_pending_acks = []
        self.rx_force_column = None
        self.rx_follow_slip = True
        self.rx_slip_cycles = []
        self.rx_block_count = 0
        self.rx_block_log = None  # a list to note (cycle, sync header) of every valid block

        # strategy port
        self.schedule = collections.defaultdict(list)
        self.orders = {}
        self.arms = {}  # arm cycle -> order
        self.accepted = collections.deque()
        self.tx_pending = collections.deque()
        self.frame_orders = {}
        self.all_orders = []
        self.tag_next = 0
        self.replies = []
        self.dones = []
        self.recent_dones = collections.deque(maxlen=8)
        self.last_drive = {}
        self.reply_override = None
        self.busy_reason = ""

        # streams
        self.payload_ready = 1.0
        self.host_ready = 1.0
        self.payload_packets = []
        self.payload_current = bytearray()
        self.host_packets = []
        self.host_current = bytearray()
        self.host_tx_queue = collections.deque()
        self.host_tx_words = None
        self.host_tx_complete = []  # cycle in which each host frame's last word was taken
        self.stream_hold = {}

        # registers
        self.axi_busy_w = False
        self.axi_busy_r = False

        os.makedirs(build_dir(), exist_ok=True)
        self.pcap = PcapWriter(os.path.join(build_dir(), f"{name}.pcap"))
        self.pcap_abort = PcapWriter(os.path.join(build_dir(), f"{name}_errored.pcap"))
        self.latency = {"arm_to_start": [], "late_to_block": []}

        self._handles()

    def _handles(self):
        dut = self.dut
        self.h = {name: getattr(dut, name) for name in (
            "gbx_toe_tx_request", "toe_gbx_tx_block", "gbx_toe_rx_valid", "gbx_toe_rx_block",
            "toe_gbx_rx_slip", "stg_toe_arm_valid", "stg_toe_arm_session", "stg_toe_arm_template",
            "stg_toe_arm_tag", "toe_stg_reply_valid", "toe_stg_reply_tag", "toe_stg_reply_code",
            "stg_toe_late_valid", "stg_toe_late_index", "stg_toe_late_value", "stg_toe_commit",
            "stg_toe_abort", "toe_stg_done_valid", "toe_stg_done_tag", "toe_stg_done_outcome",
            "toe_stg_rx_tvalid", "stg_toe_rx_tready", "toe_stg_rx_tdata", "toe_stg_rx_tkeep",
            "toe_stg_rx_tlast", "toe_stg_rx_tuser", "toe_host_rx_tvalid", "host_toe_rx_tready",
            "toe_host_rx_tdata", "toe_host_rx_tkeep", "toe_host_rx_tlast", "toe_host_rx_tuser",
            "host_toe_tx_tvalid", "toe_host_tx_tready", "host_toe_tx_tdata", "host_toe_tx_tkeep",
            "host_toe_tx_tlast", "toe_host_irq")}

    def cover(self, name, count=1):
        """Count a hit of a test-plan cover point."""
        self.cover_hits[name] += count

    def error(self, text):
        self.errors.append((self.cycle, text))
        if len(self.errors) <= 100:
            self.log.error("cycle %d: %s", self.cycle, text)
        elif len(self.errors) % 1000 == 0:
            self.log.error("cycle %d: %d errors so far, latest: %s", self.cycle, len(self.errors), text)

    def drive(self, name, value):
        if self.last_drive.get(name) != value:
            self.h[name].value = value
            self.last_drive[name] = value

    # clock and reset
    async def start(self, cycles_in_reset=8):
        dut = self.dut
        self.clock = Clock(dut.clk, CLOCK_PS, unit="ps")
        self.clock_task = cocotb.start_soon(self.clock.start())
        dut.rst_n.value = 0
        dut.cfg_speed_25g.value = int(self.speed_25g)
        for name in ("gbx_toe_rx_valid", "stg_toe_arm_valid", "stg_toe_late_valid", "stg_toe_commit",
                     "stg_toe_abort", "host_toe_tx_tvalid", "host_toe_tx_tlast"):
            self.drive(name, 0)
        for name in ("stg_toe_arm_session", "stg_toe_arm_template", "stg_toe_arm_tag",
                     "stg_toe_late_index", "stg_toe_late_value", "host_toe_tx_tdata", "host_toe_tx_tkeep"):
            self.drive(name, 0)
        self.drive("gbx_toe_rx_block", IDLE_BLOCK)
        self.drive("gbx_toe_tx_request", 0)
        self.drive("stg_toe_rx_tready", 0)
        self.drive("host_toe_rx_tready", 0)
        for name in ("host_toe_awvalid", "host_toe_wvalid", "host_toe_bready", "host_toe_arvalid",
                     "host_toe_rready"):
            getattr(dut, name).value = 0
        dut.host_toe_awaddr.value = 0
        dut.host_toe_araddr.value = 0
        dut.host_toe_wdata.value = 0
        dut.host_toe_wstrb.value = 0xF
        self.loop_task = cocotb.start_soon(self._loop())
        await self.cycles(cycles_in_reset)
        self.check_reset_outputs()
        self.release_reset()
        await self.cycles(1)

    def release_reset(self):
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.reset_release_cycle = self.cycle

    def reset_monitors(self):
        """Forget everything in flight: a reset ends frames and orders without a trace."""
        self.tx_checker.in_frame = False
        self.tx_checker.after_error = False
        self.tx_receiver.reset()
        self.tx_mac.current = None
        self.tx_warmup = self.tx_blocks + 2
        self.accepted.clear()
        self.recent_dones.clear()
        self.tx_pending.clear()
        self.frame_orders.clear()
        self.arms.clear()
        self.schedule.clear()
        self.stream_hold.clear()
        self.payload_current = bytearray()
        self.host_current = bytearray()
        self.host_tx_words = None
        self.req_now = 0

    def check_reset_outputs(self):
        for name in ("toe_stg_reply_valid", "toe_stg_done_valid", "toe_stg_rx_tvalid", "toe_host_rx_tvalid",
                     "toe_host_tx_tready", "toe_host_irq", "toe_gbx_rx_slip"):
            value = self.h[name].value
            if not value.is_resolvable or int(value) != 0:
                self.error(f"{name} is {value} in reset")
        for name in ("toe_host_awready", "toe_host_wready", "toe_host_arready", "toe_host_bvalid",
                     "toe_host_rvalid"):
            value = getattr(self.dut, name).value
            if not value.is_resolvable or int(value) != 0:
                self.error(f"{name} is {value} in reset")
        block = self.h["toe_gbx_tx_block"].value
        if not block.is_resolvable or int(block) & 3 != pcs.SYNC_CTRL:
            self.error(f"transmit block {block} in reset is not a control block")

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

    def request(self, cycle):
        if self.speed_25g:
            return 1
        return TEN_G_PATTERN[(cycle + self.tx_phase) % 5]

    def rx_slot(self, cycle):
        if self.speed_25g:
            return 1
        return TEN_G_PATTERN[(cycle + self.rx_phase) % 5]

    def take_cycle_at_or_after(self, cycle):
        while not self.request(cycle - 1):
            cycle += 1
        return cycle

    async def _loop(self):
        h = self.h
        clk = self.dut.clk
        while True:
            await RisingEdge(clk)
            cycle = self.cycle
            if cycle > self.watchdog:
                self.error(f"cycle watchdog of {self.watchdog} cycles expired")
                raise CheckError(f"cycle watchdog of {self.watchdog} cycles expired")
            if not self.in_reset:
                self._sample(cycle)
            self.cycle = cycle + 1
            self._drive_next(cycle + 1)

    # sampling, end of a cycle
    def _sample(self, cycle):
        h = self.h
        # Reply before the take: at 25G an idle line takes the start block in the reply cycle.
        # Take before the done: an abort's done can share the cycle with its start block's take.
        if int(h["toe_stg_reply_valid"].value):
            self._reply(int(h["toe_stg_reply_tag"].value), int(h["toe_stg_reply_code"].value), cycle)
        missing = self.arms.pop(cycle - 2, None)
        if missing is not None:
            self.error(f"arm tag {missing.tag} in cycle {cycle - 2} got no reply in cycle {cycle}")
        if self.req_prev:
            self._tx_take(int(h["toe_gbx_tx_block"].value), cycle)
        if self.rx_enabled and int(h["toe_gbx_rx_slip"].value):
            self.rx_slips += 1
            self.rx_slip_cycles.append(cycle)
            if self.rx_follow_slip:
                self.rx_offset += 1
        if int(h["toe_stg_done_valid"].value):
            self._done(int(h["toe_stg_done_tag"].value), int(h["toe_stg_done_outcome"].value), cycle)
        if self.last_drive.get("stg_toe_rx_tready") or "payload" in self.stream_hold:
            self._stream_sample("payload", "toe_stg_rx", "stg_toe_rx_tready", self._payload_packet)
        elif int(h["toe_stg_rx_tvalid"].value):
            self.cover("toe_stg_rx backpressure")
        if self.last_drive.get("host_toe_rx_tready") or "host" in self.stream_hold:
            self._stream_sample("host", "toe_host_rx", "host_toe_rx_tready", self._host_packet)
        elif int(h["toe_host_rx_tvalid"].value):
            self.cover("toe_host_rx backpressure")
        if self.host_tx_words and self.last_drive.get("host_toe_tx_tvalid"):
            if int(h["toe_host_tx_tready"].value):
                self.host_tx_words.popleft()
                if not self.host_tx_words:
                    self.host_tx_words = None
                    self.host_tx_complete.append(cycle)
        self.peer.tick(cycle)

    def _drive_next(self, cycle):
        # transmit request
        self.req_prev = self.req_now
        self.req_now = 0 if self.in_reset else self.request(cycle)
        self.drive("gbx_toe_tx_request", self.req_now)

        # receive blocks
        if self.rx_enabled and self.rx_slot(cycle):
            self.drive("gbx_toe_rx_valid", 1)
            block = self._rx_next_block()
            self.drive("gbx_toe_rx_block", block)
            self.rx_block_count += 1
            if self.rx_block_log is not None:
                self.rx_block_log.append((cycle, block & 3))
        else:
            self.drive("gbx_toe_rx_valid", 0)

        # strategy actions
        actions = self.schedule.pop(cycle, None)
        arm = late = None
        commit = abort = 0
        if actions:
            for kind, order, argument in actions:
                if kind == "arm":
                    arm = order
                    self.arms[cycle] = order
                    order.arm_cycle = cycle
                elif kind == "late":
                    if late is not None:
                        # The port carries one word a cycle, so a second word waits a cycle.
                        self.schedule[cycle + 1].append((kind, order, argument))
                        continue
                    late = (order, argument)
                    if order is not None:
                        order.late_cycles.setdefault(argument[0], cycle)
                        order.late_values.setdefault(argument[0], argument[1])
                elif kind == "commit":
                    commit = 1
                    if order is not None and order.commit_cycle is None:
                        order.commit_cycle = cycle
                elif kind == "abort":
                    abort = 1
                    if order is not None and order.abort_cycle is None:
                        order.abort_cycle = cycle
        if arm is not None:
            self.drive("stg_toe_arm_valid", 1)
            self.drive("stg_toe_arm_session", arm.session)
            self.drive("stg_toe_arm_template", arm.template_index)
            self.drive("stg_toe_arm_tag", arm.tag)
        else:
            self.drive("stg_toe_arm_valid", 0)
        if late is not None:
            self.drive("stg_toe_late_valid", 1)
            self.drive("stg_toe_late_index", late[1][0])
            self.drive("stg_toe_late_value", late[1][1])
        else:
            self.drive("stg_toe_late_valid", 0)
        self.drive("stg_toe_commit", commit)
        self.drive("stg_toe_abort", abort)

        # stream sinks
        self.drive("stg_toe_rx_tready", int(self.rng.random() < self.payload_ready))
        self.drive("host_toe_rx_tready", int(self.rng.random() < self.host_ready))

        # host frame source
        if self.host_tx_words is None and self.host_tx_queue:
            self.host_tx_words = collections.deque(self.host_tx_queue.popleft())
        if self.host_tx_words:
            data, keep, last = self.host_tx_words[0]
            self.drive("host_toe_tx_tvalid", 1)
            self.drive("host_toe_tx_tdata", data)
            self.drive("host_toe_tx_tkeep", keep)
            self.drive("host_toe_tx_tlast", last)
        else:
            self.drive("host_toe_tx_tvalid", 0)

    # transmit side
    def _tx_take(self, block, cycle):
        sync, payload = pcs.unpack_block(block)
        payload = self.tx_descrambler.descramble(payload)
        index = self.tx_blocks
        self.tx_blocks += 1
        self.take_cycles.append(cycle)
        if index < self.tx_warmup:
            # The descrambler needs 58 bits of history before its output is valid.
            return
        column = pcs.decode(sync, payload)
        self.tx_checker.push(column, cycle)
        if self.tx_checker.errors and len(self.tx_checker.errors) > getattr(self, "_seq_errors", 0):
            self._seq_errors = len(self.tx_checker.errors)
            self.error(f"illegal block sequence: {self.tx_checker.errors[-1][1]}")
        # The far-end MAC sees the blocks as a Clause 49 receiver passes them on, so a
        # frame that such a receiver drops never reaches the peer.
        lost_terminates = self.tx_receiver.replaced["T"]
        received = self.tx_receiver.push(column, (index, cycle))
        if self.tx_receiver.replaced["T"] > lost_terminates:
            self.error(f"terminate block {index - 1} followed by a {column.kind} block, so the far-end receiver "
                       f"replaces it and the frame is lost")
        frames = []
        for block, (block_index, block_cycle) in received:
            if block.kind == "S":
                self._tx_start(block_index, block_cycle, block)
            elif column.kind == "S" and block_index == index:
                self.cover("start block dropped by the far-end receiver")
                self.log.info("cycle %d: the far-end receiver replaced start block %d with error characters",
                              cycle, index)
            frame = self.tx_mac.push(block, block_index, block_cycle)
            if frame is not None:
                frames.append(frame)
        for callback in self.on_tx_block:
            callback(index, column, cycle)
        for frame in frames:
            self._tx_frame(frame)

    def _tx_start(self, index, cycle, column):
        # An order aborted before its start block was loaded is dropped, even if its done
        # has not come yet, so this start belongs to an order behind it.
        while self.tx_pending:
            head = self.tx_pending[0]
            if head.frame_start is not None or head.abort_cycle is None or head.abort_cycle > cycle - 2:
                break
            if self.predict_outcome(head)[0] != rm.ABORTED:
                break
            self.tx_pending.popleft()
            head.dropped = True
        if self.tx_pending and cycle >= self.tx_pending[0].arm_cycle + 2:
            order = self.tx_pending.popleft()
            order.frame_start = index
            order.start_take = cycle
            order.start_lane_seen = column.lane
            self.frame_orders[index] = order
            self.latency_arm(order, cycle)

    def _tx_frame(self, frame):
        self.tx_frames.append(frame)
        if TRACE:
            self.log.info("frame blocks %d-%d, takes %d-%d, lane %d, %d bytes, %s", frame.start_block,
                          frame.end_block, frame.start_cycle, frame.end_cycle, frame.start_lane,
                          len(frame.raw), frame.status)
        order = self.frame_orders.pop(frame.start_block, None)
        self._settle_commits(self.cycle)
        if frame.status == "good":
            self.pcap.write(frame.frame, frame.end_cycle * CLOCK_PS // 1000)
            packet = self.peer.receive(frame, frame.end_cycle)
            if order is not None:
                self._check_order_frame(order, frame, packet)
        else:
            self.pcap_abort.write(frame.data[:-4] if len(frame.data) > 4 else frame.data,
                                  frame.end_cycle * CLOCK_PS // 1000)
            if order is None:
                self.error(f"frame ended {frame.status} at block {frame.end_block} with no order to abort")
            else:
                order.frame = frame
        for callback in self.on_tx_frame:
            callback(frame, order)

    def _check_order_frame(self, order, frame, packet):
        from scapy.all import TCP  # noqa: PLC0415
        order.frame = frame
        if packet is None:
            self.error(f"order tag {order.tag}: frame is not TCP")
            return
        # A good frame that is not TCP is a host frame that started while the order waited, and a TCP
        # frame of another sequence number is a retransmission or ACK that went first. Either way the
        # order goes back to the queue, unless it has already ended without its commit: the wire was
        # busy until now, so it ended before its own start block and never reaches the wire.
        tcp = packet[TCP] if TCP in packet else None
        payload = bytes(tcp.payload)[:order.template.length] if tcp is not None else b""
        if tcp is None or tcp.seq != order.seq or len(payload) != order.template.length:
            order.frame_start = None
            order.start_take = None
            order.frame = None
            if order.outcome in (None, rm.COMMITTED):
                self.tx_pending.appendleft(order)
            else:
                order.dropped = True
            return
        if order.outcome not in (None, rm.COMMITTED):
            self.error(f"order tag {order.tag} with outcome {rm.OUTCOME_NAMES[order.outcome]} ended with a terminate")
        expected = order.message()
        if payload != expected and order.template.zero_alias(payload, expected):
            self.model.adopt_zero(order, payload)
            expected = payload
        if payload != expected:
            diffs = [i for i in range(len(expected)) if payload[i] != expected[i]]
            self.error(f"order tag {order.tag}: payload differs at offsets {diffs[:12]}: "
                       f"seen {payload[diffs[0]:diffs[0] + 10].hex()}, model {expected[diffs[0]:diffs[0] + 10].hex()} "
                       f"(late {[(i, hex(v)) for i, v in order.late_values.items()]})")
        if frame.start_lane != order.lane:
            self.error(f"order tag {order.tag}: start lane {frame.start_lane}, model {order.lane}")
        self._cover_order_frame(order, frame, packet)

    def _cover_order_frame(self, order, frame, packet):
        from scapy.all import TCP, Dot1Q  # noqa: PLC0415
        speed = self.results["speed"]
        tcp = packet[TCP]
        self.cover(f"order frame {speed}")
        self.cover(f"start lane {frame.start_lane}")
        self.cover(f"start lane {frame.start_lane} {speed}")
        self.cover(f"message of {order.template.length} bytes")
        self.cover("VLAN on" if Dot1Q in packet else "VLAN off")
        options = [option[0] for option in tcp.options]
        self.cover("timestamps on" if "Timestamp" in options else "timestamps off")
        if Dot1Q in packet and "Timestamp" in options:
            self.cover("VLAN with timestamps")
        if Dot1Q not in packet and "Timestamp" not in options:
            self.cover("plain frame, no VLAN and no timestamps")
        for _, size in order.template.late:
            self.cover(f"late field of {size} bytes")
        self.cover(f"{-(-order.template.length // 128)} cells per message")
        self.cover_sessions.add(order.session)
        if tcp.seq + order.template.length > 1 << 32:
            self.cover("sequence wrap")

    def latency_arm(self, order, take):
        if self.speed_25g:
            value = take - order.arm_cycle
        else:
            value = take - self.take_cycle_at_or_after(order.arm_cycle)
        order.arm_latency = value
        self.latency["arm_to_start"].append((value, {"tag": order.tag, "arm": order.arm_cycle, "take": take,
                                                      "speed": self.results["speed"], "phase": self.tx_phase}))

    # receive side
    def rx_send(self, frame, lane=0, fcs=True, error_column=None, ack=None):
        """Queue a frame on the receive line; frame has no FCS unless fcs is False."""
        data = with_fcs(frame) if fcs else frame
        columns = pcs.frame_columns(data, lane)
        if error_column is not None:
            columns[error_column] = ([pcs.XG_ERROR] * 8, 0xFF)
        last_chars, _ = columns[-1]
        term_lane = last_chars.index(pcs.XG_TERM)
        idle_columns = 1 if 8 - term_lane + 8 >= 12 else 2
        self.rx_columns.extend(columns)
        good = fcs and error_column is None and len(data) >= 64
        if good:
            self.rx_columns.append((None, data[:-4]))
        self.rx_columns.extend([pcs.idle_column()] * idle_columns)
        self.rx_frames_sent.append(data)
        if ack is not None:
            self.rx_pending_acks.append(ack)
            self.model.ack(*ack)

    def _rx_next_block(self):
        while self.rx_nbits < 66 + self.rx_offset:
            if self.rx_columns:
                chars, ctrl = self.rx_columns.popleft()
                if chars is None:
                    self.pcap.write(ctrl, self.cycle * CLOCK_PS // 1000)
                    continue
            else:
                chars, ctrl = pcs.idle_column()
            if chars == "raw":
                sync, payload = ctrl
            else:
                sync, payload = pcs.encode(chars, ctrl)
            payload = self.rx_scrambler.scramble(payload)
            self.rx_bits |= pcs.pack_block(sync, payload) << self.rx_nbits
            self.rx_nbits += 66
        if self.rx_offset:
            self.rx_bits >>= self.rx_offset
            self.rx_nbits -= self.rx_offset
            self.rx_offset = 0
        block = self.rx_bits & ((1 << 66) - 1)
        self.rx_bits >>= 66
        self.rx_nbits -= 66
        if self.rx_faults:
            fault = self.rx_faults.pop(0)
            if fault == "sync":
                block = (block & ~3) | self.rng.choice((0, 3))
            elif fault == "bit":
                block ^= 1 << self.rng.randrange(2, 66)
        return block

    def rx_inject(self, kind, count=1):
        self.rx_faults.extend([kind] * count)

    def rx_raw(self, sync, payload):
        """Queue one block as given (payload before scrambling), whatever its type."""
        self.rx_columns.append(("raw", (sync, payload)))

    # strategy
    def new_tag(self):
        tag = self.tag_next
        self.tag_next = (self.tag_next + 1) & 0xFF
        return tag

    def arm(self, session, template, at=None, tag=None):
        at = self.cycle + 1 if at is None else at
        order = Order(self.new_tag() if tag is None else tag, session, self.model.templates[template], at)
        order.template_index = template
        self.schedule[at].append(("arm", order, None))
        self.all_orders.append(order)
        return order

    def late(self, order, index, value, at=None):
        at = self.cycle + 1 if at is None else at
        self.schedule[at].append(("late", order, (index, value)))

    def commit(self, order, at=None):
        at = self.cycle + 1 if at is None else at
        self.schedule[at].append(("commit", order, None))

    def abort(self, order, at=None):
        at = self.cycle + 1 if at is None else at
        self.schedule[at].append(("abort", order, None))

    def expected_reply(self, order, cycle):
        """Set of reply codes the specification allows for an arm in cycle."""
        busy_possible = set()
        others = list(self.accepted) + [o for o in self.tx_pending if o not in self.accepted]
        for other in others:
            if other is order:
                continue
            decided = self.decided_by(other, cycle) if other.outcome is None else other.outcome
            if decided is None:
                busy_possible.add(True)
                continue
            if decided == "undecided":
                self.busy_reason = f"tag {other.tag} undecided"
                return {rm.BUSY}
            if decided == rm.COMMITTED:
                start = getattr(other, "start_take", None)
                if start is None or start - 1 > cycle:
                    self.busy_reason = f"tag {other.tag} committed, start take {start}"
                    return {rm.BUSY}
        codes = self.release_codes(order, cycle)
        if busy_possible:
            codes.add(rm.BUSY)
        return codes

    def release_codes(self, order, cycle):
        """Arm codes with the cells of orders that ended before cycle counted as free.

        The model returns cells at the done, which comes up to four cycles after the outcome,
        but cells released by an abort count as free from the cycle after the abort. A late
        miss or missing commit is settled in its error block's load cycle, and the
        specification gives its release no cycle, so its cells may or may not count yet."""
        sure_pool = sure_session = maybe_pool = maybe_session = 0
        for other in list(self.accepted) + [o for o in self.recent_dones if o.done_cycle >= cycle]:
            if other is order:
                continue
            outcome, settle = self.predict_outcome(other)
            if other.outcome is None:
                # still held in the model: count it free if it ended before the arm
                if outcome in (None, rm.COMMITTED) or settle is None or settle >= cycle:
                    continue
                sign = 1
            else:
                # returned in the model at its done: count it held if it ended in or after the arm cycle
                if other.outcome == rm.COMMITTED or (settle is not None and settle < cycle):
                    continue
                sign = -1
            need = sign * cells_for(other.template.length)
            mine = need if other.session == order.session else 0
            if outcome == rm.ABORTED and other.outcome in (None, rm.ABORTED):
                sure_pool += need
                sure_session += mine
            else:
                maybe_pool += need
                maybe_session += mine
        free = self.model.pool_free
        codes = {self.model.arm_code(order.session, order.template_index, pool_free=free + sure_pool,
                                     released=sure_session)}
        if maybe_pool:
            codes.add(self.model.arm_code(order.session, order.template_index,
                                          pool_free=free + sure_pool + maybe_pool,
                                          released=sure_session + maybe_session))
        return codes

    def decided_by(self, order, cycle):
        """The order's state at the end of cycle: undecided, an outcome, or None if unsure."""
        outcome, settle = self.predict_outcome(order)
        if settle is None:
            return "undecided" if order.outcome is None else None
        if settle <= cycle:
            return outcome
        if outcome in (rm.LATE_MISS, rm.NO_COMMIT) and settle <= cycle + 2:
            return None
        return "undecided"

    def load_cycle(self, order, block):
        start = getattr(order, "frame_start", None)
        if start is None:
            return None
        index = start + block
        if index < len(self.take_cycles):
            return self.take_cycles[index] - 1
        return None

    def predict_outcome(self, order):
        """Outcome and settle cycle of an order from the stimulus and the observed blocks."""
        template = order.template
        session = self.model.sessions[order.session]
        header = session.header_length
        lane = order.lane if order.lane is not None else template.start_lane(header)
        events = []
        if order.abort_cycle is not None and order.abort_cycle >= order.arm_cycle + 2:
            events.append((order.abort_cycle, 0, rm.ABORTED))
        commit_point = None
        if order.commit_cycle is not None and order.commit_cycle >= order.arm_cycle + 2:
            late_ok = True
            last = order.commit_cycle
            for index in range(len(template.late)):
                cycle = order.late_cycles.get(index)
                if cycle is None or cycle < order.arm_cycle + 2:
                    late_ok = False
                    break
                last = max(last, cycle)
            if late_ok:
                commit_point = last
        for index in range(len(template.late)):
            load = self.load_cycle(order, template.due_block(index, lane, header))
            if load is None:
                continue
            cycle = order.late_cycles.get(index)
            if cycle is None or cycle < order.arm_cycle + 2 or cycle > load - 1:
                events.append((load - 1, 2, rm.LATE_MISS))
        load = self.load_cycle(order, template.terminate_block(lane, header))
        if load is not None and (commit_point is None or commit_point > load - 1):
            events.append((load - 1, 2, rm.NO_COMMIT))
        if commit_point is not None:
            events.append((commit_point, 1, rm.COMMITTED))
        if not events:
            return None, None
        events.sort()
        settle, _, outcome = events[0]
        # The specification does not say whether a miss settles in the last cycle a word could
        # still make its block or in the block's load cycle, so an abort in the load cycle may win.
        order.alternatives = set()
        if outcome in (rm.LATE_MISS, rm.NO_COMMIT) and order.abort_cycle == settle + 1:
            order.alternatives.add(rm.ABORTED)
        return outcome, settle

    def _reply(self, tag, code, cycle):
        arm_cycle = cycle - 2
        order = self.arms.pop(arm_cycle, None)
        self.replies.append((cycle, tag, code))
        if order is None:
            self.error(f"reply tag {tag} code {code} in cycle {cycle} with no arm in cycle {arm_cycle}")
            return
        if tag != order.tag:
            self.error(f"reply tag {tag}, arm tag {order.tag}")
        self._settle_commits(arm_cycle)
        allowed = self.reply_override or self.expected_reply(order, arm_cycle)
        order.reply = code
        order.reply_allowed = allowed
        if TRACE:
            self.log.info("arm tag %d in cycle %d: %s", order.tag, arm_cycle, rm.REPLY_NAMES[code])
        if code not in allowed:
            reason = f" ({self.busy_reason})" if allowed == {rm.BUSY} else ""
            self.error(f"arm tag {order.tag} (session {order.session}, template {order.template_index}) "
                       f"replied {rm.REPLY_NAMES[code] if code < 10 else code}, model allows "
                       f"{[rm.REPLY_NAMES[c] for c in sorted(allowed)]}{reason}")
        self.cover(f"reply {rm.REPLY_NAMES[code] if code < len(rm.REPLY_NAMES) else code}")
        if code == rm.ACCEPT:
            self.model.accept(order)
            self.cover_cells_held = max(self.cover_cells_held, 512 - self.model.pool_free)
            self.accepted.append(order)
            self.tx_pending.append(order)

    def _settle_commits(self, cycle):
        for order in self.accepted:
            if getattr(order, "model_committed", False):
                continue
            outcome, settle = self.predict_outcome(order)
            if outcome == rm.COMMITTED and settle <= cycle:
                order.model_committed = True
                self.model.commit(order)

    def _done(self, tag, outcome, cycle):
        self.dones.append((cycle, tag, outcome))
        if not self.accepted:
            self.error(f"done tag {tag} outcome {outcome} with no accepted order")
            return
        order = self.accepted.popleft()
        order.outcome = outcome
        if TRACE:
            self.log.info("done tag %d in cycle %d: %s (arm %d, late %s, commit %s, abort %s, start take %s, lane %s)",
                          tag, cycle, rm.outcome_name(outcome), order.arm_cycle, order.late_cycles,
                          order.commit_cycle, order.abort_cycle, order.start_take, order.lane)
        order.done_cycle = cycle
        self.recent_dones.append(order)
        if tag != order.tag:
            self.error(f"done tag {tag}, oldest accepted order has tag {order.tag}")
        expected, settle = self.predict_outcome(order)
        order.expected_outcome = expected
        name = rm.OUTCOME_NAMES[outcome] if outcome < len(rm.OUTCOME_NAMES) else str(outcome)
        self.cover(f"outcome {name}")
        if order.forced_outcome is not None:
            expected = order.forced_outcome
        # also_allowed names outcomes whose cause the model cannot time, such as a link fault.
        excused = outcome != expected and outcome in getattr(order, "also_allowed", ())
        if expected is not None and outcome != expected and outcome not in getattr(order, "alternatives", ()) \
                and not excused:
            self.error(f"order tag {order.tag}: done {name}, model {rm.OUTCOME_NAMES[expected]}")
        if settle is not None and cycle - settle > 4 and order.forced_outcome is None and not excused:
            self.error(f"order tag {order.tag}: done {cycle - settle} cycles after its outcome settled (limit 4)")
        if outcome == rm.COMMITTED:
            if not getattr(order, "model_committed", False):
                order.model_committed = True
                self.model.commit(order)
        else:
            if getattr(order, "model_committed", False):
                # Follow the design's decision, so that one wrong outcome is reported once.
                self.model.uncommit(order)
                order.model_committed = False
            self.model.release(order)
            if order.frame_start is None:
                order.dropped = True
                if order in self.tx_pending:
                    self.tx_pending.remove(order)

    # stream sinks
    def _stream_sample(self, key, prefix, ready_name, on_packet):
        h = self.h
        valid = int(h[f"{prefix}_tvalid"].value)
        ready = self.last_drive.get(ready_name, 0)
        if not valid:
            if key in self.stream_hold:
                self.error(f"{prefix}_tvalid fell before the transfer")
                del self.stream_hold[key]
            return
        data = int(h[f"{prefix}_tdata"].value)
        keep = int(h[f"{prefix}_tkeep"].value)
        last = int(h[f"{prefix}_tlast"].value)
        user = int(h[f"{prefix}_tuser"].value)
        word = (data, keep, last, user)
        held = self.stream_hold.pop(key, None)
        if held is not None and held != word:
            self.error(f"{prefix} word changed while waiting for tready")
        if not ready:
            self.stream_hold[key] = word
            return
        if keep == 0 or (keep & (keep + 1)) != 0:
            self.error(f"{prefix}_tkeep {keep:#04x} is not contiguous from lane 0")
        if keep != 0xFF and not last:
            self.error(f"{prefix}_tkeep {keep:#04x} on a word that is not the last")
        count = bin(keep).count("1")
        on_packet(data.to_bytes(8, "little")[:count], last, user)

    def _payload_packet(self, data, last, user):
        self.payload_current.extend(data)
        if last:
            self.payload_packets.append((user, bytes(self.payload_current), self.cycle))
            self.payload_current = bytearray()

    def _host_packet(self, data, last, user):
        self.host_current.extend(data)
        if last:
            self.host_packets.append((user, bytes(self.host_current), self.cycle))
            self.host_current = bytearray()

    def host_send(self, frame):
        if len(frame) < 60:
            self.cover("host frame under 60 bytes")
        words = []
        for offset in range(0, len(frame), 8):
            chunk = frame[offset:offset + 8]
            keep = (1 << len(chunk)) - 1
            words.append((int.from_bytes(chunk.ljust(8, b"\0"), "little"), keep, int(offset + 8 >= len(frame))))
        self.host_tx_queue.append(words)

    # registers
    async def write(self, address, value, limit=2000):
        dut = self.dut
        while self.axi_busy_w:
            await RisingEdge(dut.clk)
        self.axi_busy_w = True
        dut.host_toe_awaddr.value = address
        dut.host_toe_wdata.value = value & 0xFFFFFFFF
        dut.host_toe_wstrb.value = 0xF
        dut.host_toe_awvalid.value = 1
        dut.host_toe_wvalid.value = 1
        dut.host_toe_bready.value = 1
        aw = w = False
        for _ in range(limit):
            await RisingEdge(dut.clk)
            if not aw and int(dut.toe_host_awready.value):
                aw = True
                dut.host_toe_awvalid.value = 0
            if not w and int(dut.toe_host_wready.value):
                w = True
                dut.host_toe_wvalid.value = 0
            if aw and w and int(dut.toe_host_bvalid.value):
                dut.host_toe_bready.value = 0
                response = int(dut.toe_host_bresp.value)
                self.axi_busy_w = False
                if response != 0:
                    self.error(f"write {address:#06x} response {response}")
                return
        self.axi_busy_w = False
        raise CheckError(f"register write {address:#06x} got no response in {limit} cycles")

    async def read(self, address, limit=2000):
        dut = self.dut
        while self.axi_busy_r:
            await RisingEdge(dut.clk)
        self.axi_busy_r = True
        dut.host_toe_araddr.value = address
        dut.host_toe_arvalid.value = 1
        dut.host_toe_rready.value = 1
        ar = False
        for _ in range(limit):
            await RisingEdge(dut.clk)
            if not ar and int(dut.toe_host_arready.value):
                ar = True
                dut.host_toe_arvalid.value = 0
            if ar and int(dut.toe_host_rvalid.value):
                dut.host_toe_rready.value = 0
                value = int(dut.toe_host_rdata.value)
                response = int(dut.toe_host_rresp.value)
                self.axi_busy_r = False
                if response != 0:
                    self.error(f"read {address:#06x} response {response}")
                return value
        self.axi_busy_r = False
        raise CheckError(f"register read {address:#06x} got no response in {limit} cycles")

    async def poll(self, address, mask, value, limit=5000):
        start = self.cycle
        while self.cycle - start < limit:
            data = await self.read(address)
            if data & mask == value:
                return data
        raise CheckError(f"register {address:#06x} & {mask:#x} never became {value:#x} in {limit} cycles")

    async def counter(self, name):
        return await self.read(rm.count(name))

    # bring-up
    async def bring_up(self, tick_period=None):
        await self.start()
        await self.poll(rm.STATUS, rm.INIT_DONE, rm.INIT_DONE, limit=3000)
        self.model.init_done = True
        identifier = await self.read(rm.ID)
        if identifier != rm.ID_VALUE:
            self.error(f"ID reads {identifier:#x}")
        await self.poll(rm.STATUS, rm.BLOCK_LOCK, rm.BLOCK_LOCK, limit=40000)
        status = await self.read(rm.STATUS)
        if bool(status & rm.SPEED_25G) != self.speed_25g:
            self.error(f"STATUS.SPEED_25G {status:#x} does not follow the strap")
        mac = self.model.local_mac
        await self.write(rm.LOCAL_MAC_LO, int.from_bytes(mac[2:6], "big"))
        await self.write(rm.LOCAL_MAC_HI, int.from_bytes(mac[0:2], "big"))
        await self.write(rm.LOCAL_IP, int.from_bytes(self.model.local_ip, "big"))
        if tick_period is not None:
            await self.write(rm.TICK_PERIOD, tick_period)
        # Remote fault clears after 128 columns of idle, so let the link settle.
        await self.poll(rm.STATUS, rm.LOCAL_FAULT | rm.REMOTE_FAULT, 0, limit=5000)

    async def command_wait(self, status_address):
        await self.poll(status_address, 1, 0, limit=5000)
        return await self.read(status_address)

    async def activate(self, index, **config):
        from .model import Session  # noqa: PLC0415
        session = Session(index, **config)
        for address, value in session.staging():
            await self.write(address, value)
        await self.write(rm.SESSION_CMD, rm.CMD_ACTIVATE | index << 8)
        status = await self.command_wait(rm.SESSION_CMD_STATUS)
        if status & 2:
            self.error(f"activate of session {index} refused")
        state = await self.read(rm.session_state(index))
        if state & 7 != rm.STATE_ACTIVE:
            self.error(f"session {index} state {state & 7} after activate")
        session.state = rm.STATE_ACTIVE
        session.generation = (state >> 8) & 0xF
        self.model.sessions[index] = session
        self.peer.attach(session)
        return session

    async def load_template(self, index, template, expect_valid=True):
        message = template.message.ljust(512, b"\0")
        for line in range((template.length + 31) // 32):
            for k in range(8):
                chunk = message[line * 32 + 4 * k: line * 32 + 4 * k + 4]
                await self.write(rm.tmpl_line(k), int.from_bytes(chunk, "little"))
            await self.write(rm.TMPL_CMD, rm.TMPL_WRITE_LINE | index << 4 | line << 8)
            await self.command_wait(rm.TMPL_STATUS)
        await self.write(rm.TMPL_LENGTH, template.length)
        enables = (1 << len(template.late)) - 1
        await self.write(rm.TMPL_LATE_EN, enables)
        for i in range(4):
            offset, size = template.late[i] if i < len(template.late) else (0, 0)
            await self.write(rm.tmpl_late(i), offset | size << 16)
        await self.write(rm.TMPL_COMP, template.comp_offset or 0)
        await self.write(rm.TMPL_DECLARED, template.declared)
        await self.write(rm.TMPL_CMD, rm.TMPL_WRITE_DESCRIPTOR | index << 4)
        await self.command_wait(rm.TMPL_STATUS)
        await self.write(rm.TMPL_CMD, rm.TMPL_COMMIT | index << 4)
        status = await self.command_wait(rm.TMPL_STATUS)
        refused = bool(status & 2)
        if refused == expect_valid:
            self.error(f"template {index} commit {'refused' if refused else 'accepted'}")
        if not refused:
            engine_sum = status >> 16
            if engine_sum != template.template_sum():
                self.error(f"template {index} sum {engine_sum:#06x}, model {template.template_sum():#06x}")
            self.model.templates[index] = template
        return status

    async def snapshot(self, index):
        await self.write(rm.SESSION_CMD, rm.CMD_SNAPSHOT | index << 8)
        await self.command_wait(rm.SESSION_CMD_STATUS)
        values = {}
        for name, address in (("session", rm.SNAP_SESSION), ("snd_una", rm.SNAP_SND_UNA),
                              ("snd_nxt", rm.SNAP_SND_NXT), ("snd_wnd", rm.SNAP_SND_WND),
                              ("rcv_nxt", rm.SNAP_RCV_NXT), ("cells", rm.SNAP_CELLS)):
            values[name] = await self.read(address)
        return values

    async def check_snapshot(self, index, cells=True):
        snap = await self.snapshot(index)
        session = self.model.sessions[index]
        if snap["session"] & 0x1F != index:
            self.error(f"SNAP_SESSION {snap['session']} for session {index}")
        if snap["snd_nxt"] != session.snd_nxt:
            self.error(f"session {index}: SNAP_SND_NXT {snap['snd_nxt']:#x}, model {session.snd_nxt:#x}")
        if cells and snap["cells"] & 0x3FF != session.cells:
            self.error(f"session {index}: SNAP_CELLS {snap['cells']}, model {session.cells}")
        return snap

    # quiet and final checks
    async def quiesce(self, limit=20000):
        """Wait until every accepted order has its done and the line is idle."""
        await self.until(lambda: not self.accepted and not self.schedule and not self.rx_columns
                         and self.tx_mac.current is None, limit, "quiet line")
        await self.cycles(64)

    def check_streams(self, sessions=None):
        """Every committed message reached the peer exactly once and in order."""
        for index, peer in self.peer.sessions.items():
            if sessions is not None and index not in sessions:
                continue
            expected = bytes(peer.session.committed_bytes)
            if bytes(peer.stream) != expected:
                common = 0
                while common < min(len(peer.stream), len(expected)) and peer.stream[common] == expected[common]:
                    common += 1
                self.error(f"session {index}: peer stream {len(peer.stream)} bytes, committed {len(expected)}, "
                           f"first difference at {common}")

    def record(self, **values):
        self.results.update(values)

    def stop(self):
        """Stop this bench's clock and cycle loop, so that the next bench of a test starts clean."""
        for task in (getattr(self, "loop_task", None), getattr(self, "clock_task", None)):
            if task is not None and not task.done():
                task.cancel()
        clock_stop = getattr(getattr(self, "clock", None), "stop", None)
        if clock_stop is not None:
            try:
                clock_stop()
            except Exception:  # noqa: BLE001
                pass

    def finish(self, tshark=False):
        self.stop()
        self.pcap.close()
        self.pcap_abort.close()
        for cycle, text in self.peer.errors:
            self.errors.append((cycle, "peer: " + text))
        if tshark:
            frames, findings = tshark_check(self.pcap.path)
            self.record(tshark_frames=frames, tshark_findings=len(findings))
            for name, line in findings[:20]:
                self.error(f"tshark {name}: {line}")
            if frames == 0:
                self.error("capture holds no frame for tshark")
        if self.latency["arm_to_start"]:
            values = self.latency["arm_to_start"]
            self.record(arm_to_start_max=max(v for v, _ in values))
        if self.latency["late_to_block"]:
            values = self.latency["late_to_block"]
            self.record(late_to_block_max=max(v for v, _ in values))
        replaced = sum(self.tx_receiver.replaced.values())
        self.record(far_end_replaced_blocks=replaced)
        self.record(errors=len(self.errors), cycles=self.cycle, rx_slips=self.rx_slips,
                    ip_id_gaps=self.peer.ip_id_gaps)
        kinds = {}
        for cycle, text in self.errors:
            key = re.sub(r"0x[0-9a-f]+|\d+", "N", text)[:70]
            entry = kinds.setdefault(key, [0, cycle, text])
            entry[0] += 1
        for count, cycle, text in sorted(kinds.values(), key=lambda entry: -entry[0]):
            self.log.info("%d errors like: cycle %d: %s", count, cycle, text)
        if self.cover_sessions:
            self.cover(f"orders on {len(self.cover_sessions)} sessions")
        if self.cover_cells_held >= 128:
            self.cover("128 or more pool cells held")
        with open(os.path.join(build_dir(), f"{self.name}_cover_points.json"), "w",
                  encoding="utf-8") as handle:
            json.dump(dict(sorted(self.cover_hits.items())), handle, indent=1)
        path = os.path.join(build_dir(), f"{self.name}.json")
        with open(path, "w", encoding="utf-8") as handle:
            json.dump({"results": self.results, "latency": self.latency,
                       "error_kinds": sorted(kinds.values(), key=lambda entry: -entry[0]),
                       "errors": [[c, t] for c, t in self.errors[:200]]}, handle, indent=1)
        self.log.info("results: %s", json.dumps(self.results))
        if self.errors:
            raise CheckError(f"{len(self.errors)} errors, first: cycle {self.errors[0][0]}: {self.errors[0][1]}")


def default_template(length=64, late=((10, 4),), comp=None, declared=0, seed=0):
    rng = random.Random(seed)
    message = bytes(rng.randrange(256) for _ in range(length))
    if comp is None:
        comp = length - 2 if late else None
    return Template(message, late, comp, declared)


def first_take_after(tb, cycle):
    """First take cycle after cycle."""
    cycle += 1
    while not tb.request(cycle - 1):
        cycle += 1
    return cycle


def nth_take(tb, start_take, blocks):
    """Take cycle of the block that comes blocks after the block taken in start_take."""
    cycle = start_take
    for _ in range(blocks):
        cycle = first_take_after(tb, cycle)
    return cycle


async def wait_start(tb, order, limit=2000):
    await tb.until(lambda: order.start_take is not None or order.outcome is not None or
                   (order.reply is not None and order.reply != rm.ACCEPT), limit, f"start of order tag {order.tag}")
    return order.start_take


async def wait_reply(tb, order, limit=50):
    await tb.until(lambda: order.reply is not None, limit, f"reply to arm tag {order.tag}")
    return order.reply


async def wait_done(tb, order, limit=5000):
    if order.reply is None:
        await wait_reply(tb, order)
    if order.reply != rm.ACCEPT:
        return None
    await tb.until(lambda: order.outcome is not None, limit, f"done of order tag {order.tag}")
    return order.outcome


def check_error_block(tb, order):
    """An ended frame's error block sits where the order's outcome puts it."""
    frame = order.frame
    outcome = order.outcome
    if frame is None or outcome == rm.COMMITTED:
        return
    if frame.status != "aborted":
        tb.error(f"order tag {order.tag} ({rm.OUTCOME_NAMES[outcome]}) frame ended {frame.status}")
        return
    load = tb.take_cycles[frame.end_block] - 1
    session = tb.model.sessions[order.session]
    header = session.header_length
    template = order.template
    if outcome == rm.ABORTED and order.expected_outcome in (rm.LATE_MISS, rm.NO_COMMIT):
        outcome = order.expected_outcome
    if outcome == rm.ABORTED:
        expected = order.abort_cycle + 1
        while not tb.request(expected):
            expected += 1
    elif outcome == rm.LATE_MISS:
        blocks = [template.due_block(i, order.lane, header) for i in range(len(template.late))
                  if order.late_cycles.get(i) is None or
                  order.late_cycles[i] > tb.load_cycle(order, template.due_block(i, order.lane, header)) - 1]
        expected = tb.load_cycle(order, min(blocks)) if blocks else None
    elif outcome == rm.NO_COMMIT:
        expected = tb.load_cycle(order, template.terminate_block(order.lane, header))
    else:
        return
    if expected is not None and load != expected:
        tb.error(f"order tag {order.tag} ({rm.OUTCOME_NAMES[outcome]}): error block loaded in cycle {load}, "
                 f"expected {expected}")


async def standard_setup(dut, name, speed_25g=True, sessions=(0,), templates=None, session_config=None,
                         tick_period=None, seed=1, tx_phase=0, rx_phase=0, rx_offset=3, watchdog=200_000):
    tb = Testbench(dut, name, seed=seed, speed_25g=speed_25g, tx_phase=tx_phase, rx_phase=rx_phase,
                   rx_offset=rx_offset, watchdog=watchdog)
    await tb.bring_up(tick_period=tick_period)
    for index in sessions:
        config = dict(rto=2_000_000, quota=64)
        if session_config is not None:
            config.update(session_config(index))
        await tb.activate(index, **config)
    for index, template in (templates or {}).items():
        await tb.load_template(index, template)
    # An arm right after a template commit is checked on its own (test_arm_after_template_commit).
    await tb.cycles(64)
    return tb


async def simple_order(tb, session, template_index, late_at=2, commit_at=None, values=None, tries=4):
    """Arm an order, give its late words from late_at cycles after the arm, then commit.

    A refusal is already an error of the reply check. The arm is tried again on a quiet
    line so that the rest of the test still runs.
    """
    template = tb.model.templates[template_index]
    values = values or {i: tb.rng.getrandbits(64) for i in range(len(template.late))}
    for _ in range(tries):
        order = tb.arm(session, template_index)
        t = order.arm_cycle
        for i, value in values.items():
            tb.late(order, i, value, at=t + late_at + i)
        tb.commit(order, at=t + (commit_at if commit_at is not None else late_at + len(values)))
        if await wait_reply(tb, order) == rm.ACCEPT:
            return order
        await tb.until(lambda: not tb.schedule and tb.tx_mac.current is None and not tb.tx_pending, 20000,
                       "quiet line after a refused arm")
        await tb.cycles(20)
    return order
