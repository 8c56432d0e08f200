"""Helpers of the range tests: layouts, message templates, lost segments, RTO timing, capture checks, frame kinds."""

from scapy.all import TCP, Ether

from env import regmap as rm
from env.frames import tshark_check
from env.model import Template, serial_gt
from env.tb import standard_setup, wait_done, wait_reply

# (VLAN TCI or None, timestamps) of the four header layouts
LAYOUTS = ((None, False), (0x2064, False), (None, True), (0xE3FF, True))

# The RTO counts whole ticks, so an expiry may come up to one tick either side of the ideal time.
# The retransmission then waits for the arbiter and its start block.
START_SLACK = 150


def body(length, seed):
    return bytes((seed * 37 + i * 11 + (i >> 3)) & 0xFF for i in range(length))


def message_templates():
    # Templates 0 to 7 end their last field on the byte before a compensation field at the message
    # end, and 8 and 9 end it on the last byte with the compensation field ahead of the fields.
    return {
        0: Template(body(32, 0), [(0, 8)], 30, 0x0000),
        1: Template(body(32, 1), [(0, 8), (8, 8), (16, 8), (24, 6)], 30, 0x4321),
        2: Template(body(32, 2), [(22, 8)], 30, 0xFFFF),
        3: Template(body(32, 3), [], None, 0x0101),
        4: Template(body(512, 4), [(0, 4)], 510, 0x1357),
        5: Template(body(512, 5), [(0, 1), (100, 8), (301, 3), (502, 8)], 510, 0x8000),
        6: Template(body(512, 6), [(502, 8)], 510, 0x0000),
        7: Template(body(512, 7), [(0, 8), (8, 8), (16, 8), (24, 8)], 101, 0x2468),
        8: Template(body(32, 12), [(0, 4), (24, 8)], 5, 0x1111),
        9: Template(body(512, 13), [(0, 8), (60, 8), (256, 8), (504, 8)], 30, 0xFFFF),
    }


def layout_name(vlan, timestamps):
    return f"{'vlan' if vlan is not None else 'plain'}{'+ts' if timestamps else ''}"


def layout_config(index):
    vlan, timestamps = LAYOUTS[index % 4]
    return {"vlan": vlan, "timestamps": timestamps}


def every_frame_good(tb, allow_aborted=False):
    """Any frame without a valid FCS and terminate is an error, and so is an error block unless
    the run aborts orders and the frame is an order's.

    The shared bench only reports a bad frame that it cannot tie to an order.
    """
    def check(frame, order):
        if frame.status == "good" or (allow_aborted and frame.status == "aborted" and order is not None):
            return
        tb.error(f"frame at blocks {frame.start_block}-{frame.end_block} ended {frame.status}")

    tb.on_tx_frame.append(check)


async def range_setup(dut, name, allow_aborted=False, **options):
    tb = await standard_setup(dut, name, **options)
    every_frame_good(tb, allow_aborted)
    return tb


def cover_phase(tb):
    """Count the 10G phase of the run at every good order frame."""
    def count(frame, order):
        if not tb.speed_25g and frame.status == "good" and order is not None and order.frame is frame:
            tb.cover(f"10G phase {tb.tx_phase}")

    tb.on_tx_frame.append(count)


def tshark_so_far(tb, label):
    """tshark's analysis of the capture up to now, for the loss-free part of a run."""
    tb.pcap.handle.flush()
    frames, findings = tshark_check(tb.pcap.path)
    tb.record(**{f"tshark_{label}_frames": frames, f"tshark_{label}_findings": len(findings)})
    for name, line in findings[:20]:
        tb.error(f"tshark ({label}) {name}: {line}")
    if frames == 0:
        tb.error(f"capture holds no frame for tshark ({label})")
    return frames


def drop_next(tb, session_indexes, count=1):
    """The peer loses the next count data segments of the given sessions."""
    wanted = set(session_indexes)
    tb.peer.drop_data_frames = count
    tb.peer.drop_filter = lambda peer, tcp: peer.session.index in wanted


async def order_values(tb, session, template_index, values=None, late_at=2, tries=4):
    """Arm, late words, commit; a refusal is already reported, so the arm is tried again."""
    template = tb.model.templates[template_index]
    if values is None:
        values = {i: tb.rng.getrandbits(64) for i in range(len(template.late))}
    order = None
    for _ in range(tries):
        # a committed order still waiting for its start block makes the next arm BUSY
        await tb.until(lambda: not tb.tx_pending, 20000, "committed orders on the wire")
        order = tb.arm(session, template_index)
        t = order.arm_cycle
        for i, value in values.items():
            tb.late(order, i, value, at=t + late_at + i)
        tb.commit(order, at=t + late_at + len(values))
        if await wait_reply(tb, order) == rm.ACCEPT:
            break
        await tb.cycles(200)
    await wait_done(tb, order)
    return order


async def expect_refusal(tb, session, template_index, code, what):
    """An arm that the model refuses with code; the reply check judges it, this checks the model agrees."""
    expected = tb.model.arm_code(session, template_index)
    if expected != code:
        tb.error(f"{what}: the model gives {rm.REPLY_NAMES[expected]}, the case needs {rm.REPLY_NAMES[code]}")
    await tb.until(lambda: not tb.tx_pending, 20000, "committed orders on the wire")
    order = tb.arm(session, template_index)
    tb.commit(order, at=order.arm_cycle + 2)
    reply = await wait_reply(tb, order)
    if reply != code:
        tb.error(f"{what}: reply {rm.REPLY_NAMES[reply] if reply < 10 else reply}, expected {rm.REPLY_NAMES[code]}")
    await tb.cycles(4)
    return reply


def frame_kinds(wire, session):
    """Good frames of a session sorted by kind: orders, retransmissions, pure ACKs and window updates."""
    kinds = {"order": [], "retransmission": [], "pure_ack": [], "window_update": []}
    seen = set()
    last_ack = last_window = None
    for frame in wire.of(session):
        if not frame.good:
            continue
        if frame.payload:
            key = frame.seq
            kinds["retransmission" if key in seen else "order"].append(frame)
            seen.add(key)
        elif last_ack is not None and frame.ack == last_ack and frame.window > last_window:
            kinds["window_update"].append(frame)
        else:
            kinds["pure_ack"].append(frame)
        last_ack, last_window = frame.ack, frame.window
    return kinds


def timestamps_of(frame):
    """(TSval, TSecr) of a frame, or None."""
    packet = Ether(frame.data)
    if TCP not in packet:
        return None
    for name, value in packet[TCP].options:
        if name == "Timestamp":
            return value
    return None


def covers(ack, end):
    return ack == end or serial_gt(ack, end)


def data_starts(wire, session, seq):
    return [f.start for f in wire.data(session) if f.seq == seq]


async def lost_order(tb, wire, index, losses, limit):
    """An order whose first losses transmissions are lost; returns its commit cycle and every start."""
    session = tb.model.sessions[index]
    drop_next(tb, [index], losses)
    order = await order_values(tb, index, 0)
    if order.outcome != rm.COMMITTED:
        tb.error(f"session {index}: order outcome {rm.outcome_name(order.outcome)}")
        return None, []
    await tb.until(lambda: len(data_starts(wire, session, order.seq)) > losses, limit,
                   f"session {index}: transmission {losses + 1} of the lost order")
    await tb.until(lambda: tb.peer.sessions[index].rcv_nxt == session.snd_nxt, 2000, "peer catches up")
    await tb.cycles(400)
    return order.commit_cycle, data_starts(wire, session, order.seq)


def check_gaps(tb, label, commit, starts, expected_us, cycles_per_us):
    """Start of each retransmission against the RTO in force, from the commit point and then start to start."""
    marks = [commit] + starts[1:]
    gaps = []
    for number, (before, after, rto) in enumerate(zip(marks, marks[1:], expected_us), 1):
        gap = after - before
        low = (rto - 1) * cycles_per_us
        high = (rto + 1) * cycles_per_us + START_SLACK
        gaps.append(round(gap / cycles_per_us, 2))
        if not low <= gap <= high:
            tb.error(f"{label}: retransmission {number} came {gap} cycles ({gap / cycles_per_us:.2f} us) after "
                     f"the previous mark, RTO {rto} us allows {low:.0f} to {high:.0f}")
    if len(starts) - 1 != len(expected_us):
        tb.error(f"{label}: {len(starts) - 1} retransmissions, expected {len(expected_us)}")
    return gaps
