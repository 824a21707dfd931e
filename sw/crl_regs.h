// ============================================================================
// crl_regs.h
// Corella-ME control register map
// ============================================================================

#ifndef CRL_REGS_H
#define CRL_REGS_H

// ----------------------------------------------------------------------------
// Access types
// ----------------------------------------------------------------------------

#define CRL_ACCESS_RO   0
#define CRL_ACCESS_RW   1
#define CRL_ACCESS_RW1C 2
#define CRL_ACCESS_WO   3

// ----------------------------------------------------------------------------
// Register list
// ----------------------------------------------------------------------------

// Every register as X(name, byte offset, reset value, access, writable bits).
// Byte offsets are on the 16-bit APB address; data is 32 bits wide. The
// STATUS reset value is the one seen before the initialization walk ends.
#define CRL_REG_LIST(X)                                                     \
  X(ID,              0x0000u, 0xC0E10001u, CRL_ACCESS_RO,   0x00000000u)   \
  X(STATUS,          0x0004u, 0x00000000u, CRL_ACCESS_RO,   0x00000000u)   \
  X(IRQ_STATUS,      0x0008u, 0x00000000u, CRL_ACCESS_RW1C, 0x0000000Fu)   \
  X(IRQ_ENABLE,      0x000Cu, 0x00000000u, CRL_ACCESS_RW,   0x0000000Fu)   \
  X(SKEW,            0x0010u, 0x00000000u, CRL_ACCESS_RW,   0x00003FFFu)   \
  X(FUTURE_BOUND,    0x0014u, 0x000F4240u, CRL_ACCESS_RW,   0xFFFFFFFFu)   \
  X(IDLE_BOUND,      0x0018u, 0x00000000u, CRL_ACCESS_RW,   0xFFFFFFFFu)   \
  X(PORT_TIMEOUT,    0x001Cu, 0x00010000u, CRL_ACCESS_RW,   0xFFFFFFFFu)   \
  X(RING_BASE_LOW,   0x0020u, 0x00000000u, CRL_ACCESS_RW,   0xFFFFFFFFu)   \
  X(RING_BASE_HIGH,  0x0024u, 0x00000000u, CRL_ACCESS_RW,   0xFFFFFFFFu)   \
  X(RING_SIZE,       0x0028u, 0x00010000u, CRL_ACCESS_RW,   0xFFFFFFFFu)   \
  X(HOST_READ_PTR,   0x002Cu, 0x00000000u, CRL_ACCESS_RW,   0xFFFFFFFFu)   \
  X(WRITE_PTR,       0x0030u, 0x00000000u, CRL_ACCESS_RO,   0x00000000u)   \
  X(COMMIT_PTR,      0x0034u, 0x00000000u, CRL_ACCESS_RO,   0x00000000u)   \
  X(JOURNAL_CTRL,    0x0038u, 0x00000004u, CRL_ACCESS_RW,   0x000001FFu)   \
  X(REPLAY_CTRL,     0x003Cu, 0x00000000u, CRL_ACCESS_RW,   0x00000003u)   \
  X(REPLAY_BEGIN,    0x0040u, 0x00000000u, CRL_ACCESS_RW,   0xFFFFFFFFu)   \
  X(REPLAY_END,      0x0044u, 0x00000000u, CRL_ACCESS_RW,   0xFFFFFFFFu)   \
  X(INDICATIVE,      0x0048u, 0x00000000u, CRL_ACCESS_RW,   0xFFFFFFFFu)   \
  X(PORT_FAILED,     0x004Cu, 0x00000000u, CRL_ACCESS_RW1C, 0xFFFFFFFFu)   \
  X(COD_REQUEST,     0x0050u, 0x00000000u, CRL_ACCESS_WO,   0x00000FFFu)   \
  X(REPLAY_SEQ_LOW,  0x0054u, 0x00000000u, CRL_ACCESS_RO,   0x00000000u)   \
  X(REPLAY_SEQ_HIGH, 0x0058u, 0x00000000u, CRL_ACCESS_RO,   0x00000000u)   \
  X(MAILBOX_CTRL,    0x0060u, 0x00000000u, CRL_ACCESS_RW,   0x00000000u)   \
  X(MAILBOX_DATA0,   0x0080u, 0x00000000u, CRL_ACCESS_RW,   0xFFFFFFFFu)   \
  X(MAILBOX_DATA1,   0x0084u, 0x00000000u, CRL_ACCESS_RW,   0xFFFFFFFFu)   \
  X(MAILBOX_DATA2,   0x0088u, 0x00000000u, CRL_ACCESS_RW,   0xFFFFFFFFu)   \
  X(MAILBOX_DATA3,   0x008Cu, 0x00000000u, CRL_ACCESS_RW,   0xFFFFFFFFu)   \
  X(MAILBOX_DATA4,   0x0090u, 0x00000000u, CRL_ACCESS_RW,   0xFFFFFFFFu)   \
  X(MAILBOX_DATA5,   0x0094u, 0x00000000u, CRL_ACCESS_RW,   0xFFFFFFFFu)   \
  X(MAILBOX_DATA6,   0x0098u, 0x00000000u, CRL_ACCESS_RW,   0xFFFFFFFFu)   \
  X(MAILBOX_DATA7,   0x009Cu, 0x00000000u, CRL_ACCESS_RW,   0xFFFFFFFFu)   \
  X(COUNTER_BASE,    0x0100u, 0x00000000u, CRL_ACCESS_RO,   0x00000000u)   \
  X(REASON_BASE,     0x0200u, 0x00000000u, CRL_ACCESS_RO,   0x00000000u)   \
  X(PORT_COUNT_BASE, 0x0400u, 0x00000000u, CRL_ACCESS_RO,   0x00000000u)

enum {
#define CRL_REG_OFFSET(name, offset, reset, access, writable) CRL_REG_##name = (offset),
  CRL_REG_LIST(CRL_REG_OFFSET)
#undef CRL_REG_OFFSET
};

enum {
#define CRL_REG_RESET(name, offset, reset, access, writable) CRL_REG_##name##_RESET = (int)(reset),
  CRL_REG_LIST(CRL_REG_RESET)
#undef CRL_REG_RESET
};

#define CRL_DEVICE_ID            0xC0E10001u
#define CRL_MAILBOX_WORDS        8
#define CRL_MAILBOX_DATA(k)      (CRL_REG_MAILBOX_DATA0 + 4 * (k))

// ----------------------------------------------------------------------------
// Bit fields
// ----------------------------------------------------------------------------

#define CRL_STATUS_INIT_DONE             (1u << 0)
#define CRL_STATUS_JOURNAL_STOPPED       (1u << 1)
#define CRL_STATUS_REPLAY_ACTIVE         (1u << 2)
#define CRL_STATUS_REPLAY_DIVERGED       (1u << 3)
#define CRL_STATUS_MAILBOX_FULL          (1u << 4)
#define CRL_STATUS_REPLAY_RUNNING        (1u << 5)

#define CRL_IRQ_INIT_DONE                (1u << 0)
#define CRL_IRQ_JOURNAL_STOPPED          (1u << 1)
#define CRL_IRQ_PORT_FAILED              (1u << 2)
#define CRL_IRQ_REPLAY_DIVERGENCE        (1u << 3)

#define CRL_SKEW_MAX_NS                  10000u

#define CRL_JOURNAL_CTRL_RETRY_LIMIT_MASK 0xFFu
#define CRL_JOURNAL_CTRL_DURABLE         (1u << 8)
#define CRL_JOURNAL_CTRL_RETRY_RESUME    (1u << 9)

#define CRL_REPLAY_CTRL_MODE             (1u << 0)
#define CRL_REPLAY_CTRL_OUTPUTS          (1u << 1)
#define CRL_REPLAY_CTRL_START            (1u << 2)

#define CRL_MAILBOX_CTRL_DOORBELL        (1u << 0)
#define CRL_MAILBOX_CTRL_FULL            (1u << 1)

// ----------------------------------------------------------------------------
// Counters
// ----------------------------------------------------------------------------

// Reading a low word latches the high word of the same counter for the
// next high read.
#define CRL_COUNTER_LIST(X)   \
  X(INGRESS_ACCEPT,    0)     \
  X(INGRESS_REJECT,    1)     \
  X(INGRESS_DUPLICATE, 2)     \
  X(INGRESS_THROTTLED, 3)     \
  X(HEARTBEAT,         4)     \
  X(LATE_FRAME,        5)     \
  X(RELEASE_MSG,       6)     \
  X(FRONT_REJECT,      7)     \
  X(FILL,              8)     \
  X(RETIRE_MSG,        9)     \
  X(REPORT_DROP,       10)    \
  X(FEED_EVENT,        11)    \
  X(JOURNAL_RETRY,     12)    \
  X(REPLAY_MISMATCH,   13)

enum {
#define CRL_COUNTER_INDEX(name, index) CRL_CNT_##name = (index),
  CRL_COUNTER_LIST(CRL_COUNTER_INDEX)
#undef CRL_COUNTER_INDEX
  CRL_NUM_COUNTERS
};

#define CRL_COUNTER_LOW(i)       (CRL_REG_COUNTER_BASE + 8 * (i))
#define CRL_COUNTER_HIGH(i)      (CRL_REG_COUNTER_BASE + 8 * (i) + 4)

// Ingress rejects by reason code r, from RsnMalformed (1) to
// RsnFutureTimestamp (8), summed over ports
#define CRL_NUM_REASON_COUNTERS  8
#define CRL_REASON_LOW(r)        (CRL_REG_REASON_BASE + 8 * ((r) - 1))
#define CRL_REASON_HIGH(r)       (CRL_REG_REASON_BASE + 8 * ((r) - 1) + 4)

// Frames accepted and rejected by ingress on port p
#define CRL_PORT_ACCEPT_LOW(p)   (CRL_REG_PORT_COUNT_BASE + 16 * (p))
#define CRL_PORT_ACCEPT_HIGH(p)  (CRL_REG_PORT_COUNT_BASE + 16 * (p) + 4)
#define CRL_PORT_REJECT_LOW(p)   (CRL_REG_PORT_COUNT_BASE + 16 * (p) + 8)
#define CRL_PORT_REJECT_HIGH(p)  (CRL_REG_PORT_COUNT_BASE + 16 * (p) + 12)

#endif
