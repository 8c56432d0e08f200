"""A session end over messages lost on both lines: the gap below it waits, is requested and is declared lost."""

import cocotb
from scapy.all import IP, UDP, Dot1Q

from env import exchange as ex
from env import mold, regs
from env.scenario import FAST_TICK, expect, finish, recovery_cycles, setup
from env.stream import KIND_END, KIND_GAP, KIND_MESSAGE

FEED = 0
SKEW = 60
SIZES = [40, 40]
GAP_WAIT = 20
REQUEST_WAIT = 40
END_SEQ = 7
GAP = (3, 4)

# A wait counts ticks of the free-running microsecond and can end one tick early. On top of a wait we
# allow for the decision, the request frame on the wire and the output.
TIMER_SLACK = 250
REQUEST_LAG = 100
SETTLE = 100
OUTPUT_LAG = 40
VLAN_ID = 0x2A5

FILLED = [(KIND_MESSAGE, seq, 0) for seq in range(1, END_SEQ)] + [(KIND_END, END_SEQ, 0)]
LOST = [(KIND_MESSAGE, 1, 0), (KIND_MESSAGE, 2, 0), (KIND_GAP, *GAP), (KIND_END, END_SEQ, 0)]


def tick(bench):
    return bench.tick_period / 8


def wait_bounds(bench, microseconds):
    """Shortest and longest cycles a wait of the given register value may take, slack included."""
    return (microseconds - 1) * tick(bench), microseconds * tick(bench) + TIMER_SLACK


async def start(dut, name, speed_25g, request_line=0, tries=3, request_max=None, vlan=None):
    bench, board = await setup(dut, f"end_request_{name}", speed_25g, vlan=vlan,
                               bring_up=dict(tick_period=FAST_TICK, gap_wait=GAP_WAIT, request_wait=REQUEST_WAIT,
                                             request_line=request_line, tries=tries, request_max=request_max))
    await bench.write(regs.IRQ_STATUS, 0xFF)
    await bench.write(regs.IRQ_MASK, 0xFF)
    bench.server.mode = "same"

    # [1, +2) on both lines, [3, +2) and [5, +2) lost on both, the session end at 7 on both
    exchange = bench.exchange
    publisher = bench.publisher
    publisher.start_at(bench.cycle + 50)
    publisher.offsets = [0, SKEW]
    publisher.publish(exchange.packet(FEED, SIZES), fates=("good", "good"))
    for _ in range(2):
        publisher.publish(exchange.packet(FEED, SIZES), fates=("lost", "lost"))
    end = publisher.publish(exchange.end_session(FEED), fates=("good", "good"))
    expect(bench, exchange.feeds[FEED].end_seq == END_SEQ, f"session end at {exchange.feeds[FEED].end_seq}")
    bench.end_copy = end[0]
    return bench, board


async def wait_for(bench, predicate, limit, what):
    """Wait up to limit cycles; a miss is an error, and the test goes on to its end checks."""
    for _ in range(limit):
        if predicate():
            return True
        await bench.cycles(1)
    bench.error(f"{what} did not happen within {limit} cycles")
    return False


async def read_state(bench):
    state = await bench.read(regs.feed_register("STATE", FEED))
    expected = await bench.read64(regs.feed_register("EXPECTED_LO", FEED))
    gap_end = await bench.read64(regs.feed_register("GAP_END_LO", FEED))
    gap = (state & regs.STATE_GAP_MASK) >> regs.STATE_GAP_SHIFT
    tries = (state & regs.STATE_TRIES_MASK) >> regs.STATE_TRIES_SHIFT
    return state, gap, tries, expected, gap_end


async def watch_gap(bench, tries_seen):
    """Follow the gap below the end: it waits first, then shows each request with its count of tries."""
    opened = await wait_for(bench, lambda: bench.end_copy.end_cycle is not None, 50000, "line A's session end")
    if not opened:
        return
    await bench.cycles(SETTLE)
    expect(bench, not bench.requests, f"{len(bench.requests)} requests within {SETTLE} cycles of the session end")
    state, gap, tries, expected, gap_end = await read_state(bench)
    bench.record(state_at_end=hex(state))
    expect(bench, state & regs.STATE_ENDED, f"FEED_STATE {state:#x} without ENDED after the session end")
    expect(bench, gap == regs.STATE_GAP_WAIT and tries == 0,
           f"FEED_STATE {state:#x} after the session end, a gap waiting for the other line wanted")
    expect(bench, (expected, gap_end) == (GAP[0], END_SEQ),
           f"FEED_EXPECTED {expected} and FEED_GAP_END {gap_end}, gap [{GAP[0]}, {END_SEQ}) wanted")
    status = await bench.read(regs.IRQ_STATUS)
    expect(bench, not status & regs.IRQ_GAP_LOST, f"IRQ_STATUS {status:#x} with GAP_LOST before any wait ended")

    limit = bench.timer_cycles(max(GAP_WAIT, REQUEST_WAIT)) + 3000
    for number, wanted in enumerate(tries_seen, 1):
        if not await wait_for(bench, lambda: len(bench.requests) >= number, limit, f"request {number}"):
            return
        state, gap, tries, expected, _ = await read_state(bench)
        expect(bench, gap == regs.STATE_GAP_REQUEST and tries == wanted,
               f"FEED_STATE {state:#x} after request {number}, GAP 2 and TRIES {wanted} wanted")


def stream_of(board):
    return [(item.kind, item.seq, item.count) for item in board.assembler.kept() if item.feed == FEED]


def items_of(board, kind):
    return [item for item in board.assembler.kept() if item.feed == FEED and item.kind == kind]


def check_request_frame(bench, request, seq, count):
    """The request frame's fields as the Gaps and requests rules give them."""
    line, cycle, data = next(entry for entry in bench.tx_frames if entry[1] == request["cycle"]
                             and entry[0] == request["line"])
    frame = mold.dissect(data)
    ip = frame[IP]
    udp = frame[UDP]
    wrong = []
    if data[0:6] != ex.SERVER_MAC or data[6:12] != ex.LOCAL_MAC:
        wrong.append("MAC addresses")
    vlan = bench.exchange.vlan
    if vlan is None:
        if Dot1Q in frame:
            wrong.append("802.1Q tag with VLAN.ENABLE clear")
    elif Dot1Q not in frame or (frame[Dot1Q].vlan, frame[Dot1Q].prio, frame[Dot1Q].dei) != (vlan, 0, 0):
        wrong.append("802.1Q tag")
    if (ip.version, ip.ihl, ip.len, ip.proto) != (4, 5, 48, 17):
        wrong.append(f"IPv4 header {ip.version}/{ip.ihl}/{ip.len}/{ip.proto}")
    if (ip.src, ip.dst) != (ip_text(ex.LOCAL_IP), ip_text(ex.SERVER_IP)):
        wrong.append(f"IPv4 addresses {ip.src} to {ip.dst}")
    if ip.ttl != 64 or int(ip.flags) != 2 or ip.frag != 0 or ip.id != 0:
        wrong.append(f"TTL {ip.ttl}, flags {int(ip.flags)}, fragment {ip.frag}, identification {ip.id}")
    if (udp.sport, udp.dport, udp.len) != (ex.LOCAL_PORT, ex.SERVER_PORT, 28):
        wrong.append(f"UDP ports {udp.sport} to {udp.dport}, length {udp.len}")
    if udp.chksum == 0 or not request["checksums_ok"]:
        wrong.append(f"checksums (UDP {udp.chksum:#06x})")
    if bytes(udp.payload) != mold.request_payload(bench.exchange.feeds[FEED].session, seq, count):
        wrong.append(f"MoldUDP64 request {bytes(udp.payload).hex()}")
    expect(bench, not wrong, f"request on line {line} in cycle {cycle}: wrong {', '.join(wrong)}")


def ip_text(address):
    return ".".join(str(byte) for byte in address.to_bytes(4, "big"))


def check_requests(bench, wanted):
    """wanted: (first sequence number, count, line) of every request, in order."""
    seen = [(request["seq"], request["count"], request["line"]) for request in bench.requests]
    expect(bench, seen == wanted, f"requests {seen}, {wanted} wanted")
    for request, (seq, count, _) in zip(bench.requests, wanted):
        check_request_frame(bench, request, seq, count)


def check_after_open(bench, board):
    """Nothing of the gap comes out and nothing is asked for before GAP_WAIT has passed since it opened."""
    opened = bench.end_copy.end_cycle
    if opened is None:
        return
    earliest = opened + wait_bounds(bench, GAP_WAIT)[0]
    for request in bench.requests:
        expect(bench, request["cycle"] >= earliest,
               f"request in cycle {request['cycle']}, gap opened in cycle {opened}, GAP_WAIT ends at {earliest}")
    for marker in items_of(board, KIND_GAP):
        expect(bench, marker.cycle >= earliest,
               f"gap marker in cycle {marker.cycle}, gap opened in cycle {opened}, GAP_WAIT ends at {earliest}")


def check_first_request(bench):
    opened = bench.end_copy.end_cycle
    if not bench.requests or opened is None:
        return
    shortest, longest = wait_bounds(bench, GAP_WAIT)
    delay = bench.requests[0]["cycle"] - opened
    bench.record(first_request_delay=delay)
    expect(bench, shortest <= delay <= longest,
           f"first request {delay} cycles after the gap opened, {shortest:.0f} to {longest:.0f} wanted")


def check_retries(bench):
    shortest, longest = wait_bounds(bench, REQUEST_WAIT)
    for before, after in zip(bench.requests, bench.requests[1:]):
        spacing = after["cycle"] - before["cycle"]
        bench.record(retry_spacing=spacing)
        expect(bench, shortest - 20 <= spacing <= longest,
               f"retry {spacing} cycles after the try before it, {shortest - 20:.0f} to {longest:.0f} wanted")


def check_answer(bench, board, first_after):
    """Messages 3 to 6 come from the server, so each leaves after the request it answers."""
    for item in items_of(board, KIND_MESSAGE):
        if GAP[0] <= item.seq < GAP[0] + GAP[1]:
            expect(bench, item.cycle > first_after,
                   f"message {item.seq} in cycle {item.cycle}, before the answered request in cycle {first_after}")


async def check_end(bench, board, counters, stream, interrupts, requests_per_line, lost):
    seen = stream_of(board)
    expect(bench, seen == stream, f"feed {FEED} stream {seen}, {stream} wanted")
    wanted = dict(DECIDE_SESSION_END=1, DECIDE_DISABLED=1, DECIDE_GAP_LOST=int(lost), OUT_GAP_MARKER=int(lost),
                  DECIDE_REQUEST=sum(requests_per_line), DECIDE_NO_CELLS=0, DECIDE_NOT_ADJACENT=0,
                  OUT_CANCEL=0)
    for name, value in wanted.items():
        expect(bench, counters[name] == value, f"{name} {counters[name]}, {value} wanted")
    for line, count in enumerate(requests_per_line):
        frames = (await bench.line_counters(line))["TX_REQUEST_FRAME"]
        expect(bench, frames == count, f"TX_REQUEST_FRAME of line {line} {frames}, {count} wanted")

    # After the marker the feed is ended and takes nothing, with no gap left
    state, gap, tries, expected, _ = await read_state(bench)
    expect(bench, state == regs.STATE_ENDED, f"FEED_STATE {state:#x} after the session-end marker, 0x2 wanted")
    bench.record(expected_after_end=expected)

    status = await bench.read(regs.IRQ_STATUS)
    expect(bench, status == interrupts, f"IRQ_STATUS {status:#x}, {interrupts:#x} wanted")
    expect(bench, bench.irq_level == 1, "interrupt output low with causes set and enabled")
    await bench.write(regs.IRQ_STATUS, status)
    await bench.cycles(4)
    status = await bench.read(regs.IRQ_STATUS)
    expect(bench, status == 0 and bench.irq_level == 0,
           f"IRQ_STATUS {status:#x}, interrupt output {bench.irq_level} after the clear")


def cover(bench, name):
    if not bench.errors:
        bench.cover(name)


async def run_answered(dut, speed_25g, request_line):
    """The server answers every request: one request for [3, +4), messages 3 to 6, then the marker."""
    bench, board = await start(dut, "answered", speed_25g, request_line=request_line)
    await watch_gap(bench, [1])
    summary, counters = await finish(bench, board, feeds=[FEED])
    check_after_open(bench, board)
    check_first_request(bench)
    check_requests(bench, [(*GAP, request_line)])
    if bench.requests:
        check_answer(bench, board, bench.requests[0]["cycle"])
    expect(bench, counters["DECIDE_GAP_FILLED"] == 1 and counters["DECIDE_GAP_OPEN"] == 1,
           f"DECIDE_GAP_OPEN {counters['DECIDE_GAP_OPEN']}, DECIDE_GAP_FILLED {counters['DECIDE_GAP_FILLED']}")
    await check_end(bench, board, counters, FILLED, regs.IRQ_SESSION_END,
                    [1 - request_line, request_line], lost=False)
    cover(bench, "session-end gap filled by an answer")
    bench.finish()


async def run_silent(dut, speed_25g, request_line):
    """The server ignores every request: three tries on alternating lines, a gap marker, then the marker."""
    bench, board = await start(dut, "silent", speed_25g, request_line=request_line)
    bench.server.mode = "silent"
    await watch_gap(bench, [1, 2, 3])
    summary, counters = await finish(bench, board, feeds=[FEED])
    check_after_open(bench, board)
    check_first_request(bench)
    lines = [request_line, 1 - request_line, request_line]
    check_requests(bench, [(*GAP, line) for line in lines])
    check_retries(bench)
    markers = items_of(board, KIND_GAP)
    if bench.requests and markers:
        last = bench.requests[-1]["cycle"]
        shortest, longest = wait_bounds(bench, REQUEST_WAIT)
        delay = markers[0].cycle - last
        bench.record(marker_delay=delay)
        expect(bench, shortest - REQUEST_LAG <= delay <= longest,
               f"gap marker {delay} cycles after the last request, {shortest - REQUEST_LAG:.0f} to {longest:.0f} "
               f"wanted")
    expect(bench, counters["DECIDE_GAP_FILLED"] == 0 and counters["DECIDE_GAP_OPEN"] == 1,
           f"DECIDE_GAP_OPEN {counters['DECIDE_GAP_OPEN']}, DECIDE_GAP_FILLED {counters['DECIDE_GAP_FILLED']}")
    await check_end(bench, board, counters, LOST, regs.IRQ_SESSION_END | regs.IRQ_GAP_LOST,
                    [lines.count(0), lines.count(1)], lost=True)
    cover(bench, "session-end gap lost after every try")
    bench.finish()


async def run_second_try(dut, speed_25g, vlan):
    """The server ignores the first request and answers the retry on the other line."""
    bench, board = await start(dut, "second_try", speed_25g, vlan=vlan)
    bench.server.drop_first = 1
    await watch_gap(bench, [1, 2])
    summary, counters = await finish(bench, board, feeds=[FEED])
    check_after_open(bench, board)
    check_first_request(bench)
    check_requests(bench, [(*GAP, 0), (*GAP, 1)])
    check_retries(bench)
    if len(bench.requests) == 2:
        check_answer(bench, board, bench.requests[1]["cycle"])
    await check_end(bench, board, counters, FILLED, regs.IRQ_SESSION_END, [1, 1], lost=False)
    cover(bench, "session-end gap filled on the second try")
    bench.finish()


async def run_request_max(dut, speed_25g):
    """REQUEST_MAX 3 cuts the request to [3, +3). The answer moves expected to 6, which restarts the wait
    from GAP_WAIT and clears the tries, so [6, +1) is asked for GAP_WAIT later on REQUEST.LINE."""
    bench, board = await start(dut, "request_max", speed_25g, request_max=3)
    await watch_gap(bench, [1])
    answered = await wait_for(bench, lambda: bench.server.answers and bench.server.answers[0].end_cycle,
                              bench.timer_cycles(REQUEST_WAIT), "the answer to the first request")
    if answered:
        await bench.cycles(SETTLE)
        if len(bench.requests) == 1:
            state, gap, tries, expected, gap_end = await read_state(bench)
            expect(bench, (gap, tries, expected, gap_end) == (regs.STATE_GAP_WAIT, 0, 6, END_SEQ),
                   f"FEED_STATE {state:#x}, FEED_EXPECTED {expected}, FEED_GAP_END {gap_end} after the first "
                   f"answer, a wait for [6, 7) with no tries wanted")
    summary, counters = await finish(bench, board, feeds=[FEED])
    check_after_open(bench, board)
    check_first_request(bench)
    check_requests(bench, [(3, 3, 0), (6, 1, 0)])
    if answered and len(bench.requests) == 2:
        shortest, longest = wait_bounds(bench, GAP_WAIT)
        delay = bench.requests[1]["cycle"] - bench.server.answers[0].end_cycle
        bench.record(second_request_delay=delay)
        expect(bench, shortest <= delay <= longest,
               f"second request {delay} cycles after the first answer, {shortest:.0f} to {longest:.0f} wanted")
    await check_end(bench, board, counters, FILLED, regs.IRQ_SESSION_END, [2, 0], lost=False)
    cover(bench, "session-end gap requested in parts")
    bench.finish()


async def run_no_tries(dut, speed_25g):
    """REQUEST.TRIES 0: no request, the gap is declared lost when GAP_WAIT ends, then the marker."""
    bench, board = await start(dut, "no_tries", speed_25g, tries=0)
    await watch_gap(bench, [])
    summary, counters = await finish(bench, board, feeds=[FEED])
    check_after_open(bench, board)
    check_requests(bench, [])
    markers = items_of(board, KIND_GAP)
    opened = bench.end_copy.end_cycle
    if markers and opened is not None:
        shortest, longest = wait_bounds(bench, GAP_WAIT)
        delay = markers[0].cycle - opened
        bench.record(marker_delay=delay)
        expect(bench, shortest <= delay <= longest,
               f"gap marker {delay} cycles after the gap opened, {shortest:.0f} to {longest:.0f} wanted")
    await check_end(bench, board, counters, LOST, regs.IRQ_SESSION_END | regs.IRQ_GAP_LOST, [0, 0], lost=True)
    cover(bench, "session-end gap lost with no tries")
    bench.finish()


async def run_command(dut, speed_25g):
    """DISABLE while the gap below the end waits: COMMAND_PENDING stays set until the session-end marker,
    and the command is applied after it, with every message below the end delivered."""
    bench, board = await start(dut, "disable", speed_25g)
    if not await wait_for(bench, lambda: bench.end_copy.end_cycle is not None, 50000, "line A's session end"):
        bench.finish()
        return
    await bench.cycles(SETTLE)
    state, gap, *_ = await read_state(bench)
    expect(bench, gap == regs.STATE_GAP_WAIT, f"FEED_STATE {state:#x} when DISABLE is written, a waiting gap wanted")
    written = bench.cycle
    await bench.command(FEED, regs.CMD_DISABLE)

    # Follow COMMAND_PENDING until it clears
    reads = []
    limit = written + recovery_cycles(bench) + 5000
    while bench.cycle < limit:
        started = bench.cycle
        state = await bench.read(regs.feed_register("STATE", FEED))
        reads.append((started, state))
        if not state & regs.STATE_COMMAND_PENDING:
            break
    summary, counters = await finish(bench, board, feeds=[FEED])
    ends = items_of(board, KIND_END)
    pending = [started for started, state in reads if state & regs.STATE_COMMAND_PENDING]
    cleared = [started for started, state in reads if not state & regs.STATE_COMMAND_PENDING]
    expect(bench, pending and pending[0] <= written + 60, f"COMMAND_PENDING not seen after DISABLE in cycle {written}")
    if not cleared:
        bench.error(f"COMMAND_PENDING still set {bench.cycle - written} cycles after DISABLE")
    elif ends:
        marker = ends[0].cycle
        # A read sees the state of the cycle after its address is taken, and the output sends the marker a
        # few cycles after the decision unit has given it.
        expect(bench, marker <= cleared[0] + 1 + OUTPUT_LAG,
               f"COMMAND_PENDING clear in a read from cycle {cleared[0]}, session-end marker in cycle {marker}")
        expect(bench, cleared[0] <= marker + 500,
               f"COMMAND_PENDING still set {cleared[0] - marker} cycles after the session-end marker")
    bench.record(disable_written=written, pending_cleared=cleared[:1], end_marker=[item.cycle for item in ends])
    check_after_open(bench, board)
    check_first_request(bench)
    check_requests(bench, [(*GAP, 0)])
    _, expected = await bench.feed_state(FEED)
    expect(bench, expected == END_SEQ, f"FEED_EXPECTED {expected} after DISABLE, {END_SEQ} wanted")
    await check_end(bench, board, counters, FILLED, regs.IRQ_SESSION_END, [1, 0], lost=False)
    await bench.command(FEED, regs.CMD_ENABLE)
    state = await bench.poll(regs.feed_register("STATE", FEED), regs.STATE_COMMAND_PENDING, 0)
    expect(bench, state == regs.STATE_ENABLED, f"FEED_STATE {state:#x} after ENABLE, 0x1 wanted")
    cover(bench, "host command held until the session-end marker")
    bench.finish()


@cocotb.test()
async def test_answered_25g(dut):
    await run_answered(dut, True, 0)


@cocotb.test()
async def test_answered_10g(dut):
    await run_answered(dut, False, 1)


@cocotb.test()
async def test_silent_25g(dut):
    await run_silent(dut, True, 0)


@cocotb.test()
async def test_silent_10g(dut):
    await run_silent(dut, False, 1)


@cocotb.test()
async def test_second_try_25g(dut):
    await run_second_try(dut, True, None)


@cocotb.test()
async def test_second_try_10g(dut):
    await run_second_try(dut, False, VLAN_ID)


@cocotb.test()
async def test_request_max_25g(dut):
    await run_request_max(dut, True)


@cocotb.test()
async def test_request_max_10g(dut):
    await run_request_max(dut, False)


@cocotb.test()
async def test_no_tries_25g(dut):
    await run_no_tries(dut, True)


@cocotb.test()
async def test_no_tries_10g(dut):
    await run_no_tries(dut, False)


@cocotb.test()
async def test_disable_25g(dut):
    await run_command(dut, True)


@cocotb.test()
async def test_disable_10g(dut):
    await run_command(dut, False)
