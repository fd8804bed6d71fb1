/* =============================================================================
 * vtnr_regs.h : Villach-TNR register offsets and fields
 * ============================================================================= */

#ifndef VTNR_REGS_H
#define VTNR_REGS_H

/* =============================================================================
 * Identification
 * ============================================================================= */

#define VTNR_ID_VALUE                   0x56544E52u
#define VTNR_VERSION_VALUE              0x00010100u
#define VTNR_VERSION_MAJOR_SHIFT        16u
#define VTNR_VERSION_MAJOR_MASK         0xFFFF0000u
#define VTNR_VERSION_MINOR_SHIFT        8u
#define VTNR_VERSION_MINOR_MASK         0x0000FF00u
#define VTNR_VERSION_PATCH_SHIFT        0u
#define VTNR_VERSION_PATCH_MASK         0x000000FFu

#define VTNR_VERSION_MAJOR_VALUE        1u
#define VTNR_VERSION_MINOR_VALUE        1u
#define VTNR_VERSION_PATCH_VALUE        0u

/* =============================================================================
 * Register offsets, in bytes
 * ============================================================================= */

#define VTNR_ID                         0x000u
#define VTNR_VERSION                    0x004u
#define VTNR_CTRL                       0x008u
#define VTNR_STATUS                     0x00Cu
#define VTNR_IRQ_ENABLE                 0x010u
#define VTNR_STATE                      0x014u
#define VTNR_READ_ERR                   0x018u
#define VTNR_WRITE_ERR                  0x01Cu
#define VTNR_SIZE                       0x020u
#define VTNR_FORMAT                     0x024u
#define VTNR_FILTER                     0x028u
#define VTNR_BLEND                      0x02Cu
#define VTNR_SPATIAL                    0x030u
#define VTNR_SPATIAL_EDGE               0x034u

#define VTNR_NUM_SLOTS                  6u
#define VTNR_SLOT_LO(n)                 (0x040u + 8u * (n))
#define VTNR_SLOT_HI(n)                 (0x044u + 8u * (n))

#define VTNR_STATS_BASE                 0x400u
#define VTNR_STATS_WORDS                256u
#define VTNR_STATS(word)                (VTNR_STATS_BASE + 4u * (word))

/* =============================================================================
 * CTRL
 * ============================================================================= */

#define VTNR_CTRL_ENABLE_SHIFT          0u
#define VTNR_CTRL_ENABLE_MASK           0x00000001u
#define VTNR_CTRL_COMMIT_SHIFT          1u
#define VTNR_CTRL_COMMIT_MASK           0x00000002u
#define VTNR_CTRL_FLUSH_SHIFT           2u
#define VTNR_CTRL_FLUSH_MASK            0x00000004u

/* =============================================================================
 * STATUS and IRQ_ENABLE, one bit per event
 * ============================================================================= */

#define VTNR_EV_FRAME_DONE_SHIFT        0u
#define VTNR_EV_FRAME_DONE_MASK         0x00000001u
#define VTNR_EV_SCENE_CUT_SHIFT         1u
#define VTNR_EV_SCENE_CUT_MASK          0x00000002u
#define VTNR_EV_LENGTH_ERR_SHIFT        2u
#define VTNR_EV_LENGTH_ERR_MASK         0x00000004u
#define VTNR_EV_READ_ERR_SHIFT          3u
#define VTNR_EV_READ_ERR_MASK           0x00000008u
#define VTNR_EV_WRITE_ERR_SHIFT         4u
#define VTNR_EV_WRITE_ERR_MASK          0x00000010u
#define VTNR_EV_CONFIG_ERR_SHIFT        5u
#define VTNR_EV_CONFIG_ERR_MASK         0x00000020u
#define VTNR_EV_STATS_READY_SHIFT       6u
#define VTNR_EV_STATS_READY_MASK        0x00000040u
#define VTNR_EV_ANGLE_ERR_SHIFT         7u
#define VTNR_EV_ANGLE_ERR_MASK          0x00000080u
#define VTNR_EV_ALL_SHIFT               0u
#define VTNR_EV_ALL_MASK                0x000000FFu

/* =============================================================================
 * STATE
 * ============================================================================= */

#define VTNR_STATE_ACTIVE_SHIFT         0u
#define VTNR_STATE_ACTIVE_MASK          0x00000001u
#define VTNR_STATE_COMMIT_SHIFT         1u
#define VTNR_STATE_COMMIT_MASK          0x00000002u
#define VTNR_STATE_FLUSH_SHIFT          2u
#define VTNR_STATE_FLUSH_MASK           0x00000004u
#define VTNR_STATE_FRAME_COUNT_SHIFT    16u
#define VTNR_STATE_FRAME_COUNT_MASK     0xFFFF0000u

/* =============================================================================
 * READ_ERR and WRITE_ERR
 * ============================================================================= */

#define VTNR_ERR_FRAME_SHIFT            0u
#define VTNR_ERR_FRAME_MASK             0x0000FFFFu
/* REF is a READ_ERR field, it reads as zero in WRITE_ERR */
#define VTNR_ERR_REF_SHIFT              16u
#define VTNR_ERR_REF_MASK               0x00030000u
#define VTNR_ERR_RESP_SHIFT             18u
#define VTNR_ERR_RESP_MASK              0x000C0000u
#define VTNR_ERR_SLOT_SHIFT             20u
#define VTNR_ERR_SLOT_MASK              0x00700000u

#define VTNR_RESP_SLVERR                2u
#define VTNR_RESP_DECERR                3u

/* =============================================================================
 * SIZE
 * ============================================================================= */

#define VTNR_SIZE_WIDTH_SHIFT           0u
#define VTNR_SIZE_WIDTH_MASK            0x00001FFFu
#define VTNR_SIZE_HEIGHT_SHIFT          16u
#define VTNR_SIZE_HEIGHT_MASK           0x1FFF0000u

#define VTNR_SIZE_MIN                   64u
#define VTNR_SIZE_MAX                   4096u

/* =============================================================================
 * FORMAT
 * ============================================================================= */

#define VTNR_FORMAT_DEPTH_SHIFT         0u
#define VTNR_FORMAT_DEPTH_MASK          0x00000003u
#define VTNR_FORMAT_BLOCK16_SHIFT       4u
#define VTNR_FORMAT_BLOCK16_MASK        0x00000010u
#define VTNR_FORMAT_RANGE_SHIFT         8u
#define VTNR_FORMAT_RANGE_MASK          0x00001F00u
#define VTNR_FORMAT_HISTORY_SHIFT       16u
#define VTNR_FORMAT_HISTORY_MASK        0x00070000u
#define VTNR_FORMAT_ANGLES_SHIFT        20u
#define VTNR_FORMAT_ANGLES_MASK         0x00700000u

#define VTNR_DEPTH_8                    0u
#define VTNR_DEPTH_10                   1u
#define VTNR_DEPTH_12                   2u
#define VTNR_DEPTH_16                   3u

#define VTNR_RANGE_MIN                  4u
#define VTNR_RANGE_MAX                  16u
#define VTNR_HISTORY_MIN                1u
#define VTNR_HISTORY_MAX                5u
#define VTNR_ANGLES_MIN                 1u
#define VTNR_ANGLES_MAX                 5u

/* =============================================================================
 * FILTER and BLEND
 * ============================================================================= */

#define VTNR_FILTER_EXCL_MULT_SHIFT     0u
#define VTNR_FILTER_EXCL_MULT_MASK      0x000000FFu
#define VTNR_FILTER_CUT_FRACTION_SHIFT  8u
#define VTNR_FILTER_CUT_FRACTION_MASK   0x0000FF00u
#define VTNR_FILTER_PENALTY_SHIFT       16u
#define VTNR_FILTER_PENALTY_MASK        0x00FF0000u

#define VTNR_BLEND_WEIGHT_SHIFT         0u
#define VTNR_BLEND_WEIGHT_MASK          0x000001FFu
#define VTNR_BLEND_WEIGHT_MAX           256u

/* =============================================================================
 * SPATIAL and SPATIAL_EDGE
 * ============================================================================= */

#define VTNR_SPATIAL_ENABLE_SHIFT       0u
#define VTNR_SPATIAL_ENABLE_MASK        0x00000001u
#define VTNR_SPATIAL_STRENGTH_SHIFT     16u
#define VTNR_SPATIAL_STRENGTH_MASK      0x01FF0000u
#define VTNR_SPATIAL_STRENGTH_MAX       256u

#define VTNR_SPATIAL_EDGE_THRESHOLD_SHIFT 0u
#define VTNR_SPATIAL_EDGE_THRESHOLD_MASK  0x0000FFFFu
#define VTNR_SPATIAL_EDGE_GAIN_SHIFT      16u
#define VTNR_SPATIAL_EDGE_GAIN_MASK       0x00FF0000u

/* =============================================================================
 * Slot bases
 * ============================================================================= */

/* A base is 4 KB aligned. LO holds address bits 31:12 in place, HI holds
 * address bits 39:32 in its low byte. */
#define VTNR_SLOT_LO_BASE_SHIFT         12u
#define VTNR_SLOT_LO_BASE_MASK          0xFFFFF000u
#define VTNR_SLOT_HI_BASE_SHIFT         0u
#define VTNR_SLOT_HI_BASE_MASK          0x000000FFu
#define VTNR_SLOT_ALIGN                 4096u

/* =============================================================================
 * Reset values
 * ============================================================================= */

#define VTNR_SIZE_RESET                 0x00400040u
#define VTNR_FORMAT_RESET               0x00151010u
#define VTNR_FILTER_RESET               0x00088030u
#define VTNR_BLEND_RESET                0x00000100u
#define VTNR_SPATIAL_RESET              0x01000000u
#define VTNR_SPATIAL_EDGE_RESET         0x00400020u

/* =============================================================================
 * Statistics window, word indexes
 * ============================================================================= */

#define VTNR_STATS_HIST_FIRST           0u
#define VTNR_STATS_HIST_BINS            64u
#define VTNR_STATS_EXCL_FIRST           64u
#define VTNR_STATS_EXCL_COUNT           4u
#define VTNR_STATS_MEAN_V1              68u
#define VTNR_STATS_FRAME                69u
#define VTNR_STATS_BLOCKS               70u
#define VTNR_STATS_ANGLE                71u

#define VTNR_STATS_MEAN_X_SHIFT         0u
#define VTNR_STATS_MEAN_X_MASK          0x0000FFFFu
#define VTNR_STATS_MEAN_Y_SHIFT         16u
#define VTNR_STATS_MEAN_Y_MASK          0xFFFF0000u
#define VTNR_STATS_FRAME_CUT_SHIFT      0u
#define VTNR_STATS_FRAME_CUT_MASK       0x00000001u
#define VTNR_STATS_FRAME_NUMBER_SHIFT   16u
#define VTNR_STATS_FRAME_NUMBER_MASK    0xFFFF0000u
#define VTNR_STATS_ANGLE_STEER_SHIFT    0u
#define VTNR_STATS_ANGLE_STEER_MASK     0x00000007u
#define VTNR_STATS_ANGLE_K_SHIFT        4u
#define VTNR_STATS_ANGLE_K_MASK         0x00000070u

/* =============================================================================
 * Field access
 * ============================================================================= */

#define VTNR_FIELD_GET(value, field)    (((value) & field##_MASK) >> field##_SHIFT)
#define VTNR_FIELD_PUT(value, field)    (((value) << field##_SHIFT) & field##_MASK)

#endif /* VTNR_REGS_H */
