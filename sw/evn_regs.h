/* ============================================================================
 * evn_regs.h : register offsets, fields and memory formats
 * ============================================================================
 */

#ifndef EVN_REGS_H
#define EVN_REGS_H

#include <stdint.h>

/* ============================================================================
 * Control block
 * ============================================================================
 */
#define EVN_ID                     0x0000u
#define EVN_VERSION                0x0004u
#define EVN_CTRL                   0x0008u
#define EVN_STATUS                 0x000Cu
#define EVN_INT_STATUS             0x0010u
#define EVN_INT_ENABLE             0x0014u
#define EVN_ERROR                  0x0018u
#define EVN_BUILD                  0x001Cu

#define EVN_ID_VALUE               0x45564E31u
#define EVN_VERSION_VALUE          0x00010000u

/* CTRL, INIT_START, ABORT and CLEAR act once when written with 1 */
#define EVN_CTRL_ENABLE            (1u << 0)
#define EVN_CTRL_INIT_START        (1u << 1)
#define EVN_CTRL_ABORT             (1u << 2)
#define EVN_CTRL_CLEAR             (1u << 3)

/* STATUS */
#define EVN_STATUS_INIT_DONE       (1u << 0)
#define EVN_STATUS_BUSY            (1u << 1)
#define EVN_STATUS_HALTED          (1u << 2)
#define EVN_STATUS_ABORTING        (1u << 3)

/* INT_STATUS (write 1 to clear) and INT_ENABLE */
#define EVN_INT_JOB_DONE           (1u << 0)
#define EVN_INT_RING_ERROR         (1u << 1)
#define EVN_INT_DRAM_ERROR         (1u << 2)

/* ERROR, sticky, write 1 to clear */
#define EVN_ERROR_DESC_READ        (1u << 0)
#define EVN_ERROR_CQ_WRITE         (1u << 1)
#define EVN_ERROR_TAG              (1u << 2)
#define EVN_ERROR_LAG              (1u << 3)

/* BUILD */
#define EVN_BUILD_CHANNELS(v)      (((v) >> 0) & 0xFFu)
#define EVN_BUILD_BANKS(v)         (((v) >> 8) & 0xFFu)
#define EVN_BUILD_QUEUE_DEPTH(v)   (((v) >> 16) & 0xFFu)
#define EVN_BUILD_ROB_KBYTES(v)    (((v) >> 24) & 0xFFu)

/* ============================================================================
 * Descriptor ring and completion queue
 * ============================================================================
 */
#define EVN_RING_BASE_LO           0x0020u
#define EVN_RING_BASE_HI           0x0024u
#define EVN_RING_SIZE              0x0028u
#define EVN_RING_HEAD              0x002Cu
#define EVN_RING_TAIL              0x0030u
#define EVN_CQ_BASE_LO             0x0040u
#define EVN_CQ_BASE_HI             0x0044u
#define EVN_CQ_SIZE                0x0048u
#define EVN_CQ_HEAD                0x004Cu
#define EVN_CQ_TAIL                0x0050u

#define EVN_RING_BASE_LO_MASK      0xFFFFFFC0u
#define EVN_CQ_BASE_LO_MASK        0xFFFFFFE0u
#define EVN_RING_INDEX_MASK        0x0000FFFFu

/* ============================================================================
 * Address map masks
 * ============================================================================
 */
#define EVN_MASK_CH0               0x0100u
#define EVN_MASK_CH1               0x0104u
#define EVN_MASK_BG0               0x0108u
#define EVN_MASK_BG1               0x010Cu
#define EVN_MASK_BA0               0x0110u
#define EVN_MASK_BA1               0x0114u
#define EVN_MASK_ROW_BITS          0x0001FFFFu

/* ============================================================================
 * Refresh and scheduler settings
 * ============================================================================
 */
#define EVN_REF_CTRL               0x0200u
#define EVN_REF_IDLE               0x0204u
#define EVN_SCHED_AGE              0x0208u
#define EVN_SCHED_WMARK            0x020Cu
#define EVN_HIST_CTRL              0x0210u
#define EVN_REF_LIMITS             0x0214u

#define EVN_REF_CTRL_ENABLE        (1u << 0)
#define EVN_REF_CTRL_MODE(m)       (((uint32_t)(m) & 0x3u) << 1)
#define EVN_REF_CTRL_POSTPONE(n)   (((uint32_t)(n) & 0xFu) << 4)
#define EVN_REF_CTRL_PULLIN(n)     (((uint32_t)(n) & 0xFu) << 8)
#define EVN_REF_CTRL_FALLBACK(n)   (((uint32_t)(n) & 0x1Fu) << 12)
#define EVN_REF_CTRL_SR_REQUEST    (1u << 24)

#define EVN_REF_MODE_ALL_BANK      0u
#define EVN_REF_MODE_PER_BANK      1u
#define EVN_REF_MODE_ROUND_ROBIN   2u

/* Fields of REF_LIMITS, read from a register value */
#define EVN_REF_LIMITS_POSTPONE(v) (((uint32_t)(v) >> 4) & 0xFu)
#define EVN_REF_LIMITS_PULLIN(v)   (((uint32_t)(v) >> 8) & 0xFu)
#define EVN_REF_LIMITS_FALLBACK(v) (((uint32_t)(v) >> 12) & 0x1Fu)

#define EVN_REF_IDLE_PD(n)         ((uint32_t)(n) & 0xFFFFu)
#define EVN_REF_IDLE_SR(n)         (((uint32_t)(n) & 0xFFFFu) << 16)

#define EVN_SCHED_AGE_CAP(n)       ((uint32_t)(n) & 0xFFFFu)
#define EVN_SCHED_WMARK_HIGH(n)    ((uint32_t)(n) & 0x7Fu)
#define EVN_SCHED_WMARK_LOW(n)     (((uint32_t)(n) & 0x7Fu) << 8)
#define EVN_HIST_CTRL_WIDTH(n)     ((uint32_t)(n) & 0xFu)

/* Reset values */
#define EVN_REF_CTRL_RESET         0x00004881u
#define EVN_REF_LIMITS_RESET       0x00004880u
#define EVN_SCHED_AGE_RESET        256u
#define EVN_SCHED_WMARK_RESET      0x00001030u
#define EVN_HIST_CTRL_RESET        4u

/* ============================================================================
 * Timing table, values in device clocks
 * ============================================================================
 */
#define EVN_TIMING(i)              (0x0400u + 4u * (uint32_t)(i))
#define EVN_TIMING_VALUE(n)        ((uint32_t)(n) & 0xFFFFu)

enum evn_timing {
  EVN_T_RCD      = 0,
  EVN_T_RP       = 1,
  EVN_T_RAS      = 2,
  EVN_T_RC       = 3,
  EVN_T_RTP      = 4,
  EVN_T_WR       = 5,
  EVN_T_RRD      = 6,
  EVN_T_FAW      = 7,
  EVN_T_CCD_S    = 8,
  EVN_T_CCD_L    = 9,
  EVN_T_WTR_S    = 10,
  EVN_T_WTR_L    = 11,
  EVN_T_RTW      = 12,
  EVN_T_RFCAB    = 13,
  EVN_T_RFCPB    = 14,
  EVN_T_PBR2PBR  = 15,
  EVN_T_RPAB     = 16,
  EVN_T_XP       = 17,
  EVN_T_XSR      = 18,
  EVN_T_CKE      = 19,
  EVN_T_SR       = 20,
  EVN_T_MRW      = 21,
  EVN_T_REFI     = 22,
  EVN_TIMING_COUNT = 23
};

/* ============================================================================
 * Init sequence
 * ============================================================================
 */
#define EVN_INIT_WORD0(i)          (0x0800u + 8u * (uint32_t)(i))
#define EVN_INIT_WORD1(i)          (0x0804u + 8u * (uint32_t)(i))
#define EVN_INIT_LEN               0x0900u
#define EVN_INIT_DEPTH             32u

#define EVN_INIT_CMD(c)            ((uint32_t)(c) & 0xFu)
#define EVN_INIT_BG(g)             (((uint32_t)(g) & 0x3u) << 4)
#define EVN_INIT_BA(b)             (((uint32_t)(b) & 0x3u) << 6)
#define EVN_INIT_COL(c)            (((uint32_t)(c) & 0x3Fu) << 8)
#define EVN_INIT_DELAY(d)          (((uint32_t)(d) & 0xFFFFu) << 16)
#define EVN_INIT_ROW(r)            ((uint32_t)(r) & 0x1FFFFu)
#define EVN_INIT_LEN_ENTRIES(n)    ((uint32_t)(n) & 0x3Fu)

enum evn_cmd {
  EVN_CMD_NOP   = 0x0,
  EVN_CMD_ACT   = 0x1,
  EVN_CMD_RD    = 0x2,
  EVN_CMD_WR    = 0x3,
  EVN_CMD_PRE   = 0x4,
  EVN_CMD_PREAB = 0x5,
  EVN_CMD_REFAB = 0x6,
  EVN_CMD_REFPB = 0x7,
  EVN_CMD_SRE   = 0x8,
  EVN_CMD_SRX   = 0x9,
  EVN_CMD_PDE   = 0xA,
  EVN_CMD_PDX   = 0xB,
  EVN_CMD_MRW   = 0xC,
  EVN_CMD_RESET = 0xD
};

/* MRW carries its mode register address in row bits 15:8 and the operand in 7:0 */
#define EVN_INIT_MRW_ROW(ma, op)   ((((uint32_t)(ma) & 0xFFu) << 8) | ((uint32_t)(op) & 0xFFu))

/* ============================================================================
 * Table descriptors
 * ============================================================================
 */
#define EVN_TABLE_COUNT            64u
#define EVN_TABLE_BASE_LO(t)       (0x1000u + 16u * (uint32_t)(t))
#define EVN_TABLE_BASE_HI(t)       (0x1004u + 16u * (uint32_t)(t))
#define EVN_TABLE_ROWS(t)          (0x1008u + 16u * (uint32_t)(t))
#define EVN_TABLE_GEOM(t)          (0x100Cu + 16u * (uint32_t)(t))

#define EVN_TABLE_BASE_LO_MASK     0xFFFFFFE0u
#define EVN_TABLE_BASE_HI_MASK     0x00000003u
#define EVN_TABLE_GEOM_DIM(d)      ((uint32_t)(d) & 0x3FFu)
#define EVN_TABLE_GEOM_STRIDE(s)   (((uint32_t)(s) & 0x3FFu) << 16)
#define EVN_TABLE_GEOM_ECC         (1u << 31)

#define EVN_DIM_MIN                32u
#define EVN_DIM_STEP               32u
#define EVN_DIM_MAX                512u

/* Bursts of 32 bytes taken by one row record of dimension d */
#define EVN_RECORD_BURSTS(d)       ((4u + (uint32_t)(d) / 2u + 31u) / 32u)

/* Bursts taken by an ECC row record, 28 record bytes to a burst */
#define EVN_ECC_RECORD_BURSTS(d)   ((4u + (uint32_t)(d) / 2u + 27u) / 28u)

/* Hsiao (64,56) check bit j covers data bit i when bit j of the i-th byte of
 * weight three (in increasing order) is set */
#define EVN_ECC_WORD_DATA_BYTES    7u

/* ============================================================================
 * Counters
 * ============================================================================
 */
#define EVN_CYCLES_LO              0x2000u
#define EVN_CYCLES_HI              0x2004u
#define EVN_ECC_CORRECTED          0x2008u
#define EVN_ECC_UNCORRECTED        0x200Cu
#define EVN_CHAN(c)                (0x2100u + 0x100u * (uint32_t)(c))
#define EVN_CHAN_BURSTS(c)         (EVN_CHAN(c) + 0x00u)
#define EVN_CHAN_POSTPONED(c)      (EVN_CHAN(c) + 0x04u)
#define EVN_CHAN_FORCED(c)         (EVN_CHAN(c) + 0x08u)
#define EVN_CHAN_REFAB(c)          (EVN_CHAN(c) + 0x0Cu)
#define EVN_CHAN_REFPB(c)          (EVN_CHAN(c) + 0x10u)
#define EVN_CHAN_TAG_ERRORS(c)     (EVN_CHAN(c) + 0x14u)
#define EVN_CHAN_MAX_OWED(c, b)    (EVN_CHAN(c) + 0x40u + 4u * (uint32_t)(b))
#define EVN_CHAN_HIST(c, i)        (EVN_CHAN(c) + 0x80u + 4u * (uint32_t)(i))
#define EVN_HIST_BINS              16u

/* ============================================================================
 * Job descriptor, 64 bytes at RING_BASE + 64 * entry
 * ============================================================================
 */
#define EVN_JOB_TABLE(t)           ((uint32_t)(t) & 0x3Fu)
#define EVN_JOB_WEIGHTED           (1u << 8)
#define EVN_JOB_ABORT_POLICY       (1u << 9)
#define EVN_JOB_FENCE              (1u << 10)

struct evn_job_desc {
  uint32_t ctrl;
  uint32_t bags;
  uint64_t offsets;
  uint64_t indices;
  uint64_t weights;
  uint64_t output;
  uint32_t tag;
  uint32_t reserved[5];
};

/* ============================================================================
 * Completion record, 32 bytes at CQ_BASE + 32 * entry
 * ============================================================================
 */
#define EVN_CPL_STATUS_CODE(v)     ((v) & 0xFu)
#define EVN_CPL_SKIPPED            (1u << 8)
#define EVN_CPL_VECTOR_WRITE_ERROR (1u << 9)
#define EVN_CPL_ECC_SKIPPED        (1u << 10)
#define EVN_CPL_NO_POSITION        0xFFFFFFFFu

enum evn_cpl_status {
  EVN_ST_OK          = 0,
  EVN_ST_ABORT_INDEX = 1,
  EVN_ST_ABORT_READ  = 2,
  EVN_ST_ABORT_BAG   = 3,
  EVN_ST_DESC_ERROR  = 4,
  EVN_ST_HOST_ABORT  = 5,
  EVN_ST_ABORT_ECC   = 6
};

struct evn_completion {
  uint32_t status;
  uint32_t tag;
  uint32_t bags;
  uint32_t first_skip;
  uint32_t skips;
  uint32_t abort_pos;
  uint32_t ring_index;
  uint32_t reserved;
};

#endif /* EVN_REGS_H */
