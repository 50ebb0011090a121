/* Pupuke-DPI register map */

#ifndef PPK_REGS_H
#define PPK_REGS_H

#include <stdint.h>

/* Global registers */
#define PPK_ID                 0x0000u
#define PPK_CTRL               0x0004u
#define PPK_STATUS             0x0008u
#define PPK_GENERATION         0x000Cu
#define PPK_CTX_BASE_LO        0x0010u
#define PPK_CTX_BASE_HI        0x0014u
#define PPK_MATCH_LIMIT        0x0018u
#define PPK_CYCLE_BUDGET       0x001Cu
#define PPK_RUN_AHEAD          0x0020u
#define PPK_CTX_CMD            0x0024u
#define PPK_CRING_IRQ_STATUS   0x0028u
#define PPK_CRING_IRQ_MASK     0x002Cu
#define PPK_ERR_STATUS         0x0030u
#define PPK_ERR_MASK           0x0034u
#define PPK_ERR_LINE           0x0038u
#define PPK_ERR_ADDR_LO        0x003Cu
#define PPK_ERR_ADDR_HI        0x0040u
#define PPK_PERF(n)            (0x0080u + 4u * (n))
#define PPK_LANE_PERF(l, k)    (0x0100u + 0x40u * (l) + 4u * (k))
#define PPK_CHAN_PERF(k)       (0x0200u + 4u * (k))

#define PPK_ID_VALUE           0x50504B01u
#define PPK_CTRL_STOP          (1u << 0)
#define PPK_STATUS_IDLE        (1u << 0)
#define PPK_STATUS_ENABLED     (1u << 1)
#define PPK_STATUS_CTX_BUSY    (1u << 2)

#define PPK_CTX_CMD_FLUSH      1u
#define PPK_CTX_CMD_INVALIDATE 2u
#define PPK_CTX_CMD_FLOW(f)    (((uint32_t)(f) & 0xFFFFFu) << 8)

/* Error status bits */
#define PPK_ERR_DESC_READ      (1u << 0)
#define PPK_ERR_CPL_WRITE      (1u << 1)
#define PPK_ERR_RESULT_WRITE   (1u << 2)
#define PPK_ERR_CTX_READ       (1u << 3)
#define PPK_ERR_CTX_WRITE      (1u << 4)
#define PPK_ERR_SLOT_LOAD      (1u << 5)

/* Performance counters */
enum ppk_perf {
  PPK_PERF_CYCLES = 0,
  PPK_PERF_JOBS = 1,
  PPK_PERF_BYTES = 2,
  PPK_PERF_CANDIDATES = 3,
  PPK_PERF_CONFIRMS = 4,
  PPK_PERF_EVENTS = 5,
  PPK_PERF_MATCHES = 6,
  PPK_PERF_CTX_HITS = 7,
  PPK_PERF_CTX_MISSES = 8,
  PPK_PERF_LANE_STALLS = 9,
  PPK_PERF_MALFORMED = 10,
  PPK_PERF_SWITCH_MAX = 11
};

/* Lane states counted by PPK_LANE_PERF */
enum ppk_lane_state {
  PPK_LANE_SCAN = 0,
  PPK_LANE_REPLAY = 1,
  PPK_LANE_IDLE = 2,
  PPK_LANE_PAYLOAD = 3,
  PPK_LANE_CONTEXT = 4,
  PPK_LANE_BANK = 5,
  PPK_LANE_END = 6,
  PPK_LANE_VERIFIER = 7,
  PPK_LANE_TRACKER = 8
};

/* Manager port beats counted by PPK_CHAN_PERF */
enum ppk_chan {
  PPK_CHAN_RD_DESC = 0,
  PPK_CHAN_RD_PAYLOAD = 1,
  PPK_CHAN_RD_CTX = 2,
  PPK_CHAN_RD_IMAGE = 3,
  PPK_CHAN_WR_CTX = 4,
  PPK_CHAN_WR_RESULT = 5
};

/* Job rings, r = 0 to 15 */
#define PPK_JRING(r)           (0x1000u + 0x40u * (r))
#define PPK_JR_BASE_LO         0x00u
#define PPK_JR_BASE_HI         0x04u
#define PPK_JR_SIZE            0x08u
#define PPK_JR_TAIL            0x0Cu
#define PPK_JR_HEAD            0x10u
#define PPK_JR_CTRL            0x14u
#define PPK_JR_ERROR           0x18u
#define PPK_JR_CTRL_ENABLE     (1u << 0)
#define PPK_JR_CTRL_WEIGHT(w)  (((uint32_t)(w) & 0xFFu) << 8)
#define PPK_JR_ERROR_STOPPED   (1u << 0)

/* Completion rings, r = 0 to 15 */
#define PPK_CRING(r)           (0x2000u + 0x40u * (r))
#define PPK_CR_BASE_LO         0x00u
#define PPK_CR_BASE_HI         0x04u
#define PPK_CR_SIZE            0x08u
#define PPK_CR_HEAD            0x0Cu
#define PPK_CR_TAIL            0x10u
#define PPK_CR_CTRL            0x14u
#define PPK_CR_TAIL_PHASE      (1u << 16)
#define PPK_CR_CTRL_LINE(l)    ((uint32_t)(l) & 0x7u)
#define PPK_CR_CTRL_COUNT(n)   (((uint32_t)(n) & 0xFFu) << 8)
#define PPK_CR_CTRL_TIME(t)    (((uint32_t)(t) & 0xFFFFu) << 16)

/* Ruleset slots, s = 0 to 7 */
#define PPK_SLOT(s)            (0x3000u + 0x40u * (s))
#define PPK_SL_STATE           0x00u
#define PPK_SL_COUNT           0x04u
#define PPK_SL_IMAGE_LO        0x08u
#define PPK_SL_IMAGE_HI        0x0Cu
#define PPK_SL_IMAGE_LEN       0x10u
#define PPK_SL_LIT_REGION      0x14u
#define PPK_SL_RULE_REGION     0x18u
#define PPK_SL_CMD             0x1Cu
#define PPK_SL_ERROR           0x20u
#define PPK_SL_STATE_MASK      0x3u
#define PPK_SL_EPOCH(v)        (((v) >> 8) & 0xFFu)
#define PPK_SL_REGION(base, words) (((uint32_t)(words) << 16) | ((uint32_t)(base) & 0xFFFFu))

enum ppk_slot_state {
  PPK_SLOT_FREE = 0,
  PPK_SLOT_LOADING = 1,
  PPK_SLOT_ACTIVE = 2,
  PPK_SLOT_DRAINING = 3
};

enum ppk_slot_cmd {
  PPK_SLOT_CMD_LOAD = 1,
  PPK_SLOT_CMD_RETIRE = 2
};

enum ppk_load_error {
  PPK_LOAD_OK = 0,
  PPK_LOAD_BUSY = 1,
  PPK_LOAD_READ_ERROR = 2,
  PPK_LOAD_BAD_MAGIC = 3,
  PPK_LOAD_BAD_LENGTH = 4,
  PPK_LOAD_REGION_FIT = 5,
  PPK_LOAD_REGION_OVERLAP = 6,
  PPK_LOAD_BAD_COUNT = 7
};

/* Descriptor, 64 bytes */
#define PPK_DESC_FLOW_START    (1u << 0)
#define PPK_DESC_FLOW_END      (1u << 1)

struct ppk_segment {
  uint64_t addr_len;           /* [47:0] address, [63:48] length */
};

struct ppk_descriptor {
  uint64_t cookie;
  uint32_t flow_id;
  uint8_t slot;
  uint8_t epoch;
  uint8_t flags;
  uint8_t reserved;
  uint32_t stream_offset;
  uint32_t result_capacity;
  uint64_t result_addr;
  struct ppk_segment segment[4];
};

static inline uint64_t ppk_segment(uint64_t addr, uint16_t length)
{
  return (addr & 0xFFFFFFFFFFFFull) | ((uint64_t)length << 48);
}

/* Completion record, 32 bytes */
struct ppk_completion {
  uint64_t cookie;
  uint32_t flow_id;
  uint16_t status;
  uint16_t reserved;
  uint32_t match_count;
  uint32_t written;
  uint32_t bytes_scanned;
  uint16_t overlap_mismatch;
  uint8_t reason;
  uint8_t phase;
};

/* Completion status flags */
#define PPK_ST_MALFORMED        (1u << 0)
#define PPK_ST_DMA_ERROR        (1u << 1)
#define PPK_ST_GAP              (1u << 2)
#define PPK_ST_OVERLAP          (1u << 3)
#define PPK_ST_OVERLAP_MISMATCH (1u << 4)
#define PPK_ST_STATE_RESET      (1u << 5)
#define PPK_ST_RETRIGGER        (1u << 6)
#define PPK_ST_OVERFLOW         (1u << 7)
#define PPK_ST_MATCH_LIMIT      (1u << 8)
#define PPK_ST_BUDGET           (1u << 9)
#define PPK_ST_CTX_ERROR        (1u << 10)
#define PPK_ST_STATE_LOSS       (1u << 11)
#define PPK_ST_RESULT_ERROR     (1u << 12)
#define PPK_ST_CLEAN(status)    (((status) & ~PPK_ST_OVERLAP) == 0u)

/* Descriptor check reasons */
enum ppk_reason {
  PPK_REASON_NONE = 0,
  PPK_REASON_LENGTH = 1,
  PPK_REASON_SEGMENTS = 2,
  PPK_REASON_SLOT = 3,
  PPK_REASON_EPOCH = 4,
  PPK_REASON_OFFSET = 5,
  PPK_REASON_FLOW = 6
};

/* Match result record, 8 bytes */
struct ppk_result {
  uint32_t end_offset;
  uint16_t rule;
  uint16_t reserved;
};

#define PPK_CONTEXT_BYTES      1024u

#endif
