"""Register map of the engine, as the interface specification gives it."""

ID = 0x0000
ID_VALUE = 0x47465401
STATUS = 0x0004
LOCAL_MAC_LO = 0x0010
LOCAL_MAC_HI = 0x0014
LOCAL_IP = 0x0018
IP_TTL = 0x001C
TICK_PERIOD = 0x0020
RX_WINDOW = 0x0024
ACK_DELAY_US = 0x0028
ACK_BOUND = 0x002C
RETRANS_BOUND = 0x0030
HOST_BOUND = 0x0034
LIMITS = 0x0038
RTO_MAX = 0x003C
IRQ_STATUS = 0x0040
IRQ_MASK = 0x0044
FROZEN = 0x0048
US_COUNT = 0x004C
POOL_FREE = 0x0050
HOST_LEVEL = 0x0054
COUNT_BASE = 0x0080
COUNT_HIGH_BASE = 0x0060  # counters 32 and up

STG_PEER_MAC_LO = 0x0100
STG_PEER_MAC_HI = 0x0104
STG_PEER_IP = 0x0108
STG_PORTS = 0x010C
STG_VLAN = 0x0110
STG_OPTIONS = 0x0114
STG_SND_NXT = 0x0118
STG_RCV_NXT = 0x011C
STG_SND_WND = 0x0120
STG_TS_RECENT = 0x0124
STG_RTO = 0x0128
STG_QUOTA = 0x012C
SESSION_CMD = 0x0140
SESSION_CMD_STATUS = 0x0144
SESSION_STATE_BASE = 0x0180

SNAP_SESSION = 0x0200
SNAP_SND_UNA = 0x0204
SNAP_SND_NXT = 0x0208
SNAP_SND_WND = 0x020C
SNAP_RCV_NXT = 0x0210
SNAP_TS_RECENT = 0x0214
SNAP_CELLS = 0x0218

TMPL_LINE_BASE = 0x0300
TMPL_LENGTH = 0x0320
TMPL_LATE_EN = 0x0324
TMPL_LATE_BASE = 0x0328
TMPL_COMP = 0x0338
TMPL_DECLARED = 0x033C
TMPL_CMD = 0x0340
TMPL_STATUS = 0x0344
TMPL_VALID = 0x0348

# STATUS bits
INIT_DONE = 1 << 0
BLOCK_LOCK = 1 << 1
HI_BER = 1 << 2
LOCAL_FAULT = 1 << 3
REMOTE_FAULT = 1 << 4
SPEED_25G = 1 << 5
RX_LOCAL_FAULT = 1 << 6

# Session commands and states
CMD_ACTIVATE = 1
CMD_DRAIN = 2
CMD_FREEZE = 3
CMD_REMOVE = 4
CMD_SNAPSHOT = 5
STATE_FREE = 0
STATE_ACTIVE = 1
STATE_DRAINING = 2
STATE_DRAINED = 3
STATE_FROZEN = 4

# Template commands
TMPL_WRITE_LINE = 0
TMPL_WRITE_DESCRIPTOR = 1
TMPL_COMMIT = 2
TMPL_INVALIDATE = 3

RESET_VALUES = {
    ID: ID_VALUE,
    IP_TTL: 64,
    TICK_PERIOD: 3125,
    RX_WINDOW: 8192,
    ACK_DELAY_US: 40,
    ACK_BOUND: 1024,
    RETRANS_BOUND: 4096,
    HOST_BOUND: 8192,
    LIMITS: 0x0F08,
    RTO_MAX: 2000000,
    POOL_FREE: 512,
}

COUNTERS = [
    "host_tx_drop", "tcp_tx_freeze", "pure_ack_frame", "retransmit_frame",
    "window_probe", "fast_retransmit", "rto_expiry", "late_duplicate",
    "stray_command", "order_late_miss", "order_abort", "order_commit",
    "arm_refuse", "arm_accept", "host_tx_frame", "host_rx_rollback",
    "rx_delivered_segment", "tcp_rx_freeze", "tcp_rx_old_drop",
    "tcp_rx_no_cell_drop", "tcp_rx_ooo_drop", "tcp_rx_slow_frame",
    "tcp_rx_checksum_error", "mac_tx_error_block", "mac_tx_frame",
    "mac_rx_code_error", "mac_rx_oversize", "mac_rx_runt", "mac_rx_crc_error",
    "mac_rx_good", "pcs_lock_lost", "pcs_errored_block",
    "pcs_illegal_sequence", "pcs_hi_ber", "pcs_rx_local_fault", "mac_tx_oversize",
]


def count(name):
    index = COUNTERS.index(name)
    if index >= 32:
        return COUNT_HIGH_BASE + 4 * (index - 32)
    return COUNT_BASE + 4 * index


def session_state(session):
    return SESSION_STATE_BASE + 4 * session


def tmpl_line(k):
    return TMPL_LINE_BASE + 4 * k


def tmpl_late(i):
    return TMPL_LATE_BASE + 4 * i


# Reply codes
ACCEPT = 0
BUSY = 1
NOT_READY = 2
LINK_FAULT = 3
SESSION = 4
TEMPLATE = 5
MSS = 6
WINDOW = 7
POOL = 8
QUOTA = 9
REPLY_NAMES = ["ACCEPT", "BUSY", "NOT_READY", "LINK_FAULT", "SESSION", "TEMPLATE",
               "MSS", "WINDOW", "POOL", "QUOTA"]

# Done outcomes
COMMITTED = 0
ABORTED = 1
LATE_MISS = 2
NO_COMMIT = 3
OUT_LINK_FAULT = 4
OUT_SESSION = 5
OUTCOME_NAMES = ["COMMITTED", "ABORTED", "LATE_MISS", "NO_COMMIT", "LINK_FAULT", "SESSION"]

# Host receive reasons
REASON_OTHER = 0
REASON_ARP = 1
REASON_ICMP = 2
REASON_UNKNOWN_TUPLE = 3
REASON_CONTROL = 4
REASON_FROZEN = 5
REASON_UNEXPECTED = 6


def outcome_name(outcome):
    if outcome is None:
        return "none (refused or missing)"
    return OUTCOME_NAMES[outcome] if outcome < len(OUTCOME_NAMES) else str(outcome)
