#ifndef MDR_REGS_H
#define MDR_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define MDR_ID                  0x000u
#define MDR_VERSION             0x004u
#define MDR_CTRL                0x008u
#define MDR_STATUS              0x00Cu
#define MDR_IRQ_STATUS          0x010u
#define MDR_IRQ_ENABLE          0x014u
#define MDR_RING_BASE           0x018u
#define MDR_RING_SIZE           0x01Cu
#define MDR_RING_RPTR           0x020u
#define MDR_RING_WPTR           0x024u
#define MDR_TIME_LIMIT          0x028u
#define MDR_ERR_ADDR            0x02Cu
#define MDR_ERR_INFO            0x030u
#define MDR_POOL_EXT_BASE       0x034u
#define MDR_POOL_EXT_END        0x038u
#define MDR_POOL_EXT_ARM        0x03Cu
#define MDR_CNT_REJECT          0x040u
#define MDR_CNT_CULL            0x044u
#define MDR_LAST_TILE           0x048u
#define MDR_PASS_COUNT          0x04Cu
#define MDR_SIG_STATUS          0x050u
#define MDR_SIG_PASS            0x054u
#define MDR_SIG_MISMATCH        0x058u
#define MDR_SIG_FIRST           0x05Cu
#define MDR_SIG(r)              (0x060u + 4u * (r))
#define MDR_HIZ_DROPPED         0x080u

/* REGISTER VALUES */
#define MDR_ID_VALUE            0x4D445231u
#define MDR_VERSION_VALUE       0x00010200u

/* CTRL */
#define MDR_CTRL_ENABLE         (1u << 0)
#define MDR_CTRL_ABORT          (1u << 1)

/* STATUS */
#define MDR_STATUS_IDLE         (1u << 0)
#define MDR_STATUS_PASS_ACTIVE  (1u << 1)
#define MDR_STATUS_POOL_STALL   (1u << 2)
#define MDR_STATUS_RING_HALT    (1u << 3)
#define MDR_STATUS_PHASE_SHIFT  4
#define MDR_STATUS_PHASE_MASK   (0x7u << MDR_STATUS_PHASE_SHIFT)
#define MDR_PHASE_IDLE          0u
#define MDR_PHASE_GEOMETRY      1u
#define MDR_PHASE_RENDER        2u
#define MDR_PHASE_DRAIN         3u

/* IRQ_STATUS and IRQ_ENABLE */
#define MDR_IRQ_FENCE           (1u << 0)
#define MDR_IRQ_CMD_ERROR       (1u << 1)
#define MDR_IRQ_BUS_ERROR       (1u << 2)
#define MDR_IRQ_POOL            (1u << 3)
#define MDR_IRQ_TIME_LIMIT      (1u << 4)
#define MDR_IRQ_PASS_END        (1u << 5)
#define MDR_IRQ_SIG_MISMATCH    (1u << 6)

/* HIZ_DROPPED */
#define MDR_HIZ_DROPPED_COUNT_MASK 0x7FFFFFFFu
#define MDR_HIZ_DROPPED_VALID      (1u << 31)

/* ERR_INFO */
#define MDR_ERR_INFO_STATUS_MASK  0x7u
#define MDR_ERR_INFO_WRITE        (1u << 3)
#define MDR_ERR_INFO_CLIENT_SHIFT 4
#define MDR_ERR_INFO_CLIENT_MASK  (0x7u << MDR_ERR_INFO_CLIENT_SHIFT)
#define MDR_ERR_INFO_SIG_RECORD   0x1Au   /* error response to a fence or signature record: status 2, write, client 1 */

/* Pass status, in ERR_INFO and in the fence record */
#define MDR_PASS_DONE           0u
#define MDR_PASS_CMD_ERROR      1u
#define MDR_PASS_BUS_ERROR      2u
#define MDR_PASS_HOST_ABORT     3u
#define MDR_PASS_TIME_LIMIT     4u
#define MDR_PASS_RING_ERROR     5u

/* AXI IDs of the memory clients */
#define MDR_RD_RING             0u
#define MDR_RD_INDEX            1u
#define MDR_RD_VERTEX           2u
#define MDR_RD_BIN              3u
#define MDR_RD_RECORD           4u
#define MDR_RD_LOAD             5u
#define MDR_WR_BINNER           0u
#define MDR_WR_FENCE            1u
#define MDR_WR_STORE            2u

/* RING COMMANDS */
#define MDR_RING_BEAT_BYTES     16u
#define MDR_CMD_OPCODE_MASK     0xFFu
#define MDR_CMD_LEN_SHIFT       8
#define MDR_CMD_LEN_MASK        (0xFFu << MDR_CMD_LEN_SHIFT)
#define MDR_CMD_WORD0(op, beats) ((uint32_t)(op) | ((uint32_t)(beats) << MDR_CMD_LEN_SHIFT))

#define MDR_OP_NOP              0x00u
#define MDR_OP_SET_STATE        0x01u
#define MDR_OP_BEGIN_PASS       0x02u
#define MDR_OP_DRAW             0x03u
#define MDR_OP_END_PASS         0x04u
#define MDR_OP_FENCE            0x05u
#define MDR_OP_SIGNATURE        0x06u

#define MDR_NOP_BEATS           1u
#define MDR_SET_STATE_BEATS     3u
#define MDR_BEGIN_PASS_BEATS    7u
#define MDR_DRAW_BEATS          3u
#define MDR_END_PASS_BEATS      1u
#define MDR_FENCE_BEATS         1u
#define MDR_SIGNATURE_BEATS     7u

/* DRAW, word 1 */
#define MDR_DRAW_TOPO_SHIFT     0
#define MDR_DRAW_TOPO_MASK      (0x7u << MDR_DRAW_TOPO_SHIFT)
#define MDR_DRAW_INDEX_SHIFT    4
#define MDR_DRAW_INDEX_MASK     (0x3u << MDR_DRAW_INDEX_SHIFT)
#define MDR_DRAW_RESTART        (1u << 8)
#define MDR_DRAW_STRIDE_MASK    0xFFFu   /* word 3 */

/* DRAW word offsets after word 0 */
#define MDR_DRAW_W_FLAGS        1
#define MDR_DRAW_W_VERTEX_BASE  2
#define MDR_DRAW_W_STRIDE       3
#define MDR_DRAW_W_INDEX_BASE   4
#define MDR_DRAW_W_FIRST        5
#define MDR_DRAW_W_COUNT        6
#define MDR_DRAW_W_RESTART_IDX  7

#define MDR_TOPO_POINT_LIST     0u
#define MDR_TOPO_LINE_LIST      1u
#define MDR_TOPO_LINE_STRIP     2u
#define MDR_TOPO_TRI_LIST       3u
#define MDR_TOPO_TRI_STRIP      4u
#define MDR_TOPO_TRI_FAN        5u

#define MDR_INDEX_NONE          0u
#define MDR_INDEX_16            1u
#define MDR_INDEX_32            2u

/* FENCE word offsets after word 0 */
#define MDR_FENCE_W_ADDR        1
#define MDR_FENCE_W_VALUE       2

/* BEGIN_PASS word offsets after word 0 */
#define MDR_PASS_W_TARGET_BASE  1
#define MDR_PASS_W_STRIDE       2
#define MDR_PASS_W_SIZE         3
#define MDR_PASS_W_BIN_BASE     4
#define MDR_PASS_W_POOL_BASE    5
#define MDR_PASS_W_POOL_END     6
#define MDR_PASS_W_CLEAR_COLOR  7
#define MDR_PASS_W_CLEAR_DS     8
#define MDR_PASS_W_FLAGS        9
#define MDR_PASS_W_CLIP0(r)     (10 + 2 * (r))
#define MDR_PASS_W_CLIP1(r)     (11 + 2 * (r))
#define MDR_PASS_CLIP_RECTS     8

#define MDR_PASS_STRIDE_MASK    0xFFFFu
#define MDR_PASS_WIDTH_MASK     0x1FFFu
#define MDR_PASS_HEIGHT_SHIFT   16
#define MDR_PASS_HEIGHT_MASK    (0x1FFFu << MDR_PASS_HEIGHT_SHIFT)
#define MDR_PASS_DEPTH_MASK     0xFFFFFFu
#define MDR_PASS_STENCIL_SHIFT  24
#define MDR_PASS_COLOR_LOAD     (1u << 0)
#define MDR_PASS_STORE          (1u << 1)
#define MDR_PASS_HIZ            (1u << 2)
#define MDR_CLIP_X_MASK         0x1FFFu
#define MDR_CLIP_Y_SHIFT        16
#define MDR_CLIP_Y_MASK         (0x1FFFu << MDR_CLIP_Y_SHIFT)

/* SIGNATURE word offsets after word 0 */
#define MDR_SIG_REGIONS         8u
#define MDR_SIG_W_BASE          1
#define MDR_SIG_W_CTRL          2
#define MDR_SIG_W_RECT0(r)      (3 + 2 * (r))
#define MDR_SIG_W_RECT1(r)      (4 + 2 * (r))
#define MDR_SIG_W_EXPECT(r)     (19 + (r))

#define MDR_SIG_BASE_ALIGN      64u
#define MDR_SIG_SLOTS_MASK      0x1FFu   /* a power of two, 1 to 256 */
#define MDR_SIG_SLOTS_MAX       256u
#define MDR_SIG_ENABLE_SHIFT    16
#define MDR_SIG_ENABLE_MASK     (0xFFu << MDR_SIG_ENABLE_SHIFT)
#define MDR_SIG_COMPARE_SHIFT   24
#define MDR_SIG_COMPARE_MASK    (0xFFu << MDR_SIG_COMPARE_SHIFT)

/* Region corners are laid out as clip rectangles (MDR_CLIP_X_MASK, MDR_CLIP_Y_SHIFT, MDR_CLIP_Y_MASK) */

/* DRAW STATE, eight words of SET_STATE */
#define MDR_STATE_WORDS         8u

/* word 0 */
#define MDR_ST0_FILL_SHIFT          0
#define MDR_ST0_FILL_MASK           (0x3u << MDR_ST0_FILL_SHIFT)
#define MDR_ST0_CULL_SHIFT          2
#define MDR_ST0_CULL_MASK           (0x3u << MDR_ST0_CULL_SHIFT)
#define MDR_ST0_FRONT_CW            (1u << 4)
#define MDR_ST0_MSAA4               (1u << 5)
#define MDR_ST0_SHADE_EXT           (1u << 6)
#define MDR_ST0_CENTROID            (1u << 7)
#define MDR_ST0_LATE_Z              (1u << 8)
#define MDR_ST0_LINE_MODE_SHIFT     9
#define MDR_ST0_LINE_MODE_MASK      (0x3u << MDR_ST0_LINE_MODE_SHIFT)
#define MDR_ST0_ATTR_COUNT_SHIFT    11
#define MDR_ST0_ATTR_COUNT_MASK     (0xFu << MDR_ST0_ATTR_COUNT_SHIFT)
#define MDR_ST0_STIPPLE_EN          (1u << 15)
#define MDR_ST0_STIPPLE_PAT_SHIFT   16
#define MDR_ST0_STIPPLE_PAT_MASK    (0xFFFFu << MDR_ST0_STIPPLE_PAT_SHIFT)

#define MDR_FILL_SOLID              0u
#define MDR_FILL_CONSERVATIVE       1u
#define MDR_FILL_OUTLINE            2u
#define MDR_CULL_NONE               0u
#define MDR_CULL_BACK               1u
#define MDR_CULL_FRONT              2u
#define MDR_LINE_ALIASED            0u
#define MDR_LINE_WIDE               1u
#define MDR_LINE_SMOOTH             2u

/* word 1 */
#define MDR_ST1_LINE_WIDTH_SHIFT    0
#define MDR_ST1_LINE_WIDTH_MASK     (0xFFFFu << MDR_ST1_LINE_WIDTH_SHIFT)
#define MDR_ST1_POINT_SIZE_SHIFT    16
#define MDR_ST1_POINT_SIZE_MASK     (0xFFFFu << MDR_ST1_POINT_SIZE_SHIFT)

/* word 2 */
#define MDR_ST2_STIPPLE_FACTOR_SHIFT 0
#define MDR_ST2_STIPPLE_FACTOR_MASK (0xFFu << MDR_ST2_STIPPLE_FACTOR_SHIFT)
#define MDR_ST2_CLIP_EN_SHIFT       8
#define MDR_ST2_CLIP_EN_MASK        (0xFFu << MDR_ST2_CLIP_EN_SHIFT)
#define MDR_ST2_CLIP_EXCL_SHIFT     16
#define MDR_ST2_CLIP_EXCL_MASK      (0xFFu << MDR_ST2_CLIP_EXCL_SHIFT)

/* word 3: sample s at bits 8s+7:8s, x in the low nibble */
#define MDR_ST3_SAMPLE_SHIFT(s)     (8 * (s))
#define MDR_ST3_SAMPLE_X_MASK       0x0Fu
#define MDR_ST3_SAMPLE_Y_SHIFT      4

/* word 4 */
#define MDR_ST4_DEPTH_EN            (1u << 0)
#define MDR_ST4_DEPTH_FUNC_SHIFT    1
#define MDR_ST4_DEPTH_FUNC_MASK     (0x7u << MDR_ST4_DEPTH_FUNC_SHIFT)
#define MDR_ST4_DEPTH_WRITE         (1u << 4)
#define MDR_ST4_STENCIL_EN          (1u << 5)
#define MDR_ST4_STENCIL_FUNC_SHIFT  6
#define MDR_ST4_STENCIL_FUNC_MASK   (0x7u << MDR_ST4_STENCIL_FUNC_SHIFT)
#define MDR_ST4_SFAIL_SHIFT         9
#define MDR_ST4_SFAIL_MASK          (0x7u << MDR_ST4_SFAIL_SHIFT)
#define MDR_ST4_ZFAIL_SHIFT         12
#define MDR_ST4_ZFAIL_MASK          (0x7u << MDR_ST4_ZFAIL_SHIFT)
#define MDR_ST4_ZPASS_SHIFT         15
#define MDR_ST4_ZPASS_MASK          (0x7u << MDR_ST4_ZPASS_SHIFT)
#define MDR_ST4_STENCIL_REF_SHIFT   18
#define MDR_ST4_STENCIL_REF_MASK    (0xFFu << MDR_ST4_STENCIL_REF_SHIFT)

/* word 5 */
#define MDR_ST5_READ_MASK_SHIFT     0
#define MDR_ST5_READ_MASK_MASK      (0xFFu << MDR_ST5_READ_MASK_SHIFT)
#define MDR_ST5_WRITE_MASK_SHIFT    8
#define MDR_ST5_WRITE_MASK_MASK     (0xFFu << MDR_ST5_WRITE_MASK_SHIFT)
#define MDR_ST5_COLOR_MASK_SHIFT    16
#define MDR_ST5_COLOR_MASK_MASK     (0xFu << MDR_ST5_COLOR_MASK_SHIFT)
#define MDR_ST5_LOGIC_EN            (1u << 20)
#define MDR_ST5_LOGIC_OP_SHIFT      21
#define MDR_ST5_LOGIC_OP_MASK       (0xFu << MDR_ST5_LOGIC_OP_SHIFT)

/* word 6 */
#define MDR_ST6_BLEND_EN            (1u << 0)
#define MDR_ST6_SRC_RGB_SHIFT       1
#define MDR_ST6_SRC_RGB_MASK        (0xFu << MDR_ST6_SRC_RGB_SHIFT)
#define MDR_ST6_DST_RGB_SHIFT       5
#define MDR_ST6_DST_RGB_MASK        (0xFu << MDR_ST6_DST_RGB_SHIFT)
#define MDR_ST6_SRC_A_SHIFT         9
#define MDR_ST6_SRC_A_MASK          (0xFu << MDR_ST6_SRC_A_SHIFT)
#define MDR_ST6_DST_A_SHIFT         13
#define MDR_ST6_DST_A_MASK          (0xFu << MDR_ST6_DST_A_SHIFT)
#define MDR_ST6_EQ_RGB_SHIFT        17
#define MDR_ST6_EQ_RGB_MASK         (0x7u << MDR_ST6_EQ_RGB_SHIFT)
#define MDR_ST6_EQ_A_SHIFT          20
#define MDR_ST6_EQ_A_MASK           (0x7u << MDR_ST6_EQ_A_SHIFT)

/* word 7 is the blend constant, RGBA8 */

#define MDR_CMP_NEVER               0u
#define MDR_CMP_LESS                1u
#define MDR_CMP_EQUAL               2u
#define MDR_CMP_LEQUAL              3u
#define MDR_CMP_GREATER             4u
#define MDR_CMP_NOTEQUAL            5u
#define MDR_CMP_GEQUAL              6u
#define MDR_CMP_ALWAYS              7u

#define MDR_STENCIL_KEEP            0u
#define MDR_STENCIL_ZERO            1u
#define MDR_STENCIL_REPLACE         2u
#define MDR_STENCIL_INCR_SAT        3u
#define MDR_STENCIL_DECR_SAT        4u
#define MDR_STENCIL_INVERT          5u
#define MDR_STENCIL_INCR_WRAP       6u
#define MDR_STENCIL_DECR_WRAP       7u

#define MDR_BF_ZERO                 0u
#define MDR_BF_ONE                  1u
#define MDR_BF_SRC_COLOR            2u
#define MDR_BF_ONE_MINUS_SRC_COLOR  3u
#define MDR_BF_DST_COLOR            4u
#define MDR_BF_ONE_MINUS_DST_COLOR  5u
#define MDR_BF_SRC_ALPHA            6u
#define MDR_BF_ONE_MINUS_SRC_ALPHA  7u
#define MDR_BF_DST_ALPHA            8u
#define MDR_BF_ONE_MINUS_DST_ALPHA  9u
#define MDR_BF_CONST                10u
#define MDR_BF_ONE_MINUS_CONST      11u
#define MDR_BF_SRC_ALPHA_SATURATE   12u

#define MDR_BE_ADD                  0u
#define MDR_BE_SUB                  1u
#define MDR_BE_REV_SUB              2u
#define MDR_BE_MIN                  3u
#define MDR_BE_MAX                  4u

/* FENCE RECORD, 16 bytes */
#define MDR_FENCE_REC_VALUE         0
#define MDR_FENCE_REC_STATUS        1
#define MDR_FENCE_REC_LAST_TILE     2
#define MDR_FENCE_REC_PRIMS         3

/* SIGNATURE RECORD, 64 bytes at base + 64 * (n mod slots) */
#define MDR_SIG_REC_BYTES           64u
#define MDR_SIG_REC_PASS            0
#define MDR_SIG_REC_STATUS          1
#define MDR_SIG_REC_SIG(r)          (2 + (r))
#define MDR_SIG_REC_PASS_AGAIN      15

/* Status word of the record, and SIG_STATUS */
#define MDR_SIG_ST_MISMATCH_MASK    0xFFu
#define MDR_SIG_ST_ENABLE_SHIFT     8
#define MDR_SIG_ST_ENABLE_MASK      (0xFFu << MDR_SIG_ST_ENABLE_SHIFT)
#define MDR_SIG_ST_COMPARE_SHIFT    16
#define MDR_SIG_ST_COMPARE_MASK     (0xFFu << MDR_SIG_ST_COMPARE_SHIFT)
#define MDR_SIG_ST_PASS_SHIFT       24
#define MDR_SIG_ST_PASS_MASK        (0x7u << MDR_SIG_ST_PASS_SHIFT)
#define MDR_SIG_ST_REC_FAILED       (1u << 30)   /* SIG_STATUS only */
#define MDR_SIG_ST_VALID            (1u << 31)

/* BIN LISTS */
#define MDR_BIN_BLOCK_BYTES         64u
#define MDR_BIN_ENTRIES             15u
#define MDR_BIN_LINK_WORD           15u
#define MDR_BIN_ENTRY_ADDR_MASK     0x0FFFFFFFu
#define MDR_BIN_ENTRY_LEN_SHIFT     28

#endif /* MDR_REGS_H */
