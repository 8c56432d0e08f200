"""Link faults, slips, high-BER bursts, drains, freezes and removes placed into random order traffic."""

import os

import cocotb

from env import pcs
from env import regmap as rm
from env.frames import PcapWriter, tshark_check
from env.tb import build_dir

from env.model import serial_gt

from .control import command, command_soon, model_removed, wait_state
from .wire import WireFrame

FAULTS = rm.LOCAL_FAULT | rm.REMOTE_FAULT
REMOTE_FAULT_COLUMN = ([pcs.XG_SEQ, 0, 0, 2] + [pcs.XG_IDLE] * 4, 0xF1)
LONG_TEMPLATE = 4
SETTLE_CYCLES = 2000


class _Frame:
    start_cycle = end_cycle = None
    status = "good"


class CleanCapture:
    """Copies the good frames of loss-free stretches into captures of their own for tshark.

    A stretch opens once every committed byte is at the peer and acknowledged in the
    model, and closes when the next link event is placed.
    """

    def __init__(self, tb):
        self.tb = tb
        self.writer = None
        self.paths = []
        self.sent_end = {}
        self.left_out = 0
        original = tb.pcap.write

        def write(frame, time_ns):
            if self.writer is not None:
                if self.keep(frame):
                    self.writer.write(frame, time_ns)
                else:
                    self.left_out += 1
            original(frame, time_ns)

        tb.pcap.write = write

    def keep(self, frame):
        """Leave out a peer ACK of data sent before the stretch opened, which tshark would
        take for an ACK of a segment it missed."""
        seen = WireFrame(_Frame(), frame)
        if seen.ports is None:
            return True
        engine_side = seen.ports in self.tb.peer.by_tuple
        if engine_side:
            key = seen.ports
            if seen.payload:
                end = (seen.seq + len(seen.payload)) & 0xFFFFFFFF
                if key not in self.sent_end or serial_gt(end, self.sent_end[key]):
                    self.sent_end[key] = end
            return True
        key = (seen.ports[1], seen.ports[0])
        return key in self.sent_end and not serial_gt(seen.ack, self.sent_end[key])

    def open(self):
        if self.writer is None:
            self.sent_end = {}
            path = os.path.join(build_dir(), f"{self.tb.name}_clean{len(self.paths)}.pcap")
            self.writer = PcapWriter(path)
            self.paths.append(path)

    def close(self):
        if self.writer is not None:
            self.writer.close()
            self.writer = None

    def check(self):
        """Bad checksums and sequence holes fail. A retransmission of data whose ACK was lost
        in a fault before the stretch can still come, so those findings are only counted."""
        self.close()
        frames = 0
        counted = {}
        for path in self.paths:
            count, findings = tshark_check(path)
            frames += count
            for name, line in findings:
                counted[name] = counted.get(name, 0) + 1
                if name in ("bad checksum", "sequence hole"):
                    self.tb.error(f"tshark {name} in {os.path.basename(path)}: {line}")
        if not frames:
            self.tb.error("no loss-free stretch was captured")
        return {"clean_captures": len(self.paths), "clean_frames": frames, "clean_findings": counted,
                "clean_acks_left_out": self.left_out}


class FaultEvents:
    def __init__(self, tb, strategy, sessions, rto):
        self.tb = tb
        self.rto = rto
        self.in_fault = False
        self.settle_until = 0
        self.strategy = strategy
        self.sessions = list(sessions)
        self.rng = tb.rng
        self.windows = []  # (first cycle, last cycle) of every link event
        self.capture = CleanCapture(tb)
        self.counts = {}
        self.incarnation = {}

    # helpers
    def caught_up(self):
        tb = self.tb
        for index, peer in tb.peer.sessions.items():
            session = tb.model.sessions[index]
            if session.state == rm.STATE_FREE:
                continue
            if bytes(peer.stream) != bytes(session.committed_bytes) or session.snd_una != session.snd_nxt:
                return False
        return not tb.accepted and tb.tx_mac.current is None

    async def status(self):
        return await self.tb.read(rm.STATUS)

    async def wait_status(self, mask, value, limit, step=100):
        start = self.tb.cycle
        while self.tb.cycle - start < limit:
            status = await self.status()
            if status & mask == value:
                return status
            await self.tb.cycles(step)
        self.tb.error(f"STATUS & {mask:#x} did not become {value:#x} in {limit} cycles")
        return None

    def cut_allowed(self, order):
        frame = order.frame
        if frame is None:
            return False
        return any(first <= frame.end_cycle <= last for first, last in self.windows)

    def active(self):
        return [s for s in self.sessions if self.tb.model.sessions[s].state == rm.STATE_ACTIVE
                and s not in self.strategy.excluded]

    # link events
    async def link_event(self, kind):
        tb = self.tb
        strategy = self.strategy
        self.in_fault = True
        self.capture.close()
        await strategy.quiet()
        first = tb.cycle
        tb.log.info("%s placed in cycle %d", kind, first)
        session = self.rng.choice(self.active())
        victim = None
        if kind != "hi_ber" and self.counts.get(kind, 0) % 2:
            # A committed frame cut by the fault is sent again once the link is back.
            victim = await strategy.victim(session, LONG_TEMPLATE, commit_at=2)
        elif kind != "hi_ber":
            # An order undecided when the fault appears ends LINK_FAULT.
            victim = await strategy.victim(session, LONG_TEMPLATE, commit_at=400 if tb.speed_25g else 900)
            victim.forced_outcome = rm.OUT_LINK_FAULT
        for order in tb.accepted:
            order.also_allowed = {rm.OUT_LINK_FAULT}
        if kind == "lock_loss":
            tb.rx_inject("sync", 40)
        elif kind == "slip":
            tb.rx_offset += self.rng.randrange(1, 66)
        elif kind == "remote_fault":
            tb.rx_columns.extend([REMOTE_FAULT_COLUMN] * 300)
        elif kind == "hi_ber":
            # One bad header in five blocks stays under the 16 of 64 that lose lock.
            tb.rx_faults.extend((["sync"] + [None] * 4) * 40)
        await tb.until(lambda: victim is None or victim.outcome is not None, 4000, f"done of the {kind} victim")
        start = tb.cycle
        while tb.cycle - start < 4000:
            status = await self.status()
            if status & FAULTS:
                break
            await tb.cycles(20)
        else:
            tb.error(f"{kind}: no fault in STATUS")
        tb.model.link_fault = True
        await strategy.probe(session, 0)

        # the link comes back
        limit = 400_000 if kind == "hi_ber" else 60_000
        await self.wait_status(FAULTS | rm.BLOCK_LOCK | rm.HI_BER, rm.BLOCK_LOCK, limit, step=200)
        tb.model.link_fault = False
        self.windows.append((first, tb.cycle + 400))

        # The peer repeats its ACKs, as ACKs sent during the fault were lost. Retransmissions
        # already due can still follow, so a loss-free stretch opens only after a settling time.
        for index in self.active():
            tb.peer.send_ack(index)
        self.settle_until = tb.cycle + SETTLE_CYCLES
        self.counts[kind] = self.counts.get(kind, 0) + 1
        self.in_fault = False
        strategy.paused = False

    # session events
    async def session_event(self, kind):
        tb = self.tb
        strategy = self.strategy
        index = self.rng.choice(self.active())
        strategy.excluded.add(index)
        session = tb.model.sessions[index]
        peer = tb.peer.sessions[index]
        await tb.until(lambda: bytes(peer.stream) == bytes(session.committed_bytes), 60000,
                       f"session {index} caught up before the {kind}")
        await strategy.quiet()
        victim = await strategy.victim(index, LONG_TEMPLATE)
        victim.forced_outcome = rm.OUT_SESSION
        strategy.paused = False
        op = rm.CMD_DRAIN if kind == "drain" else rm.CMD_FREEZE
        command_soon(tb, op, index)
        await tb.until(lambda: victim.outcome is not None, 4000, f"done of the {kind} victim")
        wanted = rm.STATE_DRAINED if kind == "drain" else rm.STATE_FROZEN
        await wait_state(tb, index, wanted, limit=80000)
        if kind == "freeze":
            frozen = await tb.read(rm.FROZEN)
            if not frozen >> index & 1:
                tb.error(f"FROZEN {frozen:#x} lacks session {index}")
            else:
                tb.cover("FROZEN bit")
            await tb.write(rm.FROZEN, 1 << index)
        tb.check_streams(sessions=(index,))
        await command(tb, rm.CMD_REMOVE, index)
        await wait_state(tb, index, rm.STATE_FREE, limit=80000)
        model_removed(tb, index)

        # a new connection in the slot
        number = self.incarnation.get(index, 0) + 1
        self.incarnation[index] = number
        from .random_run import session_config  # noqa: PLC0415
        config = session_config(index)
        config.update(local_port=42000 + 100 * number + index, peer_port=52000 + 100 * number + index,
                      snd_nxt=self.rng.getrandbits(32), rcv_nxt=self.rng.getrandbits(32), rto=self.rto)
        await tb.activate(index, **config)
        strategy.excluded.discard(index)
        self.counts[kind] = self.counts.get(kind, 0) + 1

    # directed outcomes
    async def outcome_event(self, kind):
        strategy = self.strategy
        await strategy.quiet()
        index = self.rng.choice(self.active())
        if kind == "no_commit":
            await strategy.victim(index, 1)
        else:
            await strategy.victim(index, 1, commit_at=2, skip_field=0)
        strategy.paused = False
        self.counts[kind] = self.counts.get(kind, 0) + 1

    def clean_point(self):
        """Every committed byte is at the peer, with no segment held behind a hole."""
        tb = self.tb
        for index, peer in tb.peer.sessions.items():
            session = tb.model.sessions[index]
            if session.state == rm.STATE_FREE:
                continue
            if bytes(peer.stream) != bytes(session.committed_bytes) or peer.held:
                return False
        return True

    async def watch_capture(self):
        while True:
            await self.tb.cycles(50)
            if not self.in_fault and self.tb.cycle >= self.settle_until and self.clean_point():
                self.capture.open()

    async def run(self, plan, spacing):
        """Place the events of plan, one each time another spacing arms have been accepted."""
        tb = self.tb
        watcher = cocotb.start_soon(self.watch_capture())
        for number, kind in enumerate(plan):
            await tb.until(lambda: self.strategy.accepted >= (number + 1) * spacing, 400_000,
                           f"traffic before event {number}")
            if kind in ("lock_loss", "slip", "remote_fault", "hi_ber"):
                await self.link_event(kind)
            elif kind in ("drain", "freeze"):
                await self.session_event(kind)
            else:
                await self.outcome_event(kind)
            tb.log.info("event %d %s done in cycle %d (accepted %d)", number, kind, tb.cycle, self.strategy.accepted)
        watcher.cancel()
