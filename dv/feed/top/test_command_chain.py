"""DISABLE, SET_EXPECTED and LEARN while a long front chain is read out under backpressure."""

import cocotb

from env import regs
from env.scenario import expect, finish, setup
from env.stream import KIND_MESSAGE

FEED = 0
CHAIN_PACKETS = 16
CHAIN_MESSAGES = 6
READ_AFTER_COMMAND = 12
SLOW_READY = (1, 0, 0, 0)
QUOTA = 200
LEAP = 1000
LEARN_LEAP = 500
AFTER_PACKETS = 3
CELLS_FREE_BY = 2000

# What may still come out once the command is applied is what had already left the store: the output
# FIFO (2 KiB, feed handler design, Message output) and the packet being read.
OUTPUT_FIFO_BYTES = 2048


def feed_messages(board, after):
    """Messages of the feed whose first transfer came after cycle after, cancelled ones included."""
    return [item for item in board.assembler.items
            if item.kind == KIND_MESSAGE and item.feed == FEED and item.first_cycle > after]


async def run_command(dut, speed_25g, kind):
    bench, board = await setup(dut, f"command_chain_{kind}", speed_25g,
                               bring_up=dict(feeds=(FEED,), quota=QUOTA))
    exchange = bench.exchange
    publisher = bench.publisher
    rng = exchange.rng

    # A front chain forms behind a full output
    bench.stream_ready.set(0.0)
    chain = []
    for _ in range(CHAIN_PACKETS):
        packet = exchange.packet(FEED, [rng.randint(150, 200) for _ in range(CHAIN_MESSAGES)])
        publisher.publish(packet, fates=("good", "lost"))
        chain.append(packet)
    await bench.until(lambda: not bench.lines_busy(), 100000, "chain packets sent")
    await bench.cycles(500)
    cells = await bench.read(regs.feed_register("CELLS", FEED))
    state = await bench.read(regs.feed_register("STATE", FEED))
    cut = await bench.counter("DECIDE_CUT")
    expect(bench, state & regs.STATE_FRONT, f"FEED_STATE {state:#x} without a front chain")
    bench.record(chain_cells=cells, cut_packets=cut)

    # Slow reading until 12 messages of the chain are out
    bench.stream_ready.set(SLOW_READY)
    wanted = cut * CHAIN_MESSAGES + READ_AFTER_COMMAND
    await bench.until(lambda: len(feed_messages(board, 0)) >= wanted, 200000, "chain messages out")

    # The command. The leftover is counted from the write of CMD, since nothing earlier can stop the chain.
    old_end = exchange.feeds[FEED].next_seq
    code = {"disable": regs.CMD_DISABLE, "set_expected": regs.CMD_SET_EXPECTED, "learn": regs.CMD_LEARN}[kind]
    if kind == "set_expected":
        _, expected = await bench.feed_state(FEED)
        target = expected + LEAP
        await bench.write(regs.CMD_VALUE_LO, target & 0xFFFFFFFF)
        await bench.write(regs.CMD_VALUE_HI, target >> 32)
    issued = bench.cycle
    if kind == "set_expected":
        board.jump(FEED, target)
    await bench.write(regs.CMD, code | FEED << regs.CMD_FEED_SHIFT)
    await bench.poll(regs.CMD_STATUS, regs.CMD_STATUS_BUSY, 0, limit=20000)
    state = await bench.poll(regs.feed_register("STATE", FEED), regs.STATE_COMMAND_PENDING, 0)
    applied = bench.cycle
    bench.record(state_after_command=hex(state), command_cycles=applied - issued)
    if kind == "learn":
        board.learn(FEED, applied)

    # The exchange moves on, and the new packets come after the leftover of the chain
    if kind == "set_expected":
        exchange.feeds[FEED].next_seq = target
    elif kind == "learn":
        exchange.feeds[FEED].next_seq += LEARN_LEAP
    if kind != "disable":
        publisher.start_at(bench.cycle + CELLS_FREE_BY)
        for _ in range(AFTER_PACKETS):
            publisher.publish(exchange.packet(FEED, [80] * 3), fates=("good", "good"))

    await bench.cycles(CELLS_FREE_BY)
    cells = await bench.read(regs.feed_register("CELLS", FEED))
    expect(bench, cells == 0, f"FEED_CELLS {cells} {CELLS_FREE_BY} cycles after the command was applied")
    summary, counters = await finish(bench, board, feeds=[FEED], end_open=kind == "disable")

    # No more of the old chain than had left the store
    leftover = [item for item in feed_messages(board, issued) if item.seq < old_end]
    leftover_bytes = sum(2 + len(item.data) for item in leftover)
    largest = max(len(packet.payload()) for packet in chain)
    bound = OUTPUT_FIFO_BYTES + largest
    expect(bench, leftover_bytes <= bound,
           f"{len(leftover)} messages of {leftover_bytes} bytes after {kind}, at most {bound} bytes had left "
           f"the store")
    bench.record(leftover_messages=len(leftover), leftover_bytes=leftover_bytes, bound=bound)
    state, expected = await bench.feed_state(FEED)
    if kind == "disable":
        expect(bench, state & 0xFF == 0, f"FEED_STATE {state:#x} after DISABLE")
    else:
        expect(bench, state & 0xFF == regs.STATE_ENABLED, f"FEED_STATE {state:#x} at the end")
        expect(bench, expected == exchange.feeds[FEED].next_seq,
               f"FEED_EXPECTED {expected}, exchange at {exchange.feeds[FEED].next_seq}")
    bench.finish()


@cocotb.test()
async def test_disable_25g(dut):
    await run_command(dut, True, "disable")


@cocotb.test()
async def test_disable_10g(dut):
    await run_command(dut, False, "disable")


@cocotb.test()
async def test_set_expected_25g(dut):
    await run_command(dut, True, "set_expected")


@cocotb.test()
async def test_set_expected_10g(dut):
    await run_command(dut, False, "set_expected")


@cocotb.test()
async def test_learn_25g(dut):
    await run_command(dut, True, "learn")


@cocotb.test()
async def test_learn_10g(dut):
    await run_command(dut, False, "learn")
