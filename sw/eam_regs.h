#ifndef EAM_REGS_H
#define EAM_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define EAM_REG_CTRL              0x000u
#define EAM_REG_STATUS            0x004u
#define EAM_REG_MAJORITY          0x008u
#define EAM_REG_DEAD_LAYERS       0x00Cu
#define EAM_REG_BANK_ENABLE       0x010u
#define EAM_REG_CHI2_CUT          0x014u
#define EAM_REG_DUP_THRESHOLD     0x018u
#define EAM_REG_OUT_LATENCY       0x01Cu
#define EAM_REG_INPUT_DEADLINE    0x020u
#define EAM_REG_ENC_DEADLINE      0x024u
#define EAM_REG_COMB_DEADLINE     0x028u
#define EAM_REG_DUP_DEADLINE      0x02Cu
#define EAM_REG_LOADER_STATUS     0x030u
#define EAM_REG_READBACK_ADDR     0x034u
#define EAM_REG_READBACK_STATUS   0x038u
#define EAM_REG_READBACK_DATA0    0x03Cu
#define EAM_REG_READBACK_DATA1    0x040u
#define EAM_REG_READBACK_DATA2    0x044u
#define EAM_REG_BUILD             0x048u
#define EAM_REG_VERSION           0x04Cu
#define EAM_REG_LAST_EVENT_ID     0x050u
#define EAM_REG_USAGE_CTRL        0x054u
#define EAM_REG_USAGE_ADDR        0x058u
#define EAM_REG_USAGE_DATA        0x05Cu
#define EAM_REG_CHI2_CUT_5P       0x060u /* five-parameter sets */
#define EAM_REG_FILTER_CTRL       0x064u /* snapshotted at each opening */

/* Layer counter of class c on layer l, and event counter i */
#define EAM_REG_LAYER_COUNTER(l, c) (0x100u + 0x80u * (uint32_t)(l) + 4u * (uint32_t)(c))
#define EAM_REG_EVENT_COUNTER(i)    (0x400u + 4u * (uint32_t)(i))

/* CTRL */
#define EAM_CTRL_RUN              (1u << 0)
#define EAM_CTRL_FLUSH            (1u << 1) /* write 1 pulses, reads 0 */
#define EAM_CTRL_COUNTER_CLEAR    (1u << 2) /* write 1 pulses, reads 0 */

/* STATUS */
#define EAM_STATUS_BUSY_SLOTS_MASK  0x0000000Fu
#define EAM_STATUS_BUSY_SLOTS_SHIFT 0
#define EAM_STATUS_RUN              (1u << 4)
#define EAM_STATUS_LOADER_MAY_WRITE (1u << 5)
#define EAM_STATUS_USAGE_SWEEP      (1u << 6) /* headers refused until clear */

/* Threshold fields */
#define EAM_MAJORITY_MASK         0x00000007u
#define EAM_DEAD_LAYERS_MASK      0x0000003Fu
#define EAM_BANK_ENABLE_MASK      0x0000FFFFu /* bits of absent banks read 0 */
#define EAM_CHI2_CUT_MASK         0x0003FFFFu
#define EAM_DUP_THRESHOLD_MASK    0x00000007u
#define EAM_CYCLES_MASK           0x000003FFu /* latency and deadlines */

/* FILTER_CTRL */
#define EAM_FILTER_ENABLE         (1u << 0) /* sets with their own enable bit are filtered */

/* LOADER_STATUS */
#define EAM_LOADER_DISCARDED      (1u << 0) /* sticky, write 1 to clear */
#define EAM_LOADER_WAITING        (1u << 1)
#define EAM_LOADER_WRITTEN_MASK   0xFFFF0000u
#define EAM_LOADER_WRITTEN_SHIFT  16

/* READBACK_ADDR and READBACK_STATUS */
#define EAM_READBACK_TARGET_MASK  0x0F000000u
#define EAM_READBACK_TARGET_SHIFT 24
#define EAM_READBACK_ADDR_MASK    0x00FFFFFFu
#define EAM_READBACK_VALID        (1u << 0)
#define EAM_READBACK_WORD(target, addr)                                         \
  ((((uint32_t)(target) << EAM_READBACK_TARGET_SHIFT) & EAM_READBACK_TARGET_MASK) \
   | ((uint32_t)(addr) & EAM_READBACK_ADDR_MASK))

/* USAGE_CTRL, USAGE_ADDR and USAGE_DATA */
#define EAM_USAGE_FREEZE          (1u << 0) /* snapshotted at each opening */
#define EAM_USAGE_CLEAR           (1u << 1) /* sweeps when written with run clear */
#define EAM_USAGE_ADDR_MASK       0x00003FFFu /* road ID */
#define EAM_USAGE_COUNT_MASK      0x0000FFFFu /* saturates */
#define EAM_USAGE_DONE            (1u << 31)

/* BUILD */
#define EAM_BUILD_BANKS_MASK            0x000000FFu
#define EAM_BUILD_BANKS_SHIFT           0
#define EAM_BUILD_LANES_MASK            0x00000F00u
#define EAM_BUILD_LANES_SHIFT           8
#define EAM_BUILD_LOG2_PATTERNS_MASK    0x0000F000u
#define EAM_BUILD_LOG2_PATTERNS_SHIFT   12
#define EAM_BUILD_COMB_CAP_MASK         0x0FFF0000u
#define EAM_BUILD_COMB_CAP_SHIFT        16

#define EAM_VERSION_ID            0x00010000u
#define EAM_VERSION_MAJOR_SHIFT   16
#define EAM_VERSION_MINOR_MASK    0x0000FFFFu
#define EAM_LAST_EVENT_ID_MASK    0x0000FFFFu

/* RESET VALUES */
#define EAM_RESET_CTRL            0x00000000u
#define EAM_RESET_MAJORITY        5u
#define EAM_RESET_DEAD_LAYERS     0u
#define EAM_RESET_BANK_ENABLE(banks) ((uint32_t)((1ull << (banks)) - 1u))
#define EAM_RESET_CHI2_CUT        0x0003FFFFu
#define EAM_RESET_CHI2_CUT_5P     0x0003FFFFu
#define EAM_RESET_DUP_THRESHOLD   3u
#define EAM_RESET_OUT_LATENCY     576u
#define EAM_RESET_INPUT_DEADLINE  256u
#define EAM_RESET_ENC_DEADLINE    384u
#define EAM_RESET_COMB_DEADLINE   416u
#define EAM_RESET_DUP_DEADLINE    432u
#define EAM_RESET_USAGE_CTRL      0u
#define EAM_RESET_FILTER_CTRL     0u

/* LOADER BEAT (128 bits) */
#define EAM_LOADER_TARGET_SHIFT   124 /* bits 127:124 */
#define EAM_LOADER_ADDR_SHIFT     96  /* bits 119:96 */
#define EAM_LOADER_DATA_BITS      96  /* bits 95:0 */

enum eam_target {
  EAM_TGT_PATTERN    = 0, /* address: road ID, the whole field; data [71:0] words, [72] loaded */
  EAM_TGT_MODULE_MAP = 1, /* address [14:12] layer, [11:0] module; data [47:0] */
  EAM_TGT_HOT_MASK   = 2, /* address [14:12] layer, [3:0] word; data [63:0] */
  EAM_TGT_FIT_CONST  = 3, /* address [8:6] set, [5:2] row, [1:0] group */
  EAM_TGT_FILTER     = 4  /* address [6:4] set, [3:0] entry */
};

#define EAM_MAP_ADDR(layer, module) ((((uint32_t)(layer) & 7u) << 12) | ((uint32_t)(module) & 0xFFFu))
#define EAM_HOT_ADDR(layer, word)   ((((uint32_t)(layer) & 7u) << 12) | ((uint32_t)(word) & 0xFu))
#define EAM_CONST_ADDR(set, row, group) \
  ((((uint32_t)(set) & 7u) << 6) | (((uint32_t)(row) & 0xFu) << 2) | ((uint32_t)(group) & 3u))

/* Kind bit of a set: data bit 36 of the offset beat (group 3) of row 0 */
#define EAM_CONST_OFFSET_GROUP    3u
#define EAM_CONST_KIND_ROW        0u
#define EAM_CONST_KIND_BIT        36
#define EAM_CONST_KIND_FIVE_PARAM 1u

/* Filter sets: entries 0 to 11 are layer L coordinate c at 2L + c (c = 0 phi, 1 z), entry 12
   holds the seeds and the enable */
#define EAM_FILTER_ADDR(set, entry) ((((uint32_t)(set) & 7u) << 4) | ((uint32_t)(entry) & 0xFu))
#define EAM_FILTER_ENTRIES        12u
#define EAM_FILTER_SEED_ENTRY     12u
/* coordinate entry: data [17:0] alpha, [35:18] beta (signed, 12 fraction bits), [71:36] gamma
   (signed, product scale), [89:72] window (unsigned) */
#define EAM_FILTER_ALPHA_SHIFT    0
#define EAM_FILTER_BETA_SHIFT     18
#define EAM_FILTER_GAMMA_SHIFT    36
#define EAM_FILTER_WINDOW_SHIFT   72
#define EAM_FILTER_COEF_MASK      0x3FFFFull
#define EAM_FILTER_GAMMA_MASK     0xFFFFFFFFFull
#define EAM_FILTER_WINDOW_MASK    0x3FFFFu
/* seed entry: data [2:0] seed layer a, [5:3] seed layer b, [6] enable */
#define EAM_FILTER_SEED_A_SHIFT   0
#define EAM_FILTER_SEED_B_SHIFT   3
#define EAM_FILTER_SEED_MASK      0x7u
#define EAM_FILTER_SET_ENABLE     (1u << 6)

/* TRACK RECORDS: first beat bit 63 marks a five-parameter record */
#define EAM_RECORD_FIVE_PARAM     (1ull << 63)
#define EAM_FIELD18(word, lsb)    ((int32_t)((((word) >> (lsb)) & 0x3FFFFull) ^ 0x20000u) - 0x20000)
/* four-parameter record */
#define EAM_RECORD4_ROAD(word1)   ((uint32_t)(((word1) >> 36) & 0x3FFFu))
#define EAM_RECORD4_INDEX(word1)  ((uint32_t)(((word1) >> 50) & 0xFu))
#define EAM_RECORD4_SET(word1)    ((uint32_t)(((word1) >> 54) & 0x7u))
/* five-parameter record */
#define EAM_RECORD5_ROAD(word0, word1) \
  ((uint32_t)((((word0) >> 54) & 0xFu) << 10) | (uint32_t)(((word1) >> 54) & 0x3FFu))
#define EAM_RECORD5_INDEX(word0)  ((uint32_t)(((word0) >> 58) & 0xFu))
#define EAM_RECORD5_SET_NOT_ZERO(word0) ((uint32_t)(((word0) >> 62) & 1u))
#define EAM_RECORD5_PARAM4(word1) EAM_FIELD18(word1, 36)
/* both kinds: parameters 0 to 2 in the first beat, parameter 3 and chi-square in the second */
#define EAM_RECORD_PARAM(word0, k) EAM_FIELD18(word0, 18 * (k))
#define EAM_RECORD_PARAM3(word1)  EAM_FIELD18(word1, 0)
#define EAM_RECORD_CHI2(word1)    ((uint32_t)(((word1) >> 18) & 0x3FFFFu))

/* LAYER COUNTER CLASSES */
enum eam_layer_class {
  EAM_CLS_CRC             = 0,
  EAM_CLS_COUNT           = 1,
  EAM_CLS_MISSING_TRAILER = 2,
  EAM_CLS_DUP_HEADER      = 3,
  EAM_CLS_STALE_HEADER    = 4,
  EAM_CLS_ID_MISMATCH     = 5,
  EAM_CLS_REFUSED_HEADER  = 6,
  EAM_CLS_OVERLONG        = 7,
  EAM_CLS_OUTSIDE_EVENT   = 8,
  EAM_CLS_LATE_BEAT       = 9,
  EAM_CLS_BAD_BEAT        = 10,
  EAM_CLS_DROP_SECTOR     = 11,
  EAM_CLS_DROP_HOT        = 12,
  EAM_CLS_DROP_DUPLICATE  = 13,
  EAM_CLS_DROP_SS_CAP     = 14,
  EAM_CLS_FIFO_OVERFLOW   = 15,
  EAM_CLS_SKIPPED         = 16,
  EAM_CLS_DEAD_HEADER     = 17,
  EAM_LAYER_CLASSES_USED  = 18
};

/* EVENT COUNTERS AND HIGH-WATER MARKS */
enum eam_event_counter {
  EAM_EV_ACCEPTED         = 0,
  EAM_EV_OUTPUT           = 1,
  EAM_EV_REFUSED          = 2,
  EAM_EV_ROAD_CAP         = 3,
  EAM_EV_ROAD_COMB_CAP    = 4,
  EAM_EV_COMB_CAP         = 5,
  EAM_EV_TRACK_CAP        = 6,
  EAM_EV_ENC_DEADLINE     = 7,
  EAM_EV_COMB_DEADLINE    = 8,
  EAM_EV_DUP_DEADLINE     = 9,  /* trailers cut by dup or at their due cycle */
  EAM_EV_INPUT_DEADLINE   = 10,
  EAM_EV_LATE             = 11,
  EAM_EV_FLUSHED          = 12,
  EAM_EV_ID_JUMP          = 13, /* events opened by rule 7 */
  EAM_EV_UNFITTABLE_ROAD  = 14,
  EAM_EV_LOADER_DISCARD   = 15,
  EAM_HWM_SLOTS           = 16,
  EAM_HWM_FIFO            = 17,
  EAM_HWM_ROADS           = 18,
  EAM_HWM_COMBS           = 19,
  EAM_HWM_LATENCY         = 20,
  EAM_EV_NOT_SCANNED      = 21, /* usage counts frozen or skipped */
  EAM_EV_VETOED           = 22, /* combinations vetoed by the fine filters */
  EAM_EVENT_COUNTERS      = 23
};

#define EAM_LAYERS 6u

#endif /* EAM_REGS_H */
