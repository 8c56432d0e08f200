"""A host frame behind back-to-back orders, with and without a waiting order aborted and replaced meanwhile."""

import cocotb

from env import regmap as rm
from env.model import Template
from env.tb import nth_take, standard_setup
from scenarios.control import settings
from scenarios.template_traffic import HostTraffic, is_order_frame

HOST_BOUND = 512
SLACK = 16
SESSIONS = 4
HOST_LENGTH = 100
# Cycles from the load of the terminate block ahead to the next arm; None leaves the orders alone.
REARM_DELAYS = (None, 0, 1, 2, 3, 4, 5, 6, None)
ABORT_LEAD = 4
ORDER_LENGTH = 128
TERMINATE_BLOCK = (8 + 54 + ORDER_LENGTH + 4) // 8


def order_frame_cycles(tb):
    """Cycles of one order frame of the test with preamble and minimum gap, the frame a host
    frame past its bound may still have to wait for."""
    blocks = -(-(8 + ORDER_LENGTH + 54 + 4 + 12) // 8)
    return blocks if tb.speed_25g else -(-blocks * 5 // 2)


class OrderPump:
    """Keeps one undecided order waiting behind the order on the wire.

    Each order is committed in the cycle after its start block is taken, and the next one is
    armed right after that commit, so a host frame gets the line only by its bound."""

    def __init__(self, tb):
        self.tb = tb
        self.running = True
        self.waiting = None
        self.current = None
        self.hold_until = 0
        self.session = 0
        self.arms = []

    async def run(self):
        tb = self.tb
        while self.running:
            while tb.cycle + 1 < self.hold_until:
                await tb.cycles(1)
            order = tb.arm(self.session, 0)
            self.arms.append(order.arm_cycle)
            self.session = (self.session + 1) % SESSIONS
            await tb.until(lambda: order.reply is not None, 10, f"reply to arm tag {order.tag}")
            if order.reply != rm.ACCEPT:
                await tb.cycles(1)
                continue
            self.waiting = order
            await tb.until(lambda: order.start_take is not None or order.outcome is not None or
                           order.abort_cycle is not None, 4000, f"start of order tag {order.tag}")
            self.waiting = None
            if order.abort_cycle is not None or order.outcome is not None:
                await tb.until(lambda: order.outcome is not None, 100, f"done of order tag {order.tag}")
                continue
            self.current = order
            tb.commit(order, at=tb.cycle + 1)
            await tb.cycles(2)


async def one_case(tb, pump, host, delay, results):
    number = len(host.sent)
    frame = host.frame(number, HOST_LENGTH)
    host.sent.append(frame)
    tb.host_send(frame)
    await tb.until(lambda: len(tb.host_tx_complete) > host.complete_base + number, 400, "host frame into the engine")
    ready = tb.host_tx_complete[host.complete_base + number]
    record = {"ready": ready}
    if delay is not None:
        # Half way to the bound, abort the order that waits behind the frame on the wire a few
        # cycles before that frame's terminate block is loaded, and arm the next one delay
        # cycles after that load, so that the host frame is picked and then meets the new order.
        await tb.until(lambda: tb.cycle >= ready + HOST_BOUND // 2, HOST_BOUND, "half the bound")

        def terminate_load():
            current = pump.current
            if pump.waiting is None or pump.waiting.reply != rm.ACCEPT or current is None:
                return None
            load = nth_take(tb, current.start_take, TERMINATE_BLOCK) - 1
            return load if load - ABORT_LEAD > tb.cycle + 1 else None

        await tb.until(lambda: terminate_load() is not None, 4000, "an order waiting behind one on the wire")
        load = terminate_load()
        victim = pump.waiting
        at = load - ABORT_LEAD
        pump.hold_until = load + delay
        tb.abort(victim, at=at)
        await tb.until(lambda: victim.outcome is not None, 200, "done of the aborted order")
        await tb.until(lambda: pump.arms[-1] >= load + delay, 400, "the next arm")
        record.update(abort=at, terminate_load=load, rearm=pump.arms[-1],
                      aborted_order_started=victim.frame_start is not None)
    await tb.until(lambda: len(host.seen) > number, 40 * HOST_BOUND, f"host frame {number} on the wire")
    record["wait"] = host.waits[-1] if len(host.waits) > number else None
    record["start"] = record["ready"] + record["wait"] if record["wait"] is not None else None

    # held to its bound by the orders, and with a yield an order armed after the line fell free went first
    if record["wait"] is not None and record["wait"] >= HOST_BOUND:
        if delay is None:
            tb.cover("host frame past its bound between orders, without a yield")
        elif not record["aborted_order_started"] and any(
                f.status == "good" and is_order_frame(f.frame) and record["terminate_load"] < f.start_cycle
                < record["start"] for f in tb.tx_frames):
            tb.cover("host frame past its bound between orders, with a yield")
    results[f"host frame {number}, rearm delay {delay}"] = record


async def run(dut, name, speed_25g, seed):
    message = bytes((3 * k + 1) & 0xFF for k in range(ORDER_LENGTH))
    tb = await standard_setup(dut, name, speed_25g=speed_25g, sessions=range(SESSIONS), seed=seed,
                              templates={0: Template(message, [], None, 0)},
                              session_config=lambda s: {"quota": 64, "snd_wnd": 1 << 20})
    await settings(tb, host_bound=HOST_BOUND)
    # A host frame that goes ahead of a waiting order moves its start, which the reply check
    # cannot follow, so the order arms are only held to ACCEPT or BUSY here.
    tb.reply_override = {rm.ACCEPT, rm.BUSY}
    host = HostTraffic(tb, 0, HOST_BOUND + order_frame_cycles(tb) + SLACK)
    pump = OrderPump(tb)
    task = cocotb.start_soon(pump.run())
    await tb.cycles(300)
    results = {}
    for delay in REARM_DELAYS:
        await one_case(tb, pump, host, delay, results)
    pump.running = False
    await tb.until(lambda: task.done(), 4000, "order pump to stop")
    tb.reply_override = None
    await tb.quiesce(limit=20000)
    await tb.cycles(1000)
    tb.record(limit=host.limit, cases=results, **await host.check())
    tb.check_streams()
    tb.finish()


@cocotb.test()
async def test_host_bound_orders(dut):
    await run(dut, "host_bound_orders", True, 91)


@cocotb.test()
async def test_host_bound_orders_10g(dut):
    await run(dut, "host_bound_orders_10g", False, 92)
