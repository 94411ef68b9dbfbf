/* =============================================================================
 * cgn_regs.h
 * Caragana-NPU registers and DRAM formats for software
 * =============================================================================
 */

#ifndef CGN_REGS_H
#define CGN_REGS_H

#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Register offsets
 * -----------------------------------------------------------------------------
 */
#define CGN_REG_ID                0x000u
#define CGN_REG_CFG_ARRAY         0x004u
#define CGN_REG_CFG_SPAD          0x008u
#define CGN_REG_CFG_LIMITS        0x00Cu
#define CGN_REG_CFG_CHUNK         0x010u
#define CGN_REG_CTRL              0x014u
#define CGN_REG_STATUS            0x018u
#define CGN_REG_CQ_ERR_INDEX      0x01Cu
#define CGN_REG_EVENTS            0x020u
#define CGN_REG_EVENT_EN          0x024u
#define CGN_REG_COUNTER_CLEAR     0x028u
#define CGN_REG_SQ_BASE_LO        0x030u
#define CGN_REG_SQ_BASE_HI        0x034u
#define CGN_REG_SQ_SIZE           0x038u
#define CGN_REG_SQ_TAIL           0x03Cu
#define CGN_REG_SQ_HEAD           0x040u
#define CGN_REG_CQ_BASE_LO        0x050u
#define CGN_REG_CQ_BASE_HI        0x054u
#define CGN_REG_CQ_SIZE           0x058u
#define CGN_REG_CQ_HEAD           0x05Cu
#define CGN_REG_CQ_TAIL           0x060u
#define CGN_REG_SLOT_CMD          0x070u
#define CGN_REG_SLOT_CMD_RESULT   0x074u
#define CGN_REG_SLOT_MODEL_LO     0x078u
#define CGN_REG_SLOT_MODEL_HI     0x07Cu
#define CGN_REG_SLOT_STATUS(s)    (0x080u + 4u * (uint32_t)(s))
#define CGN_REG_BEAM_WIDTH        0x0A0u
#define CGN_REG_MAD_FLOOR         0x0A4u
#define CGN_REG_COMMIT            0x0A8u
#define CGN_REG_BEAM_WIDTH_ACTIVE 0x0ACu
#define CGN_REG_MAD_FLOOR_ACTIVE  0x0B0u
#define CGN_REG_COUNTER(i)        (0x100u + 4u * (uint32_t)(i))

#define CGN_ID_VALUE              0x43474E01u

/* -----------------------------------------------------------------------------
 * Register fields
 * -----------------------------------------------------------------------------
 */
#define CGN_CFG_ARRAY_DIM_SHIFT      0u
#define CGN_CFG_ARRAY_DIM_MASK       0x000000FFu
#define CGN_CFG_SPAD_BANKS_SHIFT     8u
#define CGN_CFG_SPAD_BANKS_MASK      0x0000FF00u
#define CGN_CFG_NUM_SLOTS_SHIFT      16u
#define CGN_CFG_NUM_SLOTS_MASK       0x00FF0000u
#define CGN_CFG_NUM_LANES_SHIFT      24u
#define CGN_CFG_NUM_LANES_MASK       0xFF000000u

#define CGN_CFG_MAX_BEAM_SHIFT       0u
#define CGN_CFG_MAX_BEAM_MASK        0x000000FFu
#define CGN_CFG_MAX_LAYERS_SHIFT     8u
#define CGN_CFG_MAX_LAYERS_MASK      0x0000FF00u
#define CGN_CFG_ROB_DEPTH_SHIFT      16u
#define CGN_CFG_ROB_DEPTH_MASK       0x00FF0000u
#define CGN_CFG_RAW_AREAS_SHIFT      24u
#define CGN_CFG_RAW_AREAS_MASK       0xFF000000u

#define CGN_CFG_MAX_SAMPLES_SHIFT    0u
#define CGN_CFG_MAX_SAMPLES_MASK     0x0000FFFFu
#define CGN_CFG_MAX_FRAMES_SHIFT     16u
#define CGN_CFG_MAX_FRAMES_MASK      0xFFFF0000u

#define CGN_CTRL_ENABLE              0x00000001u

#define CGN_STATUS_IDLE              0x00000001u
#define CGN_STATUS_HALTED            0x00000002u
#define CGN_STATUS_LOAD_BUSY         0x00000004u

#define CGN_INDEX_MASK               0x0000FFFFu

#define CGN_EVENT_COMPLETION         0x00000001u
#define CGN_EVENT_ERROR              0x00000002u
#define CGN_EVENT_FATAL              0x00000004u
#define CGN_EVENT_SLOT_DONE          0x00000008u
#define CGN_EVENT_SLOT_REFUSED       0x00000010u
#define CGN_EVENT_SLOT_EMPTY         0x00000020u
#define CGN_EVENT_ALL                0x0000003Fu

#define CGN_BASE_LO_MASK             0xFFFFFFE0u
#define CGN_BASE_HI_MASK             0x000000FFu
#define CGN_RING_MIN_ENTRIES         2u
#define CGN_RING_MAX_ENTRIES         32768u

#define CGN_SLOT_CMD_OP_SHIFT        0u
#define CGN_SLOT_CMD_OP_MASK         0x00000007u
#define CGN_SLOT_CMD_SLOT_SHIFT      8u
#define CGN_SLOT_CMD_SLOT_MASK       0x0000FF00u
#define CGN_SLOT_CMD(op, slot)       ((((uint32_t)(op)) & CGN_SLOT_CMD_OP_MASK) | \
                                      ((((uint32_t)(slot)) << CGN_SLOT_CMD_SLOT_SHIFT) & CGN_SLOT_CMD_SLOT_MASK))

#define CGN_SLOT_CMD_RESULT_SHIFT    0u
#define CGN_SLOT_CMD_RESULT_MASK     0x00000003u
#define CGN_SLOT_CMD_PENDING         0x80000000u

#define CGN_SLOT_STATE_SHIFT         0u
#define CGN_SLOT_STATE_MASK          0x00000003u
#define CGN_SLOT_VERIFIED            0x00000004u
#define CGN_SLOT_LOAD_RESULT_SHIFT   4u
#define CGN_SLOT_LOAD_RESULT_MASK    0x00000070u
#define CGN_SLOT_REFS_SHIFT          8u
#define CGN_SLOT_REFS_MASK           0x00001F00u

#define CGN_BEAM_WIDTH_MASK          0x0000003Fu
#define CGN_BEAM_WIDTH_RESET         8u
#define CGN_MAD_FLOOR_MASK           0x0000FFFFu
#define CGN_MAD_FLOOR_RESET          1u
#define CGN_COMMIT_GO                0x00000001u

/* -----------------------------------------------------------------------------
 * Enumerations
 * -----------------------------------------------------------------------------
 */
enum cgn_counter {
  CGN_CNT_CPL_OK         = 0,
  CGN_CNT_CPL_SLOT       = 1,
  CGN_CNT_CPL_PARAM      = 2,
  CGN_CNT_CPL_BUS        = 3,
  CGN_CNT_CPL_DESC       = 4,
  CGN_CNT_CMD_REFUSED    = 5,
  CGN_CNT_SATURATIONS    = 6,
  CGN_CNT_FLOOR_HITS     = 7,
  CGN_CNT_CYCLES         = 8,
  CGN_CNT_STRIDED_CYCLES = 9,
  CGN_CNT_STRIDED_BUSY   = 10,
  CGN_CNT_PW_CYCLES      = 11,
  CGN_CNT_PW_BUSY        = 12,
  CGN_CNT_DW_WAIT        = 13,
  CGN_NUM_COUNTERS       = 14
};

enum cgn_slot_op {
  CGN_SLOT_OP_LOAD     = 1,
  CGN_SLOT_OP_VERIFY   = 2,
  CGN_SLOT_OP_ACTIVATE = 3,
  CGN_SLOT_OP_RETIRE   = 4,
  CGN_SLOT_OP_ERASE    = 5
};

enum cgn_cmd_result {
  CGN_CMD_OK      = 0,
  CGN_CMD_REFUSED = 1,
  CGN_CMD_BUSY    = 2,
  CGN_CMD_RANGE   = 3
};

enum cgn_slot_state {
  CGN_SLOT_EMPTY    = 0,
  CGN_SLOT_LOADING  = 1,
  CGN_SLOT_VALID    = 2,
  CGN_SLOT_RETIRING = 3
};

enum cgn_load_result {
  CGN_LOAD_NONE    = 0,
  CGN_LOAD_RUNNING = 1,
  CGN_LOAD_OK      = 2,
  CGN_LOAD_BUS     = 3,
  CGN_LOAD_CRC     = 4,
  CGN_LOAD_PROGRAM = 5,
  CGN_LOAD_ABORTED = 6
};

enum cgn_status {
  CGN_STATUS_OK    = 0,
  CGN_STATUS_SLOT  = 1,
  CGN_STATUS_PARAM = 2,
  CGN_STATUS_BUS   = 3,
  CGN_STATUS_DESC  = 4
};

/* -----------------------------------------------------------------------------
 * Ring entries, little-endian in DRAM
 * -----------------------------------------------------------------------------
 */
#define CGN_RING_ENTRY_BYTES   32u
#define CGN_CPL_FLAG_PHASE     0x01u
#define CGN_CPL_FLAG_FLOOR_HIT 0x02u

#define CGN_RESULT_BASES_OFFSET 0u
#define CGN_RESULT_QUAL_OFFSET  1024u
#define CGN_RESULT_MOVES_OFFSET 2048u
#define CGN_RESULT_AREA_BYTES   2176u

struct cgn_desc {
  uint32_t tag;
  uint16_t samples;
  uint8_t  slot;
  uint8_t  flags;
  uint64_t sample_addr;
  uint64_t result_addr;
  uint64_t reserved;
} __attribute__((packed));

struct cgn_cpl {
  uint32_t tag;
  uint8_t  status;
  uint8_t  flags;
  uint16_t bases;
  uint16_t frames;
  uint16_t saturations;
  uint8_t  slot;
  uint8_t  reserved0[3];
  uint16_t median;
  uint16_t mad;
  uint8_t  reserved1[12];
} __attribute__((packed));

/* -----------------------------------------------------------------------------
 * Model image
 * -----------------------------------------------------------------------------
 */
#define CGN_MODEL_MAGIC         0x314E4743u
#define CGN_MODEL_LAYER_OFFSET  32u
#define CGN_MODEL_QUAL_OFFSET   1056u
#define CGN_MODEL_QUAL_BYTES    256u
#define CGN_MODEL_IMAGE_BYTES   1312u
#define CGN_LAYER_BYTES         32u

struct cgn_model_hdr {
  uint32_t magic;
  uint8_t  layers;
  uint8_t  array_dim;
  uint16_t input_scale;
  uint32_t prog_crc;
  uint32_t weight_crc;
  uint32_t weight_bytes;
  uint32_t reserved;
  uint64_t weight_addr;
} __attribute__((packed));

/* Layer record fields, as bit offset and width within the 256-bit record */
#define CGN_LAYER_OP_LSB           0u
#define CGN_LAYER_OP_BITS          2u
#define CGN_LAYER_ACT_LSB          2u
#define CGN_LAYER_ACT_BITS         2u
#define CGN_LAYER_RESIDUAL_LSB     4u
#define CGN_LAYER_RESIDUAL_BITS    1u
#define CGN_LAYER_KERNEL_LSB       5u
#define CGN_LAYER_KERNEL_BITS      4u
#define CGN_LAYER_STRIDE_LSB       9u
#define CGN_LAYER_STRIDE_BITS      3u
#define CGN_LAYER_DILATION_LSB     12u
#define CGN_LAYER_DILATION_BITS    4u
#define CGN_LAYER_PAD_LSB          16u
#define CGN_LAYER_PAD_BITS         8u
#define CGN_LAYER_CIN_LSB          24u
#define CGN_LAYER_CIN_BITS         9u
#define CGN_LAYER_COUT_LSB         33u
#define CGN_LAYER_COUT_BITS        9u
#define CGN_LAYER_DW_KERNEL_LSB    42u
#define CGN_LAYER_DW_KERNEL_BITS   4u
#define CGN_LAYER_DW_DILATION_LSB  46u
#define CGN_LAYER_DW_DILATION_BITS 4u
#define CGN_LAYER_DW_PAD_LSB       50u
#define CGN_LAYER_DW_PAD_BITS      8u
#define CGN_LAYER_IN_BASE_LSB      58u
#define CGN_LAYER_IN_BASE_BITS     20u
#define CGN_LAYER_OUT_BASE_LSB     78u
#define CGN_LAYER_OUT_BASE_BITS    20u
#define CGN_LAYER_RES_BASE_LSB     98u
#define CGN_LAYER_RES_BASE_BITS    20u
#define CGN_LAYER_DW_BASE_LSB      118u
#define CGN_LAYER_DW_BASE_BITS     20u
#define CGN_LAYER_PARAM_OFF_LSB    138u
#define CGN_LAYER_PARAM_OFF_BITS   32u
#define CGN_LAYER_TILE_OFF_LSB     170u
#define CGN_LAYER_TILE_OFF_BITS    32u

enum cgn_layer_op {
  CGN_OP_CONV = 0,
  CGN_OP_DWPW = 1
};

enum cgn_layer_act {
  CGN_ACT_NONE  = 0,
  CGN_ACT_RELU  = 1,
  CGN_ACT_TABLE = 2
};

/* Parameter block, one per layer at weight_addr + param_off */
#define CGN_PARAM_BLOCK_BYTES  8448u
#define CGN_PARAM_PW_OFFSET    0u
#define CGN_PARAM_TABLE_OFFSET 2048u
#define CGN_PARAM_DW_OFFSET    2304u
#define CGN_PARAM_DWW_OFFSET   4352u

struct cgn_chan_param {
  int32_t  bias;
  uint16_t mult;
  uint8_t  shift;
  uint8_t  reserved;
} __attribute__((packed));

#ifdef __cplusplus
static_assert(sizeof(struct cgn_desc) == 32, "descriptor is one 32-byte ring entry");
static_assert(sizeof(struct cgn_cpl) == 32, "completion is one 32-byte ring entry");
static_assert(sizeof(struct cgn_model_hdr) == 32, "model header is 32 bytes");
static_assert(sizeof(struct cgn_chan_param) == 8, "channel parameters are 8 bytes");
#else
_Static_assert(sizeof(struct cgn_desc) == 32, "descriptor is one 32-byte ring entry");
_Static_assert(sizeof(struct cgn_cpl) == 32, "completion is one 32-byte ring entry");
_Static_assert(sizeof(struct cgn_model_hdr) == 32, "model header is 32 bytes");
_Static_assert(sizeof(struct cgn_chan_param) == 8, "channel parameters are 8 bytes");
#endif

#endif /* CGN_REGS_H */
