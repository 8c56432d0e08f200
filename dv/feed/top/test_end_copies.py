"""A second copy of a session end, or a heartbeat, that comes a few cycles behind the first copy of the end."""

import cocotb

from env import exchange as ex
from env import regs
from env.scenario import expect, finish, setup
from env.stream import KIND_END, KIND_MESSAGE
from env.stress import new_board

FEED = 0
A = 0
B = 1
LINE_NAMES = "AB"
SIZES = [60, 60]
END_SEQ = 3
OFFSETS = (0, 1, 2, 4, 6, 8, 12, 20)
# B's copy of [1, +2) comes well behind A's, so it is a plain duplicate, and both are decided before
# the lines go idle ahead of the end.
OPENING_SKEW = 60
IDLE_LEAD = 50
HEARTBEAT_TO_END = 40
DECIDE_SLACK = 100
# A copy that starts later than this after its due cycle did not find its line idle.
PLACE_LIMIT = 5
WANTED = [(KIND_MESSAGE, 1), (KIND_MESSAGE, 2), (KIND_END, END_SEQ)]
# Neither a session end at expected, nor its copy, nor a heartbeat at expected may move these.
STILL = ("OUT_GAP_MARKER", "OUT_MALFORMED", "OUT_CANCEL", "OUT_MESSAGE", "DECIDE_REQUEST", "DECIDE_GAP_LOST",
         "DECIDE_GAP_FILLED", "DECIDE_GAP_OPEN", "DECIDE_CHAIN_JOIN", "DECIDE_NOT_ADJACENT", "DECIDE_STANDBY_USED",
         "DECIDE_BAD_PACKET", "DECIDE_SESSION_MISMATCH", "DECIDE_NO_CELLS", "DECIDE_DUPLICATE", "DECIDE_STORE",
         "DECIDE_CUT")
SHOWN = ("DECIDE_SESSION_END", "DECIDE_DISABLED", "DECIDE_HEARTBEAT")
POINTS = {False: "second session-end copy 0 to 20 cycles behind the first",
          True: "heartbeat between a session end and its second copy"}


def send(bench, line, packet, due):
    return bench.drivers[line].send(bench.exchange.frame(packet, line), due=due, packet=packet,
                                    vlan=bench.exchange.vlan)


def stream_of(board):
    return [(item.kind, item.seq) for item in board.assembler.kept() if item.feed == FEED]


async def settled(bench, records):
    await bench.until(lambda: all(record.end_cycle is not None for record in records), 20000, "the copies")
    await bench.cycles(DECIDE_SLACK)


async def fresh_feed(bench, run):
    """Reset the block and bring feed 0 up again, enabled with expected 1, under a session of its own."""
    await bench.reset()
    board = new_board(bench)
    old = bench.exchange.feeds[FEED]
    bench.exchange.feeds[FEED] = ex.Feed(FEED, ex.feed_session(FEED, run), old.groups, old.ports)
    await bench.poll(regs.STATUS, regs.STATUS_INIT_DONE, regs.STATUS_INIT_DONE, limit=5000)
    await bench.configure()
    lock = regs.STATUS_BLOCK_LOCK
    mask = lock << regs.status_line_shift(A) | lock << regs.status_line_shift(B)
    await bench.poll(regs.STATUS, mask, mask, limit=60000)
    await bench.start_feed(FEED)
    return board


async def run_once(bench, board, first, offset, heartbeat):
    """[1, +2) on both lines, then the end at 3 on line first and the other line's copies offset cycles on."""
    exchange = bench.exchange
    other = 1 - first
    tag = f"{LINE_NAMES[first]} first, d {offset}"

    # [1, +2) on both lines
    opening = exchange.packet(FEED, SIZES)
    start = bench.cycle + IDLE_LEAD
    await settled(bench, [send(bench, A, opening, start), send(bench, B, opening, start + OPENING_SKEW)])
    await bench.until(lambda: len(stream_of(board)) >= 2, 2000, f"{tag}: messages 1 and 2")
    state, expected = await bench.feed_state(FEED)
    expect(bench, state == regs.STATE_ENABLED and expected == END_SEQ,
           f"{tag}: FEED_STATE {state:#x} and FEED_EXPECTED {expected} after [1, +2)")
    before = await bench.counters()

    # the end and the other line's copies, on idle lines
    heartbeat_packet = exchange.heartbeat(FEED)
    end = exchange.end_session(FEED)
    due = bench.cycle + IDLE_LEAD
    leading = send(bench, first, end, due)
    copies = [leading]
    if heartbeat:
        copies.append(send(bench, other, heartbeat_packet, due + offset))
        copies.append(send(bench, other, end, due + offset + HEARTBEAT_TO_END))
    else:
        copies.append(send(bench, other, end, due + offset))
    await settled(bench, copies)
    summary, after = await finish(bench, board, feeds=[FEED], quiet=500)

    placed = [record.start_cycle - record.due for record in copies]
    expect(bench, max(placed) <= PLACE_LIMIT, f"{tag}: copies started {placed} cycles after their due cycles")
    measured = copies[1].block_cycles[0] - leading.block_cycles[0]
    moved = {name: after[name] - before[name] for name in after}
    seen = stream_of(board)
    expect(bench, seen == WANTED, f"{tag}: stream {seen}, {WANTED} wanted")
    expect(bench, moved["DECIDE_SESSION_END"] == 1,
           f"{tag}: DECIDE_SESSION_END moved by {moved['DECIDE_SESSION_END']}, 1 wanted")
    if heartbeat:
        # The heartbeat counts once, as received before the end or as dropped after it, and the
        # end copy behind it is dropped.
        pair = moved["DECIDE_HEARTBEAT"] + moved["DECIDE_DISABLED"]
        expect(bench, pair == 2 and moved["DECIDE_HEARTBEAT"] <= 1,
               f"{tag}: DECIDE_HEARTBEAT moved by {moved['DECIDE_HEARTBEAT']} and DECIDE_DISABLED by "
               f"{moved['DECIDE_DISABLED']}, 2 wanted together with at most 1 heartbeat")
    else:
        expect(bench, moved["DECIDE_DISABLED"] == 1 and moved["DECIDE_HEARTBEAT"] == 0,
               f"{tag}: DECIDE_DISABLED moved by {moved['DECIDE_DISABLED']} and DECIDE_HEARTBEAT by "
               f"{moved['DECIDE_HEARTBEAT']}, 1 and 0 wanted")
    for name in STILL:
        expect(bench, moved[name] == 0, f"{tag}: {name} moved by {moved[name]}")
    expect(bench, summary["gap_markers"] == 0 and not bench.requests,
           f"{tag}: {summary['gap_markers']} gap markers and {len(bench.requests)} requests")
    value, seq = summary["feed_state"][FEED]
    expect(bench, int(value, 16) == regs.STATE_ENDED and seq == END_SEQ,
           f"{tag}: FEED_STATE {value} and FEED_EXPECTED {seq} at the end, {regs.STATE_ENDED:#x} and {END_SEQ} "
           f"wanted")
    status = await bench.read(regs.IRQ_STATUS)
    expect(bench, status & regs.IRQ_SESSION_END, f"{tag}: IRQ_STATUS {status:#x} without SESSION_END")
    return dict(run=tag, first_blocks_apart=measured, **{name: moved[name] for name in SHOWN})


async def run_offsets(dut, speed_25g, heartbeat):
    """Every offset with either line first, each run from reset."""
    name = "end_copies_heartbeat" if heartbeat else "end_copies"
    bench, board = await setup(dut, name, speed_25g, seed=60 + heartbeat, bring_up=dict(feeds=(FEED,)))
    runs = []
    for first in (A, B):
        for offset in OFFSETS:
            if runs:
                board = await fresh_feed(bench, len(runs))
            runs.append(await run_once(bench, board, first, offset, heartbeat))
    bench.record(runs=runs)
    if not bench.errors:
        bench.cover(POINTS[heartbeat])
    bench.finish()


@cocotb.test()
async def test_end_copies_25g(dut):
    await run_offsets(dut, True, heartbeat=False)


@cocotb.test()
async def test_end_copies_10g(dut):
    await run_offsets(dut, False, heartbeat=False)


@cocotb.test()
async def test_heartbeat_before_end_copy_25g(dut):
    await run_offsets(dut, True, heartbeat=True)


@cocotb.test()
async def test_heartbeat_before_end_copy_10g(dut):
    await run_offsets(dut, False, heartbeat=True)
