"""Host commands that meet chains being delivered, session ends, resets and full line queues."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from decide_bench import CLOCK_PS, DecideBench, LineRate, Packet
from decide_model import (CMD_DISABLE, CMD_ENABLE, CMD_LEARN, CMD_SET_EXPECTED, CUT, DROP, END,
                          FEEDS, GAP_WAIT, HEARTBEAT, STORE)


def watchdog(cycles):
    """Fail a test that runs past its cycle budget."""
    return cocotb.test(timeout_time=cycles * CLOCK_PS, timeout_unit="ps")


async def start(dut, **options):
    bench = DecideBench(dut, gap_wait=options.pop("gap_wait", 1000),
                        request_wait=options.pop("request_wait", 1000), **options)
    await bench.reset()
    await bench.cycles(4)
    return bench


async def command(bench, feed, cmd, value=0, limit=2000):
    """Write a command and wait until its feed no longer shows it pending."""
    bench.host(feed, cmd, value)
    await bench.host_done()
    for _ in range(limit):
        if not bench.state(feed)["command_pending"]:
            return
        await bench.cycles(1)
    raise AssertionError(f"feed {feed}: command {cmd} still pending after {limit} cycles")


async def restart(bench, feed, expected):
    """Enable the feed and set where its stream goes on."""
    await command(bench, feed, CMD_ENABLE)
    await command(bench, feed, CMD_SET_EXPECTED, expected)
    bench.strategy.next[feed] = expected


@watchdog(400000)
async def test_command_in_every_phase_of_a_delivery(dut):
    """DISABLE, SET_EXPECTED and LEARN written at every cycle from before the front chain's
    delivery to after its read, with the output taking the CHAIN command at several delays. The
    flush must count a CHAIN still queued, stop one being read and find nothing once it is read,
    so that no cell is freed twice or read after its free, and after DISABLE expected is the first
    message the strategy did not get."""
    bench = await start(dut)
    base = 1
    await restart(bench, 0, base)
    cases = 0
    phases = {"queued": 0, "read": 0, "done": 0}
    flush = bench.output.flush

    def counted_flush(feed, queued):
        reading = any(read[2] == feed for read in bench.output.reads)
        phases["read" if reading else "queued" if queued else "done"] += 1
        flush(feed, queued)

    bench.output.flush = counted_flush
    for cmd in (CMD_DISABLE, CMD_SET_EXPECTED, CMD_LEARN):
        for take_delay in (0, 1, 2, 4, 7):
            for cmd_delay in range(0, 16, 1):
                bench.output.block_cut = True
                bench.output.ready_chance = 0.0
                bench.output.flush_delay = 2
                first = Packet(0, base, 3, length=600)
                assert await bench.send(0, first, gap=2, store_delay=1) == STORE
                second = Packet(0, base + 3, 2, length=300)
                assert await bench.send(1, second, gap=2, store_delay=1) == STORE

                async def release():
                    await bench.cycles(take_delay)
                    bench.output.ready_chance = 1.0

                cocotb.start_soon(release())
                await bench.cycles(cmd_delay)
                value = base + 1000
                await command(bench, 0, cmd, value)
                await bench.settle(60)
                cases += 1
                state = bench.state(0)
                where = f"command {cmd}, take delay {take_delay}, command delay {cmd_delay}"
                assert state["front"] == 0 and state["held"] == 0 and state["standby"] == 0, \
                    f"{where}: chains left {state}"
                if cmd == CMD_DISABLE:
                    assert state["expected"] == bench.strategy.next[0], \
                        f"{where}: expected {state['expected']}, strategy stopped at " \
                        f"{bench.strategy.next[0]}"
                bench.check_store_empty()
                base += 2000
                bench.output.block_cut = False
                await restart(bench, 0, base)
                check = Packet(0, base, 2)
                assert await bench.send(0, check) == CUT, f"{where}: feed does not cut through"
                await bench.settle(20)
                assert bench.strategy.next[0] == base + 2
                base += 2
    dut._log.info("%d cases, flushes by phase %s", cases, phases)
    assert all(phases.values()), f"a phase was not reached: {phases}"


@watchdog(200000)
async def test_command_while_other_feed_chain_read(dut):
    """SET_EXPECTED and DISABLE on feed 1 while the output reads four long chains of feed 0 and
    feed 1's chain waits behind them. Feed 0's chains are read whole and feed 1's is freed
    unread."""
    bench = await start(dut)
    await restart(bench, 0, 1)
    await restart(bench, 1, 1)
    for cmd in (CMD_SET_EXPECTED, CMD_DISABLE):
        start0, start1 = bench.strategy.next[0], bench.strategy.next[1]
        bench.output.block_cut = True
        bench.output.ready_chance = 0.0
        for index in range(4):
            assert await bench.send(0, Packet(0, start0 + 2 * index, 2, length=1400)) == STORE
        assert await bench.send(1, Packet(1, start1, 2, length=200)) == STORE
        await bench.settle(20)
        bench.output.ready_chance = 1.0
        await bench.cycles(3)
        bench.output.flush_delay = 5
        await command(bench, 1, cmd, start1 + 100)
        await bench.settle(100)
        assert bench.strategy.next[0] == start0 + 8, \
            f"feed 0 stream at {bench.strategy.next[0]}, not {start0 + 8}"
        if cmd == CMD_DISABLE:
            assert bench.state(1)["expected"] == bench.strategy.next[1]
            await restart(bench, 1, bench.strategy.next[1])
        else:
            bench.strategy.next[1] = start1 + 100
        bench.check_store_empty()
        bench.output.block_cut = False


@watchdog(100000)
async def test_reset_during_flush(dut):
    """Reset while a DISABLE waits for the output's flush answer with chains of two feeds queued.
    After reset no command is pending, an ENABLE on the command port in the first cycle after
    reset is taken and applied, and a new DISABLE flushes and is answered again."""
    bench = await start(dut)
    await restart(bench, 0, 1)
    await restart(bench, 2, 1)
    bench.output.block_cut = True
    bench.output.ready_chance = 0.0
    bench.output.flush_delay = 400
    assert await bench.send(0, Packet(0, 1, 3)) == STORE
    assert await bench.send(1, Packet(2, 1, 3)) == STORE
    await bench.settle(20)
    bench.host(0, CMD_DISABLE)
    await bench.host_done()
    assert bench.state(0)["command_pending"] == 1

    # Reset the unit with the flush outstanding, with fresh models of its neighbours
    bench.runner.cancel()
    fresh = DecideBench(dut, gap_wait=1000, request_wait=1000)
    fresh.clock = bench.clock
    fresh.host(0, CMD_ENABLE)
    await fresh.reset(cycles=5)
    for feed in range(FEEDS):
        state = fresh.state(feed)
        assert state["command_pending"] == 0, f"feed {feed} shows a command pending after reset"
        assert state["front"] == 0 and state["held"] == 0
    released = fresh.cycle
    while fresh.host_queue or fresh.host_driving is not None:
        await FallingEdge(dut.clk)
    assert fresh.cycle - released <= 4, f"ENABLE taken {fresh.cycle - released} cycles after reset"
    await fresh.host_done()
    assert fresh.state(0)["enabled"] == 1 and fresh.state(0)["command_pending"] == 0
    assert fresh.state(2)["enabled"] == 0
    await command(fresh, 0, CMD_SET_EXPECTED, 50)
    fresh.strategy.next[0] = 50
    assert fresh.state(0)["enabled"] == 1 and fresh.state(0)["expected"] == 50
    assert await fresh.send(0, Packet(0, 50, 2)) == CUT
    fresh.output.block_cut = True
    assert await fresh.send(1, Packet(0, 52, 2)) == STORE
    await fresh.settle(40)
    await command(fresh, 0, CMD_DISABLE)
    assert fresh.state(0)["expected"] == fresh.strategy.next[0]
    fresh.check_store_empty()


@watchdog(100000)
async def test_session_end_during_flush(dut):
    """A good session end of the feed arrives while SET_EXPECTED or LEARN waits for the output's
    flush answer. After SET_EXPECTED the messages from the new expected to the end form a gap that
    waits, is requested and is declared lost, then the marker follows. A learning feed sends the
    marker alone. After DISABLE the session end is dropped. The command clears once the output
    answers."""
    bench = await start(dut)
    base = 1
    for cmd in (CMD_SET_EXPECTED, CMD_LEARN, CMD_DISABLE):
        await restart(bench, 0, base)
        bench.output.block_cut = True
        bench.output.ready_chance = 0.0
        assert await bench.send(0, Packet(0, base, 3)) == STORE
        await bench.settle(20)
        bench.output.flush_delay = 300
        value = base + 20
        bench.host(0, cmd, value)
        await bench.host_done()
        assert bench.state(0)["command_pending"] == 1
        if cmd == CMD_SET_EXPECTED:
            bench.strategy.next[0] = value
        end_seq = base + 25
        if cmd == CMD_LEARN:
            bench.strategy.next[0] = end_seq
        bench.output.ready_chance = 1.0
        gaps_before = len(bench.strategy.gaps[0])
        requests_before = len(bench.requests)
        route = await bench.send(1, Packet(0, end_seq, 0xFFFF, kind=END))
        assert route == DROP
        await bench.settle(60)
        if cmd == CMD_SET_EXPECTED:
            # GAP_WAIT, then three requests each with its REQUEST_WAIT
            await bench.settle(4100)
            requests = bench.requests[requests_before:]
            assert requests == [(0, value, 5, attempt) for attempt in range(3)], f"requests {requests}"
        gaps = bench.strategy.gaps[0][gaps_before:]
        if cmd == CMD_DISABLE:
            assert bench.strategy.ends[0][-1:] != [end_seq], "a disabled feed sent a session end"
            assert bench.state(0)["ended"] == 0
        else:
            assert bench.strategy.ends[0][-1:] == [end_seq], f"ends {bench.strategy.ends[0]}"
            expect_gaps = [(value, end_seq - value)] if cmd == CMD_SET_EXPECTED else []
            assert gaps == expect_gaps, f"gap markers {gaps}, expected {expect_gaps}"
            assert bench.state(0)["ended"] == 1
        for _ in range(600):
            if not bench.state(0)["command_pending"]:
                break
            await bench.cycles(1)
        assert bench.state(0)["command_pending"] == 0
        bench.check_store_empty()
        base += 100
        bench.output.block_cut = False
        bench.strategy.next[0] = base


@watchdog(400000)
async def test_line_queues_two_feeds_stored(dut):
    """Line A carries feed 0 and line B feed 1, both at the line rate in short packets, while the
    output takes commands slowly. With cut-through blocked every packet is stored and both feeds'
    front chains wait for delivery. Otherwise a line's packets are cut through whenever the
    output is free, so one line's verdicts go through the pipeline while the other line's store
    records fill. Stored pulses wait for the deliveries, and the checker's store-record and
    route-record limits must hold. Every message comes out once."""
    bench = await start(dut, gap_wait=4000, request_wait=4000)
    rng = random.Random(31)
    for feed in (0, 1):
        await restart(bench, feed, 1)
    for block, ready in ((True, 1.0), (True, 0.5), (True, 0.2), (False, 1.0), (False, 0.5),
                         (False, 0.2)):
        bench.output.block_cut = block
        bench.output.ready_chance = ready
        tasks = []
        for line, feed in ((0, 0), (1, 1)):
            seq = bench.strategy.next[feed]
            packets = []
            for _ in range(80):
                count = rng.randint(1, 3)
                packets.append(Packet(feed, seq, count, length=20 + count * rng.randint(2, 42)))
                seq += count
            driver = LineRate(bench, line, True, random.Random(rng.random()))
            tasks.append((cocotb.start_soon(driver.run(packets, bench.cycle + 4 + 3 * line)), seq))
        for task, _ in tasks:
            await task
        await bench.settle(600)
        for feed, (_, final) in enumerate(tasks):
            assert bench.strategy.next[feed] == final, \
                f"ready {ready}, cut blocked {block}: feed {feed} at {bench.strategy.next[feed]}, " \
                f"sent up to {final}"
            assert not bench.strategy.gaps[feed], f"feed {feed} gap markers {bench.strategy.gaps[feed]}"
        bench.check_store_empty()
    dut._log.info("counts %s", {name: value for name, value in bench.counts.items() if value})


@watchdog(40000)
async def test_second_command_taken_in_four_cycles(dut):
    """The host DISABLEs feed 0 while its front chain waits in the output queue behind a strategy
    that takes nothing, then writes ENABLE for feed 0 and ENABLE for feed 2. The interface
    specification has every command taken within four cycles. A command of a feed whose previous
    command waits for the output's flush answer is not taken until that answer, and since the
    command port holds one command, feed 2's command waits behind it."""
    bench = await start(dut)
    await restart(bench, 0, 1)
    bench.output.block_cut = True
    bench.output.ready_chance = 0.0
    assert await bench.send(0, Packet(0, 1, 3)) == STORE
    await bench.settle(20)
    bench.host(0, CMD_DISABLE)
    await bench.host_done()
    assert bench.state(0)["command_pending"] == 1

    # Feed 2's command goes to the port once feed 0's is taken, as software that waits for BUSY
    # would write it
    bench.host(0, CMD_ENABLE)
    bench.host(2, CMD_ENABLE)
    start_cycle = bench.cycle
    taken = {}
    while bench.host_queue or bench.host_driving is not None:
        driving = bench.host_driving
        await bench.cycles(1)
        if driving is not None and bench.host_driving is not driving:
            taken[driving[0]] = bench.cycle - start_cycle
        if bench.cycle - start_cycle == 300:
            # Let the output go on, so that the test ends
            bench.output.ready_chance = 1.0
    taken.setdefault(2, bench.cycle - start_cycle)
    waits = [taken.get(0, 0), taken[2]]
    bench.output.ready_chance = 1.0
    await bench.settle(100)
    assert waits[0] <= 4 and waits[1] <= 4, \
        f"commands of feeds 0 and 2 taken {waits[0]} and {waits[1]} cycles after the write"


@watchdog(40000)
async def test_learn_frees_packet_being_stored(dut):
    """A packet of the feed is routed to the store before LEARN and ends after it, while the
    learned packet itself is stored. The LEARN row of the interface specification frees packets
    still being stored when the command is applied, so only the learned packet may reach the
    strategy. Line A's early packet [12, +2) is instead judged against the learned expected and
    delivered after [10, +2)."""
    bench = await start(dut)
    await restart(bench, 0, 1)
    bench.output.block_cut = True
    bench.output.ready_chance = 1.0
    early = Packet(0, 12, 2, length=1400)
    assert await bench.ask(0, early) == STORE
    await command(bench, 0, CMD_LEARN)
    assert bench.state(0)["learning"] == 1
    learned = Packet(0, 10, 2)
    bench.strategy.next[0] = 10
    assert await bench.send(1, learned) == STORE
    await bench.settle(4)
    await bench.end(0, early)
    await bench.settle(60)
    delivered = bench.strategy.delivered[0][-2:]
    assert bench.strategy.next[0] == 12, \
        f"the packet routed before LEARN reached the strategy: deliveries {delivered}"
    bench.check_store_empty()


@watchdog(40000)
async def test_command_clears_lost_mark(dut):
    """A store refusal at the quota marks feed 0's gap to be declared lost, but the mark waits
    because feed 0 has a front chain and the output queue is full. SET_EXPECTED then frees the
    chains and closes the gap without a marker, and a packet stored above the new expected opens
    a new gap. That gap must wait GAP_WAIT for the other line and be requested, as the interface
    specification's Gaps and requests section gives, not be declared lost by the mark of the
    refusal before the command."""
    bench = await start(dut)
    for feed in range(5):
        await restart(bench, feed, 1)
    bench.output.block_cut = True
    bench.output.ready_chance = 0.0

    # Four chains of other feeds fill the output queue, and feed 0's front chain waits
    for feed in range(1, 5):
        assert await bench.send(feed % 2, Packet(feed, 1, 2)) == STORE
    assert await bench.send(0, Packet(0, 1, 2)) == STORE
    await bench.settle(20)
    assert bench.state(0)["front"] == 1

    bench.store.refuse = lambda request: "quota"
    assert await bench.send(0, Packet(0, 10, 2)) == DROP
    bench.store.refuse = None
    await bench.settle(10)

    await command(bench, 0, CMD_SET_EXPECTED, 100)
    bench.strategy.next[0] = 100
    assert await bench.send(1, Packet(0, 105, 2)) == STORE
    await bench.settle(10)
    assert bench.state(0)["gap"] == GAP_WAIT

    bench.output.ready_chance = 1.0
    await bench.settle(200)
    assert not bench.strategy.gaps[0], \
        f"gap markers {bench.strategy.gaps[0]} sent without the wait, from a refusal before SET_EXPECTED"
    assert bench.state(0)["gap"] == GAP_WAIT


@watchdog(200000)
async def test_verdict_and_stored_pulse_offsets(dut):
    """Line A's cut copy of a range ends good or bad at offsets of -5 to 5 cycles from the stored
    pulse of line B's copy, so that the two decisions on the feed come through the stage 3 to
    stage 1 bypass, two cycles apart, and further apart. Either the standby copy is freed or
    delivered, or the pulse is judged after the verdict, and every message comes out once."""
    bench = await start(dut)
    base = 1
    await restart(bench, 0, base)
    for good in (True, False):
        for offset in range(-5, 6):
            cut = Packet(0, base, 2, good=good)
            copy = Packet(0, base, 2)
            assert await bench.ask(0, cut) == CUT
            assert await bench.ask(1, copy) == STORE
            await bench.cycles(3)

            async def finish(line, packet, delay):
                await bench.cycles(delay)
                await bench.end(line, packet, store_delay=1)

            first = cocotb.start_soon(finish(0, cut, max(0, offset)))
            second = cocotb.start_soon(finish(1, copy, max(0, -offset)))
            await first
            await second
            await bench.settle(40)
            where = f"cut {'good' if good else 'bad'}, verdict {offset} cycles after the copy's end"
            assert bench.strategy.next[0] == base + 2, \
                f"{where}: strategy at {bench.strategy.next[0]}, not {base + 2}"
            state = bench.state(0)
            assert state["expected"] == base + 2 and state["in_flight"] == 0, f"{where}: {state}"
            assert not state["front"] and not state["standby"] and not state["held"], f"{where}: {state}"
            bench.check_store_empty()
            base += 2


@watchdog(40000)
async def test_filled_gap_clears_lost_mark(dut):
    """Feed 0 has the gap [5, 10) below a held chain [10, 12) and has seen a heartbeat at 30. While
    line A cuts through a copy of [5, +5), a packet [20, +2) is refused at the quota, which marks
    the gap to be declared lost. The cut copy ends good and fills that gap, and the delivery of the
    held chain then opens the new gap [12, 30) up to the heartbeat. The interface specification's
    Store and quotas section declares the gap open at the refusal lost, so the new gap must wait
    GAP_WAIT and be requested like any other, and not be declared lost by the old mark."""
    bench = await start(dut)
    await restart(bench, 0, 1)
    assert await bench.send(0, Packet(0, 1, 4)) == CUT
    assert await bench.send(1, Packet(0, 10, 2)) == STORE
    await bench.settle(20)
    assert bench.state(0)["held"] == 1 and bench.state(0)["gap"] == GAP_WAIT
    assert await bench.send(1, Packet(0, 30, 0, kind=HEARTBEAT)) == DROP
    await bench.settle(10)

    fill = Packet(0, 5, 5)
    assert await bench.ask(0, fill) == CUT
    bench.store.refuse = lambda request: "quota"
    assert await bench.send(1, Packet(0, 20, 2)) == DROP
    bench.store.refuse = None
    await bench.settle(10)
    await bench.end(0, fill)
    await bench.settle(200)
    assert not bench.strategy.gaps[0], \
        f"gap markers {bench.strategy.gaps[0]} sent without the wait, from the mark of a filled gap"
    assert bench.strategy.next[0] == 12, f"strategy at {bench.strategy.next[0]}"
    assert bench.state(0)["gap"] == GAP_WAIT


async def write_taken(bench, commands):
    """Write the commands one after the other, each once the one before it is taken, and
    return how many cycles each took to be taken."""
    for feed, cmd, value in commands:
        bench.host(feed, cmd, value)
    waits = []
    start_cycle = bench.cycle
    while bench.host_queue or bench.host_driving is not None:
        driving = bench.host_driving
        await bench.cycles(1)
        if driving is not None and bench.host_driving is not driving:
            waits.append(bench.cycle - start_cycle)
            start_cycle = bench.cycle
    return waits


@watchdog(100000)
async def test_commands_merged_behind_flush(dut):
    """Feed 0's front chain waits in the output queue behind a strategy that takes nothing, and
    the first command of each sequence below waits for the output's flush answer. The commands
    after it are taken within four cycles each, and once the output goes on they are applied in
    order: DISABLE then ENABLE resumes at the first message the strategy did not get, later
    SET_EXPECTED and LEARN take effect after it, and a SET_EXPECTED before a DISABLE keeps its
    value."""
    bench = await start(dut)
    base = 1
    await restart(bench, 0, base)
    # Each sequence with whether it leaves the feed learning and the SET_EXPECTED offset that
    # stands at its end (None: the first message the strategy did not get)
    sequences = [
        ([(CMD_DISABLE, 0), (CMD_ENABLE, 0)], False, None),
        ([(CMD_DISABLE, 0), (CMD_SET_EXPECTED, 500), (CMD_LEARN, 0), (CMD_ENABLE, 0)], True, None),
        ([(CMD_SET_EXPECTED, 100), (CMD_DISABLE, 0), (CMD_ENABLE, 0), (CMD_DISABLE, 0),
          (CMD_ENABLE, 0)], False, 100),
        ([(CMD_LEARN, 0), (CMD_DISABLE, 0), (CMD_SET_EXPECTED, 200), (CMD_ENABLE, 0)], False, 200),
    ]
    for sequence, learning, offset in sequences:
        bench.output.block_cut = True
        bench.output.ready_chance = 0.0
        assert await bench.send(0, Packet(0, base, 3)) == STORE
        await bench.settle(20)
        waits = await write_taken(bench, [(0, cmd, base + value) for cmd, value in sequence])
        assert all(wait <= 4 for wait in waits), f"{sequence}: taken after {waits} cycles"
        await bench.cycles(50)
        assert bench.state(0)["command_pending"] == 1, f"{sequence}: applied before the flush answer"
        bench.output.ready_chance = 1.0
        bench.output.block_cut = False
        await bench.settle(60)

        state = bench.state(0)
        assert state["command_pending"] == 0 and state["enabled"] == 1, f"{sequence}: {state}"
        assert not state["front"] and not state["held"] and not state["standby"], f"{sequence}: {state}"
        assert state["learning"] == int(learning), f"{sequence}: {state}"
        expected = bench.strategy.next[0] if offset is None else base + offset
        if not learning:
            assert state["expected"] == expected, f"{sequence}: expected {state['expected']}, not {expected}"
        bench.check_store_empty()

        check = Packet(0, base + 1000 if learning else expected, 2)
        bench.strategy.next[0] = check.seq
        assert await bench.send(0, check) == CUT, f"{sequence}: feed does not cut through"
        await bench.settle(20)
        assert bench.strategy.next[0] == check.seq + 2
        base = check.seq + 2
        await command(bench, 0, CMD_SET_EXPECTED, base)
