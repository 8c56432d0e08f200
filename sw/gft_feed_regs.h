/* Goldfield feed handler register map: offsets, fields, reset values and codes */
#ifndef GFT_FEED_REGS_H
#define GFT_FEED_REGS_H

/* Block */
#define GFF_ID                     0x0000u
#define GFF_ID_VALUE               0x47464401u
#define GFF_STATUS                 0x0004u
#define GFF_IRQ_STATUS             0x0008u
#define GFF_IRQ_MASK               0x000Cu
#define GFF_TICK_PERIOD            0x0010u
#define GFF_US_COUNT               0x0014u
#define GFF_STORE_FREE             0x0018u
#define GFF_SESSION_MISMATCH       0x001Cu

/* Request settings */
#define GFF_LOCAL_MAC_LO           0x0020u
#define GFF_LOCAL_MAC_HI           0x0024u
#define GFF_LOCAL_IP               0x0028u
#define GFF_LOCAL_PORT             0x002Cu
#define GFF_SERVER_MAC_LO          0x0030u
#define GFF_SERVER_MAC_HI          0x0034u
#define GFF_SERVER_IP              0x0038u
#define GFF_SERVER_PORT            0x003Cu
#define GFF_VLAN                   0x0040u
#define GFF_REQUEST                0x0044u
#define GFF_REQUEST_MAX            0x0048u
#define GFF_GAP_WAIT               0x004Cu
#define GFF_REQUEST_WAIT           0x0050u

/* Feed commands */
#define GFF_CMD                    0x0060u
#define GFF_CMD_VALUE_LO           0x0064u
#define GFF_CMD_VALUE_HI           0x0068u
#define GFF_CMD_STATUS             0x006Cu

/* Feed table, one block of 0x40 per feed */
#define GFF_FEEDS                  8u
#define GFF_FEED(f)                (0x0100u + 0x40u * (unsigned)(f))
#define GFF_FEED_GROUP_A(f)        (GFF_FEED(f) + 0x00u)
#define GFF_FEED_PORT_A(f)         (GFF_FEED(f) + 0x04u)
#define GFF_FEED_GROUP_B(f)        (GFF_FEED(f) + 0x08u)
#define GFF_FEED_PORT_B(f)         (GFF_FEED(f) + 0x0Cu)
#define GFF_FEED_SESSION_0(f)      (GFF_FEED(f) + 0x10u)
#define GFF_FEED_SESSION_1(f)      (GFF_FEED(f) + 0x14u)
#define GFF_FEED_SESSION_2(f)      (GFF_FEED(f) + 0x18u)
#define GFF_FEED_QUOTA(f)          (GFF_FEED(f) + 0x1Cu)
#define GFF_FEED_STATE(f)          (GFF_FEED(f) + 0x20u)
#define GFF_FEED_EXPECTED_LO(f)    (GFF_FEED(f) + 0x24u)
#define GFF_FEED_EXPECTED_HI(f)    (GFF_FEED(f) + 0x28u)
#define GFF_FEED_GAP_END_LO(f)     (GFF_FEED(f) + 0x2Cu)
#define GFF_FEED_GAP_END_HI(f)     (GFF_FEED(f) + 0x30u)
#define GFF_FEED_CELLS(f)          (GFF_FEED(f) + 0x34u)

/* Counters */
#define GFF_LINE_COUNT(l, i)       (0x0400u + 0x80u * (unsigned)(l) + 4u * (unsigned)(i))
#define GFF_COUNT(i)               (0x0600u + 4u * (unsigned)(i))

/* STATUS fields; line l's fields are shifted by GFF_STATUS_LINE_SHIFT(l) */
#define GFF_STATUS_INIT_DONE       (1u << 0)
#define GFF_STATUS_SPEED_25G       (1u << 1)
#define GFF_STATUS_LINE_SHIFT(l)   (8u + 8u * (unsigned)(l))
#define GFF_STATUS_BLOCK_LOCK      (1u << 0)
#define GFF_STATUS_HI_BER          (1u << 1)
#define GFF_STATUS_LOCAL_FAULT     (1u << 2)
#define GFF_STATUS_REMOTE_FAULT    (1u << 3)
#define GFF_STATUS_RX_LOCAL_FAULT  (1u << 4)

/* IRQ_STATUS and IRQ_MASK bits */
#define GFF_IRQ_GAP_LOST           (1u << 0)
#define GFF_IRQ_SESSION_MISMATCH   (1u << 1)
#define GFF_IRQ_SESSION_END        (1u << 2)
#define GFF_IRQ_LINK_A             (1u << 3)
#define GFF_IRQ_LINK_B             (1u << 4)
#define GFF_IRQ_HOST_RX_DROP       (1u << 5)
#define GFF_IRQ_STORE_FULL         (1u << 6)
#define GFF_IRQ_MALFORMED          (1u << 7)

/* VLAN and REQUEST fields */
#define GFF_VLAN_ID_MASK           0x0FFFu
#define GFF_VLAN_ENABLE            (1u << 16)
#define GFF_REQUEST_LINE_B         (1u << 0)
#define GFF_REQUEST_TRIES_SHIFT    8u
#define GFF_REQUEST_TRIES_MASK     (0xFu << GFF_REQUEST_TRIES_SHIFT)

/* CMD fields and codes */
#define GFF_CMD_CODE_MASK          0x7u
#define GFF_CMD_FEED_SHIFT         8u
#define GFF_CMD_ENABLE             1u
#define GFF_CMD_DISABLE            2u
#define GFF_CMD_SET_EXPECTED       3u
#define GFF_CMD_LEARN              4u
#define GFF_CMD_STATUS_BUSY        (1u << 0)

/* FEED_STATE fields */
#define GFF_STATE_ENABLED          (1u << 0)
#define GFF_STATE_ENDED            (1u << 1)
#define GFF_STATE_LEARNING         (1u << 2)
#define GFF_STATE_COMMAND_PENDING  (1u << 3)
#define GFF_STATE_IN_FLIGHT        (1u << 4)
#define GFF_STATE_FRONT            (1u << 5)
#define GFF_STATE_HELD             (1u << 6)
#define GFF_STATE_STANDBY          (1u << 7)
#define GFF_STATE_GAP_SHIFT        8u
#define GFF_STATE_GAP_MASK         (0x3u << GFF_STATE_GAP_SHIFT)
#define GFF_STATE_GAP_NONE         0u
#define GFF_STATE_GAP_WAIT         1u
#define GFF_STATE_GAP_REQUEST      2u
#define GFF_STATE_TRIES_SHIFT      12u
#define GFF_STATE_TRIES_MASK       (0xFu << GFF_STATE_TRIES_SHIFT)

/* Reset values */
#define GFF_TICK_PERIOD_RESET      3125u
#define GFF_REQUEST_RESET          (3u << GFF_REQUEST_TRIES_SHIFT)
#define GFF_REQUEST_MAX_RESET      1000u
#define GFF_GAP_WAIT_RESET         20u
#define GFF_REQUEST_WAIT_RESET     100u
#define GFF_FEED_QUOTA_RESET       128u

/* Line counters, GFF_LINE_COUNT(l, i) */
#define GFF_LC_TX_FAULT_FLUSH           0u
#define GFF_LC_TX_HOST_FRAME            1u
#define GFF_LC_TX_REQUEST_FRAME         2u
#define GFF_LC_HOST_RX_DROP             3u
#define GFF_LC_PARSE_TO_HOST            4u
#define GFF_LC_PARSE_LENGTH_ERROR       5u
#define GFF_LC_PARSE_UDP_CHECKSUM_ERROR 6u
#define GFF_LC_PARSE_IP_CHECKSUM_ERROR  7u
#define GFF_LC_PARSE_FEED_PACKET        8u
#define GFF_LC_MAC_RX_CODE_ERROR        9u
#define GFF_LC_MAC_RX_OVERSIZE          10u
#define GFF_LC_MAC_RX_RUNT              11u
#define GFF_LC_MAC_RX_CRC_ERROR         12u
#define GFF_LC_MAC_RX_GOOD              13u
#define GFF_LC_PCS_RX_LOCAL_FAULT       14u
#define GFF_LC_PCS_ERRORED_BLOCK        15u
#define GFF_LC_PCS_HI_BER               16u
#define GFF_LC_PCS_LOCK_LOST            17u
#define GFF_LINE_COUNTERS               18u

/* Block counters, GFF_COUNT(i) */
#define GFF_C_HOST_TX_DROP              0u
#define GFF_C_OUT_GAP_MARKER            1u
#define GFF_C_OUT_MALFORMED             2u
#define GFF_C_OUT_CANCEL                3u
#define GFF_C_OUT_MESSAGE               4u
#define GFF_C_DECIDE_REQUEST            5u
#define GFF_C_DECIDE_GAP_LOST           6u
#define GFF_C_DECIDE_GAP_FILLED         7u
#define GFF_C_DECIDE_GAP_OPEN           8u
#define GFF_C_DECIDE_CHAIN_JOIN         9u
#define GFF_C_DECIDE_NOT_ADJACENT       10u
#define GFF_C_DECIDE_STANDBY_USED       11u
#define GFF_C_DECIDE_BAD_PACKET         12u
#define GFF_C_DECIDE_HEARTBEAT          13u
#define GFF_C_DECIDE_SESSION_END        14u
#define GFF_C_DECIDE_SESSION_MISMATCH   15u
#define GFF_C_DECIDE_DISABLED           16u
#define GFF_C_DECIDE_NO_CELLS           17u
#define GFF_C_DECIDE_DUPLICATE          18u
#define GFF_C_DECIDE_STORE              19u
#define GFF_C_DECIDE_CUT                20u
#define GFF_COUNTERS                    21u

#endif
