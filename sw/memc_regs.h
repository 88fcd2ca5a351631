#ifndef MEMC_REGS_H
#define MEMC_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define MEMC_ID                     0x000u
#define MEMC_VERSION                0x004u
#define MEMC_CTRL                   0x008u
#define MEMC_STATUS                 0x00Cu
#define MEMC_IRQ_STATUS             0x010u
#define MEMC_IRQ_ENABLE             0x014u
#define MEMC_ERR_STATUS             0x018u
#define MEMC_AXI_ERR_CLIENT         0x01Cu
#define MEMC_REFUSE_CAUSE           0x020u
#define MEMC_SIZE                   0x024u
#define MEMC_FORMAT                 0x028u
#define MEMC_RATE                   0x02Cu
#define MEMC_GUARD                  0x030u
#define MEMC_CONST_VEC              0x034u
#define MEMC_LINK                   0x038u
#define MEMC_RING_BASE_LO(c)        (0x040u + 0x10u * (uint32_t)(c))
#define MEMC_RING_BASE_HI(c)        (0x044u + 0x10u * (uint32_t)(c))
#define MEMC_RING_STRIDE(c)         (0x048u + 0x10u * (uint32_t)(c))
#define MEMC_RING_COUNT(c)          (0x04Cu + 0x10u * (uint32_t)(c))
#define MEMC_IN_COUNT               0x0A0u
#define MEMC_OUT_COUNT              0x0A4u
#define MEMC_DROP_COUNT             0x0A8u
#define MEMC_SEQ_POS                0x0ACu
#define MEMC_LAST_SAD_PREV          0x0B0u
#define MEMC_LAST_SAD_SAME          0x0B4u
#define MEMC_ME_PENALTY             0x0C0u
#define MEMC_ME_PENALTY_PARAM       0x0C4u
#define MEMC_ME_CYCLES              0x0C8u
#define MEMC_VPOST_CTRL             0x0D0u
#define MEMC_GMF_CTRL               0x0D4u
#define MEMC_GMF_P1                 0x0D8u
#define MEMC_GMF_P2                 0x0DCu
#define MEMC_GMF_P3                 0x0E0u
#define MEMC_GMF_P4                 0x0E4u
#define MEMC_GMF_STATUS             0x0E8u
#define MEMC_VEC_PIC                0x0ECu
#define MEMC_VEC_SUM_X              0x0F0u
#define MEMC_VEC_SUM_Y              0x0F4u
#define MEMC_VEC_SQ_X               0x0F8u
#define MEMC_VEC_SQ_Y               0x0FCu
#define MEMC_VEC_INCONSISTENT       0x100u
#define MEMC_VEC_ERR_SUM            0x104u
#define MEMC_VPOST_CYCLES           0x108u
#define MEMC_DEINT_CTRL             0x110u
#define MEMC_NR_CTRL                0x114u
#define MEMC_PROC_CYCLES            0x118u
#define MEMC_UPC_MEDIAN             0x120u
#define MEMC_CAD_CTRL               0x140u
#define MEMC_CAD_THRESH             0x144u
#define MEMC_CUT_THRESH             0x148u
#define MEMC_CAD_STATUS             0x14Cu
#define MEMC_CAD_LOCK_COUNT         0x150u
#define MEMC_CAD_UNLOCK_COUNT       0x154u
#define MEMC_CUT_COUNT              0x158u
#define MEMC_CUT_PIC                0x15Cu

/* RESET VALUES */
#define MEMC_ID_VALUE               0x4D454D43u
#define MEMC_VERSION_VALUE          0x00010000u
#define MEMC_ME_PENALTY_RESET       0x10200800u
#define MEMC_ME_PENALTY_PARAM_RESET 0x00000000u
#define MEMC_VPOST_CTRL_RESET       0x00000408u
#define MEMC_GMF_CTRL_RESET         0x00100010u
#define MEMC_DEINT_CTRL_RESET       0x00000010u
#define MEMC_NR_CTRL_RESET          0x00600810u
#define MEMC_UPC_MEDIAN_RESET       0x00000804u
#define MEMC_CAD_CTRL_RESET         0x00003307u
#define MEMC_CAD_THRESH_RESET       0x0C080C04u
#define MEMC_CUT_THRESH_RESET       0x00102040u

/* RING CLASSES */
#define MEMC_RING_R                 0u
#define MEMC_RING_D                 1u
#define MEMC_RING_V                 2u
#define MEMC_RING_E                 3u
#define MEMC_RING_P                 4u
#define MEMC_RING_CLASSES           5u

/* CTRL */
#define MEMC_CTRL_ENABLE_SHIFT      0u
#define MEMC_CTRL_ENABLE_MASK       0x00000001u
#define MEMC_CTRL_COMMIT_SHIFT      1u
#define MEMC_CTRL_COMMIT_MASK       0x00000002u

/* STATUS */
#define MEMC_STATUS_PENDING_SHIFT    0u
#define MEMC_STATUS_PENDING_MASK     0x00000001u
#define MEMC_STATUS_CONFIGURED_SHIFT 1u
#define MEMC_STATUS_CONFIGURED_MASK  0x00000002u
#define MEMC_STATUS_IN_BUSY_SHIFT    2u
#define MEMC_STATUS_IN_BUSY_MASK     0x00000004u
#define MEMC_STATUS_OUT_BUSY_SHIFT   3u
#define MEMC_STATUS_OUT_BUSY_MASK    0x00000008u
#define MEMC_STATUS_DRAINING_SHIFT   4u
#define MEMC_STATUS_DRAINING_MASK    0x00000010u
#define MEMC_STATUS_ME_BUSY_SHIFT    5u
#define MEMC_STATUS_ME_BUSY_MASK     0x00000020u
#define MEMC_STATUS_PROC_BUSY_SHIFT  6u
#define MEMC_STATUS_PROC_BUSY_MASK   0x00000040u
#define MEMC_STATUS_VPOST_BUSY_SHIFT 7u
#define MEMC_STATUS_VPOST_BUSY_MASK  0x00000080u

/* IRQ_STATUS and IRQ_ENABLE */
#define MEMC_IRQ_IN_DONE_SHIFT      0u
#define MEMC_IRQ_IN_DONE_MASK       0x00000001u
#define MEMC_IRQ_OUT_DONE_SHIFT     1u
#define MEMC_IRQ_OUT_DONE_MASK      0x00000002u
#define MEMC_IRQ_APPLIED_SHIFT      2u
#define MEMC_IRQ_APPLIED_MASK       0x00000004u
#define MEMC_IRQ_REFUSED_SHIFT      3u
#define MEMC_IRQ_REFUSED_MASK       0x00000008u
#define MEMC_IRQ_ERROR_SHIFT        4u
#define MEMC_IRQ_ERROR_MASK         0x00000010u
#define MEMC_IRQ_CAD_LOCK_SHIFT     5u
#define MEMC_IRQ_CAD_LOCK_MASK      0x00000020u
#define MEMC_IRQ_CAD_UNLOCK_SHIFT   6u
#define MEMC_IRQ_CAD_UNLOCK_MASK    0x00000040u
#define MEMC_IRQ_CUT_SHIFT          7u
#define MEMC_IRQ_CUT_MASK           0x00000080u
#define MEMC_IRQ_ALL_MASK           0x000000FFu

/* ERR_STATUS */
#define MEMC_ERR_SHORT_LINE_SHIFT   0u
#define MEMC_ERR_SHORT_LINE_MASK    0x00000001u
#define MEMC_ERR_LONG_LINE_SHIFT    1u
#define MEMC_ERR_LONG_LINE_MASK     0x00000002u
#define MEMC_ERR_EARLY_SOP_SHIFT    2u
#define MEMC_ERR_EARLY_SOP_MASK     0x00000004u
#define MEMC_ERR_STRAY_SHIFT        3u
#define MEMC_ERR_STRAY_MASK         0x00000008u
#define MEMC_ERR_AXI_READ_SHIFT     4u
#define MEMC_ERR_AXI_READ_MASK      0x00000010u
#define MEMC_ERR_AXI_WRITE_SHIFT    5u
#define MEMC_ERR_AXI_WRITE_MASK     0x00000020u
#define MEMC_ERR_DROPPED_SHIFT      6u
#define MEMC_ERR_DROPPED_MASK       0x00000040u
#define MEMC_ERR_LINK_SHIFT         7u
#define MEMC_ERR_LINK_MASK          0x00000080u

/* AXI_ERR_CLIENT */
#define MEMC_AXI_ERR_CLIENT_READ_SHIFT  0u
#define MEMC_AXI_ERR_CLIENT_READ_MASK   0x00000FFFu
#define MEMC_AXI_ERR_CLIENT_WRITE_SHIFT 16u
#define MEMC_AXI_ERR_CLIENT_WRITE_MASK  0x000F0000u

/* REFUSE_CAUSE, one bit per rule, bit 7 reserved */
#define MEMC_REFUSE_WIDTH           0x00000001u
#define MEMC_REFUSE_HEIGHT          0x00000002u
#define MEMC_REFUSE_RATE            0x00000004u
#define MEMC_REFUSE_GUARD           0x00000008u
#define MEMC_REFUSE_RING_COUNT      0x00000010u
#define MEMC_REFUSE_RING_STRIDE     0x00000020u
#define MEMC_REFUSE_DROP_STRIPE     0x00000040u
#define MEMC_REFUSE_LINK            0x00000100u
#define MEMC_REFUSE_VEC_SOURCE      0x00000200u
#define MEMC_REFUSE_CAUSE_MASK      0x0000FFFFu

/* SIZE */
#define MEMC_SIZE_WIDTH_SHIFT       0u
#define MEMC_SIZE_WIDTH_MASK        0x00001FFFu
#define MEMC_SIZE_HEIGHT_SHIFT      16u
#define MEMC_SIZE_HEIGHT_MASK       0x1FFF0000u

/* FORMAT */
#define MEMC_FORMAT_INTERLACED_SHIFT       0u
#define MEMC_FORMAT_INTERLACED_MASK        0x00000001u
#define MEMC_FORMAT_DROP_MODE_SHIFT        1u
#define MEMC_FORMAT_DROP_MODE_MASK         0x00000002u
#define MEMC_FORMAT_NR_ENABLE_SHIFT        2u
#define MEMC_FORMAT_NR_ENABLE_MASK         0x00000004u
#define MEMC_FORMAT_OUT_INTERLACED_SHIFT   4u
#define MEMC_FORMAT_OUT_INTERLACED_MASK    0x00000010u
#define MEMC_FORMAT_OUT_FIRST_BOTTOM_SHIFT 5u
#define MEMC_FORMAT_OUT_FIRST_BOTTOM_MASK  0x00000020u
#define MEMC_FORMAT_VEC_CONST_SHIFT        8u
#define MEMC_FORMAT_VEC_CONST_MASK         0x00000100u
#define MEMC_FORMAT_ME_ENABLE_SHIFT        9u
#define MEMC_FORMAT_ME_ENABLE_MASK         0x00000200u

/* RATE */
#define MEMC_RATE_IN_SHIFT          0u
#define MEMC_RATE_IN_MASK           0x0000FFFFu
#define MEMC_RATE_OUT_SHIFT         16u
#define MEMC_RATE_OUT_MASK          0xFFFF0000u

/* GUARD */
#define MEMC_GUARD_LEFT_SHIFT       0u
#define MEMC_GUARD_LEFT_MASK        0x000000FFu
#define MEMC_GUARD_RIGHT_SHIFT      16u
#define MEMC_GUARD_RIGHT_MASK       0x00FF0000u

/* CONST_VEC, quarter pels, two's complement */
#define MEMC_CONST_VEC_X_SHIFT      0u
#define MEMC_CONST_VEC_X_MASK       0x000007FFu
#define MEMC_CONST_VEC_Y_SHIFT      16u
#define MEMC_CONST_VEC_Y_MASK       0x03FF0000u

/* LINK */
#define MEMC_LINK_STRIPE_MODE_SHIFT 0u
#define MEMC_LINK_STRIPE_MODE_MASK  0x00000001u
#define MEMC_LINK_CHAIN_FIRST_SHIFT 1u
#define MEMC_LINK_CHAIN_FIRST_MASK  0x00000002u
#define MEMC_LINK_LEADER_SHIFT      2u
#define MEMC_LINK_LEADER_MASK       0x00000004u

/* RINGS */
#define MEMC_RING_BASE_LO_MASK      0xFFFFF000u  /* address bits 31:12 */
#define MEMC_RING_BASE_HI_MASK      0x000000FFu  /* address bits 39:32 */
#define MEMC_RING_STRIDE_MASK       0xFFFFF000u
#define MEMC_RING_COUNT_MASK        0x0000000Fu
#define MEMC_RING_COUNT_MAX         8u

/* SEQ_POS */
#define MEMC_SEQ_POS_PIC_SHIFT      0u
#define MEMC_SEQ_POS_PIC_MASK       0x0000FFFFu
#define MEMC_SEQ_POS_ALPHA_SHIFT    16u
#define MEMC_SEQ_POS_ALPHA_MASK     0x007F0000u

/* ME_PENALTY and ME_PENALTY_PARAM */
#define MEMC_ME_PENALTY_SPATIAL_SHIFT     0u
#define MEMC_ME_PENALTY_SPATIAL_MASK      0x000000FFu
#define MEMC_ME_PENALTY_TEMPORAL_SHIFT    8u
#define MEMC_ME_PENALTY_TEMPORAL_MASK     0x0000FF00u
#define MEMC_ME_PENALTY_UPDATE_SHIFT      16u
#define MEMC_ME_PENALTY_UPDATE_MASK       0x00FF0000u
#define MEMC_ME_PENALTY_ZERO_SHIFT        24u
#define MEMC_ME_PENALTY_ZERO_MASK         0xFF000000u
#define MEMC_ME_PENALTY_PARAM_PARAM_SHIFT 0u
#define MEMC_ME_PENALTY_PARAM_PARAM_MASK  0x000000FFu

/* VPOST_CTRL, quarter pels */
#define MEMC_VPOST_CTRL_OCCLUSION_SHIFT   0u
#define MEMC_VPOST_CTRL_OCCLUSION_MASK    0x000000FFu
#define MEMC_VPOST_CTRL_DIVERGENCE_SHIFT  8u
#define MEMC_VPOST_CTRL_DIVERGENCE_MASK   0x0000FF00u

/* GMF_CTRL */
#define MEMC_GMF_CTRL_BOUND_SHIFT         0u
#define MEMC_GMF_CTRL_BOUND_MASK          0x000003FFu
#define MEMC_GMF_CTRL_MIN_SAMPLES_SHIFT   16u
#define MEMC_GMF_CTRL_MIN_SAMPLES_MASK    0x007F0000u

/* GMF_P1 to GMF_P4, two's complement */
#define MEMC_GMF_P12_MASK                 0x0000FFFFu  /* quarter pels, 4 fraction bits */
#define MEMC_GMF_P34_MASK                 0x0003FFFFu  /* quarter pels per pixel, 16 fraction bits */

/* GMF_STATUS */
#define MEMC_GMF_STATUS_PIC_SHIFT              0u
#define MEMC_GMF_STATUS_PIC_MASK               0x0000FFFFu
#define MEMC_GMF_STATUS_ACCEPTED_SHIFT         16u
#define MEMC_GMF_STATUS_ACCEPTED_MASK          0x007F0000u
#define MEMC_GMF_STATUS_DEGENERATE_SHIFT       24u
#define MEMC_GMF_STATUS_DEGENERATE_MASK        0x01000000u
#define MEMC_GMF_STATUS_REFIT_DEGENERATE_SHIFT 25u
#define MEMC_GMF_STATUS_REFIT_DEGENERATE_MASK  0x02000000u

/* VEC_PIC */
#define MEMC_VEC_PIC_MASK                 0x0000FFFFu

/* DEINT_CTRL, 12-bit sample steps */
#define MEMC_DEINT_CTRL_DELTA_SHIFT       0u
#define MEMC_DEINT_CTRL_DELTA_MASK        0x000000FFu

/* NR_CTRL */
#define MEMC_NR_CTRL_GAIN_SHIFT           0u
#define MEMC_NR_CTRL_GAIN_MASK            0x0000007Fu  /* 1/64 */
#define MEMC_NR_CTRL_SLOPE_SHIFT          8u
#define MEMC_NR_CTRL_SLOPE_MASK           0x0000FF00u  /* 1/4096 */
#define MEMC_NR_CTRL_THRESHOLD_SHIFT      16u
#define MEMC_NR_CTRL_THRESHOLD_MASK       0x3FFF0000u

/* UPC_MEDIAN */
#define MEMC_UPC_MEDIAN_THRESHOLD_SHIFT   0u
#define MEMC_UPC_MEDIAN_THRESHOLD_MASK    0x0000003Fu
#define MEMC_UPC_MEDIAN_SLOPE_SHIFT       8u
#define MEMC_UPC_MEDIAN_SLOPE_MASK        0x00007F00u

/* CAD_CTRL */
#define MEMC_CAD_CTRL_FILM_32_SHIFT       0u
#define MEMC_CAD_CTRL_FILM_32_MASK        0x00000001u
#define MEMC_CAD_CTRL_FILM_22_SHIFT       1u
#define MEMC_CAD_CTRL_FILM_22_MASK        0x00000002u
#define MEMC_CAD_CTRL_CUT_SHIFT           2u
#define MEMC_CAD_CTRL_CUT_MASK            0x00000004u
#define MEMC_CAD_CTRL_LOCK_PERIODS_SHIFT  8u
#define MEMC_CAD_CTRL_LOCK_PERIODS_MASK   0x00000F00u
#define MEMC_CAD_CTRL_AVG_SHIFT_SHIFT     12u
#define MEMC_CAD_CTRL_AVG_SHIFT_MASK      0x00007000u

/* CAD_THRESH, 1/16 */
#define MEMC_CAD_THRESH_SMALL_SHIFT       0u
#define MEMC_CAD_THRESH_SMALL_MASK        0x000000FFu
#define MEMC_CAD_THRESH_LARGE_SHIFT       8u
#define MEMC_CAD_THRESH_LARGE_MASK        0x0000FF00u
#define MEMC_CAD_THRESH_FLOOR_SHIFT       16u
#define MEMC_CAD_THRESH_FLOOR_MASK        0x00FF0000u
#define MEMC_CAD_THRESH_PAIR_SHIFT        24u
#define MEMC_CAD_THRESH_PAIR_MASK         0xFF000000u

/* CUT_THRESH */
#define MEMC_CUT_THRESH_RATIO_SHIFT       0u
#define MEMC_CUT_THRESH_RATIO_MASK        0x000000FFu  /* 1/16 */
#define MEMC_CUT_THRESH_HIST_SHIFT        8u
#define MEMC_CUT_THRESH_HIST_MASK         0x0000FF00u  /* 1/256 */
#define MEMC_CUT_THRESH_RAMP_STEP_SHIFT   16u
#define MEMC_CUT_THRESH_RAMP_STEP_MASK    0x00FF0000u  /* 1/64 */

/* CAD_STATUS */
#define MEMC_CAD_STATUS_CADENCE_SHIFT     0u
#define MEMC_CAD_STATUS_CADENCE_MASK      0x00000003u
#define MEMC_CAD_STATUS_PHASE_SHIFT       4u
#define MEMC_CAD_STATUS_PHASE_MASK        0x00000070u
#define MEMC_CAD_STATUS_RUN_SHIFT         8u
#define MEMC_CAD_STATUS_RUN_MASK          0x00000F00u
#define MEMC_CAD_STATUS_PIC_SHIFT         16u
#define MEMC_CAD_STATUS_PIC_MASK          0xFFFF0000u
#define MEMC_CAD_VIDEO                    0u
#define MEMC_CAD_32                       1u
#define MEMC_CAD_22                       2u

/* CUT_PIC */
#define MEMC_CUT_PIC_MASK                 0x0000FFFFu

/* FIELD ACCESS */
#define MEMC_FIELD_GET(reg, name) (((reg) & name##_MASK) >> name##_SHIFT)
#define MEMC_FIELD_SET(name, value) (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

#endif
