"""Set-up and closing checks shared by the random runs."""

from env import regmap as rm
from env.tb import standard_setup

from .random_orders import header_options, templates

SESSIONS = 32
WRAP_SESSIONS = {5: 0xFFFFF000, 18: 0xFFFFFF00, 27: 0xFFFFFFF0}


def session_config(index):
    config = {"quota": 32, **header_options(index)}
    if index in WRAP_SESSIONS:
        config["snd_nxt"] = WRAP_SESSIONS[index]
    if index == 18:
        config["rcv_nxt"] = 0xFFFFFF80
    return config


async def setup(dut, name, speed_25g, seed, watchdog, config=session_config, tick_period=None):
    tb = await standard_setup(dut, name, speed_25g=speed_25g, sessions=range(SESSIONS), seed=seed,
                              tx_phase=seed % 5, session_config=config, watchdog=watchdog,
                              tick_period=tick_period)
    for index, template in templates(tb.rng).items():
        await tb.load_template(index, template)
    tb.peer.round_trip = 300
    return tb


NEAR_CASES = ("arm 0 cycles after an abort", "arm 1 cycles after an abort", "arm 2 cycles after an abort",
              "command of an earlier order at t+0", "command of an earlier order at t+1")

RX_COUNTERS = ("mac_rx_good", "mac_rx_crc_error", "mac_rx_code_error", "mac_rx_runt", "tcp_rx_checksum_error",
               "tcp_rx_slow_frame", "pcs_errored_block")


async def closing_checks(tb, strategy, sessions=range(SESSIONS), cut_allowed=lambda order: False, loss_free=True):
    """Streams, sequence state, cells and frames once the line is quiet."""
    received = {name: await tb.counter(name) for name in RX_COUNTERS}
    tb.record(rx_frames_sent=len(tb.rx_frames_sent), rx_counters=received)
    if loss_free and received["mac_rx_good"] != len(tb.rx_frames_sent):
        tb.error(f"mac_rx_good counted {received['mac_rx_good']} of {len(tb.rx_frames_sent)} frames sent "
                 f"on a loss-free line ({received})")
    tb.check_streams()
    held = {}
    wrapped = 0
    for index in sessions:
        session = tb.model.sessions[index]
        if session.state == rm.STATE_FREE:
            continue
        snap = await tb.check_snapshot(index, cells=False)
        held[index] = snap["cells"] & 0x3FF
        if snap["snd_una"] != snap["snd_nxt"]:
            tb.error(f"session {index}: snd_una {snap['snd_una']:#x} short of snd_nxt {snap['snd_nxt']:#x} at the end")
        if snap["snd_nxt"] < session.iss:
            wrapped += 1
    free = (await tb.read(rm.POOL_FREE)) & 0x3FF
    if free != 512:
        tb.error(f"POOL_FREE {free} at the end, expected 512 (sessions hold {held})")
    frames = strategy.check_frames(cut_allowed)
    figures = strategy.figures()
    if strategy.near_commands:
        missed = [case for case in NEAR_CASES if not figures["near_commands"].get(case)]
        if missed:
            tb.error(f"the run placed no accepted arm for {missed}")
    tb.record(**figures, **frames, pool_free_end=free, sessions_wrapped=wrapped,
              peer_retransmissions=sum(p.retransmissions for p in tb.peer.sessions.values()))
    tb.log.info("accepted %d (abort issued on %d), outcomes %s, refused %s, wall %.0f s",
                figures["accepted"], figures["abort_issued"], figures["outcomes"], figures["refused"],
                figures["wall_seconds"])
    return figures
