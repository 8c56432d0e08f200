"""Bench environment for the frame builder: packed types, a model of the
MAC's pop and start rules, the pool and host sources, and reference frames
built with scapy."""

import random
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer
from scapy.layers.inet import IP, TCP
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

CLOCK_PS = 2560
ORDER, RETRANS, ACK, HOST = 0, 1, 2, 3
TMPL_WRITE_LINE, TMPL_WRITE_DESC, TMPL_COMMIT, TMPL_INVALIDATE = 0, 1, 2, 3
CMD_ACTIVATE = 1


class Packed:
    """A SystemVerilog packed struct, fields listed most significant first."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(w for _, w in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = values.get(name, 0)
            assert 0 <= value < (1 << width), (name, value)
            word = (word << width) | value
        return word

    def unpack(self, word):
        out = {}
        for name, width in reversed(self.fields):
            out[name] = word & ((1 << width) - 1)
            word >>= width
        return out


LINK = Packed(("block_lock", 1), ("hi_ber", 1), ("local_fault", 1), ("remote_fault", 1))
GCFG = Packed(("local_mac", 48), ("local_ip", 32), ("ip_ttl", 8), ("rx_window", 16),
              ("ack_delay_us", 16), ("ack_bound", 16), ("retrans_bound", 16),
              ("host_bound", 16), ("expiry_limit", 4), ("probe_limit", 4), ("rto_max", 21))
SESSION_CFG = Packed(("peer_mac", 48), ("peer_ip", 32), ("local_port", 16), ("peer_port", 16),
                     ("vlan_en", 1), ("vlan_tci", 16), ("ts_en", 1), ("mss", 11),
                     ("snd_scale", 4), ("rcv_scale", 4), ("rto_base", 21), ("quota", 10))
SESSION_OP = Packed(("valid", 1), ("cmd", 3), ("session", 5))
FRAME_CMD = Packed(("generation", 4), ("kind", 2), ("session", 5), ("template_id", 4), ("tag", 8),
                   ("start_lane4", 1), ("bank", 1), ("seq", 32), ("length", 10),
                   ("payload_sum", 16), ("cells", 36), ("probe", 1), ("bounded", 1))
ORDER_EVENT = Packed(("valid", 1), ("bank", 1))
FRAME_END = Packed(("valid", 1), ("kind", 2), ("session", 5), ("errored", 1), ("flushed", 1),
                   ("committed", 1), ("first_cell", 9), ("ack", 32), ("right_edge", 32))
TEMPLATE_INFO = Packed(("valid", 1), ("length", 10), ("late_en", 4), ("lane4", 4),
                       ("payload_sum", 16))
PREBLOCK = Packed(("sof", 1), ("start_lane4", 1), ("eof", 1), ("last_lane", 3),
                  ("crc_mask", 8), ("error", 1), ("mute", 1), ("data", 64))
POOL_WRITE = Packed(("generation", 4), ("valid", 1), ("cell_index", 9), ("word", 2), ("last", 1), ("data", 256))
POOL_READ = Packed(("valid", 1), ("cell_index", 9), ("word", 2))
HOST_WORD = Packed(("valid", 1), ("last", 1), ("keep", 8), ("data", 64))
HOST_READ = Packed(("read", 1), ("rewind", 1), ("release_frame", 1))
TEMPLATE_REQ = Packed(("valid", 1), ("op", 2), ("template_id", 4), ("word", 4), ("line", 256),
                      ("length", 10), ("late_en", 4), ("late_offset", 36), ("late_size", 16),
                      ("comp_offset", 9), ("declared_sum", 16))
TEMPLATE_STATUS = Packed(("ready", 1), ("error", 1), ("sum", 16))


def ones_add(a, b):
    s = a + b
    return (s & 0xFFFF) + (s >> 16)


def ones_sum_bytes(data):
    total = 0
    for i in range(0, len(data), 2):
        hi = data[i]
        lo = data[i + 1] if i + 1 < len(data) else 0
        total = ones_add(total, (hi << 8) | lo)
    return total


def header_length(ts, vlan):
    return 54 + (4 if vlan else 0) + (12 if ts else 0)


class Template:
    """A message template with late fields, as software writes it."""

    def __init__(self, data, fields, comp, declared):
        self.data = bytes(data)
        self.fields = list(fields)
        self.comp = comp
        self.declared = declared

    @property
    def length(self):
        return len(self.data)

    def masked(self):
        body = bytearray(self.data)
        for offset, size in self.fields:
            body[offset:offset + size] = bytes(size)
        body[self.comp:self.comp + 2] = bytes(2)
        return bytes(body)

    def template_sum(self):
        return ones_sum_bytes(self.masked())

    def lane4(self, ts, vlan):
        head = header_length(ts, vlan)
        cross = []
        for start in (0, 4):
            count = 0
            for offset, size in self.fields:
                lane = (start + 8 + head + offset) % 8
                if lane + size > 8:
                    count += 1
            cross.append(count)
        return cross[1] < cross[0]

    def message(self, values):
        body = bytearray(self.data)
        late = 0
        for (offset, size), value in zip(self.fields, values):
            raw = (value & ((1 << (8 * size)) - 1)).to_bytes(size, "big")
            body[offset:offset + size] = raw
            for k, byte in enumerate(raw):
                late = ones_add(late, byte << 8 if (offset + k) % 2 == 0 else byte)
        comp = ones_add(self.declared, ~late & 0xFFFF)
        if self.comp % 2 == 0:
            body[self.comp:self.comp + 2] = bytes([comp >> 8, comp & 0xFF])
        else:
            body[self.comp:self.comp + 2] = bytes([comp & 0xFF, comp >> 8])
        return bytes(body)


def mac_bytes(value):
    return ":".join(f"{b:02x}" for b in value.to_bytes(6, "big"))


def ip_text(value):
    return ".".join(str(b) for b in value.to_bytes(4, "big"))


def tcp_frame(gcfg, cfg, seq, ack, window, tsval, tsecr, ip_id, payload, flags):
    ether = Ether(dst=mac_bytes(cfg["peer_mac"]), src=mac_bytes(gcfg["local_mac"]))
    if cfg["vlan_en"]:
        tci = cfg["vlan_tci"]
        ether = ether / Dot1Q(prio=tci >> 13, id=(tci >> 12) & 1, vlan=tci & 0xFFF)
    options = []
    if cfg["ts_en"]:
        options = [("NOP", None), ("NOP", None), ("Timestamp", (tsval, tsecr))]
    frame = (ether / IP(src=ip_text(gcfg["local_ip"]), dst=ip_text(cfg["peer_ip"]), id=ip_id,
                        flags="DF", ttl=gcfg["ip_ttl"])
             / TCP(sport=cfg["local_port"], dport=cfg["peer_port"], seq=seq, ack=ack,
                   flags=flags, window=window, options=options))
    if payload:
        frame = frame / Raw(payload)
    data = bytes(frame)
    return data + bytes(max(0, 60 - len(data)))


def checksums_ok(data):
    """True when the IPv4 and TCP checksums of a frame hold."""
    packet = Ether(data)
    ip = packet[IP]
    stored_ip, stored_tcp = ip.chksum, packet[TCP].chksum
    total = ip.len
    rebuilt = IP(bytes(ip)[:total])
    del rebuilt.chksum
    del rebuilt[TCP].chksum
    rebuilt = IP(bytes(rebuilt))
    return rebuilt.chksum == stored_ip and rebuilt[TCP].chksum == stored_tcp


class MacModel:
    """Pop, start and end rules of the MAC, and the frames it would send."""

    IDLE, START, DATA, LAST, TAIL, ERROR = range(6)

    def __init__(self):
        self.in_frame = False
        self.tail = False
        self.tail_lanes = 0
        self.gap = 12
        self.start_ok = [1, 1]
        self.frames = []
        self.current = None
        self.errors = []
        self.open_cycles = 0

    def decide(self, load, valid, block, fault):
        start_allowed = self.start_ok[block["start_lane4"]]
        pop_allowed = not self.tail and (self.in_frame or fault or block["mute"]
                                         or not block["sof"] or start_allowed)
        if self.tail:
            action = self.ERROR if fault or (valid and block["error"]) else self.TAIL
        elif self.in_frame:
            if fault or not valid or block["error"] or block["mute"] or block["sof"]:
                action = self.ERROR
            elif block["eof"]:
                action = self.LAST
            else:
                action = self.DATA
        elif valid and block["sof"] and not block["mute"] and not fault and start_allowed:
            action = self.ERROR if block["error"] else self.START
        else:
            action = self.IDLE
        if valid and block["sof"] and not self.in_frame and not self.tail and not fault \
                and not start_allowed:
            self.errors.append("start block presented in a lane that is not allowed")
        if load and self.in_frame and not valid and not fault:
            self.errors.append("pre-block FIFO ran dry inside a frame")
        pop = load and valid and pop_allowed
        end = load and (action == self.TAIL or (action == self.LAST and block["last_lane"] <= 2)
                        or action == self.ERROR)
        return action, pop, end

    def update(self, load, action, block, cycle):
        if not load:
            return
        data = block["data"].to_bytes(8, "little")
        if action == self.START:
            self.current = {"lane4": block["start_lane4"], "bytes": bytearray(),
                            "preamble": bytearray(), "start_cycle": cycle}
            first = 5 if block["start_lane4"] else 1
            self.current["preamble"] += data[first:]
            self.in_frame = True
            self.gap = 0
        elif action in (self.DATA, self.LAST):
            top = block["last_lane"] if action == self.LAST else 7
            for lane in range(top + 1):
                if block["crc_mask"] >> lane & 1:
                    self.current["bytes"].append(data[lane])
                elif not self.current["bytes"]:
                    self.current["preamble"].append(data[lane])
            if action == self.LAST:
                fits = block["last_lane"] <= 2
                self.in_frame = False
                self.tail = not fits
                self.gap = 2 + 1 - block["last_lane"] if fits else 0
                self.tail_lanes = block["last_lane"] - 3
                self.current["end"] = "term"
                self.current["end_cycle"] = cycle
                if fits:
                    self._close()
        elif action == self.TAIL:
            self.tail = False
            self.gap = 8 - self.tail_lanes
            self.current["end_cycle"] = cycle
            self._close()
        elif action == self.ERROR:
            if self.current is not None:
                self.current["end"] = "error"
                self.current["end_cycle"] = cycle
                self._close()
            self.in_frame = False
            self.tail = False
            self.gap = 0
        else:
            self.gap = 12 if self.gap >= 4 else self.gap + 8
        self.start_ok = [int(not self.in_frame and not self.tail and self.gap >= 12),
                         int(not self.in_frame and not self.tail and self.gap >= 8)]

    def _close(self):
        frame = self.current
        if bytes(frame["preamble"]) != bytes([0x55] * 6 + [0xD5]):
            self.errors.append(f"bad preamble {frame['preamble'].hex()}")
        self.frames.append(frame)
        self.current = None


class Env:
    """Drives the harness one clock at a time and records what it sees."""

    def __init__(self, dut, seed=1, speed_25g=True, phase=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle_count = 0
        self.speed_25g = speed_25g
        self.phase = phase
        self.mac = MacModel()
        self.fault = False
        self.next_inputs = {}
        self.reports = []
        self.late_misses = []
        self.no_commits = []
        self.pool_writes = []
        self.pool_reads = []
        self.pool_memory = {}
        self.pool_latency = 1
        self.pool_pipe = []
        self.host_frames = []
        self.host_position = 0
        self.host_events = []
        self.late_duplicates = 0
        self.wire_frames = []
        self.wire_current = None
        self.loads = []
        self.pops = []
        self.presented = []
        self.template_status = None
        self.gcfg = dict(local_mac=0x02AABBCCDD01, local_ip=0x0A000001, ip_ttl=64)
        self.sessions = {}
        self.us_count = 0x12345678
        self.bank = 0
        self.budget = 0

    # Load pattern: every cycle at 25G, two in five at 10G
    def load_now(self, cycle):
        if self.speed_25g:
            return True
        return (cycle + self.phase) % 5 in (0, 2)

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PS, unit="ps").start())
        dut = self.dut
        for name in ("gbx_frame_load", "cfg_write", "cmd_valid", "late_valid", "mactx_pop",
                     "mactx_end", "pool_read_valid"):
            getattr(dut, name).value = 0
        dut.link.value = LINK.pack(block_lock=1)
        dut.gcfg.value = GCFG.pack(**self.gcfg)
        dut.us_count.value = self.us_count
        for name in ("cfg_session", "cfg_data", "cfg_rcv_nxt", "cfg_ts_recent", "cfg_window",
                     "sess_op", "cmd", "commit", "abort", "late_index", "late_value",
                     "pool_read_data", "host_word", "template_req"):
            getattr(dut, name).value = 0
        dut.mactx_start_ok.value = 3
        dut.pool_read_ready.value = 1
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        await Timer(100, "ps")

    async def reset(self, cycles=3):
        """Reset in mid-traffic: every valid and ready output must stay low."""
        dut = self.dut
        dut.rst_n.value = 0
        for _ in range(cycles):
            await Timer(1000, "ps")
            for name in ("mactx_valid", "arb_ready"):
                assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
            assert FRAME_END.unpack(int(dut.frame_end.value))["valid"] == 0
            assert POOL_WRITE.unpack(int(dut.pool_write.value))["valid"] == 0
            assert POOL_READ.unpack(int(dut.pool_read.value))["valid"] == 0
            assert int(dut.host_read.value) == 0
            await RisingEdge(dut.clk)
            await Timer(100, "ps")
        dut.rst_n.value = 1
        self.mac = MacModel()
        self.wire_current = None
        self.pool_pipe = []
        self.host_position = 0
        self.bank = 0

    def set(self, **values):
        self.next_inputs.update(values)

    async def cycle(self):
        dut = self.dut
        self.cycle_count += 1
        if self.budget and self.cycle_count > self.budget:
            raise AssertionError(f"watchdog: {self.budget} cycles passed")
        load = self.load_now(self.cycle_count)
        inputs = self.next_inputs
        self.next_inputs = {}

        # Inputs of this cycle
        dut.gbx_frame_load.value = int(load)
        dut.mactx_start_ok.value = self.mac.start_ok[0] | (self.mac.start_ok[1] << 1)
        if int(dut.rst_n.value) and int(dut.mac_start_ok.value) != (
                self.mac.start_ok[0] | (self.mac.start_ok[1] << 1)):
            self.mac.errors.append(f"cycle {self.cycle_count}: MAC start_ok differs")
        dut.link.value = LINK.pack(block_lock=1, local_fault=int(self.fault))
        dut.cmd_valid.value = int("cmd" in inputs)
        dut.cmd.value = FRAME_CMD.pack(**inputs["cmd"]) if "cmd" in inputs else 0
        dut.commit.value = ORDER_EVENT.pack(valid=1, bank=inputs["commit"]) \
            if "commit" in inputs else 0
        dut.abort.value = ORDER_EVENT.pack(valid=1, bank=inputs["abort"]) \
            if "abort" in inputs else 0
        if "late" in inputs:
            dut.late_valid.value = 1
            dut.late_index.value = inputs["late"][0]
            dut.late_value.value = inputs["late"][1]
        else:
            dut.late_valid.value = 0
        dut.sess_op.value = SESSION_OP.pack(**inputs["sess_op"]) if "sess_op" in inputs else 0
        dut.template_req.value = inputs.get("template_req", 0)
        self._drive_pool()
        self._drive_host()
        await Timer(1000, "ps")

        # MAC decision on the presented pre-block
        valid = int(dut.mactx_valid.value)
        block = PREBLOCK.unpack(int(dut.preblock.value))
        action, pop, end = self.mac.decide(load, valid, block, self.fault)
        dut.mactx_pop.value = int(pop)
        dut.mactx_end.value = int(end)
        if valid:
            self.presented.append((self.cycle_count, block))
        if load:
            self.loads.append(self.cycle_count)
        if pop:
            self.pops.append((self.cycle_count, block))
        await Timer(1000, "ps")

        # Outputs of this cycle
        report = FRAME_END.unpack(int(dut.frame_end.value))
        if report["valid"]:
            report["cycle"] = self.cycle_count
            self.reports.append(report)
        miss = ORDER_EVENT.unpack(int(dut.late_miss.value))
        if miss["valid"]:
            self.late_misses.append((self.cycle_count, miss["bank"]))
        nocommit = ORDER_EVENT.unpack(int(dut.no_commit.value))
        if nocommit["valid"]:
            self.no_commits.append((self.cycle_count, nocommit["bank"]))
        write = POOL_WRITE.unpack(int(dut.pool_write.value))
        if write["valid"]:
            self.pool_writes.append(write)
        read = POOL_READ.unpack(int(dut.pool_read.value))
        if read["valid"] and int(dut.pool_read_ready.value):
            self.pool_reads.append(read)
            self.pool_pipe.append([self.pool_latency, read])
        host = HOST_READ.unpack(int(dut.host_read.value))
        self._host_response(host)
        if int(dut.events.value) >> 7 & 1:
            self.late_duplicates += 1
        if load:
            self._watch_mac(pop, end)
        status = TEMPLATE_STATUS.unpack(int(dut.template_status.value))
        if status["ready"]:
            self.template_status = status
        await RisingEdge(dut.clk)
        self.mac.update(load, action, block, self.cycle_count)
        await Timer(100, "ps")

    def _watch_mac(self, pop, end):
        """Compare the MAC beside the model and collect the frames it sends."""
        dut = self.dut
        real = (int(dut.mac_pop.value), int(dut.mac_end.value))
        if real != (int(pop), int(end)):
            self.mac.errors.append(f"cycle {self.cycle_count}: MAC pop/end {real}, "
                                   f"model {(int(pop), int(end))}")
        word = int(dut.mac_xgmii.value)
        ctrl = word >> 64
        data = (word & ((1 << 64) - 1)).to_bytes(8, "little")
        for lane in range(8):
            byte = data[lane]
            if ctrl >> lane & 1:
                if byte == 0xFB:
                    self.wire_current = bytearray()
                elif byte in (0xFD, 0xFE) and self.wire_current is not None:
                    self.wire_frames.append((bytes(self.wire_current), byte == 0xFD))
                    self.wire_current = None
            elif self.wire_current is not None:
                self.wire_current.append(byte)

    def check_wire(self):
        """Terminated frames on the MAC output match the model's and carry a
        good FCS (zlib.crc32)."""
        for index, (frame, terminated) in enumerate(self.wire_frames):
            if terminated:
                assert frame[:7] == bytes([0x55] * 6 + [0xD5]), f"MAC frame {index} preamble"
                assert fcs(frame[7:-4]) == frame[-4:], f"MAC frame {index} FCS"
        model = [bytes(f["bytes"]) for f in self.mac.frames if f["end"] == "term"]
        real = [frame[7:-4] for frame, terminated in self.wire_frames if terminated]
        assert real == model, "frames on the MAC output differ from the model's"
        assert len(self.wire_frames) == len(self.mac.frames), "frame count on the MAC output"

    async def cycles(self, count):
        for _ in range(count):
            await self.cycle()

    # Pool read port: data returns in order after a fixed latency
    def _drive_pool(self):
        dut = self.dut
        for entry in self.pool_pipe:
            entry[0] -= 1
        if self.pool_pipe and self.pool_pipe[0][0] <= 0:
            read = self.pool_pipe.pop(0)[1]
            dut.pool_read_valid.value = 1
            dut.pool_read_data.value = self.pool_memory.get((read["cell_index"], read["word"]), 0)
        else:
            dut.pool_read_valid.value = 0

    # Host transmit FIFO of the slow path
    def _drive_host(self):
        if self.host_frames:
            frame = self.host_frames[0]
            start = self.host_position * 8
            chunk = frame[start:start + 8]
            last = start + 8 >= len(frame)
            self.dut.host_word.value = HOST_WORD.pack(
                valid=1, last=int(last), keep=(1 << len(chunk)) - 1,
                data=int.from_bytes(chunk.ljust(8, b"\0"), "little"))
        else:
            self.dut.host_word.value = 0

    def _host_response(self, host):
        if host["read"]:
            assert self.host_frames, "host word read with none presented"
            self.host_position += 1
        if host["rewind"]:
            self.host_events.append(("rewind", self.cycle_count))
            self.host_position = 0
        if host["release_frame"]:
            self.host_events.append(("release", self.cycle_count))
            self.host_frames.pop(0)
            self.host_position = 0

    # Sessions and templates
    async def add_session(self, session, vlan=0, ts=0, rcv_nxt=0x1000, ts_recent=0x0BADCAFE,
                          window=0x2000, rcv_scale=0, tci=0x2064, settle=8):
        cfg = dict(peer_mac=0x0200000000A0 + session, peer_ip=0x0A000100 + session,
                   local_port=40000 + session, peer_port=9000 + session, vlan_en=vlan,
                   vlan_tci=tci if vlan else 0, ts_en=ts, mss=1460, rcv_scale=rcv_scale)
        self.sessions[session] = dict(cfg=cfg, rcv_nxt=rcv_nxt, ts_recent=ts_recent,
                                      window=window)
        dut = self.dut
        dut.cfg_write.value = 1
        dut.cfg_session.value = session
        dut.cfg_data.value = SESSION_CFG.pack(**cfg)
        dut.cfg_rcv_nxt.value = rcv_nxt
        dut.cfg_ts_recent.value = ts_recent
        dut.cfg_window.value = window
        await self.cycle()
        dut.cfg_write.value = 0
        self.set(sess_op=dict(valid=1, cmd=CMD_ACTIVATE, session=session))
        await self.cycles(settle)

    async def template_request(self, limit=200, **fields):
        request = TEMPLATE_REQ.pack(valid=1, **fields)
        for _ in range(limit):
            self.template_status = None
            self.set(template_req=request)
            await self.cycle()
            if self.template_status is not None:
                return self.template_status
        raise AssertionError("template request not served")

    async def load_template(self, index, template):
        data = template.data.ljust(512, b"\0")
        lines = (template.length + 31) // 32
        for line in range(lines):
            chunk = data[32 * line:32 * line + 32]
            await self.template_request(op=TMPL_WRITE_LINE, template_id=index, word=line,
                                        line=int.from_bytes(chunk, "little"))
        offsets = sizes = enables = 0
        for i, (offset, size) in enumerate(template.fields):
            offsets |= offset << (9 * i)
            sizes |= size << (4 * i)
            enables |= 1 << i
        await self.template_request(op=TMPL_WRITE_DESC, template_id=index,
                                    length=template.length, late_en=enables,
                                    late_offset=offsets, late_size=sizes,
                                    comp_offset=template.comp, declared_sum=template.declared)
        return await self.template_request(op=TMPL_COMMIT, template_id=index)

    def template_info(self, index):
        width = TEMPLATE_INFO.width
        return TEMPLATE_INFO.unpack(int(self.dut.info.value) >> (width * index) & ((1 << width) - 1))

    # Reference frames
    def expected_tcp(self, session, seq, payload, ip_id, flags=None):
        state = self.sessions[session]
        cfg = state["cfg"]
        if flags is None:
            flags = "PA" if payload else "A"
        return tcp_frame(self.gcfg, cfg, seq, state["rcv_nxt"], state["window"], self.us_count,
                         state["ts_recent"], ip_id, payload, flags)

    def next_bank(self):
        bank = self.bank
        self.bank ^= 1
        return bank


def compare_frame(got, expected, ignore_id=False):
    """Byte compare; with ignore_id the IPv4 identification and header checksum
    are skipped and the checksums are checked for validity instead."""
    got = bytes(got)
    if ignore_id:
        ip_at = 18 if got[12:14] == b"\x81\x00" else 14
        skip = set(range(ip_at + 4, ip_at + 6)) | set(range(ip_at + 10, ip_at + 12))
        mask = lambda b: bytes(0 if i in skip else v for i, v in enumerate(b))
        assert checksums_ok(got), f"checksums do not hold\ngot      {got.hex()}\nexpected {bytes(expected).hex()}"
        got_cmp, exp_cmp = mask(got), mask(expected)
    else:
        got_cmp, exp_cmp = got, expected
    if got_cmp != exp_cmp:
        for i, (a, b) in enumerate(zip(got_cmp, exp_cmp)):
            if a != b:
                raise AssertionError(f"frame byte {i}: got {a:02x} expected {b:02x} "
                                     f"(lengths {len(got)} {len(expected)})\n"
                                     f"got      {got.hex()}\nexpected {bytes(expected).hex()}")
        raise AssertionError(f"frame length {len(got)} expected {len(expected)}")


def fcs(data):
    return zlib.crc32(bytes(data)).to_bytes(4, "little")
