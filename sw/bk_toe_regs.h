/* Balchik-TOE register map */

#ifndef BK_TOE_REGS_H
#define BK_TOE_REGS_H

#include <stdint.h>

/* Global registers */
#define BK_REG_ID               0x0000u
#define BK_REG_IP_CONFIG        0x0004u
#define BK_REG_MAC_LO           0x0008u
#define BK_REG_MAC_HI           0x000Cu
#define BK_REG_IP_ADDR          0x0010u
#define BK_REG_TIME_INC_FRAC    0x0014u
#define BK_REG_TIME_INC_INT     0x0018u
#define BK_REG_TIMEBASE_LO      0x0020u
#define BK_REG_TIMEBASE_HI      0x0024u
#define BK_REG_CLOCK_LO         0x0028u
#define BK_REG_CLOCK_HI         0x002Cu
#define BK_REG_IRQ_STATUS       0x0030u
#define BK_REG_IRQ_ENABLE       0x0034u
#define BK_REG_SESSION_EVT_LO   0x0038u
#define BK_REG_SESSION_EVT_HI   0x003Cu
#define BK_REG_ISS_KEY(i)       (0x0040u + 4u * (uint32_t)(i))
#define BK_REG_SYN_RTO          0x0050u
#define BK_REG_RETRIES          0x0054u
#define BK_REG_TIME_WAIT        0x0058u
#define BK_REG_ARP_TIMEOUT      0x005Cu
#define BK_REG_STATUS           0x0060u
#define BK_REG_ARP_DROPS        0x0064u
#define BK_REG_ERR_COUNT(i)     (0x0080u + 4u * (uint32_t)(i))

#define BK_ID_VALUE             0x424B0100u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define BK_IRQ_SESSION          (1u << 0)
#define BK_IRQ_RX_ERROR         (1u << 1)
#define BK_IRQ_TX_UNDERRUN      (1u << 2)
#define BK_IRQ_IN_ERROR         (1u << 3)

/* Global error counters */
enum bk_err_counter {
  BK_ERR_MAC_RX_FCS = 0,
  BK_ERR_MAC_RX_LENGTH = 1,
  BK_ERR_MAC_RX_CHAR = 2,
  BK_ERR_MAC_RX_OVERFLOW = 3,
  BK_ERR_MAC_TX_UNDERRUN = 4,
  BK_ERR_RX_IP_CHECKSUM = 5,
  BK_ERR_RX_TCP_CHECKSUM = 6,
  BK_ERR_RX_UNMATCHED = 7,
  BK_ERR_RX_FRAGMENT = 8,
  BK_ERR_RX_MALFORMED = 9,
  BK_ERR_RX_RING_FULL = 10,
  BK_ERR_IN_MALFORMED = 11,
  BK_ERR_IN_USER_DISABLED = 12,
  BK_ERR_IN_SESSION_DOWN = 13,
  BK_ERR_RSP_BAD_LENGTH = 14,
  BK_ERR_RX_ARP = 15
};

/* Indirect tables */
#define BK_REG_USER_INDEX       0x0100u
#define BK_REG_USER_DATA        0x0104u
#define BK_REG_USER_CMD         0x0108u
#define BK_REG_BKT_INDEX        0x0110u
#define BK_REG_BKT_RATE_LO      0x0114u
#define BK_REG_BKT_RATE_HI      0x0118u
#define BK_REG_BKT_BURST        0x011Cu
#define BK_REG_BKT_TOKENS       0x0120u
#define BK_REG_BKT_CMD          0x0124u

#define BK_TABLE_CMD_READ       1u
#define BK_TABLE_CMD_WRITE      2u
#define BK_TABLE_CMD_BUSY       (1u << 31)

#define BK_USER_DATA(session, profile, enable) \
  (((uint32_t)(session) & 0x3Fu) | (((uint32_t)(profile) & 0xFu) << 8) | ((enable) ? (1u << 16) : 0u))
#define BK_BKT_INDEX_VENUE      (1u << 16)

/* Profiles: lengths in 8-byte units, four types per register */
#define BK_REG_PROFILE(p, k)    (0x0200u + 32u * (uint32_t)(p) + 4u * (uint32_t)(k))

/* Session settings */
#define BK_REG_SES(s, off)      (0x1000u + 64u * (uint32_t)(s) + (uint32_t)(off))
#define BK_SES_CTRL             0x00u
#define BK_SES_REMOTE_IP        0x04u
#define BK_SES_PORTS            0x08u
#define BK_SES_NEXTHOP_LO       0x0Cu
#define BK_SES_NEXTHOP_HI       0x10u
#define BK_SES_TCP              0x14u
#define BK_SES_RCV_WND          0x18u
#define BK_SES_CUTOFF           0x1Cu
#define BK_SES_ORDER_LIMIT      0x20u
#define BK_SES_QUEUE_LIMIT      0x24u
#define BK_SES_PARTITION        0x28u
#define BK_SES_MIN_RTO          0x2Cu
#define BK_SES_MAX_RTO          0x30u
#define BK_SES_DELACK           0x34u
#define BK_SES_KEEPALIVE        0x38u
#define BK_SES_CMD              0x3Cu

#define BK_SES_CTRL_CC          (1u << 0)
#define BK_SES_CTRL_SPEC        (1u << 1)
#define BK_SES_CTRL_KEEPALIVE   (1u << 2)
#define BK_SES_NEXTHOP_STATIC   (1u << 16)
#define BK_SES_TCP_VALUE(mss, wscale, profile) \
  (((uint32_t)(mss) & 0x3FFFu) | (((uint32_t)(wscale) & 0xFu) << 16) | (((uint32_t)(profile) & 0xFu) << 24))
#define BK_SES_PARTITION_VALUE(base, size) \
  (((uint32_t)(base) & 0x3Fu) | (((uint32_t)(size) & 0x7Fu) << 8))

enum bk_session_cmd {
  BK_CMD_OPEN = 1,
  BK_CMD_CLOSE = 2,
  BK_CMD_ABORT = 3,
  BK_CMD_FLUSH = 4
};

/* Session counters and status */
#define BK_REG_CNT(s, k)        (0x2000u + 64u * (uint32_t)(s) + 4u * (uint32_t)(k))
#define BK_REG_SES_STATUS(s)    (0x3000u + 4u * (uint32_t)(s))

enum bk_session_counter {
  BK_CNT_TX_SEGMENTS = 0,
  BK_CNT_TX_BYTES = 1,
  BK_CNT_RETRANSMITS = 2,
  BK_CNT_RTO_EXPIRIES = 3,
  BK_CNT_FAST_RETX = 4,
  BK_CNT_DUP_ACKS = 5,
  BK_CNT_ADMITTED = 6,
  BK_CNT_REJ_QUEUE = 7,
  BK_CNT_REJ_USER_RATE = 8,
  BK_CNT_REJ_VENUE_RATE = 9,
  BK_CNT_REJ_CLOSED = 10,
  BK_CNT_SPEC_ABORTS = 11,
  BK_CNT_RX_SEGMENTS = 12,
  BK_CNT_RX_BYTES = 13,
  BK_CNT_RX_DROPPED = 14,
  BK_CNT_RX_MESSAGES = 15
};

enum bk_session_state {
  BK_ST_CLOSED = 0,
  BK_ST_ARP_WAIT = 1,
  BK_ST_SYN_SENT = 2,
  BK_ST_ESTABLISHED = 3,
  BK_ST_FIN_WAIT_1 = 4,
  BK_ST_FIN_WAIT_2 = 5,
  BK_ST_CLOSING = 6,
  BK_ST_TIME_WAIT = 7,
  BK_ST_CLOSE_WAIT = 8,
  BK_ST_LAST_ACK = 9,
  BK_ST_DRAINING = 10,
  BK_ST_CLEARING = 11
};

/* Response stream kinds and local reject reasons */
enum bk_response_kind {
  BK_OUT_VENUE = 0,
  BK_OUT_REJECT = 1,
  BK_OUT_SESSION_MSG = 2,
  BK_OUT_EVENT = 3
};

enum bk_reject_reason {
  BK_RSN_MALFORMED = 1,
  BK_RSN_USER_DISABLED = 2,
  BK_RSN_SESSION_DOWN = 3,
  BK_RSN_QUEUE_FULL = 4,
  BK_RSN_USER_RATE = 5,
  BK_RSN_VENUE_RATE = 6,
  BK_RSN_SESSION_CLOSED = 7
};

#endif
