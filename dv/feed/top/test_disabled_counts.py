"""DECIDE_DISABLED and the other decision counters for packets of an ended or disabled feed."""

import cocotb

from env import mold, regs
from env.scenario import expect, finish, setup
from test_end_corners import A, B, SMALL, TIMERS, Lines, check_stream, marker_cycle, wanted_stream

FEED = 0
LONG = [700, 700]
# From a copy's last block to the cycle in which its count must show
VERDICT_SLACK = 60
# A copy that ends this close before the end copy may still be judged after it
ORDER_SLACK = 30


def header_cycle(record):
    """Cycle of the block that holds the last byte of the MoldUDP64 header."""
    return record.byte_cycle(mold.payload_offset(record.vlan) + mold.HEADER_BYTES - 1)


def header_in(record):
    return header_cycle(record) is not None


async def settle(bench, records, what):
    await bench.until(lambda: all(record.end_cycle is not None for record in records), 10**5, what)
    await bench.cycles(VERDICT_SLACK)


def check_block_counters(bench, what, counters, exact, ranges=None):
    """Every block counter equal to exact (0 where not named), or within ranges (low, high)."""
    ranges = ranges or {}
    for name, value in counters.items():
        if name in ranges:
            low, high = ranges[name]
            expect(bench, low <= value <= high, f"{what}: {name} {value}, {low} to {high} wanted")
        else:
            wanted = exact.get(name, 0)
            expect(bench, value == wanted, f"{what}: {name} {value}, {wanted} wanted")


def moves(before, after):
    return {name: after[name] - before[name] for name in after}


def check_feed_state(bench, summary, feed, state, expected):
    value, seq = summary["feed_state"][feed]
    expect(bench, int(value, 16) == state and seq == expected,
           f"feed {feed}: FEED_STATE {value} and FEED_EXPECTED {seq} at the end, {state:#x} and {expected} wanted")


async def applied(bench, state_bits, limit=400):
    """FEED_STATE once COMMAND_PENDING has cleared, and the cycle the read returned."""
    state = await bench.poll(regs.feed_register("STATE", FEED), regs.STATE_COMMAND_PENDING, 0, limit=limit)
    expect(bench, state & (regs.STATE_ENABLED | regs.STATE_ENDED) == state_bits,
           f"FEED_STATE {state:#x} once the command was applied")
    return state, bench.cycle


# Copies stored beside a copy in flight that end after the end's marker
async def run_stored_after_marker(dut, speed_25g, answer):
    """Copies of a range in flight that are still being stored when the end's marker goes.

    Eight feeds each cut through A's long copy of [3, +2) and end at 5 on A right behind it. B's copy
    of [3, +2), or the server's answer on B, starts 6 to 160 cycles (15 to 400 at 10G) after A's, so
    its header is routed to the store while A's copy is in flight. A copy judged before the marker has
    nothing new (DECIDE_DUPLICATE), and one that ends good after it counts DECIDE_DISABLED once.
    """
    kind = "answer" if answer else "line"
    bench, board = await setup(dut, f"disabled_counts_stored_{kind}", speed_25g, bring_up=TIMERS)
    lines = Lines(bench)
    exchange = bench.exchange
    scale = 1 if speed_25g else 2.5
    delays = [int(delay * scale) for delay in (6, 12, 20, 30, 50, 80, 120, 160)]
    feeds = range(len(delays))
    runs = []
    base = 0
    for feed, delay in zip(feeds, delays):
        first = exchange.packet(feed, SMALL)
        long = exchange.packet(feed, LONG)
        end = exchange.end_session(feed)
        lines.send(A, first, base)
        due = base + lines.span(first) + 20
        cut = lines.send(A, long, due)
        a_end = lines.send(A, end, due + 1)
        copy = lines.send(B, long, due + delay, answer=answer)
        runs.append((feed, cut, a_end, copy))
        base = due + 3 * lines.span(long)
    summary, counters = await finish(bench, board, feeds=feeds)

    # Each copy before the end copy, after the marker or in between
    before = after = between = 0
    placement = []
    for feed, cut, a_end, copy in runs:
        check_stream(bench, board, feed, wanted_stream(1, 5))
        check_feed_state(bench, summary, feed, regs.STATE_ENDED, 5)
        marker = marker_cycle(board, feed)
        expect(bench, copy.good and header_cycle(copy) < cut.end_cycle,
               f"feed {feed}: B's copy, header in cycle {header_cycle(copy)}, is not good or not in while A's copy "
               f"(to cycle {cut.end_cycle}) is in flight")
        if marker is None:
            continue
        if copy.end_cycle > marker:
            after += 1
        elif copy.end_cycle + ORDER_SLACK < a_end.end_cycle:
            before += 1
        else:
            between += 1
        placement.append((feed, copy.end_cycle - a_end.end_cycle, copy.end_cycle - marker))
    bench.record(copy_end_from_end_copy_and_marker=placement, before=before, between=between, after=after)
    expect(bench, after >= 4, f"only {after} copies of B ended after their feed's marker")
    count = len(delays)
    check_block_counters(bench, "end of the run", counters,
                         dict(DECIDE_SESSION_END=count, DECIDE_CUT=2 * count, DECIDE_STORE=count,
                              OUT_MESSAGE=4 * count),
                         ranges=dict(DECIDE_DISABLED=(after, after + between),
                                     DECIDE_DUPLICATE=(before, before + between)))
    dropped = counters["DECIDE_DISABLED"] + counters["DECIDE_DUPLICATE"]
    expect(bench, dropped == count, f"DECIDE_DISABLED and DECIDE_DUPLICATE add up to {dropped}, {count} copies sent")
    bench.finish()


# DISABLE applied while a packet above expected is being stored
STORING = {"good": "good, feed disabled", "fcs": "bad FCS", "answer": "server answer, good, feed disabled",
           "held": "good, feed disabled, with a held chain freed by the command",
           "enable": "good, feed enabled again"}


async def run_disable_storing(dut, speed_25g, variant):
    """[1, +2) is delivered and A's long copy of [5, +2) is stored above expected 3. DISABLE is written
    once its route has counted and is applied while it is still arriving.

    good: it ends good while the feed is disabled, DECIDE_DISABLED +1. fcs: it ends with a bad FCS,
    DECIDE_DISABLED +0 and MAC_RX_CRC_ERROR +1. answer: the long copy is a server answer, +1. held:
    A's [5, +2) is held above the loss and the long copy is [7, +2). DISABLE frees the held chain,
    which counts in no counter, and the long copy counts +1 at its end. enable: ENABLE is applied too
    before it ends, so the feed is not disabled at its end and DECIDE_DISABLED stays. ENABLE then lets
    B's copies complete the stream.
    """
    bench, board = await setup(dut, f"disabled_counts_storing_{variant}", speed_25g, bring_up=TIMERS)
    lines = Lines(bench)
    exchange = bench.exchange
    first = exchange.packet(FEED, SMALL)
    missing = [exchange.packet(FEED, SMALL)]
    if variant == "held":
        missing.append(exchange.packet(FEED, SMALL))
    long = exchange.packet(FEED, LONG)
    await settle(bench, lines.both(first, 0, 200), "[1, +2)")
    before = await bench.counters()

    due = bench.cycle + 50 - lines.start
    routes = 1
    if variant == "held":
        lines.send(A, missing[1], due)
        due += lines.span(missing[1]) + 20
        routes = 2
    stored = lines.send(A, long, due, "fcs" if variant == "fcs" else "good", answer=variant == "answer")

    # The command once the route is counted
    await bench.until(lambda: header_in(stored), 10**5, "the header of A's long copy")
    await bench.poll(regs.count(regs.C_DECIDE_STORE), 0xFFFFFFFF, before["DECIDE_STORE"] + routes, limit=200)
    if variant == "held":
        await bench.poll(regs.feed_register("STATE", FEED), regs.STATE_HELD, regs.STATE_HELD, limit=200)
    await bench.command(FEED, regs.CMD_DISABLE)
    state, seen = await applied(bench, 0)
    expect(bench, not state & (regs.STATE_HELD | regs.STATE_FRONT | regs.STATE_GAP_MASK),
           f"FEED_STATE {state:#x} once DISABLE was applied")
    timeline = dict(disable_applied=seen)
    if variant == "enable":
        await bench.command(FEED, regs.CMD_ENABLE)
        state, seen = await applied(bench, regs.STATE_ENABLED)
        timeline["enable_applied"] = seen
    expect(bench, stored.end_cycle is None, f"A's long copy ended in cycle {stored.end_cycle}, before the command "
                                            f"was seen applied in cycle {seen}")
    await settle(bench, [stored], "A's long copy")
    after = await bench.counters()
    timeline["stored_end"] = stored.end_cycle
    state = await bench.read(regs.feed_register("STATE", FEED))
    bench.record(timeline=timeline, state_after_stored_end=hex(state))

    # From the long copy's start to its end
    counted = int(variant in ("good", "answer", "held"))
    step = moves(before, after)
    expect(bench, step["DECIDE_DISABLED"] == counted,
           f"DECIDE_DISABLED moved by {step['DECIDE_DISABLED']} over A's long copy ({STORING[variant]}), "
           f"{counted} wanted")
    what = f"over A's long copy ({STORING[variant]})"
    if variant == "held":
        # The gap closed by DISABLE has no counter of its own in the register map
        check_block_counters(bench, what, step, dict(DECIDE_STORE=2, DECIDE_DISABLED=1, DECIDE_GAP_OPEN=1),
                             ranges=dict(DECIDE_GAP_FILLED=(0, 1), DECIDE_GAP_LOST=(0, 1)))
    elif variant == "enable":
        check_block_counters(bench, what, step, dict(DECIDE_STORE=1), ranges=dict(DECIDE_GAP_OPEN=(0, 1)))
    else:
        check_block_counters(bench, what, step, dict(DECIDE_STORE=1, DECIDE_DISABLED=counted))
    if variant == "fcs":
        errors = await line_counter(bench, A, "MAC_RX_CRC_ERROR")
        expect(bench, errors == 1, f"line A MAC_RX_CRC_ERROR {errors}, the long copy's bad FCS")
    if variant != "enable":
        await bench.command(FEED, regs.CMD_ENABLE)
        await applied(bench, regs.STATE_ENABLED)

    # B completes the stream
    due = bench.cycle + 50 - lines.start
    for packet in missing + [long]:
        lines.send(B, packet, due)
        due += lines.span(packet) + 20
    summary, counters = await finish(bench, board, feeds=[FEED])
    check_stream(bench, board, FEED, wanted_stream(1, long.last)[:-1])
    check_feed_state(bench, summary, FEED, regs.STATE_ENABLED, long.last)
    messages = long.last - 1
    if variant == "enable":
        # The feed enabled again judges the long copy at its end, here as a held chain
        check_block_counters(bench, "end of the run", counters, dict(DECIDE_STORE=1, OUT_MESSAGE=messages),
                             ranges=dict(DECIDE_CUT=(2, 3), DECIDE_DUPLICATE=(1, 2), DECIDE_GAP_OPEN=(0, 1),
                                         DECIDE_GAP_FILLED=(0, 1)))
        expect(bench, counters["DECIDE_CUT"] + counters["DECIDE_DUPLICATE"] == 4
               and counters["DECIDE_GAP_OPEN"] == counters["DECIDE_GAP_FILLED"],
               f"DECIDE_CUT {counters['DECIDE_CUT']}, DECIDE_DUPLICATE {counters['DECIDE_DUPLICATE']}, "
               f"DECIDE_GAP_OPEN {counters['DECIDE_GAP_OPEN']}, DECIDE_GAP_FILLED {counters['DECIDE_GAP_FILLED']}")
    elif variant == "held":
        check_block_counters(bench, "end of the run", counters,
                             dict(DECIDE_STORE=2, DECIDE_DISABLED=1, DECIDE_CUT=4, DECIDE_DUPLICATE=1,
                                  DECIDE_GAP_OPEN=1, OUT_MESSAGE=messages),
                             ranges=dict(DECIDE_GAP_FILLED=(0, 1), DECIDE_GAP_LOST=(0, 1)))
    else:
        check_block_counters(bench, "end of the run", counters,
                             dict(DECIDE_STORE=1, DECIDE_DISABLED=counted, DECIDE_CUT=3, DECIDE_DUPLICATE=1,
                                  OUT_MESSAGE=messages))
    expect(bench, not bench.requests, f"requests {[(r['seq'], r['count']) for r in bench.requests]}")
    bench.finish()


# A heartbeat whose header comes around the moment DISABLE is applied
async def run_heartbeat_sweep(dut, speed_25g):
    """With expected 3, a heartbeat at 3 comes on A once for every write cycle of DISABLE, swept from
    well before the heartbeat's first block to well after its last. Each heartbeat counts once,
    in DECIDE_HEARTBEAT or DECIDE_DISABLED, and DECIDE_DISABLED when FEED_STATE showed the command
    applied before the heartbeat's first block. ENABLE follows each one."""
    bench, board = await setup(dut, "disabled_counts_heartbeat", speed_25g, bring_up=TIMERS)
    lines = Lines(bench)
    exchange = bench.exchange
    first = exchange.packet(FEED, SMALL)
    copies = lines.both(first, 0, 100)
    await settle(bench, copies, "[1, +2) on both lines")
    command = regs.CMD_DISABLE | FEED << regs.CMD_FEED_SHIFT
    offsets = range(-30, 60) if speed_25g else range(-30, 100)
    lead = 60
    beats = await bench.counter("DECIDE_HEARTBEAT")
    dropped = await bench.counter("DECIDE_DISABLED")
    outcomes = []
    for offset in offsets:
        due = bench.cycle + lead
        heartbeat = lines.send(A, exchange.heartbeat(FEED), due - lines.start)
        await bench.until(lambda: bench.cycle >= due + offset, 10**4, "the write cycle")
        written = bench.cycle
        await bench.write(regs.CMD, command)
        state = await bench.read(regs.feed_register("STATE", FEED))
        state_cycle = bench.cycle
        await settle(bench, [heartbeat], "a heartbeat")
        await applied(bench, 0)
        now_beats = await bench.counter("DECIDE_HEARTBEAT")
        now_dropped = await bench.counter("DECIDE_DISABLED")
        step = (now_beats - beats, now_dropped - dropped)
        beats, dropped = now_beats, now_dropped
        start = heartbeat.block_cycles[0]
        outcomes.append((written - start, written - heartbeat.end_cycle, step))
        expect(bench, sum(step) == 1 and min(step) == 0,
               f"write {written - start} cycles from the heartbeat's first block: DECIDE_HEARTBEAT moved by "
               f"{step[0]} and DECIDE_DISABLED by {step[1]}, one of them by 1 wanted")
        if state_cycle < start and not state & (regs.STATE_COMMAND_PENDING | regs.STATE_ENABLED):
            expect(bench, step == (0, 1), f"DISABLE applied before the heartbeat's first block in cycle {start}, "
                                          f"and DECIDE_HEARTBEAT moved by {step[0]}, DECIDE_DISABLED by {step[1]}")
        await bench.command(FEED, regs.CMD_ENABLE)
        await applied(bench, regs.STATE_ENABLED)
    bench.record(outcomes=outcomes)
    kinds = {step for _, _, step in outcomes}
    expect(bench, kinds >= {(1, 0), (0, 1)}, f"the sweep gave only {sorted(kinds)}")

    summary, counters = await finish(bench, board, feeds=[FEED])
    check_stream(bench, board, FEED, wanted_stream(1, 3)[:-1])
    heartbeats = sum(step[0] for _, _, step in outcomes)
    check_block_counters(bench, "end of the run", counters,
                         dict(DECIDE_CUT=1, DECIDE_DUPLICATE=1, OUT_MESSAGE=2, DECIDE_HEARTBEAT=heartbeats,
                              DECIDE_DISABLED=len(outcomes) - heartbeats))
    check_feed_state(bench, summary, FEED, regs.STATE_ENABLED, 3)
    bench.finish()


def session_to_end(bench, lines):
    """[1, +2) and [3, +2) and the end at 5 on both lines, each copy of B 40 cycles after A's has ended."""
    exchange = bench.exchange
    packets = [exchange.packet(FEED, SMALL) for _ in range(2)]
    end = exchange.end_session(FEED)
    span = lines.span(packets[0])
    records = []
    for index, packet in enumerate(packets + [end]):
        records += lines.both(packet, index * (span + 20), span + 40)
    return packets, end, records


async def line_counter(bench, line, name):
    return await bench.read(regs.line_count(line, regs.line_counter_names()[name]))


async def one_by_one(bench, lines, late, check):
    """Send each (line, packet, fate, answer, line counter) of late alone and check what it moved."""
    counters = await bench.counters()
    for line, packet, fate, answer, name in late:
        line_before = await line_counter(bench, line, name) if name else None
        record = lines.send(line, packet, bench.cycle + 30 - lines.start, fate, answer=answer)
        await settle(bench, [record], "a late copy")
        now = await bench.counters()
        what = f"{'answer' if answer else 'copy'} on line {'AB'[line]} of {packet.seq}+{packet.count} ({fate})"
        check(what, moves(counters, now))
        counters = now
        if name:
            line_after = await line_counter(bench, line, name)
            expect(bench, line_after - line_before == 1,
                   f"{what}: line {'AB'[line]} {name} moved by {line_after - line_before}")


async def finish_ended(bench, board, end, late):
    """The stream and counters of a session from session_to_end followed by late packets that each
    counted DECIDE_DISABLED.

    B's copy of [1, +2) is a duplicate and its copy of the end counts DECIDE_DISABLED. Its copy of
    [3, +2) comes about when the marker goes, so it counts in either.
    """
    summary, counters = await finish(bench, board, feeds=[FEED])
    check_stream(bench, board, FEED, wanted_stream(1, end.seq))
    check_feed_state(bench, summary, FEED, regs.STATE_ENDED, end.seq)
    check_block_counters(bench, "end of the run", counters, dict(DECIDE_CUT=2, DECIDE_SESSION_END=1, OUT_MESSAGE=4),
                         ranges=dict(DECIDE_DUPLICATE=(1, 2), DECIDE_DISABLED=(late + 1, late + 2)))
    dropped = counters["DECIDE_DUPLICATE"] + counters["DECIDE_DISABLED"]
    expect(bench, dropped == late + 3, f"DECIDE_DUPLICATE and DECIDE_DISABLED add up to {dropped}, {late + 3} wanted")


def raw(bench, first, count):
    feed = bench.exchange.feeds[FEED]
    return mold.Packet(FEED, feed.session, first, [feed.messages[seq] for seq in range(first, first + count)])


# Copies and answers below the end whose header comes after the marker
async def run_after_marker(dut, speed_25g):
    """Once the marker for the end at 5 has gone, copies below it from line A and B and answers from
    the server on A and B come one at a time. Each counts DECIDE_DISABLED once and moves no other
    block counter, and nothing more comes out."""
    bench, board = await setup(dut, "disabled_counts_after_marker", speed_25g, bring_up=TIMERS)
    lines = Lines(bench)
    packets, end, records = session_to_end(bench, lines)
    await settle(bench, records, "the session")
    expect(bench, marker_cycle(board, FEED) is not None, "no session-end marker")

    def check(what, step):
        check_block_counters(bench, what, step, dict(DECIDE_DISABLED=1))

    late = [(A, packets[1], "good", False, None), (B, raw(bench, 1, 4), "good", False, None),
            (A, packets[1], "good", True, None), (B, raw(bench, 1, 4), "good", True, None),
            (B, raw(bench, 2, 3), "good", True, None)]
    await one_by_one(bench, lines, late, check)

    await finish_ended(bench, board, end, len(late))
    bench.finish()


# Bad packets whose header comes while the feed is ended or disabled
async def run_bad_packets(dut, speed_25g, cause):
    """After the end's marker, or with the feed disabled after [1, +2), bad packets of the feed come
    one at a time: copies of [3, +2) with a bad FCS, a bad UDP checksum or cut short, a heartbeat, a
    copy of the end and a server answer, each with a bad FCS. Each counts DECIDE_DISABLED at its
    header and moves no other block counter, and its line counts the error. A disabled feed is then
    enabled and B's good copy of [3, +2) completes it."""
    bench, board = await setup(dut, f"disabled_counts_bad_{cause}", speed_25g, bring_up=TIMERS)
    lines = Lines(bench)
    exchange = bench.exchange
    feed = exchange.feeds[FEED]
    if cause == "ended":
        packets, end, records = session_to_end(bench, lines)
        await settle(bench, records, "the session")
        expect(bench, marker_cycle(board, FEED) is not None, "no session-end marker")
        below = packets[1]
        end_copy = end
    else:
        first = exchange.packet(FEED, SMALL)
        await settle(bench, lines.both(first, 0, 200), "[1, +2)")
        await bench.command(FEED, regs.CMD_DISABLE)
        await applied(bench, 0)
        below = exchange.packet(FEED, SMALL)
        end_copy = mold.Packet(FEED, feed.session, feed.next_seq, [], end=True)

    def check(what, step):
        check_block_counters(bench, what, step, dict(DECIDE_DISABLED=1))

    heartbeat = mold.Packet(FEED, feed.session, end_copy.seq, [])
    late = [(A, below, "fcs", False, "MAC_RX_CRC_ERROR"), (B, below, "udp", False, "PARSE_UDP_CHECKSUM_ERROR"),
            (A, below, "truncate", False, None), (B, heartbeat, "fcs", False, "MAC_RX_CRC_ERROR"),
            (A, end_copy, "fcs", False, "MAC_RX_CRC_ERROR"), (B, raw(bench, below.seq, 2), "fcs", True,
                                                              "MAC_RX_CRC_ERROR")]
    await one_by_one(bench, lines, late, check)

    if cause == "ended":
        await finish_ended(bench, board, end_copy, len(late))
    else:
        await bench.command(FEED, regs.CMD_ENABLE)
        await applied(bench, regs.STATE_ENABLED)
        lines.send(B, below, bench.cycle + 30 - lines.start)
        summary, counters = await finish(bench, board, feeds=[FEED])
        check_stream(bench, board, FEED, wanted_stream(1, below.last)[:-1])
        check_feed_state(bench, summary, FEED, regs.STATE_ENABLED, below.last)
        check_block_counters(bench, "end of the run", counters,
                             dict(DECIDE_CUT=2, DECIDE_DUPLICATE=1, DECIDE_DISABLED=len(late), OUT_MESSAGE=4))
    bench.finish()


@cocotb.test()
async def test_stored_after_marker_25g(dut):
    await run_stored_after_marker(dut, True, False)


@cocotb.test()
async def test_stored_after_marker_10g(dut):
    await run_stored_after_marker(dut, False, False)


@cocotb.test()
async def test_answer_stored_after_marker_25g(dut):
    await run_stored_after_marker(dut, True, True)


@cocotb.test()
async def test_answer_stored_after_marker_10g(dut):
    await run_stored_after_marker(dut, False, True)


@cocotb.test()
async def test_disable_storing_good_25g(dut):
    await run_disable_storing(dut, True, "good")


@cocotb.test()
async def test_disable_storing_good_10g(dut):
    await run_disable_storing(dut, False, "good")


@cocotb.test()
async def test_disable_storing_bad_25g(dut):
    await run_disable_storing(dut, True, "fcs")


@cocotb.test()
async def test_disable_storing_bad_10g(dut):
    await run_disable_storing(dut, False, "fcs")


@cocotb.test()
async def test_disable_storing_answer_25g(dut):
    await run_disable_storing(dut, True, "answer")


@cocotb.test()
async def test_disable_storing_answer_10g(dut):
    await run_disable_storing(dut, False, "answer")


@cocotb.test()
async def test_disable_storing_held_25g(dut):
    await run_disable_storing(dut, True, "held")


@cocotb.test()
async def test_disable_storing_held_10g(dut):
    await run_disable_storing(dut, False, "held")


@cocotb.test()
async def test_disable_enable_storing_25g(dut):
    await run_disable_storing(dut, True, "enable")


@cocotb.test()
async def test_disable_enable_storing_10g(dut):
    await run_disable_storing(dut, False, "enable")


@cocotb.test()
async def test_heartbeat_at_disable_25g(dut):
    await run_heartbeat_sweep(dut, True)


@cocotb.test()
async def test_heartbeat_at_disable_10g(dut):
    await run_heartbeat_sweep(dut, False)


@cocotb.test()
async def test_after_marker_25g(dut):
    await run_after_marker(dut, True)


@cocotb.test()
async def test_after_marker_10g(dut):
    await run_after_marker(dut, False)


@cocotb.test()
async def test_bad_after_end_25g(dut):
    await run_bad_packets(dut, True, "ended")


@cocotb.test()
async def test_bad_after_end_10g(dut):
    await run_bad_packets(dut, False, "ended")


@cocotb.test()
async def test_bad_while_disabled_25g(dut):
    await run_bad_packets(dut, True, "disabled")


@cocotb.test()
async def test_bad_while_disabled_10g(dut):
    await run_bad_packets(dut, False, "disabled")
