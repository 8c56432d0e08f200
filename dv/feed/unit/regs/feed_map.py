"""Register map of the feed handler, taken from its C header, and a model of it."""

import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[4] / "sw" / "gft_feed_regs.h"

RW, RO, W1C, CMD = "RW", "RO", "W1C", "C"


def _python(text):
    text = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", text)
    text = text.replace("(unsigned)", "")
    return re.sub(r"\bGFF_(\w+)", r"\1", text)


def read_header(path=HEADER):
    """Every GFF_ macro of the header: values as ints, function-like ones as callables."""
    names = {"__builtins__": {}}
    for line in path.read_text().splitlines():
        match = re.match(r"#define\s+GFF_(\w+)(\(([^)]*)\))?\s+(.+?)\s*$", line)
        if not match:
            continue
        name, _, arguments, body = match.groups()
        body = _python(body)
        if arguments is not None:
            body = f"lambda {arguments}: {body}"
        names[name] = eval(body, names)  # noqa: S307, the project's own header
    del names["__builtins__"]
    return names


H = read_header()
FEEDS = H["FEEDS"]
LINE_COUNTERS = H["LINE_COUNTERS"]
COUNTERS = H["COUNTERS"]

# Counter names by index, from the header's GFF_LC_ and GFF_C_ codes
LINE_COUNTER_NAMES = {value: name[3:].lower() for name, value in H.items()
                      if name.startswith("LC_")}
COUNTER_NAMES = {value: name[2:].lower() for name, value in H.items()
                 if name.startswith("C_")}
IRQ_BITS = {name[4:]: value.bit_length() - 1 for name, value in H.items()
            if name.startswith("IRQ_") and name not in ("IRQ_STATUS", "IRQ_MASK")}


def _registers():
    """(name, offset, access, reset, writable mask) of every mapped register."""
    full = 0xFFFFFFFF
    regs = [
        ("ID", H["ID"], RO, H["ID_VALUE"], 0),
        ("STATUS", H["STATUS"], RO, None, 0),
        ("IRQ_STATUS", H["IRQ_STATUS"], W1C, 0, 0xFF),
        ("IRQ_MASK", H["IRQ_MASK"], RW, 0, 0xFF),
        ("TICK_PERIOD", H["TICK_PERIOD"], RW, H["TICK_PERIOD_RESET"], 0xFFFF),
        ("US_COUNT", H["US_COUNT"], RO, None, 0),
        ("STORE_FREE", H["STORE_FREE"], RO, None, 0),
        ("SESSION_MISMATCH", H["SESSION_MISMATCH"], W1C, 0, (1 << FEEDS) - 1),
        ("LOCAL_MAC_LO", H["LOCAL_MAC_LO"], RW, 0, full),
        ("LOCAL_MAC_HI", H["LOCAL_MAC_HI"], RW, 0, 0xFFFF),
        ("LOCAL_IP", H["LOCAL_IP"], RW, 0, full),
        ("LOCAL_PORT", H["LOCAL_PORT"], RW, 0, 0xFFFF),
        ("SERVER_MAC_LO", H["SERVER_MAC_LO"], RW, 0, full),
        ("SERVER_MAC_HI", H["SERVER_MAC_HI"], RW, 0, 0xFFFF),
        ("SERVER_IP", H["SERVER_IP"], RW, 0, full),
        ("SERVER_PORT", H["SERVER_PORT"], RW, 0, 0xFFFF),
        ("VLAN", H["VLAN"], RW, 0, H["VLAN_ID_MASK"] | H["VLAN_ENABLE"]),
        ("REQUEST", H["REQUEST"], RW, H["REQUEST_RESET"],
         H["REQUEST_LINE_B"] | H["REQUEST_TRIES_MASK"]),
        ("REQUEST_MAX", H["REQUEST_MAX"], RW, H["REQUEST_MAX_RESET"], 0xFFFF),
        ("GAP_WAIT", H["GAP_WAIT"], RW, H["GAP_WAIT_RESET"], 0xFFFF),
        ("REQUEST_WAIT", H["REQUEST_WAIT"], RW, H["REQUEST_WAIT_RESET"], 0xFFFF),
        ("CMD", H["CMD"], CMD, 0, 0),
        ("CMD_VALUE_LO", H["CMD_VALUE_LO"], RW, 0, full),
        ("CMD_VALUE_HI", H["CMD_VALUE_HI"], RW, 0, full),
        ("CMD_STATUS", H["CMD_STATUS"], RO, 0, 0),
    ]
    for f in range(FEEDS):
        regs += [
            (f"FEED{f}_GROUP_A", H["FEED_GROUP_A"](f), RW, 0, full),
            (f"FEED{f}_PORT_A", H["FEED_PORT_A"](f), RW, 0, 0xFFFF),
            (f"FEED{f}_GROUP_B", H["FEED_GROUP_B"](f), RW, 0, full),
            (f"FEED{f}_PORT_B", H["FEED_PORT_B"](f), RW, 0, 0xFFFF),
            (f"FEED{f}_SESSION_0", H["FEED_SESSION_0"](f), RW, 0, full),
            (f"FEED{f}_SESSION_1", H["FEED_SESSION_1"](f), RW, 0, full),
            (f"FEED{f}_SESSION_2", H["FEED_SESSION_2"](f), RW, 0, 0xFFFF),
            (f"FEED{f}_QUOTA", H["FEED_QUOTA"](f), RW, H["FEED_QUOTA_RESET"], 0x1FF),
            (f"FEED{f}_STATE", H["FEED_STATE"](f), RO, None, 0),
            (f"FEED{f}_EXPECTED_LO", H["FEED_EXPECTED_LO"](f), RO, None, 0),
            (f"FEED{f}_EXPECTED_HI", H["FEED_EXPECTED_HI"](f), RO, None, 0),
            (f"FEED{f}_GAP_END_LO", H["FEED_GAP_END_LO"](f), RO, None, 0),
            (f"FEED{f}_GAP_END_HI", H["FEED_GAP_END_HI"](f), RO, None, 0),
            (f"FEED{f}_CELLS", H["FEED_CELLS"](f), RO, None, 0),
        ]
    for line in range(2):
        for i in range(LINE_COUNTERS):
            regs.append((f"LINE{line}_COUNT_{LINE_COUNTER_NAMES[i].upper()}",
                         H["LINE_COUNT"](line, i), RO, 0, 0))
    for i in range(COUNTERS):
        regs.append((f"COUNT_{COUNTER_NAMES[i].upper()}", H["COUNT"](i), RO, 0, 0))
    return regs


REGISTERS = _registers()
BY_NAME = {name: (offset, access, reset, mask) for name, offset, access, reset, mask in REGISTERS}
BY_OFFSET = {offset: (name, access, reset, mask) for name, offset, access, reset, mask in REGISTERS}
assert len(BY_OFFSET) == len(REGISTERS), "two registers at one offset"

# Fields of the configuration outputs, first field in the most significant bits
CFG_FIELDS = [("local_mac", 48), ("local_ip", 32), ("local_port", 16), ("server_mac", 48),
              ("server_ip", 32), ("server_port", 16), ("vlan_enable", 1), ("vlan_id", 12),
              ("request_line", 1), ("request_max", 16), ("request_tries", 4),
              ("gap_wait", 16), ("request_wait", 16), ("tick_period", 16)]
FEED_CFG_FIELDS = [("group_b", 32), ("group_a", 32), ("port_b", 16), ("port_a", 16),
                   ("session", 80), ("quota", 9)]
STATE_FIELDS = [("mismatch", 1), ("enabled", 1), ("ended", 1), ("learning", 1),
                ("command_pending", 1), ("in_flight", 1), ("front", 1), ("held", 1),
                ("standby", 1), ("gap", 2), ("tries", 4), ("expected", 64), ("gap_end", 64)]
CMD_FIELDS = [("valid", 1), ("cmd", 3), ("feed", 3), ("value", 64)]
LINK_FIELDS = [("rx_local_fault", 1), ("block_lock", 1), ("hi_ber", 1), ("local_fault", 1),
               ("remote_fault", 1)]
CELLS_W = 10


def width(fields):
    return sum(bits for _, bits in fields)


def unpack(value, fields):
    out = {}
    shift = width(fields)
    for name, bits in fields:
        shift -= bits
        out[name] = value >> shift & ((1 << bits) - 1)
    return out


def pack(values, fields):
    out = 0
    for name, bits in fields:
        out = out << bits | (values.get(name, 0) & ((1 << bits) - 1))
    return out


class RegisterModel:
    """Expected contents of the map; inputs are set by the testbench."""

    def __init__(self, speed_25g=1):
        self.values = {name: reset for name, (_, access, reset, _) in BY_NAME.items()
                       if access in (RW, W1C)}
        self.speed_25g = speed_25g
        self.init_done = 0
        self.links = [dict.fromkeys((name for name, _ in LINK_FIELDS), 0) for _ in range(2)]
        self.states = [dict.fromkeys((name for name, _ in STATE_FIELDS), 0) for _ in range(FEEDS)]
        self.free_cells = 0
        self.feed_cells = [0] * FEEDS
        self.line_counts = [[0] * LINE_COUNTERS for _ in range(2)]
        self.counts = [0] * COUNTERS
        self.expected_hi = [0] * FEEDS
        self.gap_end_hi = [0] * FEEDS
        self.busy = 0

    def write(self, offset, data):
        """Apply a write; returns a command tuple for a CMD write that is taken."""
        offset &= ~3
        if offset not in BY_OFFSET:
            return None
        name, access, _, mask = BY_OFFSET[offset]
        if access == RW:
            self.values[name] = data & mask
        elif access == W1C:
            self.values[name] &= ~data
        elif access == CMD:
            code = data & H["CMD_CODE_MASK"]
            if not self.busy and H["CMD_ENABLE"] <= code <= H["CMD_LEARN"]:
                self.busy = 1
                value = self.values["CMD_VALUE_HI"] << 32 | self.values["CMD_VALUE_LO"]
                return code, data >> H["CMD_FEED_SHIFT"] & (FEEDS - 1), value
        return None

    def status(self):
        value = self.init_done * H["STATUS_INIT_DONE"] | self.speed_25g * H["STATUS_SPEED_25G"]
        for line, link in enumerate(self.links):
            bits = (link["block_lock"] * H["STATUS_BLOCK_LOCK"]
                    | link["hi_ber"] * H["STATUS_HI_BER"]
                    | link["local_fault"] * H["STATUS_LOCAL_FAULT"]
                    | link["remote_fault"] * H["STATUS_REMOTE_FAULT"]
                    | link["rx_local_fault"] * H["STATUS_RX_LOCAL_FAULT"])
            value |= bits << H["STATUS_LINE_SHIFT"](line)
        return value

    def feed_state(self, f):
        state = self.states[f]
        value = 0
        for name in ("enabled", "ended", "learning", "command_pending", "in_flight", "front",
                     "held", "standby"):
            value |= state[name] * H[f"STATE_{name.upper()}"]
        value |= state["gap"] << H["STATE_GAP_SHIFT"]
        value |= state["tries"] << H["STATE_TRIES_SHIFT"]
        return value

    def read(self, offset, latch=True):
        """Expected read data; a read of a _LO half latches the _HI half."""
        offset &= 0xFFFC
        if offset not in BY_OFFSET:
            return 0
        name, access, _, _ = BY_OFFSET[offset]
        if name in self.values:
            return self.values[name]
        if name == "ID":
            return H["ID_VALUE"]
        if name == "STATUS":
            return self.status()
        if name == "STORE_FREE":
            return self.free_cells if self.init_done else 0
        if name == "CMD":
            return 0
        if name == "CMD_STATUS":
            return self.busy * H["CMD_STATUS_BUSY"]
        if name == "US_COUNT":
            raise ValueError("US_COUNT has no model value")
        match = re.match(r"FEED(\d)_(\w+)", name)
        if match:
            f, field = int(match.group(1)), match.group(2)
            state = self.states[f]
            if field == "STATE":
                return self.feed_state(f)
            if field == "EXPECTED_LO":
                if latch:
                    self.expected_hi[f] = state["expected"] >> 32
                return state["expected"] & 0xFFFFFFFF
            if field == "EXPECTED_HI":
                return self.expected_hi[f]
            if field == "GAP_END_LO":
                if latch:
                    self.gap_end_hi[f] = state["gap_end"] >> 32
                return state["gap_end"] & 0xFFFFFFFF
            if field == "GAP_END_HI":
                return self.gap_end_hi[f]
            if field == "CELLS":
                return self.feed_cells[f]
        match = re.match(r"LINE(\d)_COUNT_", name)
        if match:
            line = int(match.group(1))
            return self.line_counts[line][(offset - H["LINE_COUNT"](line, 0)) // 4] & 0xFFFFFFFF
        if name.startswith("COUNT_"):
            return self.counts[(offset - H["COUNT"](0)) // 4] & 0xFFFFFFFF
        raise AssertionError(f"no model for {name}")

    def cfg(self):
        v = self.values
        return {
            "local_mac": v["LOCAL_MAC_HI"] << 32 | v["LOCAL_MAC_LO"],
            "local_ip": v["LOCAL_IP"],
            "local_port": v["LOCAL_PORT"],
            "server_mac": v["SERVER_MAC_HI"] << 32 | v["SERVER_MAC_LO"],
            "server_ip": v["SERVER_IP"],
            "server_port": v["SERVER_PORT"],
            "vlan_enable": int(bool(v["VLAN"] & H["VLAN_ENABLE"])),
            "vlan_id": v["VLAN"] & H["VLAN_ID_MASK"],
            "request_line": int(bool(v["REQUEST"] & H["REQUEST_LINE_B"])),
            "request_max": v["REQUEST_MAX"],
            "request_tries": (v["REQUEST"] & H["REQUEST_TRIES_MASK"]) >> H["REQUEST_TRIES_SHIFT"],
            "gap_wait": v["GAP_WAIT"],
            "request_wait": v["REQUEST_WAIT"],
            "tick_period": v["TICK_PERIOD"],
        }

    def feed_cfg(self, f):
        v = self.values
        return {
            "group_a": v[f"FEED{f}_GROUP_A"],
            "group_b": v[f"FEED{f}_GROUP_B"],
            "port_a": v[f"FEED{f}_PORT_A"],
            "port_b": v[f"FEED{f}_PORT_B"],
            "session": (v[f"FEED{f}_SESSION_0"] << 48 | v[f"FEED{f}_SESSION_1"] << 16
                        | v[f"FEED{f}_SESSION_2"]),
            "quota": v[f"FEED{f}_QUOTA"],
        }
