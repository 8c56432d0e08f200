/* Goldfield-TOE register map: offsets, fields, reset values and codes */
#ifndef GFT_TOE_REGS_H
#define GFT_TOE_REGS_H

/* Offsets */
#define GFT_ID                    0x0000u
#define GFT_STATUS                0x0004u
#define GFT_LOCAL_MAC_LO          0x0010u
#define GFT_LOCAL_MAC_HI          0x0014u
#define GFT_LOCAL_IP              0x0018u
#define GFT_IP_TTL                0x001Cu
#define GFT_TICK_PERIOD           0x0020u
#define GFT_RX_WINDOW             0x0024u
#define GFT_ACK_DELAY_US          0x0028u
#define GFT_ACK_BOUND             0x002Cu
#define GFT_RETRANS_BOUND         0x0030u
#define GFT_HOST_BOUND            0x0034u
#define GFT_LIMITS                0x0038u
#define GFT_RTO_MAX               0x003Cu
#define GFT_IRQ_STATUS            0x0040u
#define GFT_IRQ_MASK              0x0044u
#define GFT_FROZEN                0x0048u
#define GFT_US_COUNT              0x004Cu
#define GFT_POOL_FREE             0x0050u
#define GFT_HOST_LEVEL            0x0054u
#define GFT_COUNT(i)              ((unsigned)(i) < 32u ? 0x0080u + 4u * (unsigned)(i) \
                                                     : 0x0060u + 4u * ((unsigned)(i) - 32u))
#define GFT_COUNTERS              36u
#define GFT_STG_PEER_MAC_LO       0x0100u
#define GFT_STG_PEER_MAC_HI       0x0104u
#define GFT_STG_PEER_IP           0x0108u
#define GFT_STG_PORTS             0x010Cu
#define GFT_STG_VLAN              0x0110u
#define GFT_STG_OPTIONS           0x0114u
#define GFT_STG_SND_NXT           0x0118u
#define GFT_STG_RCV_NXT           0x011Cu
#define GFT_STG_SND_WND           0x0120u
#define GFT_STG_TS_RECENT         0x0124u
#define GFT_STG_RTO               0x0128u
#define GFT_STG_QUOTA             0x012Cu
#define GFT_SESSION_CMD           0x0140u
#define GFT_SESSION_CMD_STATUS    0x0144u
#define GFT_SESSION_STATE(s)      (0x0180u + 4u * (unsigned)(s))
#define GFT_SNAP_SESSION          0x0200u
#define GFT_SNAP_SND_UNA          0x0204u
#define GFT_SNAP_SND_NXT          0x0208u
#define GFT_SNAP_SND_WND          0x020Cu
#define GFT_SNAP_RCV_NXT          0x0210u
#define GFT_SNAP_TS_RECENT        0x0214u
#define GFT_SNAP_CELLS            0x0218u
#define GFT_TMPL_LINE(k)          (0x0300u + 4u * (unsigned)(k))
#define GFT_TMPL_LENGTH           0x0320u
#define GFT_TMPL_LATE_EN          0x0324u
#define GFT_TMPL_LATE(i)          (0x0328u + 4u * (unsigned)(i))
#define GFT_TMPL_COMP             0x0338u
#define GFT_TMPL_DECLARED         0x033Cu
#define GFT_TMPL_CMD              0x0340u
#define GFT_TMPL_STATUS           0x0344u
#define GFT_TMPL_VALID            0x0348u

/* Sizes */
#define GFT_SESSIONS              32u
#define GFT_TEMPLATES             16u
#define GFT_LATE_FIELDS           4u
#define GFT_EVENTS                32u
#define GFT_TMPL_LINE_WORDS       8u
#define GFT_TMPL_LINE_BYTES       32u
#define GFT_TMPL_LINES            16u

/* Reset values */
#define GFT_ID_VALUE              0x47465401u
#define GFT_IP_TTL_RESET          64u
#define GFT_TICK_PERIOD_RESET     3125u
#define GFT_RX_WINDOW_RESET       8192u
#define GFT_ACK_DELAY_US_RESET    40u
#define GFT_ACK_BOUND_RESET       1024u
#define GFT_RETRANS_BOUND_RESET   4096u
#define GFT_HOST_BOUND_RESET      8192u
#define GFT_LIMITS_RESET          0x00000F08u
#define GFT_RTO_MAX_RESET         2000000u
#define GFT_POOL_FREE_RESET       512u

/* STATUS */
#define GFT_STATUS_INIT_DONE      (1u << 0)
#define GFT_STATUS_BLOCK_LOCK     (1u << 1)
#define GFT_STATUS_HI_BER         (1u << 2)
#define GFT_STATUS_LOCAL_FAULT    (1u << 3)
#define GFT_STATUS_REMOTE_FAULT   (1u << 4)
#define GFT_STATUS_SPEED_25G      (1u << 5)
#define GFT_STATUS_RX_LOCAL_FAULT (1u << 6)

/* LOCAL_MAC_HI, STG_PEER_MAC_HI: MAC bytes 0 and 1, byte 0 in bits 15:8 */
#define GFT_MAC_HI_MASK           0x0000FFFFu

/* IP_TTL, TICK_PERIOD and the 16-bit settings */
#define GFT_IP_TTL_MASK           0x000000FFu
#define GFT_U16_MASK              0x0000FFFFu

/* LIMITS */
#define GFT_LIMITS_EXPIRY_SHIFT   0
#define GFT_LIMITS_EXPIRY_MASK    0x0000000Fu
#define GFT_LIMITS_PROBE_SHIFT    8
#define GFT_LIMITS_PROBE_MASK     0x00000F00u

/* RTO_MAX, STG_RTO */
#define GFT_RTO_MASK              0x001FFFFFu
#define GFT_RTO_MIN_US            20u
#define GFT_RTO_MAX_US            2000000u

/* IRQ_STATUS, IRQ_MASK */
#define GFT_IRQ_SESSION_FROZEN    (1u << 0)
#define GFT_IRQ_LINK_CHANGED      (1u << 1)
#define GFT_IRQ_HOST_DROP         (1u << 2)
#define GFT_IRQ_ALL               0x00000007u

/* POOL_FREE */
#define GFT_POOL_FREE_MASK        0x000003FFu

/* HOST_LEVEL */
#define GFT_HOST_LEVEL_RX_SHIFT   0
#define GFT_HOST_LEVEL_RX_MASK    0x00001FFFu
#define GFT_HOST_LEVEL_TX_SHIFT   16
#define GFT_HOST_LEVEL_TX_MASK    0x0FFF0000u

/* STG_PORTS */
#define GFT_PORTS_LOCAL_SHIFT     16
#define GFT_PORTS_LOCAL_MASK      0xFFFF0000u
#define GFT_PORTS_PEER_SHIFT      0
#define GFT_PORTS_PEER_MASK       0x0000FFFFu

/* STG_VLAN */
#define GFT_VLAN_TCI_SHIFT        0
#define GFT_VLAN_TCI_MASK         0x0000FFFFu
#define GFT_VLAN_ENABLE           (1u << 16)

/* STG_OPTIONS */
#define GFT_OPTIONS_TIMESTAMPS    (1u << 0)
#define GFT_OPTIONS_SND_SCALE_SHIFT 4
#define GFT_OPTIONS_SND_SCALE_MASK  0x000000F0u
#define GFT_OPTIONS_RCV_SCALE_SHIFT 8
#define GFT_OPTIONS_RCV_SCALE_MASK  0x00000F00u
#define GFT_OPTIONS_MSS_SHIFT     16
#define GFT_OPTIONS_MSS_MASK      0x07FF0000u
#define GFT_MSS_MIN               64u
#define GFT_MSS_MAX               1460u
#define GFT_SCALE_MAX             14u

/* STG_QUOTA, SNAP_CELLS */
#define GFT_CELLS_MASK            0x000003FFu

/* SESSION_CMD */
#define GFT_SESSION_CMD_SHIFT     0
#define GFT_SESSION_CMD_MASK      0x00000007u
#define GFT_SESSION_CMD_SESSION_SHIFT 8
#define GFT_SESSION_CMD_SESSION_MASK  0x00001F00u

enum gft_session_cmd {
    GFT_CMD_ACTIVATE = 1,
    GFT_CMD_DRAIN = 2,
    GFT_CMD_FREEZE = 3,
    GFT_CMD_REMOVE = 4,
    GFT_CMD_SNAPSHOT = 5
};

/* SESSION_CMD_STATUS */
#define GFT_SESSION_CMD_BUSY      (1u << 0)
#define GFT_SESSION_CMD_REFUSED   (1u << 1)

/* SESSION_STATE */
#define GFT_SESSION_STATE_SHIFT   0
#define GFT_SESSION_STATE_MASK    0x00000007u
#define GFT_SESSION_GENERATION_SHIFT 8
#define GFT_SESSION_GENERATION_MASK  0x00000F00u

enum gft_session_state {
    GFT_SESSION_FREE = 0,
    GFT_SESSION_ACTIVE = 1,
    GFT_SESSION_DRAINING = 2,
    GFT_SESSION_DRAINED = 3,
    GFT_SESSION_FROZEN = 4
};

/* SNAP_SESSION */
#define GFT_SNAP_SESSION_MASK     0x0000001Fu

/* TMPL_LINE: byte 4k of the line in bits 7:0 of TMPL_LINE(k) */
#define GFT_TMPL_LENGTH_MASK      0x000003FFu
#define GFT_TMPL_LENGTH_MIN       32u
#define GFT_TMPL_LENGTH_MAX       512u
#define GFT_TMPL_LATE_EN_MASK     0x0000000Fu

/* TMPL_LATE(i) */
#define GFT_TMPL_LATE_OFFSET_SHIFT 0
#define GFT_TMPL_LATE_OFFSET_MASK  0x000001FFu
#define GFT_TMPL_LATE_SIZE_SHIFT   16
#define GFT_TMPL_LATE_SIZE_MASK    0x000F0000u
#define GFT_TMPL_LATE_SIZE_MAX     8u

/* TMPL_COMP, TMPL_DECLARED */
#define GFT_TMPL_COMP_MASK        0x000001FFu
#define GFT_TMPL_DECLARED_MASK    0x0000FFFFu

/* TMPL_CMD */
#define GFT_TMPL_CMD_OP_SHIFT     0
#define GFT_TMPL_CMD_OP_MASK      0x00000003u
#define GFT_TMPL_CMD_TEMPLATE_SHIFT 4
#define GFT_TMPL_CMD_TEMPLATE_MASK  0x000000F0u
#define GFT_TMPL_CMD_LINE_SHIFT   8
#define GFT_TMPL_CMD_LINE_MASK    0x00000F00u

enum gft_template_op {
    GFT_TMPL_WRITE_LINE = 0,
    GFT_TMPL_WRITE_DESC = 1,
    GFT_TMPL_COMMIT = 2,
    GFT_TMPL_INVALIDATE = 3
};

/* TMPL_STATUS */
#define GFT_TMPL_STATUS_BUSY      (1u << 0)
#define GFT_TMPL_STATUS_REFUSED   (1u << 1)
#define GFT_TMPL_STATUS_SUM_SHIFT 16
#define GFT_TMPL_STATUS_SUM_MASK  0xFFFF0000u

/* TMPL_VALID */
#define GFT_TMPL_VALID_MASK       0x0000FFFFu

/* Event counters, COUNT(i) */
enum gft_event {
    GFT_EVENT_HOST_TX_DROP = 0,
    GFT_EVENT_TCP_TX_FREEZE = 1,
    GFT_EVENT_PURE_ACK_FRAME = 2,
    GFT_EVENT_RETRANSMIT_FRAME = 3,
    GFT_EVENT_WINDOW_PROBE = 4,
    GFT_EVENT_FAST_RETRANSMIT = 5,
    GFT_EVENT_RTO_EXPIRY = 6,
    GFT_EVENT_LATE_DUPLICATE = 7,
    GFT_EVENT_STRAY_COMMAND = 8,
    GFT_EVENT_ORDER_LATE_MISS = 9,
    GFT_EVENT_ORDER_ABORT = 10,
    GFT_EVENT_ORDER_COMMIT = 11,
    GFT_EVENT_ARM_REFUSE = 12,
    GFT_EVENT_ARM_ACCEPT = 13,
    GFT_EVENT_HOST_TX_FRAME = 14,
    GFT_EVENT_HOST_RX_ROLLBACK = 15,
    GFT_EVENT_RX_DELIVERED_SEGMENT = 16,
    GFT_EVENT_TCP_RX_FREEZE = 17,
    GFT_EVENT_TCP_RX_OLD_DROP = 18,
    GFT_EVENT_TCP_RX_NO_CELL_DROP = 19,
    GFT_EVENT_TCP_RX_OOO_DROP = 20,
    GFT_EVENT_TCP_RX_SLOW_FRAME = 21,
    GFT_EVENT_TCP_RX_CHECKSUM_ERROR = 22,
    GFT_EVENT_MAC_TX_ERROR_BLOCK = 23,
    GFT_EVENT_MAC_TX_FRAME = 24,
    GFT_EVENT_MAC_RX_CODE_ERROR = 25,
    GFT_EVENT_MAC_RX_OVERSIZE = 26,
    GFT_EVENT_MAC_RX_RUNT = 27,
    GFT_EVENT_MAC_RX_CRC_ERROR = 28,
    GFT_EVENT_MAC_RX_GOOD = 29,
    GFT_EVENT_PCS_LOCK_LOST = 30,
    GFT_EVENT_PCS_ERRORED_BLOCK = 31,
    GFT_EVENT_PCS_ILLEGAL_SEQUENCE = 32,
    GFT_EVENT_PCS_HI_BER = 33,
    GFT_EVENT_PCS_RX_LOCAL_FAULT = 34,
    GFT_EVENT_MAC_TX_OVERSIZE = 35
};

/* Strategy port reply codes */
enum gft_reply {
    GFT_REPLY_ACCEPT = 0,
    GFT_REPLY_BUSY = 1,
    GFT_REPLY_NOT_READY = 2,
    GFT_REPLY_LINK_FAULT = 3,
    GFT_REPLY_SESSION = 4,
    GFT_REPLY_TEMPLATE = 5,
    GFT_REPLY_MSS = 6,
    GFT_REPLY_WINDOW = 7,
    GFT_REPLY_POOL = 8,
    GFT_REPLY_QUOTA = 9
};

/* Strategy port done outcomes */
enum gft_outcome {
    GFT_OUTCOME_COMMITTED = 0,
    GFT_OUTCOME_ABORTED = 1,
    GFT_OUTCOME_LATE_MISS = 2,
    GFT_OUTCOME_NO_COMMIT = 3,
    GFT_OUTCOME_LINK_FAULT = 4,
    GFT_OUTCOME_SESSION = 5
};

/* Frames to the host: tuser[7:5] reason, tuser[4:0] session */
#define GFT_HOST_TUSER_REASON_SHIFT  5
#define GFT_HOST_TUSER_REASON_MASK   0xE0u
#define GFT_HOST_TUSER_SESSION_MASK  0x1Fu
#define GFT_HOST_FRAME_MAX           1518u

enum gft_slow_reason {
    GFT_SLOW_OTHER = 0,
    GFT_SLOW_ARP = 1,
    GFT_SLOW_ICMP = 2,
    GFT_SLOW_UNKNOWN_TUPLE = 3,
    GFT_SLOW_CONTROL = 4,
    GFT_SLOW_FROZEN = 5,
    GFT_SLOW_UNEXPECTED = 6
};

#endif /* GFT_TOE_REGS_H */
