"""Two host frames queued together behind back-to-back orders, each made to yield while it waits."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import standard_setup
from scenarios import bound_yield as by
from scenarios.control import settings
from scenarios.template_traffic import HostTraffic

HOST_BOUND = 512
ORDER_SESSIONS = range(4)
YIELD_DELAYS = {True: (0, 0, 0), False: (2, 3, 2)}


def host_match(frame):
    padded = frame.ljust(60, b"\0")
    return lambda wire: wire.ethertype is not None and wire.data == padded


class Cases:
    def __init__(self, tb, pump, check, host):
        self.tb = tb
        self.pump = pump
        self.check = check
        self.host = host
        self.cases = {}

    async def yields_until(self, entry, base, plan):
        tb = self.tb
        done = []
        for fraction, delay in plan:
            target = base + int(fraction * HOST_BOUND)
            await tb.until(lambda: tb.cycle >= target, 4 * HOST_BOUND, "yield point")
            if self.check.is_seen(entry):
                break
            done.append(await self.pump.force_yield(delay))
        return done

    async def pair(self, label, lengths, first_plan, second_plan):
        """Two host frames sent back to back. The first waits from the cycle it is complete. The
        specification does not say when the second starts to wait: the limit is taken from the
        later of its completion and the end of the first, and the wait from its completion is
        recorded."""
        tb = self.tb
        host = self.host
        base = len(tb.host_tx_complete)
        frames = []
        for length in lengths:
            number = len(host.sent)
            frame = host.frame(number, length)
            host.sent.append(frame)
            tb.host_send(frame)
            frames.append(frame)
        await tb.until(lambda: len(tb.host_tx_complete) >= base + 2, 2000, "host frames into the engine")
        ready = tb.host_tx_complete[base:base + 2]
        first = self.check.expect(f"{label}, first host frame ({lengths[0]} bytes)", "host", host_match(frames[0]),
                                  ready[0], ready[0], HOST_BOUND, since=ready[0])
        first_yields = await self.yields_until(first, ready[0], first_plan)
        await self.check.wait_for(first, 8 * HOST_BOUND)
        end = first["frame"].end_cycle
        second = self.check.expect(f"{label}, second host frame ({lengths[1]} bytes)", "host",
                                   host_match(frames[1]), ready[1], max(ready[1], end), HOST_BOUND,
                                   since=first["frame"].start_cycle + 1)
        second_yields = await self.yields_until(second, max(ready[1], end), second_plan)
        await self.check.wait_for(second, 8 * HOST_BOUND)
        self.cases[label] = {
            "ready": ready, "first_start": first["frame"].start_cycle, "first_end": end,
            "second_start": second["frame"].start_cycle,
            "second_wait_from_its_completion": second["frame"].start_cycle - ready[1],
            "second_wait_from_first_end": second["frame"].start_cycle - end,
            "first_yields": first_yields, "second_yields": second_yields}


async def run(dut, name, speed_25g, seed, tx_phase=0):
    message = bytes((3 * k + 1) & 0xFF for k in range(by.ORDER_LENGTH))
    tb = await standard_setup(dut, name, speed_25g=speed_25g, sessions=ORDER_SESSIONS, seed=seed, tx_phase=tx_phase,
                              templates={0: Template(message, [], None, 0)},
                              session_config=lambda s: {"quota": 64, "snd_wnd": 1 << 20})
    await settings(tb, host_bound=HOST_BOUND)
    tb.reply_override = {rm.ACCEPT, rm.BUSY}
    # Frame checks of the host traffic helper, with a limit from the later of completion and the
    # end of the host frame before (the reading of the other host-bound tests)
    host = HostTraffic(tb, 0, HOST_BOUND + by.wire_cycles(tb, 1518) + 16)
    fix = by.StartFix(tb)
    pump, task = by.start(tb, ORDER_SESSIONS)
    check = by.BoundCheck(tb, pump)
    cases = Cases(tb, pump, check, host)
    await tb.cycles(400)

    delays = YIELD_DELAYS[speed_25g]
    await cases.pair("100 and 100 bytes, no yield", (100, 100), [], [])
    await cases.pair("100 and 100 bytes", (100, 100), [(0.5, delays[0])], [(0.5, delays[1])])
    await cases.pair("1500 and 100 bytes", (1500, 100), [(0.5, delays[0])], [(0.5, delays[1])])
    await cases.pair("100 and 1500 bytes", (100, 1500), [(0.5, delays[0])], [(0.5, delays[1])])
    every = [(k / 32, delays[0]) for k in range(1, 32)]
    await cases.pair("100 and 100 bytes, yield at every order frame", (100, 100), every, every)
    await cases.pair("60 and 1518 bytes, three yields each", (60, 1518),
                     [(0.25, delays[0]), (0.5, delays[1]), (0.75, delays[2])],
                     [(0.25, delays[0]), (0.5, delays[1]), (0.75, delays[2])])

    await pump.stop(task)
    tb.reply_override = None
    await tb.quiesce(limit=20000)
    await tb.cycles(1000)
    rows = check.judge()
    tb.cover(f"second host frame past its bound after a yield {tb.results['speed']}")
    tb.record(host_bound=HOST_BOUND, cases=cases.cases, frames=rows, yields=len(pump.yields),
              starts_given_back=fix.given_back + host.reattributed, **check.figures,
              bound_wait_max=max(r["wait_from_due_max"] for r in rows),
              second_wait_from_completion_max=max(c["second_wait_from_its_completion"] for c in cases.cases.values()),
              **await host.check())
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_bound_yield_host(dut):
    await run(dut, "bound_yield_host", True, 321)


@cocotb.test()
async def test_bound_yield_host_10g(dut):
    await run(dut, "bound_yield_host_10g", False, 322, tx_phase=4)
