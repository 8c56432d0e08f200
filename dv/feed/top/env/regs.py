"""Register map of the feed handler, read from its C header."""

import re
from pathlib import Path

HEADER = next(folder / "sw" / "gft_feed_regs.h" for folder in Path(__file__).resolve().parents
              if (folder / "sw" / "gft_feed_regs.h").is_file())


def _load():
    values = {}
    pattern = re.compile(r"^#define\s+GFF_(\w+)\s+(.+?)\s*$")
    for line in HEADER.read_text().splitlines():
        match = pattern.match(line)
        if not match or "(" in match.group(1):
            continue
        name, text = match.groups()
        if re.match(r"^\w+\(", line.split(None, 2)[1]):
            continue
        # Only plain values and shifts of earlier names, so a small rewrite lets Python evaluate them.
        text = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", text)
        text = re.sub(r"\bGFF_(\w+)\b", r"\1", text)
        text = text.replace("(unsigned)", "")
        values[name] = eval(text, {"__builtins__": {}}, dict(values))  # noqa: S307
    return values


globals().update(_load())

# Function-like macros of the header
FEED_BLOCK = 0x0100
FEED_STRIDE = 0x40


def feed(index):
    return FEED_BLOCK + FEED_STRIDE * index


def feed_register(name, index):
    return feed(index) + {
        "GROUP_A": 0x00, "PORT_A": 0x04, "GROUP_B": 0x08, "PORT_B": 0x0C,
        "SESSION_0": 0x10, "SESSION_1": 0x14, "SESSION_2": 0x18, "QUOTA": 0x1C,
        "STATE": 0x20, "EXPECTED_LO": 0x24, "EXPECTED_HI": 0x28,
        "GAP_END_LO": 0x2C, "GAP_END_HI": 0x30, "CELLS": 0x34,
    }[name]


def line_count(line, index):
    return 0x0400 + 0x80 * line + 4 * index


def count(index):
    return 0x0600 + 4 * index


def status_line_shift(line):
    return 8 + 8 * line


def line_counter_names():
    return {name[3:]: value for name, value in globals().items()
            if name.startswith("LC_") and isinstance(value, int)}


def counter_names():
    return {name[2:]: value for name, value in globals().items()
            if name.startswith("C_") and isinstance(value, int)}


def check_header():
    """The hand-written function macros above must match the header's text."""
    text = HEADER.read_text()
    expected = [
        r"#define GFF_FEED\(f\)\s+\(0x0100u \+ 0x40u \* \(unsigned\)\(f\)\)",
        r"#define GFF_LINE_COUNT\(l, i\)\s+\(0x0400u \+ 0x80u \* \(unsigned\)\(l\) \+ 4u \* \(unsigned\)\(i\)\)",
        r"#define GFF_COUNT\(i\)\s+\(0x0600u \+ 4u \* \(unsigned\)\(i\)\)",
        r"#define GFF_STATUS_LINE_SHIFT\(l\)\s+\(8u \+ 8u \* \(unsigned\)\(l\)\)",
    ]
    missing = [pattern for pattern in expected if not re.search(pattern, text)]
    offsets = re.findall(r"#define GFF_FEED_(\w+)\(f\)\s+\(GFF_FEED\(f\) \+ (0x[0-9A-F]+)u\)", text)
    for name, offset in offsets:
        if feed_register(name, 0) - FEED_BLOCK != int(offset, 16):
            missing.append(f"GFF_FEED_{name}")
    if len(offsets) != 14:
        missing.append(f"{len(offsets)} feed registers in the header, 14 known")
    return missing
