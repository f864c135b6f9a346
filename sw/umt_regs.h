#ifndef UMT_REGS_H
#define UMT_REGS_H

#include <stdint.h>

/* register offsets */
#define UMT_ID                  0x000u
#define UMT_BUILD               0x004u
#define UMT_CTRL                0x008u
#define UMT_SLOT                0x00Cu
#define UMT_COMMIT              0x010u
#define UMT_CORESET_COMMIT      0x014u
#define UMT_TABLE_STATUS        0x018u
#define UMT_ERR_STATUS          0x020u
#define UMT_ERR_FIRST           0x024u
#define UMT_ABORT_COUNT         0x028u
#define UMT_OVERRUN_COUNT       0x02Cu
#define UMT_IRQ_STATUS          0x030u
#define UMT_IRQ_ENABLE          0x034u
#define UMT_SCREEN_THRESH       0x040u
#define UMT_SCREEN_QUALITY      0x044u
#define UMT_RING_BASE_LO        0x050u
#define UMT_RING_BASE_HI        0x054u
#define UMT_RING_SIZE           0x058u
#define UMT_RING_WR_IDX         0x05Cu
#define UMT_RING_RD_IDX         0x060u
#define UMT_RING_IRQ_FILL       0x064u
#define UMT_RING_ERR_IDX        0x068u
#define UMT_RING_ISSUE_IDX      0x06Cu

/* table windows */
#define UMT_CORESET_CFG0(c)     (0x800u + 16u * (uint32_t)(c))
#define UMT_CORESET_CFG1(c)     (0x804u + 16u * (uint32_t)(c))
#define UMT_DESC0(d)            (0x1000u + 16u * (uint32_t)(d))
#define UMT_DESC1(d)            (0x1004u + 16u * (uint32_t)(d))
#define UMT_DESC2(d)            (0x1008u + 16u * (uint32_t)(d))
#define UMT_DESC3(d)            (0x100Cu + 16u * (uint32_t)(d))
#define UMT_CAND(i)             (0x2000u + 4u * (uint32_t)(i))
#define UMT_RNTI(r)             (0x3000u + 4u * (uint32_t)(r))
#define UMT_RNTI_SET(s)         (0x3040u + 4u * (uint32_t)(s))

#define UMT_ID_VALUE            0x554D5401u
#define UMT_NUM_RNTI            16u
#define UMT_NUM_RNTI_SETS       16u

/* field access */
#define UMT_FIELD_MASK(name)    (((1u << name##_WIDTH) - 1u) << name##_SHIFT)
#define UMT_FIELD_GET(name, v)  (((uint32_t)(v) >> name##_SHIFT) & ((1u << name##_WIDTH) - 1u))
#define UMT_FIELD_PUT(name, v)  (((uint32_t)(v) << name##_SHIFT) & UMT_FIELD_MASK(name))

/* BUILD */
#define UMT_BUILD_ENGINES_SHIFT         0
#define UMT_BUILD_ENGINES_WIDTH         3
#define UMT_BUILD_CELLS_HALF_SHIFT      4
#define UMT_BUILD_CELLS_HALF_WIDTH      4
#define UMT_BUILD_PES_SHIFT             8
#define UMT_BUILD_PES_WIDTH             8
#define UMT_BUILD_DESCS_SHIFT           16
#define UMT_BUILD_DESCS_WIDTH           8
#define UMT_BUILD_CANDS_QUARTER_SHIFT   24
#define UMT_BUILD_CANDS_QUARTER_WIDTH   8

/* CTRL */
#define UMT_CTRL_ENABLE_SHIFT           0
#define UMT_CTRL_ENABLE_WIDTH           1
#define UMT_CTRL_DTX_EN_SHIFT           1
#define UMT_CTRL_DTX_EN_WIDTH           1

/* SLOT, COMMIT and CORESET_COMMIT */
#define UMT_SLOT_COUNT_SHIFT            0
#define UMT_SLOT_COUNT_WIDTH            16
#define UMT_COMMIT_SLOT_SHIFT           0
#define UMT_COMMIT_SLOT_WIDTH           16
#define UMT_COMMIT_ARMED_SHIFT          31
#define UMT_COMMIT_ARMED_WIDTH          1

/* TABLE_STATUS */
#define UMT_TABLE_STATUS_ARMED_SHIFT            0
#define UMT_TABLE_STATUS_ARMED_WIDTH            1
#define UMT_TABLE_STATUS_PENDING_SHIFT          1
#define UMT_TABLE_STATUS_PENDING_WIDTH          1
#define UMT_TABLE_STATUS_CORESET_ARMED_SHIFT    2
#define UMT_TABLE_STATUS_CORESET_ARMED_WIDTH    1
#define UMT_TABLE_STATUS_ACTIVE_SHIFT           3
#define UMT_TABLE_STATUS_ACTIVE_WIDTH           1
#define UMT_TABLE_STATUS_BUSY_SHIFT             4
#define UMT_TABLE_STATUS_BUSY_WIDTH             1
#define UMT_TABLE_STATUS_PENDING_SLOT_SHIFT     16
#define UMT_TABLE_STATUS_PENDING_SLOT_WIDTH     16

/* error codes, one ERR_STATUS bit each */
#define UMT_ERR_TABLE_WR_ARMED          0u
#define UMT_ERR_LATE_COMMIT             1u
#define UMT_ERR_CORESET_COMMIT          2u
#define UMT_ERR_CORESET_WR_ARMED        3u
#define UMT_ERR_STREAM_RANGE            4u
#define UMT_ERR_STREAM_OPEN_AT_TICK     5u
#define UMT_ERR_STREAM_FRAMING          6u
#define UMT_ERR_DESC_INVALID            7u
#define UMT_ERR_LIST_FULL               8u
#define UMT_ERR_ENUM_BUDGET             9u
#define UMT_ERR_AXI_WRITE               10u
#define UMT_ERR_OVERRUN                 11u
#define UMT_ERR_ENUM_DEADLINE           12u
#define UMT_ERR_CELL_OVERLAP            13u
#define UMT_NUM_ERR                     14u
#define UMT_ERR_BIT(code)               (1u << (code))

/* ERR_FIRST */
#define UMT_ERR_FIRST_CODE_SHIFT        0
#define UMT_ERR_FIRST_CODE_WIDTH        4
#define UMT_ERR_FIRST_VALID_SHIFT       8
#define UMT_ERR_FIRST_VALID_WIDTH       1
#define UMT_ERR_FIRST_SLOT_SHIFT        16
#define UMT_ERR_FIRST_SLOT_WIDTH        16

/* IRQ_STATUS and IRQ_ENABLE */
#define UMT_IRQ_SLOT_END_SHIFT          0
#define UMT_IRQ_SLOT_END_WIDTH          1
#define UMT_IRQ_RING_FILL_SHIFT         1
#define UMT_IRQ_RING_FILL_WIDTH         1
#define UMT_IRQ_ERROR_SHIFT             2
#define UMT_IRQ_ERROR_WIDTH             1

/* SCREEN_THRESH and SCREEN_QUALITY */
#define UMT_SCREEN_THRESH_SHIFT         0
#define UMT_SCREEN_THRESH_WIDTH         12
#define UMT_SCREEN_MIN_MEAN_SHIFT       0
#define UMT_SCREEN_MIN_MEAN_WIDTH       8
#define UMT_SCREEN_ZERO_MAX_SHIFT       8
#define UMT_SCREEN_ZERO_MAX_WIDTH       8
#define UMT_SCREEN_BAL_BAND_SHIFT       16
#define UMT_SCREEN_BAL_BAND_WIDTH       8
#define UMT_SCREEN_THRESH_RESET         48u
#define UMT_SCREEN_MIN_MEAN_RESET       8u
#define UMT_SCREEN_ZERO_MAX_RESET       64u
#define UMT_SCREEN_BAL_BAND_RESET       128u

/* ring */
#define UMT_RING_BASE_LO_SHIFT          5
#define UMT_RING_BASE_LO_WIDTH          27
#define UMT_RING_BASE_HI_SHIFT          0
#define UMT_RING_BASE_HI_WIDTH          8
#define UMT_RING_SIZE_LOG2_SHIFT        0
#define UMT_RING_SIZE_LOG2_WIDTH        5
#define UMT_RING_SIZE_LOG2_MIN          1u
#define UMT_RING_SIZE_LOG2_MAX          16u
#define UMT_RING_SIZE_LOG2_RESET        4u
#define UMT_RING_IDX_SHIFT              0
#define UMT_RING_IDX_WIDTH              17
#define UMT_RING_ERR_VALID_SHIFT        31
#define UMT_RING_ERR_VALID_WIDTH        1
#define UMT_REC_BYTES                   32u

/* CORESET_CFG0 and CORESET_CFG1 */
#define UMT_CORESET_BASE16_SHIFT        0
#define UMT_CORESET_BASE16_WIDTH        4
#define UMT_CORESET_NUM_CCE_SHIFT       8
#define UMT_CORESET_NUM_CCE_WIDTH       9
#define UMT_CORESET_DURATION_SHIFT      0
#define UMT_CORESET_DURATION_WIDTH      2
#define UMT_CORESET_INTERLEAVED_SHIFT   4
#define UMT_CORESET_INTERLEAVED_WIDTH   1
#define UMT_CORESET_BUNDLE_SHIFT        8
#define UMT_CORESET_BUNDLE_WIDTH        3
#define UMT_CORESET_IL_SIZE_SHIFT       12
#define UMT_CORESET_IL_SIZE_WIDTH       3
#define UMT_CORESET_SHIFT_SHIFT         16
#define UMT_CORESET_SHIFT_WIDTH         9
#define UMT_CORESET_PBCH_SHIFT          31
#define UMT_CORESET_PBCH_WIDTH          1

/* DESC0 to DESC3 */
#define UMT_DESC_VALID_SHIFT            0
#define UMT_DESC_VALID_WIDTH            1
#define UMT_DESC_TWO_SIZES_SHIFT        1
#define UMT_DESC_TWO_SIZES_WIDTH        1
#define UMT_DESC_PBCH_SHIFT             2
#define UMT_DESC_PBCH_WIDTH             1
#define UMT_DESC_CELL_SHIFT             4
#define UMT_DESC_CELL_WIDTH             3
#define UMT_DESC_RNTI_SET_SHIFT         8
#define UMT_DESC_RNTI_SET_WIDTH         4
#define UMT_DESC_SIZE0_SHIFT            0
#define UMT_DESC_SIZE0_WIDTH            8
#define UMT_DESC_SIZE1_SHIFT            8
#define UMT_DESC_SIZE1_WIDTH            8
#define UMT_DESC_V_MASK_SHIFT           16
#define UMT_DESC_V_MASK_WIDTH           8
#define UMT_DESC_CINIT_SHIFT            0
#define UMT_DESC_CINIT_WIDTH            31
#define UMT_DESC_CAND_FIRST_SHIFT       0
#define UMT_DESC_CAND_FIRST_WIDTH       8
#define UMT_DESC_CAND_COUNT_SHIFT       8
#define UMT_DESC_CAND_COUNT_WIDTH       9

/* CAND */
#define UMT_CAND_FIRST_CCE_SHIFT        0
#define UMT_CAND_FIRST_CCE_WIDTH        8
#define UMT_CAND_AL_SHIFT               8
#define UMT_CAND_AL_WIDTH               3

/* aggregation level codes */
#define UMT_AL1                         0u
#define UMT_AL2                         1u
#define UMT_AL4                         2u
#define UMT_AL8                         3u
#define UMT_AL16                        4u

/* PBCH pairs */
#define UMT_PBCH_A                      32u
#define UMT_PBCH_AL                     UMT_AL8
#define UMT_NUM_V                       8u

/* RNTI and RNTI_SET */
#define UMT_RNTI_VALUE_SHIFT            0
#define UMT_RNTI_VALUE_WIDTH            16
#define UMT_RNTI_VALID_SHIFT            16
#define UMT_RNTI_VALID_WIDTH            1
#define UMT_RNTI_SET_MASK_SHIFT         0
#define UMT_RNTI_SET_MASK_WIDTH         16

/*
 * Records are 256 bits, held as eight little-endian 32-bit words (word 0 is bits 31:0). Record
 * fields are given by the bit position of their least significant bit and their width.
 */
#define UMT_REC_WORDS                   8u

#define UMT_REC_DCI                     1u
#define UMT_REC_DTX                     2u
#define UMT_REC_SKIP                    3u
#define UMT_REC_ABORT                   4u
#define UMT_REC_SLOT_END                5u
#define UMT_REC_PBCH                    6u

/* header, every record */
#define UMT_REC_TYPE_LSB                0
#define UMT_REC_TYPE_WIDTH              3
#define UMT_REC_FLAG_LSB                3
#define UMT_REC_FLAG_WIDTH              1
#define UMT_REC_SEQ_LSB                 4
#define UMT_REC_SEQ_WIDTH               16
#define UMT_REC_SLOT_LSB                20
#define UMT_REC_SLOT_WIDTH              16

/* candidate, DCI, DTX, SKIP and ABORT records */
#define UMT_REC_DESC_LSB                36
#define UMT_REC_DESC_WIDTH              5
#define UMT_REC_A_LSB                   41
#define UMT_REC_A_WIDTH                 8
#define UMT_REC_FIRST_CCE_LSB           49
#define UMT_REC_FIRST_CCE_WIDTH         8
#define UMT_REC_AL_LSB                  57
#define UMT_REC_AL_WIDTH                3
#define UMT_REC_CELL_LSB                60
#define UMT_REC_CELL_WIDTH              3

/* DCI */
#define UMT_DCI_RNTI_IDX_LSB            63
#define UMT_DCI_RNTI_IDX_WIDTH          4
#define UMT_DCI_RNTI_LSB                67
#define UMT_DCI_RNTI_WIDTH              16
#define UMT_DCI_METRIC_LSB              83
#define UMT_DCI_METRIC_WIDTH            16
#define UMT_DCI_RELIABILITY_LSB         99
#define UMT_DCI_RELIABILITY_WIDTH       8
#define UMT_DCI_SAT_FRAC_LSB            107
#define UMT_DCI_SAT_FRAC_WIDTH          6
#define UMT_DCI_CCE_ZERO_LSB            113
#define UMT_DCI_CCE_ZERO_WIDTH          1
#define UMT_DCI_CCE_SAT_LSB             114
#define UMT_DCI_CCE_SAT_WIDTH           1
#define UMT_DCI_PAYLOAD_LSB             116
#define UMT_DCI_PAYLOAD_MAX_BITS        140

/* DTX */
#define UMT_DTX_METRIC_LSB              63
#define UMT_DTX_METRIC_WIDTH            20
#define UMT_DTX_ABS_SUM_LSB             83
#define UMT_DTX_ABS_SUM_WIDTH           18
#define UMT_DTX_ZERO_COUNT_LSB          101
#define UMT_DTX_ZERO_COUNT_WIDTH        11
#define UMT_DTX_NEG_COUNT_LSB           112
#define UMT_DTX_NEG_COUNT_WIDTH         11
#define UMT_DTX_CRC_MATCH_LSB           123
#define UMT_DTX_CRC_MATCH_WIDTH         1
#define UMT_DTX_FAIL_LSB                124
#define UMT_DTX_FAIL_WIDTH              4
#define UMT_DTX_FAIL_METRIC             0x1u
#define UMT_DTX_FAIL_MEAN               0x2u
#define UMT_DTX_FAIL_ZEROS              0x4u
#define UMT_DTX_FAIL_BALANCE            0x8u
#define UMT_DTX_DESC_MASK_LSB           128
#define UMT_DTX_DESC_MASK_WIDTH         32

/* SKIP */
#define UMT_SKIP_SIZE_SEL_LSB           63
#define UMT_SKIP_SIZE_SEL_WIDTH         1
#define UMT_SKIP_CAND_IDX_LSB           64
#define UMT_SKIP_CAND_IDX_WIDTH         8
#define UMT_SKIP_REASON_LSB             72
#define UMT_SKIP_REASON_WIDTH           4
#define UMT_SKIP_PBCH_LSB               76
#define UMT_SKIP_PBCH_WIDTH             1
#define UMT_SKIP_V_LSB                  77
#define UMT_SKIP_V_WIDTH                3

#define UMT_SKIP_CCE_RANGE              1u
#define UMT_SKIP_ALIGN                  2u
#define UMT_SKIP_CCE_MISSING            3u
#define UMT_SKIP_A_RANGE                4u
#define UMT_SKIP_K_GT_E                 5u
#define UMT_SKIP_EMPTY_SET              6u
#define UMT_SKIP_LIST_FULL              7u
#define UMT_SKIP_CLASS_BUDGET           8u
#define UMT_SKIP_AL_INVALID             9u
#define UMT_SKIP_CELL_OVERLAP           10u
#define UMT_SKIP_CELL_MODE              11u

/* ABORT */
#define UMT_ABORT_STAGE_LSB             63
#define UMT_ABORT_STAGE_WIDTH           2
#define UMT_ABORT_RNTI_MASK_LSB         65
#define UMT_ABORT_RNTI_MASK_WIDTH       16
#define UMT_ABORT_DESC_MASK_LSB         81
#define UMT_ABORT_DESC_MASK_WIDTH       32
#define UMT_ABORT_PBCH_LSB              113
#define UMT_ABORT_PBCH_WIDTH            1
#define UMT_ABORT_V_LSB                 114
#define UMT_ABORT_V_WIDTH               3

#define UMT_ABORT_QUEUED                0u
#define UMT_ABORT_SETUP                 1u
#define UMT_ABORT_DECODE                2u

/* PBCH, failed tests coded as UMT_DTX_FAIL_* */
#define UMT_PBCH_METRIC_LSB             63
#define UMT_PBCH_METRIC_WIDTH           20
#define UMT_PBCH_ABS_SUM_LSB            83
#define UMT_PBCH_ABS_SUM_WIDTH          18
#define UMT_PBCH_ZERO_COUNT_LSB         101
#define UMT_PBCH_ZERO_COUNT_WIDTH       11
#define UMT_PBCH_NEG_COUNT_LSB          112
#define UMT_PBCH_NEG_COUNT_WIDTH        11
#define UMT_PBCH_FAIL_LSB               124
#define UMT_PBCH_FAIL_WIDTH             4
#define UMT_PBCH_DESC_MASK_LSB          128
#define UMT_PBCH_DESC_MASK_WIDTH        32
#define UMT_PBCH_RESULT_LSB             160
#define UMT_PBCH_RESULT_WIDTH           2
#define UMT_PBCH_V_LSB                  162
#define UMT_PBCH_V_WIDTH                3
#define UMT_PBCH_SAT_FRAC_LSB           165
#define UMT_PBCH_SAT_FRAC_WIDTH         6
#define UMT_PBCH_CCE_ZERO_LSB           171
#define UMT_PBCH_CCE_ZERO_WIDTH         1
#define UMT_PBCH_CCE_SAT_LSB            172
#define UMT_PBCH_CCE_SAT_WIDTH          1
#define UMT_PBCH_RELIABILITY_LSB        173
#define UMT_PBCH_RELIABILITY_WIDTH      8
#define UMT_PBCH_N_ID_LSB               192
#define UMT_PBCH_N_ID_WIDTH             31
#define UMT_PBCH_PAYLOAD_LSB            224
#define UMT_PBCH_PAYLOAD_WIDTH          32

#define UMT_PBCH_DECODED                0u
#define UMT_PBCH_CRC_FAILED             1u
#define UMT_PBCH_SCREENED_OUT           2u

/* SLOT_END */
#define UMT_SLOT_END_DECODES_LSB        40
#define UMT_SLOT_END_DECODES_WIDTH      10
#define UMT_SLOT_END_DCIS_LSB           50
#define UMT_SLOT_END_DCIS_WIDTH         10
#define UMT_SLOT_END_DTXS_LSB           60
#define UMT_SLOT_END_DTXS_WIDTH         10
#define UMT_SLOT_END_SKIPS_LSB          70
#define UMT_SLOT_END_SKIPS_WIDTH        10
#define UMT_SLOT_END_ABORTS_LSB         80
#define UMT_SLOT_END_ABORTS_WIDTH       10
#define UMT_SLOT_END_PAIRS_LSB          90
#define UMT_SLOT_END_PAIRS_WIDTH        10
#define UMT_SLOT_END_OVERRUN_LSB        100
#define UMT_SLOT_END_OVERRUN_WIDTH      8
#define UMT_SLOT_END_FLAGS_LSB          108
#define UMT_SLOT_END_FLAGS_WIDTH        8
#define UMT_SLOT_END_MERGED_LSB         116
#define UMT_SLOT_END_MERGED_WIDTH       10
#define UMT_SLOT_END_PBCHS_LSB          126
#define UMT_SLOT_END_PBCHS_WIDTH        10

#define UMT_SLOT_END_NO_TABLES          0x01u
#define UMT_SLOT_END_LATE_COMMIT        0x02u
#define UMT_SLOT_END_ENUM_DEADLINE      0x04u
#define UMT_SLOT_END_ENUM_BUDGET        0x08u
#define UMT_SLOT_END_DEADLINE           0x10u

/* a record field of up to 32 bits */
static inline uint32_t umt_rec_get(const uint32_t rec[UMT_REC_WORDS], unsigned lsb,
                                   unsigned width)
{
    unsigned word = lsb / 32u;
    unsigned bit = lsb % 32u;
    uint64_t pair = rec[word];

    if (word + 1u < UMT_REC_WORDS) {
        pair |= (uint64_t)rec[word + 1u] << 32;
    }
    return (uint32_t)((pair >> bit) & ((width >= 32u) ? 0xFFFFFFFFu : ((1u << width) - 1u)));
}

#define UMT_REC_GET(rec, name)          umt_rec_get((rec), name##_LSB, name##_WIDTH)

/* payload bit a_i of a DCI record */
static inline unsigned umt_dci_payload_bit(const uint32_t rec[UMT_REC_WORDS], unsigned i)
{
    return (unsigned)umt_rec_get(rec, UMT_DCI_PAYLOAD_LSB + i, 1u);
}

/* PBCH payload a'_0 to a'_31, a'_i in bit i */
static inline uint32_t umt_pbch_payload(const uint32_t rec[UMT_REC_WORDS])
{
    return umt_rec_get(rec, UMT_PBCH_PAYLOAD_LSB, UMT_PBCH_PAYLOAD_WIDTH);
}

#endif
