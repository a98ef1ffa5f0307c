/* Lamongan-LL register map */

#ifndef LMG_REGS_H
#define LMG_REGS_H

#include <stdint.h>

/* Blocks */
#define LMG_GLOBAL_BASE          0x0000u
#define LMG_PORT_BASE(p)         (0x1000u + 0x400u * (uint32_t)(p))
#define LMG_RED_BASE             0x4000u
#define LMG_SEC_BASE(p)          (0x8000u + 0x1000u * (uint32_t)(p))
#define LMG_NUM_PORTS            4u

/* Global block */
#define LMG_ID                   0x000u
#define LMG_ID_VALUE             0x4C4D474Cu
#define LMG_BUILD                0x004u
#define LMG_BUILD_REDUCTION      (1u << 0)
#define LMG_BUILD_SECURITY       (1u << 1)
#define LMG_IRQ_SUMMARY          0x008u
#define LMG_IRQ_SUMMARY_PORT(p)  (1u << (p))
#define LMG_IRQ_SUMMARY_RED      (1u << 4)
#define LMG_IRQ_SUMMARY_SEC      (1u << 5)
#define LMG_SCRATCH              0x00Cu

/* Port block, offsets from LMG_PORT_BASE(p) */
#define LMG_PORT_CTRL            0x000u
#define LMG_PORT_CTRL_ENABLE     (1u << 0)
#define LMG_PORT_CTRL_FEC_FLAG   (1u << 1)
#define LMG_PORT_CTRL_ENGINE     (1u << 2)
#define LMG_PORT_CTRL_RETRAIN    (1u << 3)
#define LMG_PORT_VC_WEIGHT       0x004u
#define LMG_VC_WEIGHT(v, w)      (((uint32_t)(w) & 0xFu) << (4u * (v)))
#define LMG_PORT_REPLAY          0x008u
#define LMG_REPLAY_PERIOD(c)     ((uint32_t)(c) & 0xFFFFu)
#define LMG_REPLAY_LIMIT(n)      (((uint32_t)(n) & 0xFFu) << 16)
#define LMG_PORT_HEARTBEAT       0x00Cu
#define LMG_PORT_ERROR_WINDOW    0x010u
#define LMG_ERROR_WINDOW_LOG2(k) ((uint32_t)(k) & 0x1Fu)
#define LMG_ERROR_THRESHOLD(n)   (((uint32_t)(n) & 0xFFFFu) << 16)
#define LMG_PORT_LOCK_LOSS       0x014u
#define LMG_PORT_TRAINING        0x018u
#define LMG_TRAINING_TIMEOUT(c)  ((uint32_t)(c) & 0xFFFFFu)
#define LMG_PORT_STATUS          0x020u
#define LMG_STATUS_LINK_STATE(s) ((s) & 0x7u)
#define LMG_STATUS_REVERSED      (1u << 3)
#define LMG_STATUS_TRAIN_FAILED  (1u << 4)
#define LMG_STATUS_PEER_ENGINE   (1u << 5)
#define LMG_STATUS_PEER_SEC      (1u << 6)
#define LMG_STATUS_SKEW(s, l)    (((s) >> (16u + 4u * (l))) & 0xFu)
#define LMG_PORT_SEQ             0x024u
#define LMG_PORT_IRQ_STATUS      0x030u
#define LMG_PORT_IRQ_ENABLE      0x034u
#define LMG_PORT_COUNTER_CLEAR   0x038u
#define LMG_PORT_COUNTER(i)      (0x040u + 4u * (uint32_t)(i))

/* Link states */
#define LMG_LINK_RESET           0u
#define LMG_LINK_TRAINING        1u
#define LMG_LINK_RESYNC          2u
#define LMG_LINK_ACTIVE          3u
#define LMG_LINK_RETRAIN         4u

/* Port counters, index for LMG_PORT_COUNTER and bit of the interrupt registers */
enum lmg_port_counter {
  LMG_CNT_VC2_DISCARD = 0,
  LMG_CNT_LOST_MESSAGE = 1,
  LMG_CNT_FRAMING_ERROR = 2,
  LMG_CNT_OVERLENGTH = 3,
  LMG_CNT_TKEEP_ERROR = 4,
  LMG_CNT_RETRAIN = 5,
  LMG_CNT_TIMER_EXPIRY = 6,
  LMG_CNT_GO_BACK_N = 7,
  LMG_CNT_REPLAY = 8,
  LMG_CNT_NAK_RECEIVED = 9,
  LMG_CNT_NAK_SENT = 10,
  LMG_CNT_OUT_OF_WINDOW = 11,
  LMG_CNT_DUPLICATE = 12,
  LMG_CNT_TAG_ERROR = 13,
  LMG_CNT_FEC_UNCORRECTABLE = 14,
  LMG_CNT_FEC_CORRECTED = 15,
  LMG_CNT_CRC_ERROR = 16,
  LMG_CNT_FLIT_RECEIVED = 17,
  LMG_CNT_FLIT_SENT = 18,
  LMG_CNT_TRAINING_TIMEOUT = 19,
  LMG_NUM_PORT_COUNTERS = 20
};

/* Reduction block, offsets from LMG_RED_BASE */
#define LMG_RED_CTRL             0x000u
#define LMG_RED_CTRL_ENABLE      (1u << 0)
#define LMG_RED_PORT_MASK        0x004u
#define LMG_RED_INJECT           0x008u
#define LMG_RED_INJECT_ARM       (1u << 31)
#define LMG_RED_INJECT_STAGE(s)  (((uint32_t)(s) & 0x3u) << 8)
#define LMG_RED_INJECT_LANE(l)   ((uint32_t)(l) & 0x3Fu)
#define LMG_RED_DISCARDS         0x010u
#define LMG_RED_CHECKSUMS        0x014u
#define LMG_RED_RESIDUES         0x018u
#define LMG_RED_POISONED         0x01Cu
#define LMG_RED_RESULTS          0x020u
#define LMG_RED_IRQ_STATUS       0x024u
#define LMG_RED_IRQ_ENABLE       0x028u
#define LMG_RED_CNT_CLEAR        0x02Cu
#define LMG_RED_CTX(c)           (0x2000u + 0x20u * (uint32_t)(c))
#define LMG_CTX_CFG              0x00u
#define LMG_CTX_SLOTS(p)         (0x04u + 4u * (uint32_t)(p))
#define LMG_CTX_STATUS           0x14u

/* Context configuration fields */
#define LMG_CTX_ENABLE           (1u << 0)
#define LMG_CTX_FORMAT(f)        (((uint32_t)(f) & 0x3u) << 1)
#define LMG_CTX_OP(o)            (((uint32_t)(o) & 0x3u) << 3)
#define LMG_CTX_RANKS(n)         (((uint32_t)(n) & 0x7u) << 5)
#define LMG_CTX_RANK_PORT(r, p)  (((uint32_t)(p) & 0x3u) << (8u + 2u * (r)))
#define LMG_CTX_SLOT_BASE(b)     ((uint32_t)(b) & 0xFFu)
#define LMG_CTX_SLOT_COUNT(n)    (((uint32_t)(n) & 0x1FFu) << 16)

#define LMG_FMT_FP32             0u
#define LMG_FMT_BF16             1u
#define LMG_FMT_INT32            2u
#define LMG_OP_SUM               0u
#define LMG_OP_MIN               1u
#define LMG_OP_MAX               2u

#endif
