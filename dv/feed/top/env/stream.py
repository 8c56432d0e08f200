"""Message-stream and host-port models."""

import collections
from dataclasses import dataclass

SEQ_MASK = (1 << 64) - 1
KIND_MESSAGE = 0
KIND_GAP = 1
KIND_END = 2
KIND_NAMES = {KIND_MESSAGE: "message", KIND_GAP: "gap", KIND_END: "end"}


@dataclass
class Transfer:
    cycle: int
    data: int
    keep: int
    last: int
    user: int

    @property
    def seq(self):
        return self.user & SEQ_MASK

    @property
    def feed(self):
        return (self.user >> 64) & 7

    @property
    def kind(self):
        return (self.user >> 67) & 3

    @property
    def packet_start(self):
        return (self.user >> 69) & 1

    @property
    def packet_end(self):
        return (self.user >> 70) & 1

    @property
    def packet_bad(self):
        return (self.user >> 71) & 1

    def payload(self):
        count = bin(self.keep).count("1")
        return self.data.to_bytes(16, "little")[:count]


class ReadyPolicy:
    """tready (or any sink ready) per cycle: always, a probability, or a fixed pattern."""

    def __init__(self, rng, value=1.0):
        self.rng = rng
        self.set(value)

    def set(self, value):
        self.value = value

    def __call__(self, cycle):
        value = self.value
        if isinstance(value, (tuple, list)):
            return value[cycle % len(value)]
        if value >= 1.0:
            return 1
        if value <= 0.0:
            return 0
        return int(self.rng.random() < value)


class StreamMonitor:
    """Records every transfer of the message stream and checks the AXI4-Stream hold rule."""

    def __init__(self, errors):
        self.errors = errors
        self.transfers = []
        self.held = None
        self.stalls = 0
        self.on_transfer = []

    def sample(self, cycle, valid, ready, read):
        if not valid:
            if self.held is not None:
                self.errors.append((cycle, "message stream tvalid fell before its transfer"))
                self.held = None
            return
        word = read()
        if self.held is not None and self.held != word:
            self.errors.append((cycle, "message stream word changed while tready was low"))
        if not ready:
            self.held = word
            self.stalls += 1
            return
        self.held = None
        transfer = Transfer(cycle, *word)
        self.transfers.append(transfer)
        for callback in self.on_transfer:
            callback(transfer)

    def reset(self):
        self.held = None


class HostReceiver:
    """Frames given to the host, with their line."""

    def __init__(self, errors):
        self.errors = errors
        self.frames = []
        self.current = bytearray()
        self.line = None
        self.held = None

    def sample(self, cycle, valid, ready, read):
        if not valid:
            if self.held is not None:
                self.errors.append((cycle, "host receive tvalid fell before its transfer"))
                self.held = None
            return
        word = read()
        if self.held is not None and self.held != word:
            self.errors.append((cycle, "host receive word changed while tready was low"))
        if not ready:
            self.held = word
            return
        self.held = None
        data, keep, last, line = word
        if keep == 0 or keep & (keep + 1):
            self.errors.append((cycle, f"host receive tkeep {keep:#04x} is not contiguous from lane 0"))
        if keep != 0xFF and not last:
            self.errors.append((cycle, f"host receive tkeep {keep:#04x} before the last word"))
        if self.line is not None and line != self.line:
            self.errors.append((cycle, "host receive tuser changed inside a frame"))
        self.line = line
        self.current.extend(data.to_bytes(8, "little")[:bin(keep).count("1")])
        if last:
            self.frames.append((line, bytes(self.current), cycle))
            self.current = bytearray()
            self.line = None

    def reset(self):
        self.current = bytearray()
        self.line = None
        self.held = None


class HostSender:
    """Frames from the host to send on a line, 8 bytes a word."""

    def __init__(self):
        self.queue = collections.deque()
        self.words = None
        self.sent = []

    def send(self, frame, line):
        words = []
        for offset in range(0, len(frame), 8):
            chunk = frame[offset:offset + 8]
            words.append((int.from_bytes(chunk.ljust(8, b"\0"), "little"), (1 << len(chunk)) - 1,
                          int(offset + 8 >= len(frame)), line))
        if not words:
            words.append((0, 0, 1, line))
        self.queue.append((frame, line, collections.deque(words)))

    def current(self):
        if self.words is None and self.queue:
            frame, line, self.words = self.queue.popleft()
            self.sent.append((line, frame))
        return self.words[0] if self.words else None

    def taken(self):
        self.words.popleft()
        if not self.words:
            self.words = None

    def reset(self):
        self.queue.clear()
        self.words = None
