"""Decision unit against the rule model, with models of the lines, store, output and requests."""

import random

import cocotb

from decide_bench import CLOCK_PS, DecideBench, LineRate, Packet
from decide_model import (CMD_DISABLE, CMD_ENABLE, CMD_LEARN, CMD_SET_EXPECTED, CUT, DATA, DROP,
                          END, EVENT_NAMES, FEEDS, GAP_NONE, GAP_REQUEST, GAP_WAIT, HEARTBEAT,
                          OUT_CHAIN, OUT_CUT, OUT_END, OUT_GAP, STORE, RuleModel)


def watchdog(cycles):
    """Fail a test that runs past its cycle budget."""
    return cocotb.test(timeout_time=cycles * CLOCK_PS, timeout_unit="ps")


class Directed:
    """Runs events one at a time through the unit and the model and compares them."""

    def __init__(self, bench, model):
        self.bench = bench
        self.model = model
        self.out = []
        self.requests = []
        self.tag = 0

    def take(self, outputs):
        self.out += outputs.out
        self.requests += outputs.requests

    async def host(self, feed, cmd, value=0):
        self.bench.host(feed, cmd, value)
        await self.bench.host_done()
        self.take(self.model.host(feed, cmd, value))

    async def enable(self, feed, expected=1):
        await self.host(feed, CMD_ENABLE)
        await self.host(feed, CMD_SET_EXPECTED, expected)
        self.bench.strategy.next[feed] = expected

    async def ask(self, line, packet):
        bench, model = self.bench, self.model
        outputs = model.route(line, packet.feed, packet.seq, packet.count, packet.kind,
                              packet.session_ok, bench.output.cut_ready())
        bench.store.asked[line].clear()
        route = await bench.ask(line, packet)
        asked = bench.store.asked[line]
        assert len(asked) == int(outputs.alloc), \
            f"{len(asked)} cell requests, model {int(outputs.alloc)} for {vars(packet)}"
        if outputs.alloc:
            assert asked[0]["covers_expected"] == outputs.covers_expected, \
                f"covers_expected {asked[0]['covers_expected']}, model " \
                f"{int(outputs.covers_expected)} for {vars(packet)}"
            answer = model.alloc_answer(line, route == STORE, asked[0]["refuse"] == "reserve")
            assert route == answer.route, f"route {route}, model {answer.route} for {vars(packet)}"
            self.take(answer)
        else:
            assert route == outputs.route, f"route {route}, model {outputs.route} for {vars(packet)}"
        self.take(outputs)
        return route

    async def end(self, line, packet, good=None):
        good = packet.good if good is None else good
        await self.bench.end(line, packet, good)
        self.take(self.model.verdict(line, good))
        if packet.route == STORE:
            await self.bench.cycles(2)
            self.tag += 1
            self.take(self.model.stored(line, ("packet", self.tag), good))
        await self.bench.cycles(12)

    async def send(self, line, packet, good=None, gap=4):
        route = await self.ask(line, packet)
        await self.bench.cycles(gap)
        await self.end(line, packet, good)
        return route

    async def timers(self, feed, waits):
        """Wait out each timer expiry in turn, a few cycles past its setting."""
        for wait in waits:
            await self.bench.cycles(wait + 10)
            self.take(self.model.timer(feed))
        await self.bench.cycles(20)

    def seen_out(self):
        result = []
        for command in self.bench.output.commands:
            if command["op"] == OUT_GAP:
                result.append((OUT_GAP, command["feed"], command["seq"], command["count"]))
            else:
                result.append((command["op"], command["feed"], command["seq"]))
        return result

    def compare(self, feeds=range(FEEDS)):
        assert self.seen_out() == self.out, f"output commands {self.seen_out()}, model {self.out}"
        assert self.bench.requests == self.requests, \
            f"requests {self.bench.requests}, model {self.requests}"
        for name in EVENT_NAMES:
            if name.startswith("decide_"):
                assert self.bench.counts[name] == self.model.counts[name], \
                    f"{name}: {self.bench.counts[name]}, model {self.model.counts[name]}"
        for feed in feeds:
            seen = self.bench.state(feed)
            for key, value in self.model.readback(feed).items():
                assert seen[key] == value, f"feed {feed} {key}: {seen[key]}, model {value}"


async def start(dut, seed=1, gap_wait=1000, request_wait=1000, **options):
    bench = DecideBench(dut, seed=seed, gap_wait=gap_wait, request_wait=request_wait, **options)
    await bench.reset()
    await bench.cycles(4)
    model = RuleModel(request_max=bench.request_max, request_tries=bench.request_tries)
    return bench, Directed(bench, model)


@watchdog(20000)
async def test_cut_and_duplicates(dut):
    """In-order packets are cut through and later copies are dropped as duplicates."""
    bench, run = await start(dut)
    await run.enable(0)
    assert await run.send(0, Packet(0, 1, 2)) == CUT
    assert await run.send(1, Packet(0, 1, 2)) == DROP
    assert await run.send(1, Packet(0, 3, 3)) == CUT
    assert await run.send(0, Packet(0, 2, 2)) == DROP
    assert await run.send(0, Packet(0, 5, 2)) == CUT
    await bench.settle()
    run.compare()
    assert bench.strategy.next[0] == 7
    bench.check_store_empty()


@watchdog(20000)
async def test_standby_copy(dut):
    """A copy of the range in flight is kept as standby and used only when the cut copy ends bad."""
    bench, run = await start(dut)
    await run.enable(0, 10)
    for bad in (False, True):
        seq = bench.strategy.next[0]
        first = Packet(0, seq, 10)
        second = Packet(0, seq, 10)
        assert await run.ask(0, first) == CUT
        await bench.cycles(3)
        assert await run.ask(1, second) == STORE
        await bench.cycles(4)
        await run.end(1, second)
        assert bench.state(0)["standby"] == 1
        await run.end(0, first, good=not bad)
        await bench.settle()
        assert bench.strategy.next[0] == seq + 10
    run.compare()
    assert bench.counts["decide_standby_used"] == 1
    assert bench.counts["decide_bad_packet"] == 1
    assert not bench.requests
    bench.check_store_empty()


@watchdog(60000)
async def test_interlock_offsets(dut):
    """Route requests for one range on both lines at every offset 0 to 4: one cut, one stored."""
    bench, _ = await start(dut)
    bench.host(2, CMD_ENABLE)
    bench.host(2, CMD_SET_EXPECTED, 100)
    await bench.host_done()
    bench.strategy.next[2] = 100
    seq = 100
    for bad in (False, True):
        for offset in range(5):
            for first_line in (0, 1):
                packets = [Packet(2, seq, 4), Packet(2, seq, 4)]
                second_line = 1 - first_line
                first_ask = cocotb.start_soon(bench.ask(first_line, packets[first_line]))
                await bench.cycles(offset)
                second_ask = cocotb.start_soon(bench.ask(second_line, packets[second_line]))
                await first_ask
                await second_ask
                routes = sorted(packet.route for packet in packets)
                assert routes == [CUT, STORE], f"offset {offset}: routes {routes}"
                cut_line = 0 if packets[0].route == CUT else 1
                await bench.cycles(3)
                await bench.end(1 - cut_line, packets[1 - cut_line])
                await bench.cycles(3)
                await bench.end(cut_line, packets[cut_line], good=not bad)
                await bench.settle()
                seq += 4
                assert bench.strategy.next[2] == seq, f"offset {offset}: stream at {bench.strategy.next[2]}"
    assert bench.counts["decide_cut"] == 20
    assert bench.counts["decide_standby_used"] == 10
    bench.check_store_empty()


@watchdog(40000)
async def test_front_and_held_chains(dut):
    """Line A loses two packets, its next is held, line B fills in stored while the output is busy."""
    bench, run = await start(dut)
    await run.enable(0, 10)
    assert await run.send(0, Packet(0, 20, 5)) == STORE
    assert bench.state(0)["held"] == 1
    assert bench.state(0)["gap"] == GAP_WAIT
    bench.output.block_cut = True
    assert await run.send(1, Packet(0, 10, 5)) == STORE
    assert await run.send(1, Packet(0, 15, 5)) == STORE
    bench.output.block_cut = False
    await bench.settle()
    run.compare()
    assert bench.strategy.next[0] == 25
    assert bench.counts["decide_chain_join"] >= 1
    assert not bench.requests
    bench.check_store_empty()


@watchdog(40000)
async def test_prepend_append_and_not_adjacent(dut):
    """Held chain grows at both ends, a far packet is freed, the fill joins everything."""
    bench, run = await start(dut)
    await run.enable(0, 10)
    assert await run.send(0, Packet(0, 20, 5)) == STORE
    assert await run.send(0, Packet(0, 25, 5)) == STORE
    assert await run.send(1, Packet(0, 16, 4)) == STORE
    assert await run.send(1, Packet(0, 40, 5)) == STORE
    assert await run.send(1, Packet(0, 22, 4)) == DROP
    assert bench.state(0)["gap_end"] == 16
    assert await run.send(0, Packet(0, 10, 6)) == CUT
    await bench.settle()
    run.compare()
    assert bench.strategy.next[0] == 30
    assert bench.counts["decide_not_adjacent"] == 1
    bench.check_store_empty()


@watchdog(40000)
async def test_gap_requests_and_loss(dut):
    """A gap waits, asks REQUEST_TRIES times, then is declared lost and the held chain flows."""
    bench, run = await start(dut, gap_wait=100, request_wait=150)
    await run.enable(1, 1)
    assert await run.send(0, Packet(1, 1, 2)) == CUT
    assert await run.send(0, Packet(1, 5, 2)) == STORE
    assert bench.state(1)["gap"] == GAP_WAIT
    await run.timers(1, [100])
    assert bench.state(1)["gap"] == GAP_REQUEST
    await run.timers(1, [150, 150, 150])
    await bench.settle()
    run.compare()
    assert [request[3] for request in bench.requests] == [0, 1, 2]
    assert bench.strategy.gaps[1] == [(3, 2)]
    assert bench.strategy.next[1] == 7
    bench.check_store_empty()


@watchdog(40000)
async def test_gap_filled_by_answer(dut):
    """A server answer with other boundaries fills the gap after the first request."""
    bench, run = await start(dut, gap_wait=100)
    await run.enable(1, 1)
    assert await run.send(0, Packet(1, 1, 2)) == CUT
    assert await run.send(0, Packet(1, 9, 2)) == STORE
    await run.timers(1, [100])
    assert bench.requests == [(1, 3, 6, 0)]
    assert await run.send(0, Packet(1, 3, 3, answer=True)) == CUT
    assert bench.state(1)["gap"] == GAP_WAIT
    assert await run.send(1, Packet(1, 4, 5, answer=True)) == CUT
    await bench.settle()
    run.compare()
    assert bench.counts["decide_gap_filled"] == 1
    assert bench.strategy.next[1] == 11
    assert not bench.strategy.gaps[1]
    bench.check_store_empty()


@watchdog(40000)
async def test_request_cap(dut):
    """A request covers at most REQUEST_MAX messages from expected."""
    bench, run = await start(dut, request_max=5, request_tries=1, gap_wait=100, request_wait=150)
    await run.enable(3, 1000)
    assert await run.send(0, Packet(3, 1020, 2)) == STORE
    await run.timers(3, [100, 150])
    run.compare()
    assert bench.requests == [(3, 1000, 5, 0)]
    assert bench.strategy.gaps[3] == [(1000, 20)]


@watchdog(40000)
async def test_store_refusal(dut):
    """A quota or full refusal while a gap is open declares it lost; without a gap it only drops."""
    bench, run = await start(dut)
    await run.enable(0, 1)
    bench.store.refuse = lambda request: "quota"
    assert await run.send(0, Packet(0, 1, 2)) == CUT
    bench.output.block_cut = True
    assert await run.send(0, Packet(0, 3, 2)) == DROP
    bench.output.block_cut = False
    bench.store.refuse = None
    assert await run.send(0, Packet(0, 7, 2)) == STORE
    assert bench.state(0)["gap"] == GAP_WAIT
    bench.store.refuse = lambda request: "full"
    assert await run.send(1, Packet(0, 9, 2)) == DROP
    await bench.settle()
    bench.store.refuse = None
    run.compare()
    assert bench.strategy.gaps[0] == [(3, 4)]
    assert bench.counts["decide_no_cells"] == 2
    bench.check_store_empty()


@watchdog(40000)
async def test_store_reserve(dut):
    """Only a packet that covers expected may take the last 12 free cells."""
    bench, run = await start(dut, cells=24)
    await run.enable(1, 1)
    await run.enable(0, 10)

    # Feed 1 holds 12 cells above a gap, the second packet exactly at the reserve
    assert await run.send(1, Packet(1, 50, 10, length=1280)) == STORE
    assert await run.send(1, Packet(1, 60, 2, length=256)) == STORE
    assert len(bench.store.free) == 12

    assert await run.send(0, Packet(0, 20, 2, length=256)) == DROP
    assert bench.store.asked[0][0]["covers_expected"] == 0
    assert bench.state(0)["gap"] == GAP_NONE

    # The packet at expected is stored through the reserve and delivered
    bench.output.block_cut = True
    assert await run.send(0, Packet(0, 10, 10, length=1280)) == STORE
    assert bench.store.asked[0][0]["covers_expected"] == 1
    bench.output.block_cut = False
    await bench.settle()
    run.compare()
    assert bench.strategy.next[0] == 20
    assert bench.counts["decide_no_cells"] == 1
    assert not bench.strategy.gaps[0]

    await run.host(1, CMD_DISABLE)
    await bench.settle()
    run.compare()
    bench.check_store_empty()


@watchdog(40000)
async def test_reserve_refusal_keeps_gap(dut):
    """A packet above an open gap refused for the reserve alone leaves the gap open."""
    bench, run = await start(dut, cells=24)
    await run.enable(0, 10)
    assert await run.send(1, Packet(0, 50, 10, length=1280)) == STORE
    assert await run.send(1, Packet(0, 60, 2, length=256)) == STORE
    assert bench.state(0)["gap"] == GAP_WAIT
    assert len(bench.store.free) == 12

    assert await run.send(0, Packet(0, 62, 2, length=256)) == DROP
    assert bench.store.asked[0][0]["refuse"] == "reserve"
    await bench.settle()
    run.compare()
    assert bench.state(0)["gap"] == GAP_WAIT
    assert not bench.strategy.gaps[0]

    # The fill is stored through the reserve and the held chain follows it
    bench.output.block_cut = True
    assert await run.send(0, Packet(0, 10, 40, length=1280)) == STORE
    bench.output.block_cut = False
    await bench.settle()
    run.compare()
    assert bench.strategy.next[0] == 62
    bench.check_store_empty()


@watchdog(40000)
async def test_feed_round_robin(dut):
    """Feeds that wait together are served upward from the one served last."""
    bench, run = await start(dut, gap_wait=100)
    for feed in (7, 1, 0):
        await run.enable(feed, 1)

    # Feed 0 asks first, and its request is held at the port
    bench.request_ready_chance = 0.0
    assert await run.send(0, Packet(0, 5, 2)) == STORE
    await run.timers(0, [100])
    assert bench.requests == []

    # Gaps of feeds 7 and 1 time out while the request port is busy
    assert await run.send(1, Packet(7, 5, 2)) == STORE
    assert await run.send(0, Packet(1, 5, 2)) == STORE
    await bench.cycles(150)
    assert bench.state(1)["gap"] == GAP_WAIT
    assert bench.state(7)["gap"] == GAP_WAIT

    # Feed 1 follows feed 0, although feed 7 opened its gap first
    bench.request_ready_chance = 1.0
    await bench.cycles(30)
    for feed in (1, 7):
        run.take(run.model.timer(feed))
    run.compare()
    assert [request[0] for request in bench.requests] == [0, 1, 7]

    for feed in (0, 1, 7):
        await run.host(feed, CMD_DISABLE)
    await bench.settle()
    run.compare()
    bench.check_store_empty()


@watchdog(40000)
async def test_heartbeat_gap(dut):
    """A heartbeat above expected opens a gap to its sequence number, which times out."""
    bench, run = await start(dut, request_tries=1, gap_wait=100, request_wait=150)
    await run.enable(4, 50)
    assert await run.send(0, Packet(4, 50, 5)) == CUT
    assert await run.send(1, Packet(4, 55, 0, kind=HEARTBEAT)) == DROP
    assert bench.state(4)["gap"] == GAP_NONE
    assert await run.send(1, Packet(4, 60, 0, kind=HEARTBEAT)) == DROP
    assert bench.state(4)["gap"] == GAP_WAIT
    assert await run.send(1, Packet(4, 62, 0, kind=HEARTBEAT)) == DROP
    assert bench.state(4)["gap_end"] == 62
    await run.timers(4, [100, 150])
    run.compare()
    assert bench.requests == [(4, 55, 7, 0)]
    assert bench.strategy.gaps[4] == [(55, 7)]


@watchdog(40000)
async def test_session_checks(dut):
    """Mismatched sessions and disabled feeds drop, count and pulse the sticky bit."""
    bench, run = await start(dut)
    await run.enable(5, 1)
    assert await run.send(0, Packet(5, 1, 2, session_ok=False)) == DROP
    assert await run.send(0, Packet(6, 1, 2)) == DROP
    assert await run.send(1, Packet(5, 1, 0, kind=HEARTBEAT, session_ok=False)) == DROP
    assert await run.send(0, Packet(5, 1, 2)) == CUT
    await bench.settle()
    run.compare()
    assert bench.mismatch[5] == 2
    assert bench.counts["decide_disabled"] == 1


@watchdog(40000)
async def test_session_end(dut):
    """A session end over a gap leaves the gap to its waits and requests, sends its marker after
    the gap marker and the held chain, and stops the feed until enabled."""
    bench, run = await start(dut)
    await run.enable(7, 1)
    assert await run.send(0, Packet(7, 1, 3)) == CUT
    assert await run.send(0, Packet(7, 6, 2)) == STORE
    assert await run.send(1, Packet(7, 8, 0xFFFF, kind=END)) == DROP
    await bench.settle()
    assert bench.state(7)["ended"] == 1
    assert await run.send(0, Packet(7, 8, 2)) == DROP
    assert not bench.strategy.ends[7]
    await run.timers(7, [1000] * 4)
    assert bench.requests == [(7, 4, 2, attempt) for attempt in range(3)]
    assert bench.strategy.gaps[7] == [(4, 2)]
    assert bench.strategy.ends[7] == [8]
    await run.host(7, CMD_ENABLE)
    await run.host(7, CMD_SET_EXPECTED, 20)
    bench.strategy.next[7] = 20
    assert await run.send(0, Packet(7, 20, 2)) == CUT
    await bench.settle()
    run.compare()
    bench.check_store_empty()


@watchdog(40000)
async def test_ended_feed_readback(dut):
    """An ended feed takes no packets, so its readback shows ended and not enabled until ENABLE,
    and DISABLE on an ended feed leaves it ended."""
    bench, run = await start(dut)
    await run.enable(7, 1)
    assert await run.send(0, Packet(7, 1, 3)) == CUT
    assert await run.send(1, Packet(7, 4, 0xFFFF, kind=END)) == DROP
    await bench.settle()
    run.compare()
    state = bench.state(7)
    assert (state["enabled"], state["ended"]) == (0, 1), f"ended feed reads {state}"
    await run.host(7, CMD_DISABLE)
    await bench.settle()
    run.compare()
    state = bench.state(7)
    assert (state["enabled"], state["ended"]) == (0, 1), f"ended feed after DISABLE reads {state}"
    await run.host(7, CMD_ENABLE)
    await bench.settle()
    run.compare()
    state = bench.state(7)
    assert (state["enabled"], state["ended"]) == (1, 0), f"feed enabled again reads {state}"
    assert await run.send(0, Packet(7, 4, 2)) == CUT
    await bench.settle()
    run.compare()
    bench.check_store_empty()


@watchdog(60000)
async def test_session_end_behind_full_output(dut):
    """A session end's verdict while the output queue is full of other feeds' chains, followed on
    its line by three more packets: every record is kept, and the marker goes once the output
    takes commands again."""
    bench, run = await start(dut)
    for feed in (0, 1, 2, 3, 4, 6):
        await run.enable(feed, 1)
    bench.output.block_cut = True
    bench.output.ready_chance = 0.0
    for feed in range(4):
        assert await run.send(1, Packet(feed, 1, 2)) == STORE
    await bench.settle()
    assert not bench.output.commands
    assert await run.send(0, Packet(6, 1, 0xFFFF, kind=END)) == DROP
    for _ in range(3):
        assert await run.send(0, Packet(4, 1, 0, kind=HEARTBEAT)) == DROP
    assert bench.state(6)["ended"] == 1
    bench.output.ready_chance = 1.0
    bench.output.block_cut = False
    await bench.settle(200)
    run.compare()
    assert bench.strategy.ends[6] == [1]
    assert bench.counts["decide_heartbeat"] == 3
    bench.check_store_empty()


@watchdog(40000)
async def test_session_end_over_gap(dut):
    """A session end over an open gap below a held chain keeps the gap's wait: the gap is requested
    and declared lost, then the held chain and the end marker follow."""
    bench, run = await start(dut)
    await run.enable(0, 1)
    assert await run.send(0, Packet(0, 1, 2)) == CUT
    assert await run.send(0, Packet(0, 5, 2)) == STORE
    assert await run.send(1, Packet(0, 5, 2)) == DROP
    assert bench.state(0)["gap"] == GAP_WAIT
    await bench.cycles(200)
    assert await run.send(0, Packet(0, 7, 0xFFFF, kind=END)) == DROP
    await bench.settle()
    run.compare()
    assert not bench.strategy.gaps[0] and not bench.strategy.ends[0]
    await run.timers(0, [1000] * 4)
    run.compare()
    assert bench.strategy.gaps[0] == [(3, 2)]
    assert bench.strategy.ends[0] == [7]
    assert bench.state(0)["ended"] == 1
    assert bench.state(0)["gap"] == GAP_NONE
    assert bench.requests == [(0, 3, 2, attempt) for attempt in range(3)]
    bench.check_store_empty()


@watchdog(60000)
async def test_session_end_drains(dut):
    """A session end that finds a packet in flight, a standby copy, front and held chains, a loss
    before the end or a learning feed: everything below the end comes out before its marker, and
    each gap below it is requested and declared lost like any other."""
    bench, run = await start(dut)

    # Standby copy used after the end, when the cut copy ends bad
    await run.enable(1, 10)
    cut = Packet(1, 10, 3)
    assert await run.ask(0, cut) == CUT
    assert await run.send(1, Packet(1, 10, 3)) == STORE
    assert bench.state(1)["standby"] == 1
    assert await run.send(1, Packet(1, 13, 0xFFFF, kind=END)) == DROP
    await run.end(0, cut, good=False)
    await bench.settle()
    run.compare()
    assert bench.strategy.ends[1] == [13]

    # Packet in flight, front and held chains and a loss before the end. A host command given
    # while the end's gaps wait and are requested waits for its marker.
    await run.enable(3, 10)
    cut = Packet(3, 10, 2)
    assert await run.ask(0, cut) == CUT
    assert await run.send(1, Packet(3, 10, 5)) == STORE
    assert await run.send(1, Packet(3, 18, 2)) == STORE
    assert bench.state(3)["front"] == 1
    assert bench.state(3)["held"] == 1
    assert await run.send(1, Packet(3, 22, 0xFFFF, kind=END)) == DROP
    bench.host(3, CMD_SET_EXPECTED, 100)
    await run.end(0, cut, good=False)
    await bench.host_done()
    assert bench.state(3)["command_pending"] == 1
    await run.timers(3, [1000] * 4)
    assert bench.state(3)["command_pending"] == 1
    await run.timers(3, [1000] * 4)
    await bench.settle()
    run.take(run.model.host(3, CMD_SET_EXPECTED, 100))
    run.compare()
    assert bench.strategy.gaps[3] == [(15, 3), (20, 2)]
    assert bench.strategy.ends[3] == [22]
    assert bench.state(3)["expected"] == 100

    # A learning feed owes nothing below the end
    await run.enable(4, 10)
    await run.host(4, CMD_LEARN)
    bench.strategy.next[4] = 50
    assert await run.send(0, Packet(4, 50, 0xFFFF, kind=END)) == DROP
    await bench.settle()
    run.compare()
    assert bench.strategy.ends[4] == [50]
    assert not bench.strategy.gaps[4]
    bench.check_store_empty()


@watchdog(60000)
async def test_host_commands(dut):
    """Every host command in every feed state: idle, in flight, held with a gap, requested."""
    bench, run = await start(dut, request_tries=2, gap_wait=100)
    await run.enable(0, 1)
    for command in (CMD_DISABLE, CMD_SET_EXPECTED, CMD_LEARN, CMD_ENABLE):
        value = bench.strategy.next[0] + 100

        # In flight: the command waits for the verdict
        packet = Packet(0, bench.strategy.next[0], 2)
        if bench.state(0)["enabled"] and not bench.state(0)["learning"]:
            assert await run.ask(0, packet) == CUT
            bench.host(0, command, value)
            await bench.cycles(10)
            assert bench.state(0)["command_pending"] == 1
            await bench.end(0, packet)
            run.take(run.model.verdict(0, True))
            await bench.host_done()
            run.take(run.model.host(0, command, value))
            if command == CMD_SET_EXPECTED:
                bench.strategy.next[0] = value
            await run.host(0, CMD_ENABLE)
            await run.host(0, CMD_SET_EXPECTED, bench.strategy.next[0])

        # Held chain with a gap waiting, then with a request out
        for wait in (0, 1):
            seq = bench.strategy.next[0]
            assert await run.send(1, Packet(0, seq + 5, 2)) == STORE
            if wait:
                await run.timers(0, [100])
            await run.host(0, command, value)
            if command == CMD_SET_EXPECTED:
                bench.strategy.next[0] = value
            await run.host(0, CMD_ENABLE)
            await run.host(0, CMD_SET_EXPECTED, bench.strategy.next[0])
            bench.check_store_empty()
    await bench.settle()
    run.compare()


@watchdog(40000)
async def test_learn(dut):
    """LEARN takes expected from the first data packet and clears at its good verdict."""
    bench, run = await start(dut)
    await run.enable(2, 1)
    await run.host(2, CMD_LEARN)
    bench.strategy.next[2] = 500
    assert await run.send(0, Packet(2, 500, 3), good=False) == CUT
    assert bench.state(2)["learning"] == 1
    assert await run.send(1, Packet(2, 500, 3)) == CUT
    assert bench.state(2)["learning"] == 0
    assert await run.send(0, Packet(2, 503, 1)) == CUT
    await bench.settle()
    run.compare()


@watchdog(40000)
async def test_learn_stored(dut):
    """A learned packet routed to the store ends learning, so the next header does not learn
    again and the stored packet is delivered."""
    bench, run = await start(dut)
    await run.enable(2, 1)
    await run.host(2, CMD_LEARN)
    bench.strategy.next[2] = 3
    bench.output.block_cut = True

    # Both headers come before the first packet is stored
    first = Packet(2, 3, 2)
    second = Packet(2, 5, 3)
    assert await run.ask(0, first) == STORE
    assert await run.ask(1, second) == STORE
    await run.end(0, first)
    await run.end(1, second)
    await bench.settle()
    run.compare()
    assert bench.strategy.next[2] == 8
    assert bench.state(2)["learning"] == 0
    bench.check_store_empty()


@watchdog(40000)
async def test_learn_refused(dut):
    """A learned packet that the store refuses still sets expected, and its range is filled."""
    bench, run = await start(dut)
    await run.enable(2, 1)
    await run.host(2, CMD_LEARN)
    bench.strategy.next[2] = 20
    bench.output.block_cut = True
    bench.store.refuse = lambda request: "quota"
    assert await run.send(0, Packet(2, 20, 2)) == DROP
    bench.store.refuse = None
    bench.output.block_cut = False
    assert await run.send(0, Packet(2, 22, 3)) == STORE
    assert bench.state(2)["gap"] == GAP_WAIT
    assert await run.send(1, Packet(2, 20, 2)) == CUT
    await bench.settle()
    run.compare()
    assert bench.strategy.next[2] == 25
    assert not bench.strategy.gaps[2]
    bench.check_store_empty()


@watchdog(40000)
async def test_learn_stored_behind_cut(dut):
    """A packet stored while the learned one is cut through ends learning, so a bad cut keeps
    expected and the range is filled by the other line."""
    bench, run = await start(dut)
    await run.enable(2, 1)
    await run.host(2, CMD_LEARN)
    bench.strategy.next[2] = 40
    cut = Packet(2, 40, 3)
    assert await run.ask(0, cut) == CUT
    assert await run.send(1, Packet(2, 43, 2)) == STORE
    await run.end(0, cut, good=False)
    assert await run.send(0, Packet(2, 45, 1)) == STORE
    assert await run.send(1, Packet(2, 40, 3)) == CUT
    await bench.settle()
    run.compare()
    assert bench.strategy.next[2] == 46
    assert not bench.strategy.gaps[2]
    bench.check_store_empty()


@watchdog(40000)
async def test_learn_with_packet_being_stored(dut):
    """A packet routed to the store before a LEARN and stored after it is freed, so it forms no
    chain against the old expected that the learned header would then leave behind."""
    bench, run = await start(dut)
    await run.enable(0, 10)
    late = Packet(0, 20, 2)
    assert await run.ask(1, late) == STORE
    await run.host(0, CMD_LEARN)
    await run.end(1, late)
    assert bench.state(0)["held"] == 0
    assert bench.state(0)["gap"] == GAP_NONE
    bench.strategy.next[0] = 30
    assert await run.send(0, Packet(0, 30, 2)) == CUT
    await bench.settle()
    run.compare()
    assert bench.strategy.next[0] == 32
    assert not bench.requests
    bench.check_store_empty()


@watchdog(200000)
async def test_random_traffic(dut):
    """Random loss, bad packets, skew, heartbeats, refusals and backpressure on three feeds."""
    bench = DecideBench(dut, seed=11, cells=48, gap_wait=30, request_wait=60, request_tries=2)
    await bench.reset()
    await random_run(bench, 11, packets=150, skew=6,
                     must_hit=("decide_cut", "decide_store", "decide_duplicate",
                               "decide_bad_packet", "decide_gap_lost", "decide_request"))


@watchdog(200000)
async def test_random_traffic_tight_store(dut):
    """The same with a store of 16 cells, so refusals and lost gaps are frequent."""
    bench = DecideBench(dut, seed=12, cells=16, gap_wait=30, request_wait=60, request_tries=1)
    await bench.reset()
    await random_run(bench, 12, packets=150, skew=40, refuse_chance=0.2,
                     must_hit=("decide_cut", "decide_store", "decide_no_cells", "decide_gap_lost",
                               "decide_request", "decide_heartbeat"))


async def random_run(bench, seed, packets, skew, must_hit, refuse_chance=0.05):
    rng = random.Random(seed)
    feeds = (0, 3, 6)
    for feed in feeds:
        bench.host(feed, CMD_ENABLE)
        bench.host(feed, CMD_SET_EXPECTED, 1)
    await bench.host_done()
    bench.output.ready_chance = 0.7
    bench.request_ready_chance = 0.5
    bench.store.refuse = lambda request: "quota" if rng.random() < refuse_chance else None
    stream = {feed: [] for feed in feeds}
    for feed in feeds:
        seq = 1
        for _ in range(packets // len(feeds)):
            count = rng.randint(1, 4)
            stream[feed].append((seq, count))
            seq += count
    order = [(feed, seq, count) for feed in feeds for seq, count in stream[feed]]
    order.sort(key=lambda item: (item[1], rng.random()))

    # Both lines follow one schedule of 30-cycle slots, line B behind by its skew
    async def line(index, skew):
        start = bench.cycle
        for slot, (feed, seq, count) in enumerate(order):
            while bench.cycle < start + 30 * slot + skew:
                await bench.cycles(1)
            if rng.random() < 0.1:
                continue
            if rng.random() < 0.04:
                beat = Packet(feed, seq, 0, kind=HEARTBEAT)
                await bench.ask(index, beat)
                await bench.end(index, beat)
                continue
            packet = Packet(feed, seq, count, good=rng.random() > 0.08)
            await bench.ask(index, packet)
            await bench.cycles(rng.randint(1, 10))
            await bench.end(index, packet)

    lines = [cocotb.start_soon(line(0, 0)), cocotb.start_soon(line(1, rng.randint(0, skew)))]
    for task in lines:
        await task
    bench.store.refuse = None
    await bench.cycles(1500)
    for feed in feeds:
        final = stream[feed][-1][0] + stream[feed][-1][1]
        assert bench.strategy.next[feed] <= final
        state = bench.state(feed)
        assert state["in_flight"] == 0
    bench.dut._log.info("counts %s", {name: value for name, value in bench.counts.items() if value})
    for name in must_hit:
        assert bench.counts[name] > 0, f"random run never hit {name}"
    bench.check_store_empty()


@watchdog(20000)
async def test_standby_must_cover_expected(dut):
    """A copy inside the range in flight that does not cover expected is freed, not kept."""
    bench, run = await start(dut)
    await run.enable(0, 10)
    cut = Packet(0, 10, 10)
    inner = Packet(0, 15, 5)
    assert await run.ask(0, cut) == CUT
    assert await run.send(1, inner) == STORE
    assert bench.state(0)["standby"] == 0
    await run.end(0, cut, good=False)
    await bench.settle()
    assert bench.state(0)["front"] == 0
    assert bench.strategy.next[0] == 10
    assert await run.send(1, Packet(0, 10, 10)) == CUT
    await bench.settle()
    run.compare()
    assert bench.counts["decide_not_adjacent"] == 1
    bench.check_store_empty()


@watchdog(20000)
async def test_standby_joins_held(dut):
    """A standby copy that becomes the front chain joins the held chain it reaches."""
    bench, run = await start(dut)
    await run.enable(0, 10)
    cut = Packet(0, 10, 10)
    assert await run.ask(0, cut) == CUT
    assert await run.send(1, Packet(0, 10, 10)) == STORE
    assert await run.send(1, Packet(0, 20, 5)) == STORE
    assert bench.state(0)["standby"] == 1
    assert bench.state(0)["held"] == 1
    await run.end(0, cut, good=False)
    await bench.settle()
    run.compare()
    assert bench.strategy.next[0] == 25
    assert bench.counts["decide_chain_join"] == 1
    assert not bench.requests
    bench.check_store_empty()


@watchdog(40000)
async def test_chains_while_in_flight(dut):
    """Front chains built behind a packet in flight, second standby copies, a cut covering the
    held chain, and a session end with a front chain and a stored packet still to come."""
    bench, run = await start(dut)
    await run.enable(0, 10)

    # Front chain covers expected past the range in flight and grows
    cut = Packet(0, 10, 2)
    assert await run.ask(0, cut) == CUT
    assert await run.send(1, Packet(0, 10, 5)) == STORE
    assert await run.send(1, Packet(0, 15, 5)) == STORE
    assert bench.state(0)["front"] == 1
    await run.end(0, cut)
    await bench.settle()
    assert bench.strategy.next[0] == 20

    # Second standby copy, then a bad cut with a front chain beside the standby
    cut = Packet(0, 20, 2)
    assert await run.ask(0, cut) == CUT
    assert await run.send(1, Packet(0, 20, 2)) == STORE
    assert await run.send(1, Packet(0, 20, 2)) == STORE
    assert await run.send(1, Packet(0, 20, 5)) == STORE
    await run.end(0, cut, good=False)
    await bench.settle()
    assert bench.strategy.next[0] == 25

    # A cut that covers the whole held chain frees it
    assert await run.send(1, Packet(0, 30, 5)) == STORE
    assert bench.state(0)["held"] == 1
    assert await run.send(0, Packet(0, 25, 15)) == CUT
    assert bench.state(0)["held"] == 0

    # Session end with a packet in flight and a front chain, which is kept for the end
    cut = Packet(0, 40, 2)
    assert await run.ask(0, cut) == CUT
    assert await run.send(1, Packet(0, 40, 5)) == STORE
    assert bench.state(0)["front"] == 1
    assert await run.send(1, Packet(0, 60, 0xFFFF, kind=END)) == DROP
    assert bench.state(0)["front"] == 1
    await run.end(0, cut)
    await run.timers(0, [1000] * 4)
    assert bench.strategy.gaps[0] == [(45, 15)]
    assert bench.strategy.ends[0] == [60]

    # Session end while a stored packet of the feed is still being written. It is stored before
    # the marker, so it is held above the gap below it.
    await run.enable(1, 10)
    late = Packet(1, 20, 2)
    assert await run.ask(1, late) == STORE
    assert await run.send(0, Packet(1, 30, 0xFFFF, kind=END)) == DROP
    await run.end(1, late)
    assert bench.state(1)["held"] == 1
    await run.timers(1, [1000] * 8)
    run.compare()
    assert bench.strategy.gaps[1] == [(10, 10), (22, 8)]
    assert bench.strategy.ends[1] == [30]
    assert bench.state(0)["ended"] == 1
    bench.check_store_empty()


@watchdog(40000)
async def test_heartbeat_behind_front_chain(dut):
    """A heartbeat that comes while a front chain waits opens its gap once the chain is out."""
    bench, run = await start(dut, gap_wait=100, request_wait=150)
    await run.enable(0, 10)
    cut = Packet(0, 10, 2)
    assert await run.ask(0, cut) == CUT
    assert await run.send(1, Packet(0, 10, 5)) == STORE
    assert await run.send(1, Packet(0, 20, 0, kind=HEARTBEAT)) == DROP
    assert bench.state(0)["front"] == 1
    await run.end(0, cut)
    await bench.settle()
    assert bench.strategy.next[0] == 15
    assert bench.state(0)["gap"] == GAP_WAIT
    assert bench.state(0)["gap_end"] == 20

    # The answer fills the gap the heartbeat showed
    await run.timers(0, [100])
    assert bench.requests == [(0, 15, 5, 0)]
    assert await run.send(0, Packet(0, 15, 5, answer=True)) == CUT
    await bench.settle()
    run.compare()
    assert bench.counts["decide_gap_filled"] == 1
    assert bench.strategy.next[0] == 20
    assert not bench.strategy.gaps[0]
    bench.check_store_empty()


@watchdog(60000)
async def test_heartbeat_behind_held_chain(dut):
    """A heartbeat above a held chain is kept, so the second gap behind the chain is asked for."""
    bench, run = await start(dut, gap_wait=100, request_wait=150)
    await run.enable(1, 39)
    assert await run.send(1, Packet(1, 49, 1)) == STORE
    assert await run.send(1, Packet(1, 57, 9)) == STORE
    assert bench.counts["decide_not_adjacent"] == 1
    assert await run.send(1, Packet(1, 66, 0, kind=HEARTBEAT)) == DROP
    await run.timers(1, [100])
    assert bench.requests == [(1, 39, 10, 0)]

    # The first answer reaches the held chain, and the gap behind it opens
    assert await run.send(1, Packet(1, 39, 10, answer=True)) == CUT
    await bench.settle()
    assert bench.strategy.next[1] == 50
    assert bench.state(1)["gap"] == GAP_WAIT
    assert bench.state(1)["gap_end"] == 66
    await run.timers(1, [100])
    assert bench.requests[-1] == (1, 50, 16, 0)
    assert await run.send(0, Packet(1, 50, 16, answer=True)) == CUT
    await bench.settle()
    run.compare()
    assert bench.counts["decide_gap_filled"] == 2
    assert bench.strategy.next[1] == 66
    assert not bench.strategy.gaps[1]
    bench.check_store_empty()


@watchdog(60000)
async def test_route_before_previous_verdict(dut):
    """A line asks for a route two cycles before, one cycle before or with the verdict of its cut
    packet, for the same feed and for another one."""
    bench, _ = await start(dut)
    for feed in (0, 5):
        bench.host(feed, CMD_ENABLE)
        bench.host(feed, CMD_SET_EXPECTED, 1)
    await bench.host_done()
    sent = {0: 1, 5: 1}
    for second_feed in (0, 5):
        for offset in (2, 1, 0):
            first = Packet(0, sent[0], 3)
            sent[0] += 3
            assert await bench.ask(0, first) == CUT
            await bench.cycles(6)
            second = Packet(second_feed, sent[second_feed], 2)
            sent[second_feed] += 2

            # The line's next header overtakes the verdict of the packet ahead
            bench.line_busy[0] = False
            asking = cocotb.start_soon(bench.ask(0, second))
            await bench.cycles(offset)
            ending = cocotb.start_soon(bench.end(0, first))
            await ending
            await asking
            await bench.cycles(4)
            await bench.end(0, second)
            await bench.settle()
            for feed in (0, 5):
                assert bench.strategy.next[feed] == sent[feed], \
                    f"feed {second_feed}, offset {offset}: feed {feed} at {bench.strategy.next[feed]}"
            assert bench.state(0)["in_flight"] == 0
    assert not bench.requests
    assert not bench.strategy.gaps[0] and not bench.strategy.gaps[5]
    bench.check_store_empty()


def short_stream(rng, feed, first, packets, message_bytes=None):
    """Packets of one message of 0 to 40 bytes, or of 1 to 7 messages of 40 bytes."""
    stream = []
    seq = first
    for _ in range(packets):
        if message_bytes is None:
            count, size = 1, rng.randint(0, 40)
        else:
            count, size = rng.randint(1, 7), message_bytes
        stream.append((seq, count, 20 + count * (2 + size)))
        seq += count
    return stream


async def line_rate_run(bench, stream, skew, speed_25g=True, damaged=(), seed=1):
    """Both lines carry the stream at the line rate, line B skew cycles behind line A (ahead when
    negative). Packets in damaged are bad on line A. Every message must come out once and in
    order, with no gap marker and no request, and the store must end empty."""
    rng = random.Random(seed)
    feed = 0
    lines = []
    for line in (0, 1):
        packets = [Packet(feed, seq, count, length=length, good=not (line == 0 and seq in damaged))
                   for seq, count, length in stream]
        driver = LineRate(bench, line, speed_25g, random.Random(rng.random()))
        start = bench.cycle + 4 + max(0, skew if line == 1 else -skew)
        lines.append((driver, cocotb.start_soon(driver.run(packets, start))))
    for _, task in lines:
        await task
    await bench.settle(200)
    final = stream[-1][0] + stream[-1][1]
    assert bench.strategy.next[feed] == final, \
        f"skew {skew}: strategy at {bench.strategy.next[feed]}, exchange sent up to {final}"
    assert not bench.strategy.gaps[feed], f"skew {skew}: gap markers {bench.strategy.gaps[feed]}"
    assert not bench.requests, f"skew {skew}: requests {bench.requests}"
    assert bench.state(feed)["in_flight"] == 0
    bench.check_store_empty()
    return max(max(driver.waits) for driver, _ in lines)


@watchdog(400000)
async def test_line_rate_short_packets_25g(dut):
    """Short packets back to back on both lines at 25G for one feed, line B up to 60 cycles behind
    or ahead, so that one copy of each range is cut through or stored and the other is stored."""
    bench, run = await start(dut, gap_wait=2000, request_wait=2000)
    rng = random.Random(25)
    seq = 1
    await run.enable(0, seq)
    for skew in (0, 1, 5, 13, 30, 60, -3, -11, -60):
        for message_bytes in (None, 40):
            stream = short_stream(rng, 0, seq, 60, message_bytes)
            wait = await line_rate_run(bench, stream, skew, seed=rng.random())
            seq = stream[-1][0] + stream[-1][1]
            dut._log.info("skew %d, messages %s: longest route answer %d cycles", skew,
                          message_bytes, wait)
    dut._log.info("counts %s", {name: value for name, value in bench.counts.items() if value})


@watchdog(400000)
async def test_line_rate_short_packets_10g(dut):
    """The same at 10G, where a beat comes on two cycles in five."""
    bench, run = await start(dut, gap_wait=4000, request_wait=4000)
    rng = random.Random(10)
    seq = 1
    await run.enable(0, seq)
    for skew in (0, 2, 27, 60, -5, -60):
        stream = short_stream(rng, 0, seq, 40)
        await line_rate_run(bench, stream, skew, speed_25g=False, seed=rng.random())
        seq = stream[-1][0] + stream[-1][1]


@watchdog(400000)
async def test_line_rate_damaged_cut_copy(dut):
    """Line A's copy of a range is cut through and ends bad, line B's good copy one cycle behind
    takes its place, and short packets follow on both lines at the line rate. The pattern repeats
    with other skews and with damaged copies among the short packets."""
    bench, run = await start(dut, gap_wait=2000, request_wait=2000)
    rng = random.Random(72)
    seq = 72
    await run.enable(0, seq)
    for skew in (1, 1, 2, 5, 13, -1, -4):
        stream = [(seq, 2, 20 + 2 * 42), (seq + 2, 4, 20 + 4 * 42), (seq + 6, 1, 20 + 42)]
        stream += short_stream(rng, 0, seq + 7, 40)
        damaged = {seq} | {first for first, _, _ in stream[3:] if rng.random() < 0.15}
        await line_rate_run(bench, stream, skew, damaged=damaged, seed=rng.random())
        seq = stream[-1][0] + stream[-1][1]
    assert bench.counts["decide_bad_packet"] >= 1


@watchdog(60000)
async def test_host_command_flushes_output(dut):
    """SET_EXPECTED and DISABLE with three CHAIN commands of the feed queued flush them, and stay pending
    until the output answers. DISABLE then moves expected back to where the stream stopped."""
    bench, run = await start(dut)
    for command, value in ((CMD_SET_EXPECTED, 100), (CMD_DISABLE, 0)):
        await run.enable(0, 1)
        bench.output.block_cut = True
        bench.output.ready_chance = 0.0
        for seq in (1, 4, 7):
            assert await run.send(0, Packet(0, seq, 3)) == STORE
        await bench.settle()
        assert bench.state(0)["front"] == 0
        assert bench.state(0)["expected"] == 10
        taken = len(bench.output.commands)

        # The answer waits for the output to reach the first of the stale chains
        bench.output.flush_delay = 30
        bench.output.flushes.clear()
        bench.host(0, command, value)
        while not bench.output.flushes:
            await bench.cycles(1)
        flush_cycle, feed, queued = bench.output.flushes[0]
        assert (feed, queued) == (0, 3), f"flush of feed {feed} counts {queued} queued chains, not 3"
        await bench.cycles(60)
        assert len(bench.output.commands) == taken, "the output took a command while not ready"
        assert bench.state(0)["command_pending"] == 1, "command applied before the output stopped"
        bench.output.ready_chance = 1.0
        await bench.cycles(40)
        assert bench.state(0)["command_pending"] == 0, "command still pending after the flush answer"
        assert len(bench.output.stale_chains) == 3, f"{len(bench.output.stale_chains)} chains freed unread"
        bench.output.stale_chains.clear()
        run.take(run.model.host(0, command, value))
        if command == CMD_SET_EXPECTED:
            bench.strategy.next[0] = 100
            assert bench.state(0)["expected"] == 100
        else:
            # Nothing of the three chains reached the strategy
            assert bench.state(0)["expected"] == 1
            assert bench.state(0)["enabled"] == 0
            run.model.feeds[0].expected = run.model.feeds[0].claim_end = 1
            await run.host(0, CMD_ENABLE)
        bench.output.block_cut = False
        await bench.settle()
        bench.check_store_empty()
        start_seq = bench.strategy.next[0]
        assert await run.send(0, Packet(0, start_seq, 3)) == CUT
        await bench.settle()
        run.compare()
        assert bench.strategy.next[0] == start_seq + 3
        bench.check_store_empty()


@watchdog(40000)
async def test_host_command_flushes_gap(dut):
    """A lost gap's GAP command and the CHAIN of the held chain behind it both wait in the output queue
    when SET_EXPECTED comes: the flush counts both, and neither reaches the strategy."""
    bench, run = await start(dut, gap_wait=100, request_tries=0)
    await run.enable(0, 1)
    bench.output.block_cut = True
    bench.output.ready_chance = 0.0
    assert await run.send(0, Packet(0, 5, 3)) == STORE
    assert bench.state(0)["gap"] == GAP_WAIT
    await run.timers(0, [100])
    assert bench.state(0)["expected"] == 8
    assert not bench.output.commands

    bench.output.flushes.clear()
    await run.host(0, CMD_SET_EXPECTED, 50)
    assert bench.output.flushes[0][1:] == (0, 2), f"flush {bench.output.flushes[0]}, expected 2 queued"
    bench.strategy.next[0] = 50
    bench.output.ready_chance = 1.0
    bench.output.block_cut = False
    await bench.settle()
    assert bench.state(0)["command_pending"] == 0
    assert not bench.strategy.gaps[0], f"gap markers {bench.strategy.gaps[0]} reached the strategy"
    assert len(bench.output.stale_chains) == 1
    bench.check_store_empty()
    assert await run.send(0, Packet(0, 50, 2)) == CUT
    await bench.settle()
    run.compare()
    assert bench.strategy.next[0] == 52
