/* Merenguix-PTR register map */

#ifndef MRG_REGS_H
#define MRG_REGS_H

#include <stdint.h>

/* Identification and status */
#define MRG_ID                      0x0000u
#define MRG_VERSION                 0x0004u
#define MRG_BUILD                   0x0008u
#define MRG_INSTRUMENTS             0x000Cu
#define MRG_ACCOUNTS                0x0010u
#define MRG_SESSIONS                0x0014u
#define MRG_LEG_RECORDS             0x0018u
#define MRG_SECURITIES              0x001Cu
#define MRG_CTRL                    0x0020u
#define MRG_STATUS                  0x0024u
#define MRG_LEG_TIMEOUT             0x0028u
#define MRG_LEG_FREE                0x002Cu

#define MRG_ID_VALUE                0x4D524750u
#define MRG_VERSION_VALUE           0x00010400u
#define MRG_CTRL_KILL               (1u << 0)
#define MRG_STATUS_INIT_DONE        (1u << 0)
#define MRG_STATUS_KILL_ACTIVE      (1u << 1)
#define MRG_STATUS_SWEEP_BUSY       (1u << 2)
#define MRG_STATUS_GROUP_OPEN       (1u << 3)
#define MRG_LEG_TIMEOUT_RESET       0x0400u
#define MRG_LEG_TIMEOUT_MIN         4u
#define MRG_LEG_TIMEOUT_MASK        0xFFFFu
#define MRG_LEG_FREE_MASK           0xFFFFu

#define MRG_BUILD_ORD_LANES(v)      ((v) & 0xFu)
#define MRG_BUILD_RPT_LANES(v)      (((v) >> 4) & 0xFu)
#define MRG_BUILD_MD_LANES(v)       (((v) >> 8) & 0xFu)

/* Instrument staging */
#define MRG_INS_INDEX               0x0100u
#define MRG_INS_FLAGS               0x0104u
#define MRG_INS_TICK                0x0108u
#define MRG_INS_MAX_QTY             0x010Cu
#define MRG_INS_MAX_NOTIONAL_LO     0x0110u
#define MRG_INS_MAX_NOTIONAL_HI     0x0114u
#define MRG_INS_COMMIT              0x0118u
#define MRG_INS_SECURITY            0x011Cu

#define MRG_INS_FLAGS_VALID         (1u << 0)
#define MRG_INS_FLAGS_RESTRICTED    (1u << 1)
#define MRG_INS_FLAGS_PLAN_REQUIRED (1u << 2)
#define MRG_INS_FLAGS_CLASS(c)      (((uint32_t)(c) & 0xFu) << 4)
#define MRG_INS_SECURITY_MASK       0xFFFFu

/* Account staging */
#define MRG_ACC_INDEX               0x0200u
#define MRG_ACC_MAX_OPEN_BUY_LO     0x0208u
#define MRG_ACC_MAX_OPEN_BUY_HI     0x020Cu
#define MRG_ACC_MAX_OPEN_SELL_LO    0x0210u
#define MRG_ACC_MAX_OPEN_SELL_HI    0x0214u
#define MRG_ACC_MAX_LONG_LO         0x0218u
#define MRG_ACC_MAX_LONG_HI         0x021Cu
#define MRG_ACC_MAX_SHORT_LO        0x0220u
#define MRG_ACC_MAX_SHORT_HI        0x0224u
#define MRG_ACC_THR_INTERVAL        0x0228u
#define MRG_ACC_THR_BURST           0x022Cu
#define MRG_ACC_COMMIT              0x0230u
#define MRG_ACC_STP                 0x0234u

#define MRG_ACC_STP_GROUP(g)        ((uint32_t)(g) & 0x3Fu)
#define MRG_ACC_STP_PREVIOUS(g)     (((uint32_t)(g) & 0x3Fu) << 8)

/* Class staging */
#define MRG_CLS_INDEX               0x0300u
#define MRG_CLS_K                   0x0304u
#define MRG_CLS_FACTOR              0x0308u
#define MRG_CLS_MIN_WIDTH           0x030Cu
#define MRG_CLS_MAX_WIDTH           0x0310u
#define MRG_CLS_COMMIT              0x0314u
#define MRG_CLS_AUC_FRACTION        0x0318u
#define MRG_CLS_AUC_STEP            0x031Cu
#define MRG_CLS_AUC_MIN             0x0320u

#define MRG_CLS_AUC_FRACTION_MASK   0xFFFFu
#define MRG_CLS_AUC_STEP_MASK       0xFFFFu

/* Session staging */
#define MRG_SES_INDEX               0x0400u
#define MRG_SES_THR_INTERVAL        0x0404u
#define MRG_SES_THR_BURST           0x0408u
#define MRG_SES_COMMIT              0x040Cu

/* Security limits staging and the share read */
#define MRG_SEC_INDEX               0x0500u
#define MRG_SEC_FLAGS               0x0504u
#define MRG_SEC_MAX_LONG_LO         0x0508u
#define MRG_SEC_MAX_LONG_HI         0x050Cu
#define MRG_SEC_MAX_SHORT_LO        0x0510u
#define MRG_SEC_MAX_SHORT_HI        0x0514u
#define MRG_SEC_COMMIT              0x0518u
#define MRG_SEC_READ                0x051Cu
#define MRG_SEC_POSITION_LO         0x0520u
#define MRG_SEC_POSITION_HI         0x0524u
#define MRG_SEC_OPEN_BUY_LO         0x0528u
#define MRG_SEC_OPEN_BUY_HI         0x052Cu
#define MRG_SEC_OPEN_SELL_LO        0x0530u
#define MRG_SEC_OPEN_SELL_HI        0x0534u

#define MRG_SEC_INDEX_MASK          0xFFFFu
#define MRG_SEC_FLAGS_ENABLE        (1u << 0)

/* Self-trade level read */
#define MRG_STP_INDEX               0x0600u
#define MRG_STP_READ                0x0604u
#define MRG_STP_PRICE(k)            (0x0610u + 8u * (uint32_t)(k))
#define MRG_STP_LEVEL(k)            (0x0614u + 8u * (uint32_t)(k))
#define MRG_STP_SLOTS               8u

#define MRG_STP_INDEX_MASK          0xFFFFu
#define MRG_STP_LEVEL_LIVE(v)       ((v) & 0x7FFFFu)
#define MRG_STP_LEVEL_GROUP(v)      (((v) >> 24) & 0x3Fu)
#define MRG_STP_LEVEL_SELL          (1u << 31)

/* Counters, 64 bits each; read the low word first */
#define MRG_COUNTER_LO(i)           (0x1000u + 8u * (uint32_t)(i))
#define MRG_COUNTER_HI(i)           (0x1004u + 8u * (uint32_t)(i))

#define MRG_CNT_ORD_ACCEPTED        0u
#define MRG_CNT_ORD_REJECTED        1u
#define MRG_CNT_RPT_APPLIED         2u
#define MRG_CNT_RPT_MALFORMED       3u
#define MRG_CNT_RPT_UNKNOWN         4u
#define MRG_CNT_RPT_UNEXPECTED      5u
#define MRG_CNT_MD_APPLIED          6u
#define MRG_CNT_MD_MALFORMED        7u
#define MRG_CNT_GRP_ACCEPTED        8u
#define MRG_CNT_GRP_REJECTED        9u
#define MRG_CNT_GRP_BROKEN          10u
#define MRG_CNT_GRP_TIMEOUT         11u
#define MRG_CNT_OUT_APPLIED         12u
#define MRG_CNT_OUT_DROPPED         13u
#define MRG_CNT_ST_APPLIED          14u
#define MRG_CNT_ST_MALFORMED        15u
#define MRG_CNT_REJECT(reason)      (32u + (uint32_t)(reason))

/* Reject reasons, carried in byte 3 of a reject message */
enum mrg_reason {
  MRG_RSN_MALFORMED = 1,
  MRG_RSN_FIELD = 2,
  MRG_RSN_KILL = 3,
  MRG_RSN_INSTRUMENT = 4,
  MRG_RSN_RESTRICTED = 5,
  MRG_RSN_DUPLICATE = 6,
  MRG_RSN_UNKNOWN_ORDER = 7,
  MRG_RSN_MISMATCH = 8,
  MRG_RSN_PENDING = 9,
  MRG_RSN_BUSY = 10,
  MRG_RSN_PRICE_BAND = 11,
  MRG_RSN_MAX_QTY = 12,
  MRG_RSN_MAX_NOTIONAL = 13,
  MRG_RSN_THR_SESSION = 14,
  MRG_RSN_THR_ACCOUNT = 15,
  MRG_RSN_OPEN_BUY = 16,
  MRG_RSN_OPEN_SELL = 17,
  MRG_RSN_LONG = 18,
  MRG_RSN_SHORT = 19,
  MRG_RSN_TABLE_FULL = 20,
  MRG_RSN_LEG_SEQUENCE = 21,
  MRG_RSN_GROUP_FULL = 22,
  MRG_RSN_GROUP_REPLACE = 23,
  MRG_RSN_POSITION_LONG = 24,
  MRG_RSN_POSITION_SHORT = 25,
  MRG_RSN_HALTED = 26,
  MRG_RSN_LIMIT_UP = 27,
  MRG_RSN_LIMIT_DOWN = 28,
  MRG_RSN_SELF_TRADE = 29,
  MRG_RSN_STP_LEVELS = 30
};

/* Message types */
#define MRG_MSG_NEW                 0x01u
#define MRG_MSG_CANCEL              0x02u
#define MRG_MSG_REPLACE             0x03u
#define MRG_MSG_LEG                 0x04u
#define MRG_MSG_REJECT              0x80u
#define MRG_RPT_ACK                 0x20u
#define MRG_RPT_PARTIAL_FILL        0x21u
#define MRG_RPT_FULL_FILL           0x22u
#define MRG_RPT_CANCELLED           0x23u
#define MRG_RPT_REPLACED            0x24u
#define MRG_RPT_REJECTED            0x25u
#define MRG_RPT_OUTSIDE_FILL        0x26u
#define MRG_MD_TRADE                0x30u
#define MRG_MD_QUOTE                0x31u
#define MRG_MD_STATUS               0x32u

/* Leg fields of order beat 0, and the filled leg of report beat 0 */
#define MRG_LEG_SELL                (1u << 8)
#define MRG_LEG_INDEX(j)            (((uint32_t)(j) & 0x3u) << 9)
#define MRG_LEG_COUNT(n)            (((uint32_t)(n) & 0x7u) << 11)
#define MRG_RPT_LEG(j)              (((uint32_t)(j) & 0xFFu) << 16)
#define MRG_LEG_MIN                 2u
#define MRG_LEG_MAX                 4u

/* Side of an outside fill, report beat 0 */
#define MRG_RPT_OUTSIDE_SELL        (1u << 8)

/* Status fields of market-data beat 0; the published low and high edges are
   bits 31:0 and 63:32 of beat 1 */
#define MRG_STATUS_STATE(s)         (((uint64_t)(s) & 0xFu) << 8)
#define MRG_STATUS_EXTENSION(e)     (((uint64_t)(e) & 0xFu) << 12)
#define MRG_STATUS_PRICE(p)         (((uint64_t)(p) & 0xFFFFFFFFu) << 16)
#define MRG_STATUS_EXTENSION_MAX    7u

/* Trading states of a status message */
enum mrg_plan_state {
  MRG_STATE_NONE = 1,
  MRG_STATE_CONTINUOUS = 2,
  MRG_STATE_AUCTION = 3,
  MRG_STATE_HALTED = 4
};

#endif
