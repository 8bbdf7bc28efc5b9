/* =============================================================================
 * dgv_regs.h  Register map of the stereo depth engine
 * ============================================================================= */

#ifndef DGV_REGS_H
#define DGV_REGS_H

/* Every register is 32 bits wide in a 4 KB window, offsets in bytes */

/* -----------------------------------------------------------------------------
 * Control and status
 * ----------------------------------------------------------------------------- */
#define DGV_REG_ID                    0x000
#define DGV_REG_CTRL                  0x008
#define DGV_REG_STATUS                0x00C
#define DGV_REG_INT_STATUS            0x010
#define DGV_REG_INT_ENABLE            0x014
#define DGV_REG_REJECT_CODE           0x018
#define DGV_REG_COMP_ID               0x020
#define DGV_REG_COMP_CYCLES           0x024
#define DGV_REG_COMP_UPDATES          0x028
#define DGV_REG_COMP_POP              0x02C

#define DGV_ID_VALUE                  0x44475631u

#define DGV_CTRL_SUBMIT               (1u << 0)
#define DGV_CTRL_ABORT                (1u << 1)

#define DGV_STATUS_BUSY               (1u << 0)
#define DGV_STATUS_QUEUED_SHIFT       1
#define DGV_STATUS_QUEUED_MASK        (0x7u << 1)
#define DGV_STATUS_RECORDS_SHIFT      4
#define DGV_STATUS_RECORDS_MASK       (0x7u << 4)
#define DGV_STATUS_ABORTING           (1u << 8)

/* INT_STATUS (write 1 to clear) and INT_ENABLE */
#define DGV_INT_DONE                  (1u << 0)
#define DGV_INT_ERROR                 (1u << 1)
#define DGV_INT_REJECT                (1u << 2)
#define DGV_INT_ABORT_DONE            (1u << 3)
#define DGV_INT_ALL                   0xFu

#define DGV_REJECT_CODE_MASK          0x1Fu

#define DGV_COMP_ID_JOB_SHIFT         0
#define DGV_COMP_ID_JOB_MASK          0xFFFFu
#define DGV_COMP_ID_STATUS_SHIFT      16
#define DGV_COMP_ID_STATUS_MASK       (0x7u << 16)
#define DGV_COMP_ID_VALID             (1u << 31)

/* -----------------------------------------------------------------------------
 * Job descriptor
 * ----------------------------------------------------------------------------- */
#define DGV_REG_JOB_ID                0x100
#define DGV_REG_FRAME                 0x104
#define DGV_REG_ALGO                  0x108
#define DGV_REG_DISP                  0x10C
#define DGV_REG_COST                  0x110
#define DGV_REG_SMOOTH                0x114
#define DGV_REG_OUTER                 0x118
#define DGV_REG_TILE01                0x11C
#define DGV_REG_TILE23                0x120
#define DGV_REG_TILE4                 0x124
#define DGV_REG_POST                  0x128
#define DGV_REG_LEFT_BASE_LO          0x130
#define DGV_REG_LEFT_BASE_HI          0x134
#define DGV_REG_RIGHT_BASE_LO         0x138
#define DGV_REG_RIGHT_BASE_HI         0x13C
#define DGV_REG_IMG_STRIDE            0x140
#define DGV_REG_DISP_BASE_LO          0x148
#define DGV_REG_DISP_BASE_HI          0x14C
#define DGV_REG_DISP_STRIDE           0x150
#define DGV_REG_CONF_BASE_LO          0x158
#define DGV_REG_CONF_BASE_HI          0x15C
#define DGV_REG_CONF_STRIDE           0x160
#define DGV_REG_SCRATCH_BASE_LO       0x168
#define DGV_REG_SCRATCH_BASE_HI       0x16C
#define DGV_REG_SCRATCH_SIZE          0x170
#define DGV_REG_SPATIAL_LUT           0x180
#define DGV_REG_RANGE_LUT             0x1C0

#define DGV_JOB_ID_MASK               0xFFFFu

#define DGV_FRAME_WIDTH_SHIFT         0
#define DGV_FRAME_WIDTH_MASK          0xFFFu
#define DGV_FRAME_HEIGHT_SHIFT        16
#define DGV_FRAME_HEIGHT_MASK         (0x7FFu << 16)

#define DGV_ALGO_ALGORITHM_SHIFT      0
#define DGV_ALGO_ALGORITHM_MASK       0x3u
#define DGV_ALGO_LEVELS_SHIFT         4
#define DGV_ALGO_LEVELS_MASK          (0x7u << 4)
#define DGV_ALGO_HALF_RES             (1u << 8)
#define DGV_ALGO_MEDIAN_EN            (1u << 9)
#define DGV_ALGO_CENSUS_SHIFT         12
#define DGV_ALGO_CENSUS_MASK          (0x3u << 12)

#define DGV_ALGORITHM_BLOCK           0u
#define DGV_ALGORITHM_TILE            1u
#define DGV_ALGORITHM_HIERARCHICAL    2u

#define DGV_CENSUS_WINDOW_5X5         0u
#define DGV_CENSUS_WINDOW_7X7         1u
#define DGV_CENSUS_WINDOW_9X7         2u

#define DGV_DISP_RANGE_SHIFT          0
#define DGV_DISP_RANGE_MASK           0xFFu
#define DGV_DISP_ITERATIONS_SHIFT     8
#define DGV_DISP_ITERATIONS_MASK      (0x3Fu << 8)

#define DGV_COST_W_CENSUS_SHIFT       0
#define DGV_COST_W_CENSUS_MASK        0xFu
#define DGV_COST_W_AD_SHIFT           4
#define DGV_COST_W_AD_MASK            (0xFu << 4)
#define DGV_COST_AD_THRESH_SHIFT      8
#define DGV_COST_AD_THRESH_MASK       (0xFFu << 8)

#define DGV_SMOOTH_SLOPE_SHIFT        0
#define DGV_SMOOTH_SLOPE_MASK         0xFFu
#define DGV_SMOOTH_TRUNC_SHIFT        16
#define DGV_SMOOTH_TRUNC_MASK         (0x7FFFu << 16)

/* Outer iterations of level l (0..4) */
#define DGV_OUTER_SHIFT(level)        (4 * (level))
#define DGV_OUTER_MASK(level)         (0xFu << DGV_OUTER_SHIFT(level))

/* Tile widths: TILE01 holds levels 0 and 1, TILE23 levels 2 and 3, TILE4 level 4 */
#define DGV_TILE_LOW_SHIFT            0
#define DGV_TILE_LOW_MASK             0xFFFu
#define DGV_TILE_HIGH_SHIFT           16
#define DGV_TILE_HIGH_MASK            (0xFFFu << 16)
#define DGV_TILE4_OVERLAP_SHIFT       16
#define DGV_TILE4_OVERLAP_MASK        (0x1Fu << 16)

#define DGV_POST_UNIQ_THRESH_SHIFT    0
#define DGV_POST_UNIQ_THRESH_MASK     0xFFu
#define DGV_POST_CONF_SCALE_SHIFT     8
#define DGV_POST_CONF_SCALE_MASK      (0xFFu << 8)

/* Upper address bits of a base, in its _HI register */
#define DGV_BASE_HI_MASK              0xFFu

/* LUT bytes, little-endian within each word */
#define DGV_SPATIAL_LUT_ENTRIES       36
#define DGV_SPATIAL_LUT_INDEX(phase, k) (9 * (phase) + (k))
#define DGV_RANGE_LUT_ENTRIES         32

/* -----------------------------------------------------------------------------
 * Reject codes (REJECT_CODE) and completion status (COMP_ID)
 * ----------------------------------------------------------------------------- */
#define DGV_REJECT_NONE               0u
#define DGV_REJECT_QUEUE_FULL         1u
#define DGV_REJECT_ABORTING           2u
#define DGV_REJECT_ALGORITHM          3u
#define DGV_REJECT_FRAME_SIZE         4u
#define DGV_REJECT_RANGE_L            5u
#define DGV_REJECT_ITER_T             6u
#define DGV_REJECT_TL_PRODUCT         7u
#define DGV_REJECT_CENSUS             8u
#define DGV_REJECT_LEVELS             9u
#define DGV_REJECT_OUTER              10u
#define DGV_REJECT_TILE_WIDTH         11u
#define DGV_REJECT_OVERLAP            12u
#define DGV_REJECT_ALIGN              13u
#define DGV_REJECT_SCRATCH            14u

#define DGV_COMP_STATUS_OK            0u
#define DGV_COMP_STATUS_READ_ERROR    1u
#define DGV_COMP_STATUS_WRITE_ERROR   2u
#define DGV_COMP_STATUS_ABORTED       3u

/* -----------------------------------------------------------------------------
 * Queue sizes
 * ----------------------------------------------------------------------------- */
#define DGV_QUEUE_DEPTH               4
#define DGV_COMP_DEPTH                4

#endif /* DGV_REGS_H */
