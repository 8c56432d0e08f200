"""Host commands while the output reads a long stored chain: the rest of the chain stays in the store."""

import cocotb

from env import regs
from env.scenario import FAST_TICK, close_feeds, expect, finish, setup
from env.stream import KIND_MESSAGE

FEED = 0
FIFO_BYTES = 2048
PAYLOAD_MAX = 1472


def message_bytes(bench, since):
    """Message bytes of the feed that the strategy took after cycle since."""
    return sum(bin(transfer.keep).count("1") for transfer in bench.stream.transfers
               if transfer.cycle > since and transfer.feed == FEED and transfer.kind == KIND_MESSAGE)


def messages(bench, since):
    return sum(1 for transfer in bench.stream.transfers
               if transfer.cycle > since and transfer.feed == FEED and transfer.kind == KIND_MESSAGE
               and transfer.last)


async def run_command(dut, speed_25g, kind):
    bench, board = await setup(dut, f"chain_stop_{kind}", speed_25g, skew_us=0.5,
                               bring_up=dict(tick_period=FAST_TICK, gap_wait=5, request_wait=60))
    exchange = bench.exchange
    cells_register = regs.feed_register("CELLS", FEED)
    state_register = regs.feed_register("STATE", FEED)

    # The strategy holds tready low until the feed holds a long stored chain.
    # Every packet has arrived by then, so whatever of the feed comes out after
    # the command was stored before it.
    bench.stream_ready.set(0)
    for _ in range(16):
        bench.publisher.publish(exchange.packet(FEED, exchange.sizes(6, 150, 200)), fates=("good", "good"))
    await bench.until(lambda: not bench.lines_busy(), 200000, "the packets")
    await bench.cycles(200)
    cells = await bench.read(cells_register)
    expect(bench, cells >= 100, f"the feed holds only {cells} cells")

    # It then takes one transfer in four, and after 12 messages the host gives the command
    bench.stream_ready.set((1, 0, 0, 0))
    resumed = bench.cycle
    await bench.until(lambda: messages(bench, resumed) >= 12, 100000, "12 messages")
    target = exchange.feeds[FEED].next_seq
    if kind == "disable":
        code = regs.CMD_DISABLE
    elif kind == "forward":
        code = regs.CMD_SET_EXPECTED
        board.jump(FEED, target)
    else:
        code = regs.CMD_LEARN
        board.jump(FEED, None)
    await bench.command(FEED, code, target)
    taken = bench.cycle
    state = await bench.poll(state_register, regs.STATE_COMMAND_PENDING, 0, limit=20000)
    applied = bench.cycle
    expect(bench, kind != "disable" or not state & regs.STATE_ENABLED, f"FEED_STATE {state:#x} after DISABLE")
    cells = await bench.read(cells_register)
    while cells and bench.cycle - applied < 2000:
        cells = await bench.read(cells_register)
    expect(bench, cells == 0, f"FEED_CELLS {cells} {bench.cycle - applied} cycles after the command was applied")
    cells_free = bench.cycle - applied

    # Only what had left the store may follow: the output FIFO and the packet being read
    await bench.cycles(4000)
    after_taken = message_bytes(bench, taken)
    after_applied = message_bytes(bench, applied)
    expect(bench, after_taken <= FIFO_BYTES + PAYLOAD_MAX,
           f"{after_taken} message bytes of the feed after the command was taken")
    expect(bench, after_applied <= FIFO_BYTES,
           f"{after_applied} message bytes of the feed after the command was applied")

    # The feed goes on from where its stream stopped or from the new expected
    bench.stream_ready.set(1.0)
    if kind == "disable":
        await bench.command(FEED, regs.CMD_ENABLE)
    for _ in range(4):
        bench.publisher.publish(exchange.packet(FEED, exchange.sizes(6, 150, 200)), fates=("good", "good"))
    close_feeds(bench, feeds=(FEED,))
    summary, _ = await finish(bench, board, feeds=(FEED,), strict_requests=False, gap_slack=10**9)
    bench.record(bytes_after_taken=after_taken, bytes_after_applied=after_applied,
                 cycles_to_apply=applied - taken, cycles_to_free=cells_free, gap_markers=summary["gap_markers"])
    state, expected = await bench.feed_state(FEED)
    expect(bench, state & regs.STATE_COMMAND_PENDING == 0, f"FEED_STATE {state:#x} at the end")
    expect(bench, expected == exchange.feeds[FEED].next_seq,
           f"FEED_EXPECTED {expected}, exchange at {exchange.feeds[FEED].next_seq}")
    bench.finish()


@cocotb.test()
async def test_disable_25g(dut):
    await run_command(dut, True, "disable")


@cocotb.test()
async def test_set_forward_25g(dut):
    await run_command(dut, True, "forward")


@cocotb.test()
async def test_learn_10g(dut):
    await run_command(dut, False, "learn")
