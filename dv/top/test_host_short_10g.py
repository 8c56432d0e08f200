"""Host frames of 1 to 24 bytes at 10G, each followed by a 200-byte frame, in every phase of the request pattern."""

import cocotb
from scapy.all import Ether, raw

from env import regmap as rm
from env.tb import standard_setup
from scenarios.control import settings
from scenarios.link import max_frame_cycles

HOST_BOUND = 256
ETHERTYPE = 0x88B5
LONG_FRAME = 200
SHORT_LENGTHS = tuple(range(1, 25))
OFFSETS = (0, 1, 2, 3, 4)
BENCH_PHASES = (0, 3)
SLACK = 16


def host_frame(tb, length, seed):
    """The first length bytes of an Ethernet frame that is not IP, from the host, without FCS."""
    mac = ":".join(f"{b:02x}" for b in tb.model.local_mac)
    header = raw(Ether(dst="02:00:00:00:99:03", src=mac, type=ETHERTYPE))
    body = bytes((seed + 5 * k) & 0xFF for k in range(max(0, length - len(header))))
    return (header + body)[:length]


def on_wire(tb, frame, since):
    padded = frame.ljust(60, b"\0")
    return [f for f in tb.tx_frames if f.start_cycle >= since and f.status == "good" and f.frame == padded]


async def new_bench(dut, phase, number):
    tb = await standard_setup(dut, f"host_short_10g_p{phase}_{number}", speed_25g=False, sessions=(),
                              tx_phase=phase, seed=240 + 16 * phase + number)
    await settings(tb, host_bound=HOST_BOUND)
    return tb


async def case(tb, length, offset):
    """Send the short frame and the long one back to back, with the first word at offset in the pattern.

    Returns None if both went out in time, else a short account of what was seen."""
    short = host_frame(tb, length, length)
    long = host_frame(tb, LONG_FRAME, 100 + length)
    await tb.until(lambda: tb.host_tx_words is None and not tb.host_tx_queue and tb.tx_mac.current is None,
                   2000, "idle host source and line")
    await tb.cycles(24)
    while (tb.cycle + 1 + tb.tx_phase) % 5 != offset:
        await tb.cycles(1)
    since = tb.cycle
    frames_before = await tb.counter("host_tx_frame")
    tb.host_send(short)
    tb.host_send(long)

    # The short frame is complete in the FIFO once the source moves on to the long one.
    complete = {}
    limit = HOST_BOUND + max_frame_cycles(tb) + SLACK
    start = tb.cycle
    while tb.cycle - start < 2 * limit + 200:
        if "short" not in complete and not tb.host_tx_queue:
            complete["short"] = tb.cycle
        if "long" not in complete and tb.host_tx_words is None and not tb.host_tx_queue:
            complete["long"] = tb.cycle
        if on_wire(tb, short, since) and on_wire(tb, long, since):
            break
        await tb.cycles(1)
    await tb.cycles(200)

    problems = []
    seen = {}
    for name, frame in (("short", short), ("long", long)):
        frames = on_wire(tb, frame, since)
        seen[name] = frames
        if len(frames) != 1:
            problems.append(f"{name} frame on the wire {len(frames)} times")
        elif name in complete and frames[0].start_cycle - complete[name] > limit:
            problems.append(f"{name} frame started {frames[0].start_cycle - complete[name]} cycles after it "
                            f"was complete, limit HOST_BOUND + one longest frame + {SLACK} = {limit}")
    if len(seen["short"]) == 1 and len(seen["long"]) == 1 and seen["long"][0].start_cycle < seen["short"][0].start_cycle:
        problems.append("long frame went out ahead of the short one")
    others = [f for f in tb.tx_frames if f.start_cycle >= since and f not in seen["short"] + seen["long"]]
    if others:
        problems.append(f"{len(others)} other frames on the wire ({[f.status for f in others]})")
    level = (await tb.read(rm.HOST_LEVEL) >> 16) & 0xFFF
    if level:
        problems.append(f"HOST_LEVEL 27:16 reads {level:#x}")
    sent = await tb.counter("host_tx_frame") - frames_before
    if sent != 2:
        problems.append(f"host_tx_frame counted {sent}, expected 2")
    if not problems:
        tb.cover(f"{-(-length // 8)}-word host frame at 10G")
        return None
    return f"{length} bytes, first word at pattern offset {offset}, phase {tb.tx_phase}: " + "; ".join(problems)


@cocotb.test()
async def test_host_short_10g(dut):
    failures = []
    number = 0
    for phase in BENCH_PHASES:
        tb = await new_bench(dut, phase, number)
        reached = set()
        for length in SHORT_LENGTHS:
            for offset in OFFSETS:
                problem = await case(tb, length, offset)
                if problem is None:
                    reached.add(offset)
                    if reached == set(OFFSETS):
                        tb.cover("first word at every pattern offset")
                        reached = set()
                    continue
                failures.append(problem)
                tb.error(problem)
                # The host path may be stuck until a reset, so the sweep goes on from a new bench.
                try:
                    tb.finish()
                except AssertionError:
                    pass
                number += 1
                tb = await new_bench(dut, phase, number)
        tb.finish()
    for problem in failures:
        dut._log.error("%s", problem)
    assert not failures, f"{len(failures)} of {len(BENCH_PHASES) * len(SHORT_LENGTHS) * len(OFFSETS)} cases failed, " \
                         f"first: {failures[0]}"
