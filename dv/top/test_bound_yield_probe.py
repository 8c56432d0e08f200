"""Window probes of a session with a zero window behind back-to-back orders, with yields."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import standard_setup
from scenarios import bound_yield as by
from scenarios.control import settings

ACK_BOUND = 384
RETRANS_BOUND = 512
ORDER_SESSIONS = range(4)
PROBE_SESSION = 4
RTO_US = 20
TICK_PERIOD = 256  # 32 cycles a µs
CYCLES_PER_US = TICK_PERIOD // 8
IDLE_PROBES = 2
PROBES = 5
YIELD_DELAYS = {True: 0, False: 2}
# A probe on an idle line starts a few cycles after its expiry. The specification gives no
# figure, so that many cycles are allowed before the start.
IDLE_START = 8


def probe_match(session):
    ports = (session.local_port, session.peer_port)
    seq = (session.snd_nxt - 1) & 0xFFFFFFFF
    return lambda wire: wire.ports == ports and wire.seq == seq and not wire.payload


async def run(dut, name, speed_25g, seed, tx_phase=0):
    message = bytes((13 * k + 7) & 0xFF for k in range(by.ORDER_LENGTH))

    def config(index):
        if index == PROBE_SESSION:
            return {"quota": 64, "snd_wnd": 0, "rto": RTO_US}
        return {"quota": 64, "snd_wnd": 1 << 20, "rto": 2_000_000}

    tb = await standard_setup(dut, name, speed_25g=speed_25g, sessions=range(5), seed=seed, tx_phase=tx_phase,
                              templates={0: Template(message, [], None, 0)}, session_config=config,
                              tick_period=TICK_PERIOD, watchdog=120_000)
    await settings(tb, ack_bound=ACK_BOUND, retrans_bound=RETRANS_BOUND)
    fix = by.StartFix(tb)
    session = tb.model.sessions[PROBE_SESSION]
    match = probe_match(session)

    # Two probes on an idle line give the expiry times, since the specification does not say
    # when the probe timer of a session starts.
    starts = []

    def on_frame(rx, order):
        wire = by.WireFrame(rx, rx.frame) if rx.status == "good" else None
        if wire is not None and match(wire):
            starts.append(rx.start_cycle)

    tb.on_tx_frame.append(on_frame)
    await tb.until(lambda: len(starts) >= IDLE_PROBES, 20 * RTO_US * CYCLES_PER_US, "two probes on an idle line")
    idle_interval = starts[1] - starts[0]
    expected_interval = 2 * RTO_US * CYCLES_PER_US
    if abs(idle_interval - expected_interval) > CYCLES_PER_US + IDLE_START:
        tb.error(f"probes on an idle line {idle_interval} cycles apart, RTO doubled from {RTO_US} us gives "
                 f"{expected_interval} within one tick")

    tb.reply_override = {rm.ACCEPT, rm.BUSY}
    pump, task = by.start(tb, ORDER_SESSIONS)
    check = by.BoundCheck(tb, pump)
    expiry = starts[-1]
    rto = expected_interval
    entries = []
    for number in range(IDLE_PROBES, PROBES):
        rto *= 2
        expiry += rto
        # Each expiry is taken one tick either side of the doubled RTO after the one before,
        # counted from an idle-line start that lies up to IDLE_START cycles after its expiry.
        low = expiry - CYCLES_PER_US - IDLE_START
        high = expiry + CYCLES_PER_US
        entry = check.expect(f"window probe {number + 1}", "window probe", match, low, high, ACK_BOUND, since=low)
        entries.append(entry)
        await tb.until(lambda: tb.cycle >= low + ACK_BOUND // 2, 2 * rto, "half way to the bound")
        if not check.is_seen(entry):
            await pump.force_yield(YIELD_DELAYS[speed_25g])
        await check.wait_for(entry, 4 * RETRANS_BOUND)

    await pump.stop(task)
    tb.reply_override = None
    await tb.quiesce(limit=20000)
    await tb.cycles(500)
    rows = check.judge()
    probes = await tb.counter("window_probe")
    if probes < PROBES:
        tb.error(f"window_probe counted {probes}, at least {PROBES} probes were seen")
    state = await tb.read(rm.session_state(PROBE_SESSION))
    if state & 7 != rm.STATE_ACTIVE:
        tb.error(f"probe session state {state & 7} after {PROBES} probes")
    tb.cover(f"window probe past its bound after a yield {tb.results['speed']}")
    tb.record(ack_bound=ACK_BOUND, idle_probe_starts=starts[:IDLE_PROBES], idle_interval=idle_interval,
              probe_starts=[entry["frame"].start_cycle for entry in entries], frames=rows,
              window_probe=probes, yields=pump.yields, starts_given_back=fix.given_back, **check.figures,
              probe_wait_max=max(r["wait_from_due_max"] for r in rows))
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_bound_yield_probe(dut):
    await run(dut, "bound_yield_probe", True, 341)


@cocotb.test()
async def test_bound_yield_probe_10g(dut):
    await run(dut, "bound_yield_probe_10g", False, 342, tx_phase=2)
