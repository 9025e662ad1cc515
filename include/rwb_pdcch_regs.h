#ifndef RWB_PDCCH_REGS_H
#define RWB_PDCCH_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define RWB_REG_ID                 0x000u
#define RWB_REG_CTRL               0x004u
#define RWB_REG_STATUS             0x008u
#define RWB_REG_RING_BASE_LO       0x010u
#define RWB_REG_RING_BASE_HI       0x014u
#define RWB_REG_RING_SIZE          0x018u
#define RWB_REG_RING_HEAD          0x01Cu
#define RWB_REG_RING_TAIL          0x020u
#define RWB_REG_IRQ_STATUS         0x024u
#define RWB_REG_IRQ_ENABLE         0x028u
#define RWB_REG_STREAM_TIMEOUT     0x02Cu
#define RWB_REG_ERROR              0x030u
#define RWB_REG_CNT_JOBS           0x040u
#define RWB_REG_CNT_RECORDS        0x044u
#define RWB_REG_CNT_PASSES         0x048u
#define RWB_REG_CNT_MALFORMED      0x04Cu
#define RWB_REG_CNT_STREAM_ERRORS  0x050u
#define RWB_REG_CNT_OSD_ATTEMPTS   0x054u
#define RWB_REG_CNT_OSD_PASSES     0x058u
#define RWB_REG_CNT_ESCALATIONS    0x05Cu
#define RWB_REG_CNT_REJECTIONS     0x060u

/* OSD acceptance table, one threshold and one floor per code class */
#define RWB_OSD_CLASSES            10u
#define RWB_REG_OSD_THRESHOLD(c)   (0x080u + 8u * (uint32_t)(c))
#define RWB_REG_OSD_FLOOR(c)       (0x084u + 8u * (uint32_t)(c))

/* Escalation thresholds, one per code class */
#define RWB_REG_ESC_THRESHOLD(c)   (0x100u + 4u * (uint32_t)(c))

/* Rejection thresholds, one per rejection class */
#define RWB_REJECT_CLASSES         20u
#define RWB_REG_REJECT_THRESHOLD(r) (0x140u + 4u * (uint32_t)(r))

#define RWB_REG_PBCH_FLOOR         0x190u

#define RWB_ID_VALUE               0x52574231u

/* REGISTER FIELDS */
#define RWB_CTRL_ENABLE            (1u << 0)
#define RWB_CTRL_ABORT             (1u << 1)

#define RWB_STATUS_IDLE            (1u << 0)
#define RWB_STATUS_HALTED          (1u << 1)
#define RWB_STATUS_JOBS_HELD_SHIFT 2
#define RWB_STATUS_JOBS_HELD_MASK  (0x3u << RWB_STATUS_JOBS_HELD_SHIFT)

#define RWB_RING_BASE_LO_MASK      0xFFFFFF00u
#define RWB_RING_SIZE_MASK         0xFu
#define RWB_RING_INDEX_MASK        0xFFFFu
#define RWB_DESC_BYTES             256u

/* IRQ_STATUS is write 1 to clear, and IRQ_ENABLE has the same bits. */
#define RWB_IRQ_JOB_DONE           (1u << 0)
#define RWB_IRQ_ERROR              (1u << 1)
#define RWB_IRQ_STREAM             (1u << 2)
#define RWB_IRQ_MALFORMED          (1u << 3)
#define RWB_IRQ_ALL                0xFu

#define RWB_STREAM_TIMEOUT_MASK    0x00FFFFFFu
#define RWB_OSD_THRESHOLD_MASK     0x0000FFFFu
#define RWB_OSD_FLOOR_MASK         0x000FFFFFu
#define RWB_ESC_THRESHOLD_MASK     0x0000FFFFu
#define RWB_PBCH_FLOOR_MASK        0x0000FFFFu
#define RWB_PBCH_FLOOR_RESET       3123u

/* A decode is rejected when offset * 2^22 > S * (BASE * 2^6 + SLOPE * F_j). BASE is unsigned
   0.16 and SLOPE unsigned 0.22, and a BASE of all ones turns the test off for its class. */
#define RWB_REJECT_BASE_SHIFT      0
#define RWB_REJECT_BASE_MASK       (0xFFFFu << RWB_REJECT_BASE_SHIFT)
#define RWB_REJECT_SLOPE_SHIFT     16
#define RWB_REJECT_SLOPE_MASK      (0xFFFFu << RWB_REJECT_SLOPE_SHIFT)
#define RWB_REJECT_BASE_FRACTION_BITS  16
#define RWB_REJECT_SLOPE_FRACTION_BITS 22
#define RWB_REJECT_BASE_OFF        0xFFFFu

static inline uint32_t rwb_reject_threshold(uint32_t base, uint32_t slope)
{
  return ((base << RWB_REJECT_BASE_SHIFT) & RWB_REJECT_BASE_MASK) |
         ((slope << RWB_REJECT_SLOPE_SHIFT) & RWB_REJECT_SLOPE_MASK);
}

/* Class of a code of AL = 2^al_log2 and payload size a, for a <= 56 */
#define RWB_OSD_CLASS(al_log2, a)  (2u * (uint32_t)(al_log2) + ((uint32_t)(a) > 40u ? 1u : 0u))

/* Reset values by class, the recommended settings of the last OSD target run, as an initializer
   of struct rwb_osd_accept[RWB_OSD_CLASSES] */
struct rwb_osd_accept {
  uint16_t threshold;
  uint32_t floor;
};

#define RWB_OSD_ACCEPT_RESET { \
  {3776u, 128u}, /* AL1, A <= 40 */ \
  {1344u, 128u}, /* AL1, A > 40 */ \
  {11264u, 128u}, /* AL2 */ \
  {8576u, 128u}, \
  {18048u, 128u}, /* AL4 */ \
  {16128u, 128u}, \
  {19136u, 128u}, /* AL8 */ \
  {17344u, 128u}, \
  {19456u, 128u}, /* AL16 */ \
  {17792u, 128u} \
}

/* Reset values by class, the recommended settings of the last escalation threshold run, as an
   initializer of uint16_t[RWB_OSD_CLASSES]. The RTL package (EscThresholdReset) and the model
   (ESC_THRESHOLD_RESET) hold the same table, and a new run changes all three. */
#define RWB_ESC_THRESHOLD_RESET { \
  155u, 66u, /* AL1 */ \
  448u, 308u, /* AL2 */ \
  1128u, 923u, /* AL4 */ \
  1826u, 1557u, /* AL8 */ \
  2654u, 2300u /* AL16 */ \
}

/* Rejection class of a code of AL = 2^al_log2 and payload size a, from the bands 12 to 24,
   25 to 40, 41 to 72 and 73 to 140 of max(a, 12) */
#define RWB_REJECT_BAND(a) \
  ((uint32_t)(a) > 72u ? 3u : (uint32_t)(a) > 40u ? 2u : (uint32_t)(a) > 24u ? 1u : 0u)
#define RWB_REJECT_CLASS(al_log2, a) (4u * (uint32_t)(al_log2) + RWB_REJECT_BAND(a))

/* Reset values by class, the recommended settings of the last rejection threshold run, as an
   initializer of struct rwb_reject_threshold[RWB_REJECT_CLASSES]. The RTL package
   (RejectThresholdReset) and the model hold the same table, and a new run changes all three. */
struct rwb_reject_threshold {
  uint16_t base;
  uint16_t slope;
};

#define RWB_REJECT_THRESHOLD_RESET { \
  {3988u, 8226u}, {933u, 6500u}, {1356u, 4058u}, {269u, 4058u}, /* AL1 */ \
  {242u, 11713u}, {2638u, 6500u}, {3449u, 4058u}, {1378u, 2533u}, /* AL2 */ \
  {3496u, 3607u}, {5002u, 2850u}, {3544u, 2850u}, {3525u, 2252u}, /* AL4 */ \
  {253u, 2252u}, {737u, 2002u}, {1319u, 1779u}, {5929u, 780u}, /* AL8 */ \
  {741u, 1581u}, {1203u, 1406u}, {8034u, 304u}, {3924u, 693u} /* AL16 */ \
}

#define RWB_ERROR_CODE_SHIFT       0
#define RWB_ERROR_CODE_MASK        (0xFu << RWB_ERROR_CODE_SHIFT)
#define RWB_ERROR_INDEX_SHIFT      16
#define RWB_ERROR_INDEX_MASK       (0xFFFFu << RWB_ERROR_INDEX_SHIFT)

enum rwb_engine_error {
  RWB_ENGINE_ERROR_NONE = 0,
  RWB_ENGINE_ERROR_DESC_READ = 1,
  RWB_ENGINE_ERROR_STATUS_ADDR = 2,
  RWB_ENGINE_ERROR_WRITE = 3
};

/* LIMITS */
#define RWB_MAX_CAND               48u
#define RWB_MAX_RNTI               8u
#define RWB_MAX_CCE                128u
#define RWB_MAX_DCI_SIZE           140u
#define RWB_MAX_AL_LOG2            4u
#define RWB_RECORD_ALIGN           32u

/* DESCRIPTOR
 * Memory is little-endian, so these layouts hold on a little-endian host. */
struct rwb_desc_header {
  uint32_t word0;          /* job_tag, num_cce, num_cand */
  uint32_t word1;          /* num_rnti, osd_enable, dup_enable, adaptive, early_reject, pbch,
                              osd_rnti_mask */
  uint32_t cycle_budget;
  uint32_t word3;          /* occasion */
  uint64_t result_addr;
  uint64_t status_addr;
  uint16_t rnti[8];
  uint32_t reserved12[4];
};

struct rwb_desc {
  struct rwb_desc_header header;
  uint32_t cand[48];
};

#define RWB_DESC_JOB_TAG_SHIFT         0
#define RWB_DESC_JOB_TAG_MASK          (0xFFFFu << RWB_DESC_JOB_TAG_SHIFT)
#define RWB_DESC_NUM_CCE_SHIFT         16
#define RWB_DESC_NUM_CCE_MASK          (0xFFu << RWB_DESC_NUM_CCE_SHIFT)
#define RWB_DESC_NUM_CAND_SHIFT        24
#define RWB_DESC_NUM_CAND_MASK         (0xFFu << RWB_DESC_NUM_CAND_SHIFT)

#define RWB_DESC_NUM_RNTI_SHIFT        0
#define RWB_DESC_NUM_RNTI_MASK         (0xFu << RWB_DESC_NUM_RNTI_SHIFT)
#define RWB_DESC_OSD_ENABLE            (1u << 8)
#define RWB_DESC_DUP_ENABLE            (1u << 9)
#define RWB_DESC_ADAPTIVE              (1u << 10)
#define RWB_DESC_EARLY_REJECT          (1u << 11)
#define RWB_DESC_PBCH                  (1u << 12)
#define RWB_DESC_OSD_RNTI_MASK_SHIFT   16
#define RWB_DESC_OSD_RNTI_MASK_MASK    (0xFFu << RWB_DESC_OSD_RNTI_MASK_SHIFT)

#define RWB_DESC_OCCASION_SHIFT        0
#define RWB_DESC_OCCASION_MASK         (0xFFu << RWB_DESC_OCCASION_SHIFT)

#define RWB_CAND_FIRST_CCE_SHIFT       0
#define RWB_CAND_FIRST_CCE_MASK        (0xFFu << RWB_CAND_FIRST_CCE_SHIFT)
#define RWB_CAND_AL_LOG2_SHIFT         8
#define RWB_CAND_AL_LOG2_MASK          (0x7u << RWB_CAND_AL_LOG2_SHIFT)
#define RWB_CAND_DCI_SIZE_SHIFT        16
#define RWB_CAND_DCI_SIZE_MASK         (0xFFu << RWB_CAND_DCI_SIZE_SHIFT)
#define RWB_CAND_RNTI_MASK_SHIFT       24
#define RWB_CAND_RNTI_MASK_MASK        (0xFFu << RWB_CAND_RNTI_MASK_SHIFT)

/* PBCH block entry of a job with RWB_DESC_PBCH */
#define RWB_PBCH_FIRST_SLOT_SHIFT      0
#define RWB_PBCH_FIRST_SLOT_MASK       (0xFFu << RWB_PBCH_FIRST_SLOT_SHIFT)
#define RWB_PBCH_CELL_ID_SHIFT         16
#define RWB_PBCH_CELL_ID_MASK          (0x3FFu << RWB_PBCH_CELL_ID_SHIFT)
#define RWB_PBCH_LMAX64                (1u << 31)
#define RWB_PBCH_MAX_CELL_ID           1007u
#define RWB_PBCH_SLOTS                 8u

static inline uint32_t rwb_desc_word0(uint32_t job_tag, uint32_t num_cce, uint32_t num_cand)
{
  return ((job_tag << RWB_DESC_JOB_TAG_SHIFT) & RWB_DESC_JOB_TAG_MASK) |
         ((num_cce << RWB_DESC_NUM_CCE_SHIFT) & RWB_DESC_NUM_CCE_MASK) |
         ((num_cand << RWB_DESC_NUM_CAND_SHIFT) & RWB_DESC_NUM_CAND_MASK);
}

static inline uint32_t rwb_cand_entry(uint32_t first_cce, uint32_t al_log2, uint32_t dci_size,
                                      uint32_t rnti_mask)
{
  return ((first_cce << RWB_CAND_FIRST_CCE_SHIFT) & RWB_CAND_FIRST_CCE_MASK) |
         ((al_log2 << RWB_CAND_AL_LOG2_SHIFT) & RWB_CAND_AL_LOG2_MASK) |
         ((dci_size << RWB_CAND_DCI_SIZE_SHIFT) & RWB_CAND_DCI_SIZE_MASK) |
         ((rnti_mask << RWB_CAND_RNTI_MASK_SHIFT) & RWB_CAND_RNTI_MASK_MASK);
}

static inline uint32_t rwb_pbch_entry(uint32_t first_slot, uint32_t cell_id, uint32_t lmax64)
{
  return ((first_slot << RWB_PBCH_FIRST_SLOT_SHIFT) & RWB_PBCH_FIRST_SLOT_MASK) |
         ((cell_id << RWB_PBCH_CELL_ID_SHIFT) & RWB_PBCH_CELL_ID_MASK) |
         (lmax64 ? RWB_PBCH_LMAX64 : 0u);
}

/* CHECK CODES
 * Header faults make the job MALFORMED, candidate faults give that candidate an INVALID record. */
enum rwb_check_code {
  RWB_CHECK_NONE = 0x00,
  RWB_CHECK_CAND_COUNT = 0x01,
  RWB_CHECK_RNTI_COUNT = 0x02,
  RWB_CHECK_CCE_COUNT = 0x03,
  RWB_CHECK_RESULT_ALIGN = 0x04,
  RWB_CHECK_LEVEL = 0x10,
  RWB_CHECK_SIZE = 0x11,
  RWB_CHECK_CCE_RANGE = 0x12,
  RWB_CHECK_RNTI_MASK = 0x13,
  RWB_CHECK_K_OVER_E = 0x14,
  RWB_CHECK_FIFTH_SIZE = 0x15,
  RWB_CHECK_CELL_ID = 0x16,
  RWB_CHECK_PBCH_REPEAT = 0x17
};

#define RWB_NO_CANDIDATE               0xFFu

/* RESULT RECORD */
struct rwb_result_record {
  uint32_t payload[5];     /* DCI bit a_j at word j/32, bit j%32 */
  uint32_t word5;          /* outcome, flags, RNTI index and value */
  uint32_t word6;          /* metric, confidence */
  uint32_t word7;          /* kept index, check code, dci_size, al_log2 */
};

#define RWB_REC_OUTCOME_SHIFT          0
#define RWB_REC_OUTCOME_MASK           (0xFu << RWB_REC_OUTCOME_SHIFT)
#define RWB_REC_OSD                    (1u << 4)
#define RWB_REC_DUPLICATE              (1u << 5)
#define RWB_REC_MULTIPLE_MATCH         (1u << 6)
#define RWB_REC_OSD_SKIPPED            (1u << 7)
#define RWB_REC_RNTI_INDEX_SHIFT       8
#define RWB_REC_RNTI_INDEX_MASK        (0x7u << RWB_REC_RNTI_INDEX_SHIFT)
#define RWB_REC_TWO_PATH               (1u << 11)
#define RWB_REC_ESCALATED              (1u << 12)
#define RWB_REC_REJECTED               (1u << 13)
#define RWB_REC_RNTI_VALUE_SHIFT       16
#define RWB_REC_RNTI_VALUE_MASK        (0xFFFFu << RWB_REC_RNTI_VALUE_SHIFT)

#define RWB_REC_METRIC_SHIFT           0
#define RWB_REC_METRIC_MASK            (0xFFFFu << RWB_REC_METRIC_SHIFT)
#define RWB_REC_CONFIDENCE_SHIFT       16
#define RWB_REC_CONFIDENCE_MASK        (0xFFFu << RWB_REC_CONFIDENCE_SHIFT)

#define RWB_REC_KEPT_INDEX_SHIFT       0
#define RWB_REC_KEPT_INDEX_MASK        (0x3Fu << RWB_REC_KEPT_INDEX_SHIFT)
#define RWB_REC_CHECK_CODE_SHIFT       8
#define RWB_REC_CHECK_CODE_MASK        (0xFFu << RWB_REC_CHECK_CODE_SHIFT)
#define RWB_REC_DCI_SIZE_SHIFT         16
#define RWB_REC_DCI_SIZE_MASK          (0xFFu << RWB_REC_DCI_SIZE_SHIFT)
#define RWB_REC_AL_LOG2_SHIFT          24
#define RWB_REC_AL_LOG2_MASK           (0x7u << RWB_REC_AL_LOG2_SHIFT)

enum rwb_outcome {
  RWB_OUTCOME_FAIL = 0,
  RWB_OUTCOME_PASS = 1,
  RWB_OUTCOME_INVALID = 2,
  RWB_OUTCOME_UNDERRUN = 3,
  RWB_OUTCOME_ABORTED = 4
};

/* STATUS RECORD */
struct rwb_status_record {
  uint32_t word0;          /* job_tag, completion, stream flags, write error */
  uint32_t word1;          /* check code and index, num_cand, CCEs arrived */
  uint32_t word2;          /* passes, OSD attempts, OSD passes, duplicates */
  uint32_t cycles;
  uint32_t word4;          /* ring index, escalations, rejections */
  uint32_t reserved5[3];
};

#define RWB_STS_JOB_TAG_SHIFT          0
#define RWB_STS_JOB_TAG_MASK           (0xFFFFu << RWB_STS_JOB_TAG_SHIFT)
#define RWB_STS_COMPLETION_SHIFT       16
#define RWB_STS_COMPLETION_MASK        (0x7u << RWB_STS_COMPLETION_SHIFT)
#define RWB_STS_UNDERRUN               (1u << 24)
#define RWB_STS_TIMEOUT                (1u << 25)
#define RWB_STS_OVERRUN                (1u << 26)
#define RWB_STS_SYNC                   (1u << 27)
#define RWB_STS_WRITE_ERROR            (1u << 28)

#define RWB_STS_CHECK_CODE_SHIFT       0
#define RWB_STS_CHECK_CODE_MASK        (0xFFu << RWB_STS_CHECK_CODE_SHIFT)
#define RWB_STS_CHECK_INDEX_SHIFT      8
#define RWB_STS_CHECK_INDEX_MASK       (0xFFu << RWB_STS_CHECK_INDEX_SHIFT)
#define RWB_STS_NUM_CAND_SHIFT         16
#define RWB_STS_NUM_CAND_MASK          (0xFFu << RWB_STS_NUM_CAND_SHIFT)
#define RWB_STS_CCE_ARRIVED_SHIFT      24
#define RWB_STS_CCE_ARRIVED_MASK       (0xFFu << RWB_STS_CCE_ARRIVED_SHIFT)

#define RWB_STS_PASSES_SHIFT           0
#define RWB_STS_PASSES_MASK            (0xFFu << RWB_STS_PASSES_SHIFT)
#define RWB_STS_OSD_ATTEMPTS_SHIFT     8
#define RWB_STS_OSD_ATTEMPTS_MASK      (0xFFu << RWB_STS_OSD_ATTEMPTS_SHIFT)
#define RWB_STS_OSD_PASSES_SHIFT       16
#define RWB_STS_OSD_PASSES_MASK        (0xFFu << RWB_STS_OSD_PASSES_SHIFT)
#define RWB_STS_DUPLICATES_SHIFT       24
#define RWB_STS_DUPLICATES_MASK        (0xFFu << RWB_STS_DUPLICATES_SHIFT)

#define RWB_STS_RING_INDEX_SHIFT       0
#define RWB_STS_RING_INDEX_MASK        (0xFFFFu << RWB_STS_RING_INDEX_SHIFT)
#define RWB_STS_ESCALATIONS_SHIFT      16
#define RWB_STS_ESCALATIONS_MASK       (0xFFu << RWB_STS_ESCALATIONS_SHIFT)
#define RWB_STS_REJECTIONS_SHIFT       24
#define RWB_STS_REJECTIONS_MASK        (0xFFu << RWB_STS_REJECTIONS_SHIFT)

enum rwb_completion {
  RWB_COMPLETION_OK = 0,
  RWB_COMPLETION_MALFORMED = 1,
  RWB_COMPLETION_ABORTED = 2
};

/* LAYOUT CHECKS
 * An array of negative size stops the build if a layout is not the size in memory. */
typedef char rwb_desc_header_size_check[(sizeof(struct rwb_desc_header) == 64u) ? 1 : -1];
typedef char rwb_desc_size_check[(sizeof(struct rwb_desc) == RWB_DESC_BYTES) ? 1 : -1];
typedef char rwb_result_size_check[(sizeof(struct rwb_result_record) == 32u) ? 1 : -1];
typedef char rwb_status_size_check[(sizeof(struct rwb_status_record) == 32u) ? 1 : -1];

#endif
