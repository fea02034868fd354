#ifndef KB_REGS_H
#define KB_REGS_H

#include <stdint.h>

/* register offsets */
#define KB_REG_ID                   0x000u
#define KB_REG_CTRL                 0x004u
#define KB_REG_STATUS               0x008u
#define KB_REG_INT_STATUS           0x00Cu
#define KB_REG_INT_ENABLE           0x010u
#define KB_REG_RING_BASE_LO         0x014u
#define KB_REG_RING_BASE_HI         0x018u
#define KB_REG_RING_SIZE            0x01Cu
#define KB_REG_RING_HEAD            0x020u
#define KB_REG_RING_TAIL            0x024u
#define KB_REG_ERR_CODE             0x028u
#define KB_REG_ERR_INDEX            0x02Cu
#define KB_REG_PERF_CYCLES          0x030u
#define KB_REG_PERF_MAC             0x034u
#define KB_REG_PERF_CTRL            0x038u
#define KB_REG_PERF_STALL_EMPTY     0x03Cu
#define KB_REG_PERF_STALL_MISS      0x040u
#define KB_REG_PERF_STALL_WEIGHT    0x044u
#define KB_REG_PERF_STALL_HAZARD    0x048u
#define KB_REG_PERF_READS_PEAK      0x04Cu
#define KB_REG_PERF_READS_SUM       0x050u
#define KB_REG_ERR_ROI              0x054u
#define KB_REG_ECC_STATUS           0x058u
#define KB_REG_ECC_CE_LOC           0x05Cu
#define KB_REG_ECC_UE_LOC           0x060u
#define KB_REG_ECC_CE_COUNT         0x064u
#define KB_REG_ECC_INJECT           0x068u
#define KB_REG_ECC_INJECT_LOC       0x06Cu
#define KB_REG_CLIENT_CTRL          0x070u

/* client 1's client registers sit at client 0's offsets plus this */
#define KB_CLIENT1_OFFSET           0x800u
#define KB_CLIENTS                  2u
#define KB_CLIENT_REG(client, reg)  ((reg) + (client) * KB_CLIENT1_OFFSET)

#define KB_ID_VALUE                 0x4B420100u

/* CTRL */
#define KB_CTRL_ENABLE              (1u << 0)
#define KB_CTRL_ABORT               (1u << 1)
#define KB_CTRL_ERR_CLR             (1u << 2)
#define KB_CTRL_ECC_CLR             (1u << 3)

/* STATUS */
#define KB_STATUS_BUSY              (1u << 0)
#define KB_STATUS_HALTED            (1u << 1)
#define KB_STATUS_ABORTING          (1u << 2)
#define KB_STATUS_ECC_INIT          (1u << 3)
#define KB_STATUS_PREEMPTED         (1u << 4)

/* CLIENT_CTRL, global */
#define KB_CLIENT_CTRL_HIGH0        (1u << 0)
#define KB_CLIENT_CTRL_HIGH1        (1u << 1)
#define KB_CLIENT_CTRL_HIGH(client) (1u << (client))
#define KB_CLIENT_CTRL_PREEMPT      (1u << 4)
#define KB_CLIENT_CTRL_RESET        KB_CLIENT_CTRL_PREEMPT

/* INT_STATUS and INT_ENABLE */
#define KB_INT_DONE                 (1u << 0)
#define KB_INT_ERROR                (1u << 1)
#define KB_INT_ABORTED              (1u << 2)
#define KB_INT_ECC_CE               (1u << 3)

/* bits that exist in client 1's CTRL, INT_STATUS and INT_ENABLE */
#define KB_CLIENT1_CTRL_MASK        0x7u
#define KB_CLIENT1_INT_MASK         0x7u

/* PERF_CTRL */
#define KB_PERF_CLEAR               (1u << 0)

#define KB_RING_SIZE_LOG2_MAX       12u
#define KB_RING_BASE_ALIGN          128u

/* ERR_ROI */
#define KB_ERR_ROI_MASK             0x3FFu

/* ECC_STATUS, sticky until ECC_CLR */
#define KB_ECC_STATUS_ACT_CE        (1u << 0)
#define KB_ECC_STATUS_WGT_CE        (1u << 1)
#define KB_ECC_STATUS_ACT_UE        (1u << 2)
#define KB_ECC_STATUS_WGT_UE        (1u << 3)

/* ECC_CE_LOC, ECC_UE_LOC and ECC_INJECT_LOC */
#define KB_ECC_LOC_WORD_SHIFT       0u
#define KB_ECC_LOC_WORD_MASK        0x3FFu
#define KB_ECC_LOC_CODEWORD_SHIFT   12u
#define KB_ECC_LOC_CODEWORD_MASK    0x3u
#define KB_ECC_LOC_BANK_SHIFT       16u
#define KB_ECC_LOC_BANK_MASK        0x7u
#define KB_ECC_LOC_MEM_WGT          (1u << 20)
#define KB_ECC_LOC_VALID            (1u << 31)

/* ECC_CE_COUNT, each half saturating */
#define KB_ECC_COUNT_ACT_SHIFT      0u
#define KB_ECC_COUNT_WGT_SHIFT      16u
#define KB_ECC_COUNT_MASK           0xFFFFu

/* ECC_INJECT */
#define KB_ECC_INJECT_ARM           (1u << 0)
#define KB_ECC_INJECT_MEM_WGT       (1u << 1)
#define KB_ECC_INJECT_CODEWORD_SHIFT 2u
#define KB_ECC_INJECT_CODEWORD_MASK 0x3u
#define KB_ECC_INJECT_DOUBLE        (1u << 4)
#define KB_ECC_INJECT_BIT_A_SHIFT   8u
#define KB_ECC_INJECT_BIT_B_SHIFT   16u
#define KB_ECC_INJECT_BIT_MASK      0x7Fu

/* Hsiao (72, 64) check matrix: check bit i is the even parity of data & KB_ECC_CHECK_ROW_i */
#define KB_ECC_CHECK_ROW_0          0xF1000000001FFFFFull
#define KB_ECC_CHECK_ROW_1          0xE300000FFFE0003Full
#define KB_ECC_CHECK_ROW_2          0xC7003FF003E007C1ull
#define KB_ECC_CHECK_ROW_3          0x8F0FC0F03C207842ull
#define KB_ECC_CHECK_ROW_4          0x1F71C711C4438884ull
#define KB_ECC_CHECK_ROW_5          0x3EB65926488C9108ull
#define KB_ECC_CHECK_ROW_6          0x7CDAAA4A91152210ull
#define KB_ECC_CHECK_ROW_7          0xF8ED348D221A4420ull
#define KB_ECC_INIT_CYCLES          1024u

/* error codes */
#define KB_ERR_NONE                 0x00u
#define KB_ERR_OPCODE               0x01u
#define KB_ERR_RESERVED             0x02u
#define KB_ERR_KERNEL               0x03u
#define KB_ERR_STRIDE               0x04u
#define KB_ERR_DILATION             0x05u
#define KB_ERR_SIZE                 0x06u
#define KB_ERR_TILE_SHAPE           0x07u
#define KB_ERR_TILE_FIT             0x08u
#define KB_ERR_OFFSET_GROUPS        0x09u
#define KB_ERR_ALIGN                0x0Au
#define KB_ERR_DEFORM_LAYOUT        0x0Bu
#define KB_ERR_DEFORM_PAD           0x0Cu
#define KB_ERR_CHANNELS             0x0Du
#define KB_ERR_POOL                 0x0Eu
#define KB_ERR_CLIP                 0x0Fu
#define KB_ERR_WEIGHT_WIDTH         0x10u
#define KB_ERR_OUTPUT_MODE          0x11u
#define KB_ERR_ATTN_FIELD           0x12u
#define KB_ERR_ATTN_SHAPE           0x13u
#define KB_ERR_ATTN_CHANNELS        0x14u
#define KB_ERR_ATTN_LAYOUT          0x15u
#define KB_ERR_ATTN_WINDOW          0x16u
#define KB_ERR_ATTN_WINDOW_FIT      0x17u
#define KB_ERR_ATTN_RECORDS         0x18u
#define KB_ERR_ROI_FIELD            0x19u
#define KB_ERR_ROI_SHAPE            0x1Au
#define KB_ERR_ROI_LAYOUT           0x1Bu
#define KB_ERR_ROI_RECORD           0x1Cu
#define KB_ERR_CODEBOOK_FIELD       0x1Du
#define KB_ERR_CODEBOOK_WIDTH       0x1Eu
#define KB_ERR_CODEBOOK_MODE        0x1Fu
#define KB_ERR_CODEBOOK_ALIGN       0x22u
#define KB_ERR_ECC_ACT              0x23u
#define KB_ERR_ECC_WGT              0x24u
#define KB_ERR_AXI_READ             0x20u
#define KB_ERR_AXI_WRITE            0x21u
#define KB_ERR_TAIL_RANGE           0x30u

/* codebook field of descriptor word 0 */
#define KB_CODEBOOK_PLAIN           0u
#define KB_CODEBOOK_INDEX4          1u
#define KB_CODEBOOK_INDEX2          2u
#define KB_CODEBOOK_ENTRIES         16u
#define KB_CODEBOOK_ALIGN           16u

/* descriptor opcodes and pooling modes */
#define KB_OP_CONV                  0u
#define KB_OP_DWCONV                1u
#define KB_OP_DEFORM                2u
#define KB_OP_MATMUL                3u
#define KB_OP_ATTN                  4u
#define KB_OP_ROI                   5u

#define KB_POOL_NONE                0u
#define KB_POOL_1X2                 1u
#define KB_POOL_2X1                 2u
#define KB_POOL_2X2                 3u

/* descriptor word 0 */
#define KB_CTRL_OPCODE_SHIFT        0u
#define KB_CTRL_OPCODE_MASK         0xFu
#define KB_CTRL_WGT_INT4            (1u << 4)
#define KB_CTRL_IRQ_EN              (1u << 5)
#define KB_CTRL_FENCE               (1u << 6)
#define KB_CTRL_MASK_EN             (1u << 8)
#define KB_CTRL_OFFSET_SRC_MEM      (1u << 9)
#define KB_CTRL_OFFSET_GROUPS_SHIFT 10u
#define KB_CTRL_OFFSET_GROUPS_MASK  0x3u
#define KB_CTRL_RELU                (1u << 12)
#define KB_CTRL_POOL_SHIFT          13u
#define KB_CTRL_POOL_MASK           0x3u
#define KB_CTRL_OUT_OFFSETS         (1u << 15)
#define KB_CTRL_PAD_VALUE_SHIFT     16u
#define KB_CTRL_PAD_VALUE_MASK      0xFFu
#define KB_CTRL_CODEBOOK_SHIFT      25u
#define KB_CTRL_CODEBOOK_MASK       0x3u

/* descriptor word 1 */
#define KB_GEOM_KERNEL_H_SHIFT      0u
#define KB_GEOM_KERNEL_W_SHIFT      3u
#define KB_GEOM_KERNEL_MASK         0x7u
#define KB_GEOM_STRIDE_H_SHIFT      6u
#define KB_GEOM_STRIDE_W_SHIFT      8u
#define KB_GEOM_STRIDE_MASK         0x3u
#define KB_GEOM_DIL_H_SHIFT         10u
#define KB_GEOM_DIL_W_SHIFT         13u
#define KB_GEOM_DIL_MASK            0x7u
#define KB_GEOM_PAD_TOP_SHIFT       16u
#define KB_GEOM_PAD_LEFT_SHIFT      21u
#define KB_GEOM_PAD_MASK            0x1Fu
#define KB_GEOM_MARGIN_SHIFT        26u
#define KB_GEOM_MARGIN_MASK         0xFu

/* descriptor words 2 to 4: low field bits 11:0, high field bits 27:16 */
#define KB_PAIR_LO_SHIFT            0u
#define KB_PAIR_HI_SHIFT            16u
#define KB_PAIR_MASK                0xFFFu

/* descriptor word 5 */
#define KB_TILE_W_SHIFT             0u
#define KB_TILE_H_SHIFT             8u
#define KB_TILE_ZERO_POINT_SHIFT    16u

/* descriptor word 6 */
#define KB_CLIP_MIN_SHIFT           0u
#define KB_CLIP_MAX_SHIFT           8u

/* descriptor word 7, attention sampling only */
#define KB_ATTN_LEVELS_SHIFT        0u
#define KB_ATTN_LEVELS_MASK         0x7u
#define KB_ATTN_POINTS_SHIFT        4u
#define KB_ATTN_POINTS_MASK         0x7u
#define KB_ATTN_HEAD_SIZE_SHIFT     8u
#define KB_ATTN_HEAD_SIZE_MASK      0x7Fu
#define KB_ATTN_HEADS_SHIFT         16u
#define KB_ATTN_HEADS_MASK          0x1Fu

/* descriptor word 7, ROI alignment only */
#define KB_ROI_SAMPLES_LOG2_SHIFT   0u
#define KB_ROI_SAMPLES_LOG2_MASK    0x3u
#define KB_ROI_COUNT_SHIFT          16u
#define KB_ROI_COUNT_MASK           0x7FFu
#define KB_ROI_COUNT_MAX            1024u
#define KB_ROI_OUT_W_MAX            128u
#define KB_ROI_OUT_H_MAX            32u
#define KB_ROI_CHANNELS_MAX         256u

/* attention level table entry, words 4 to 6 use the pair layout of words 2 to 4 */
#define KB_LEVEL_TABLE_BYTES        128u
#define KB_LEVEL_TABLE_ALIGN        128u
#define KB_LEVEL_BYTES              32u
#define KB_LEVEL_WORD_BASE_LO       0u
#define KB_LEVEL_WORD_BASE_HI       1u
#define KB_LEVEL_WORD_ROW_STRIDE    2u
#define KB_LEVEL_WORD_GROUP_STRIDE  3u
#define KB_LEVEL_WORD_SIZE          4u
#define KB_LEVEL_WORD_WINDOW_ORIGIN 5u
#define KB_LEVEL_WORD_WINDOW_SIZE   6u
#define KB_LEVEL_WINDOW_MAX         256u

/* attention records and reference points */
#define KB_ATTN_POINT_BYTES         8u
#define KB_ATTN_REF_BYTES           4u

/* ROI record, coordinates in signed Q16.16 pixels */
#define KB_ROI_RECORD_BYTES         32u
#define KB_ROI_RECORD_ALIGN         32u
#define KB_ROI_FRAC_BITS            16u
#define KB_ROI_WINDOW_X_SHIFT       0u
#define KB_ROI_WINDOW_Y_SHIFT       12u
#define KB_ROI_WINDOW_MASK          0xFFFu
#define KB_ROI_WIDTH_BINS_SHIFT     24u
#define KB_ROI_WIDTH_BINS_MASK      0xFFu
#define KB_ROI_WINDOW_W_SHIFT       0u
#define KB_ROI_WINDOW_H_SHIFT       12u
#define KB_ROI_WINDOW_MAX           256u

#define KB_DESC_BYTES               128u
#define KB_WEIGHT_BLOCK_BYTES       512u
#define KB_INDEX4_BLOCK_BYTES       256u
#define KB_INDEX2_BLOCK_BYTES       128u
#define KB_PARAM_BYTES              8u
#define KB_OFFSET_RECORD_BYTES      48u

typedef struct {
  uint32_t ctrl;
  uint32_t geom;
  uint32_t in_size;
  uint32_t channels;
  uint32_t out_size;
  uint32_t tile;
  uint32_t clip;
  uint32_t attn; /* ROI shape in ROI alignment */
  uint32_t in_base_lo;
  uint32_t in_base_hi;
  uint32_t in_pixel_stride;
  uint32_t in_row_stride;
  uint32_t in_group_stride;
  uint32_t out_base_lo;
  uint32_t out_base_hi;
  uint32_t out_pixel_stride;
  uint32_t out_row_stride;
  uint32_t out_group_stride;
  uint32_t wgt_base_lo;
  uint32_t wgt_base_hi;
  uint32_t par_base_lo;
  uint32_t par_base_hi;
  uint32_t ofs_base_lo;
  uint32_t ofs_base_hi;
  uint32_t ofs_pixel_stride;
  uint32_t ofs_row_stride;
  uint32_t ofs_wgt_base_lo;
  uint32_t ofs_wgt_base_hi;
  uint32_t ofs_par_base_lo;
  uint32_t ofs_par_base_hi;
  uint32_t codebook_base_lo;
  uint32_t codebook_base_hi;
} kb_desc_t;

typedef struct {
  uint32_t base_lo;
  uint32_t base_hi;
  uint32_t row_stride;
  uint32_t group_stride;
  uint32_t size;
  uint32_t window_origin;
  uint32_t window_size;
  uint32_t reserved7;
} kb_level_t;

typedef struct {
  int32_t  p0_x;
  int32_t  p0_y;
  int32_t  u_x;
  int32_t  u_y;
  int32_t  v_x;
  int32_t  v_y;
  uint32_t window_origin;
  uint32_t window_size;
} kb_roi_t;

#endif
