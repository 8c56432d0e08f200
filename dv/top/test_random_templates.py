"""Random orders mixed with template commands, a pool and quotas near full, and host frames of 1 to 1518 bytes."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import scale, standard_setup
from scenarios.control import settings
from scenarios.link import max_frame_cycles
from scenarios.random_orders import header_options
from scenarios.random_run import closing_checks
from scenarios.template_traffic import (AckDrains, HostTraffic, MixedOrders, TemplateBank, TemplateCommands,
                                        hold_cells, install_template_checks, is_order_frame, random_shape)

SESSIONS = range(12)
BALLAST_SESSION = 12
BALLAST_TEMPLATE = 15
BALLAST_CELLS = 352
TEMPLATES = range(8)
QUOTAS = (2, 3, 4, 6, 8, 12, 24, 48, 96, 128, 160, 200)
SHORT_MSS_SESSION = 3
SHORT_MSS = 200
SMALL_WINDOW_SESSION = 4
SMALL_WINDOW = 700
HOST_BOUND = 1024
HOST_SLACK = 16
FIRST_LENGTHS = (32, 64, 128, 129, 256, 384, 512, 200)
BETWEEN_POINTS = {1: "host frame of 1 byte between orders", 1518: "host frame of 1518 bytes between orders"}


class BetweenOrders:
    """Host frames of the listed lengths that went out with an order frame right before and after them."""

    def __init__(self, tb, host):
        self.tb = tb
        self.host = host
        self.last = [None, None]
        tb.on_tx_frame.append(self.on_frame)

    def kind(self, frame, order):
        # an order's own frame, not a retransmission or ACK whose start the bench first gave to it
        if order is not None and order.frame is frame:
            return "order"
        if is_order_frame(frame.frame):
            return None
        number = len(self.host.seen) - 1
        if frame.status == "good" and 0 <= number < len(self.host.sent) and \
                frame.frame == self.host.sent[number].ljust(60, b"\0"):
            return len(self.host.sent[number])
        return None

    def on_frame(self, frame, order):
        kind = self.kind(frame, order)
        before, middle = self.last
        if kind == "order" and before == "order" and middle in BETWEEN_POINTS:
            self.tb.cover(BETWEEN_POINTS[middle])
        self.last = [middle, kind]


def session_config(index):
    if index == BALLAST_SESSION:
        return {"quota": 1023, "snd_wnd": 1 << 20}
    config = {"quota": QUOTAS[index], "snd_wnd": 1 << 20, **header_options(index)}
    if index == SHORT_MSS_SESSION:
        config["mss"] = SHORT_MSS
    if index == SMALL_WINDOW_SESSION:
        config["snd_wnd"] = SMALL_WINDOW
    return config


async def random_templates(dut, name, speed_25g, accepted, seed, host_gap):
    tb = await standard_setup(dut, name, speed_25g=speed_25g, sessions=list(SESSIONS) + [BALLAST_SESSION],
                              seed=seed, tx_phase=seed % 5, session_config=session_config,
                              watchdog=accepted * 200 + 200_000,
                              templates={BALLAST_TEMPLATE: Template(bytes((5 * k + 1) & 0xFF for k in range(512)),
                                                                    [], None, 0)})
    # One session holds most of the pool until the end, so the rest fills up often.
    await hold_cells(tb, BALLAST_SESSION, BALLAST_TEMPLATE, BALLAST_CELLS)
    bank = TemplateBank(tb, TEMPLATES)
    commands = TemplateCommands(tb, bank)
    for index in TEMPLATES:
        await commands.load(index, random_shape(tb.rng, (FIRST_LENGTHS[index],)))
    install_template_checks(tb, bank)
    await settings(tb, host_bound=HOST_BOUND)

    strategy = MixedOrders(tb, bank, SESSIONS, accepted, late_stray_rate=0.08)
    host = HostTraffic(tb, host_gap, HOST_BOUND + max_frame_cycles(tb) + HOST_SLACK)
    BetweenOrders(tb, host)
    drains = AckDrains(tb, strategy, keep=(BALLAST_SESSION,))
    tasks = [cocotb.start_soon(part.run()) for part in (commands, host, drains)]
    await strategy.run()

    # Let the background parts finish what they started, then acknowledge everything.
    commands.stop = host.stop = drains.stop = True
    await tb.until(lambda: all(task.done() for task in tasks), 40000, "template commands, host frames and ACKs "
                   "to finish")
    await tb.until(lambda: not host.pending(), 40000, "every host frame on the wire")
    await tb.quiesce(limit=50000)
    for index in list(SESSIONS) + [BALLAST_SESSION]:
        if tb.model.sessions[index].messages:
            tb.peer.send_ack(index)
    await tb.until(lambda: not tb.rx_columns, 20000, "last ACKs")
    await tb.cycles(3000)

    figures = await closing_checks(tb, strategy, sessions=list(SESSIONS) + [BALLAST_SESSION])
    host_figures = await host.check()
    valid = await tb.read(rm.TMPL_VALID)
    if valid & 0xFFFF != bank.valid_mask():
        tb.error(f"TMPL_VALID {valid & 0xFFFF:#06x} at the end, model {bank.valid_mask():#06x}")
    tb.record(template_commands=dict(sorted(commands.counts.items())),
              template_busy_cycles_max=max(commands.busy_cycles, default=None),
              arms_judged_by_template_state=dict(sorted(bank.judged.items())), ack_drains=drains.drains,
              near_full_periods=drains.near_full_periods, **host_figures)
    refused = figures["refused"]
    for code in ("TEMPLATE", "POOL", "QUOTA"):
        if not refused.get(code):
            tb.error(f"no arm was refused {code} (refusals {refused})")
    outcomes = figures["outcomes"]
    for outcome in ("COMMITTED", "ABORTED", "LATE_MISS", "NO_COMMIT"):
        if not outcomes[outcome]:
            tb.error(f"no order ended {outcome} (outcomes {outcomes})")
    for kind in ("armed", "on the wire"):
        if not any(key.endswith(kind) for key in commands.counts):
            tb.error(f"no template command met an order of its template {kind}")
    if figures["accepted"] != accepted:
        tb.error(f"{figures['accepted']} arms accepted, {accepted} wanted")
    tb.finish(tshark=True)


@cocotb.test()
async def test_random_templates_25g(dut):
    await random_templates(dut, "random_templates_25g", True, max(60, int(1500 * scale())), seed=2401,
                           host_gap=700)


@cocotb.test()
async def test_random_templates_10g(dut):
    await random_templates(dut, "random_templates_10g", False, max(60, int(600 * scale())), seed=1024,
                           host_gap=900)
