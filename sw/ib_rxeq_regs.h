/* =============================================================================
 * ib_rxeq_regs.h : register map of the receive equalizer
 * ============================================================================= */

#ifndef IB_RXEQ_REGS_H
#define IB_RXEQ_REGS_H

/* Addresses are byte offsets of 32-bit registers. A field mask is given in
 * place, so (value & MASK) >> SHIFT extracts the field. The comment after a
 * mask gives the access type: RW, RO, W1C, or W1 (write 1 to act, reads 0).
 * Reset values that depend on the build take the build parameter. */

/* -----------------------------------------------------------------------------
 * Identification
 * -------------------------------------------------------------------------- */
#define IB_ID                           0x000u
#define IB_ID_RESET                     0x49425251u
#define IB_VERSION                      0x004u
#define IB_VERSION_RESET                0x00010001u
#define IB_VERSION_MINOR_SHIFT          0
#define IB_VERSION_MINOR_MASK           0x0000FFFFu /* RO */
#define IB_VERSION_MAJOR_SHIFT          16
#define IB_VERSION_MAJOR_MASK           0xFFFF0000u /* RO */

#define IB_BUILD0                       0x008u
#define IB_BUILD0_RESET(n, taps)        (((unsigned)(taps) << 16) | (unsigned)(n))
#define IB_BUILD0_N_SHIFT               0
#define IB_BUILD0_N_MASK                0x0000FFFFu /* RO */
#define IB_BUILD0_EQ_TAPS_SHIFT         16
#define IB_BUILD0_EQ_TAPS_MASK          0x00FF0000u /* RO */

#define IB_BUILD1                       0x00Cu
#define IB_BUILD1_RESET(wd, wt, wf, we) (((unsigned)(we) << 24) | ((unsigned)(wf) << 16) | \
                                         ((unsigned)(wt) << 8) | (unsigned)(wd))
#define IB_BUILD1_WD_SHIFT              0
#define IB_BUILD1_WD_MASK               0x000000FFu /* RO */
#define IB_BUILD1_WT_SHIFT              8
#define IB_BUILD1_WT_MASK               0x0000FF00u /* RO */
#define IB_BUILD1_WF_SHIFT              16
#define IB_BUILD1_WF_MASK               0x00FF0000u /* RO */
#define IB_BUILD1_WE_SHIFT              24
#define IB_BUILD1_WE_MASK               0xFF000000u /* RO */

/* -----------------------------------------------------------------------------
 * Control and status
 * -------------------------------------------------------------------------- */
#define IB_CTRL                         0x010u
#define IB_CTRL_RESET                   0x00000000u
#define IB_CTRL_ENABLE_SHIFT            0
#define IB_CTRL_ENABLE_MASK             0x00000001u /* RW */
#define IB_CTRL_DP_RESET_SHIFT          1
#define IB_CTRL_DP_RESET_MASK           0x00000002u /* RW */
#define IB_CTRL_AUTO_REACQ_SHIFT        2
#define IB_CTRL_AUTO_REACQ_MASK         0x00000004u /* RW */
#define IB_CTRL_COMMIT_SHIFT            8
#define IB_CTRL_COMMIT_MASK             0x00000100u /* W1 */
#define IB_CTRL_ACQ_RESTART_SHIFT       9
#define IB_CTRL_ACQ_RESTART_MASK        0x00000200u /* W1 */

#define IB_STATUS                       0x014u
#define IB_STATUS_RESET                 0x00000000u
#define IB_STATUS_COMMIT_BUSY_SHIFT     0
#define IB_STATUS_COMMIT_BUSY_MASK      0x00000001u /* RO */
#define IB_STATUS_SWAP_PENDING_SHIFT    1
#define IB_STATUS_SWAP_PENDING_MASK     0x00000002u /* RO */
#define IB_STATUS_GEN_BUSY_SHIFT        2
#define IB_STATUS_GEN_BUSY_MASK         0x00000004u /* RO */
#define IB_STATUS_SCAN_BUSY_SHIFT       3
#define IB_STATUS_SCAN_BUSY_MASK        0x00000008u /* RO */
#define IB_STATUS_BANK_SHIFT            4
#define IB_STATUS_BANK_MASK             0x00000010u /* RO */
#define IB_STATUS_EPOCH_SHIFT           5
#define IB_STATUS_EPOCH_MASK            0x00000020u /* RO */
#define IB_STATUS_LOCK_X_SHIFT          6
#define IB_STATUS_LOCK_X_MASK           0x00000040u /* RO */
#define IB_STATUS_LOCK_Y_SHIFT          7
#define IB_STATUS_LOCK_Y_MASK           0x00000080u /* RO */
#define IB_STATUS_DP_ACTIVE_SHIFT       8
#define IB_STATUS_DP_ACTIVE_MASK        0x00000100u /* RO */

/* IRQ_STATUS bits are W1C, IRQ_ENABLE bits RW, at the same positions */
#define IB_IRQ_STATUS                   0x018u
#define IB_IRQ_STATUS_RESET             0x00000000u
#define IB_IRQ_ENABLE                   0x01Cu
#define IB_IRQ_ENABLE_RESET             0x00000000u
#define IB_IRQ_SAT_SHIFT                0
#define IB_IRQ_GB_OVERFLOW_SHIFT        1
#define IB_IRQ_CD_CLAMP_SHIFT           2
#define IB_IRQ_LOCK_LOSS_X_SHIFT        3
#define IB_IRQ_LOCK_LOSS_Y_SHIFT        4
#define IB_IRQ_SLIP_X_SHIFT             5
#define IB_IRQ_SLIP_Y_SHIFT             6
#define IB_IRQ_SINGULAR_SHIFT           7
#define IB_IRQ_LOCK_X_SHIFT             8
#define IB_IRQ_LOCK_Y_SHIFT             9
#define IB_IRQ_SWAP_DONE_SHIFT          10
#define IB_IRQ_GEN_DONE_SHIFT           11
#define IB_IRQ_SCAN_DONE_SHIFT          12
#define IB_IRQ_COMMIT_DONE_SHIFT        13
#define IB_IRQ_COUNT                    14
#define IB_IRQ_ALL_MASK                 0x00003FFFu

#define IB_EPOCH                        0x020u
#define IB_EPOCH_RESET                  0x00000000u
#define IB_EPOCH_PENDING_SHIFT          0
#define IB_EPOCH_PENDING_MASK           0x00000001u /* RO */
#define IB_EPOCH_SEEN_SHIFT             1
#define IB_EPOCH_SEEN_MASK              0x00000002u /* RO */

/* -----------------------------------------------------------------------------
 * Front end, shadowed
 * -------------------------------------------------------------------------- */
#define IB_FE_CTRL                      0x040u
#define IB_FE_CTRL_RESET                0x00068800u
#define IB_FE_CTRL_DC_FREEZE_SHIFT      0
#define IB_FE_CTRL_DC_FREEZE_MASK       0x00000001u /* RW */
#define IB_FE_CTRL_IQ_FREEZE_SHIFT      1
#define IB_FE_CTRL_IQ_FREEZE_MASK       0x00000002u /* RW */
#define IB_FE_CTRL_AGC_FREEZE_SHIFT     2
#define IB_FE_CTRL_AGC_FREEZE_MASK      0x00000004u /* RW */
#define IB_FE_CTRL_DC_PRESET_SHIFT      4
#define IB_FE_CTRL_DC_PRESET_MASK       0x00000010u /* RW */
#define IB_FE_CTRL_IQ_PRESET_SHIFT      5
#define IB_FE_CTRL_IQ_PRESET_MASK       0x00000020u /* RW */
#define IB_FE_CTRL_AGC_PRESET_SHIFT     6
#define IB_FE_CTRL_AGC_PRESET_MASK      0x00000040u /* RW */
#define IB_FE_CTRL_DC_MU_SHIFT          8
#define IB_FE_CTRL_DC_MU_MASK           0x00000F00u /* RW */
#define IB_FE_CTRL_IQ_MU_SHIFT          12
#define IB_FE_CTRL_IQ_MU_MASK           0x0000F000u /* RW */
#define IB_FE_CTRL_AGC_MU_SHIFT         16
#define IB_FE_CTRL_AGC_MU_MASK          0x000F0000u /* RW */

#define IB_FE_SKEW                      0x044u
#define IB_FE_SKEW_RESET                0x00000000u
#define IB_FE_SKEW_XI_SHIFT             0
#define IB_FE_SKEW_XI_MASK              0x0000000Fu /* RW */
#define IB_FE_SKEW_XQ_SHIFT             8
#define IB_FE_SKEW_XQ_MASK              0x00000F00u /* RW */
#define IB_FE_SKEW_YI_SHIFT             16
#define IB_FE_SKEW_YI_MASK              0x000F0000u /* RW */
#define IB_FE_SKEW_YQ_SHIFT             24
#define IB_FE_SKEW_YQ_MASK              0x0F000000u /* RW */

#define IB_FE_AGC_TGT                   0x048u
#define IB_FE_AGC_TGT_RESET             0x00002400u
#define IB_FE_AGC_TGT_TARGET_SHIFT      0
#define IB_FE_AGC_TGT_TARGET_MASK       0x0000FFFFu /* RW */

#define IB_FE_DC_PRE_X                  0x04Cu
#define IB_FE_DC_PRE_X_RESET            0x00000000u
#define IB_FE_DC_PRE_X_XI_SHIFT         0
#define IB_FE_DC_PRE_X_XI_MASK          0x0000FFFFu /* RW */
#define IB_FE_DC_PRE_X_XQ_SHIFT         16
#define IB_FE_DC_PRE_X_XQ_MASK          0xFFFF0000u /* RW */

#define IB_FE_DC_PRE_Y                  0x050u
#define IB_FE_DC_PRE_Y_RESET            0x00000000u
#define IB_FE_DC_PRE_Y_YI_SHIFT         0
#define IB_FE_DC_PRE_Y_YI_MASK          0x0000FFFFu /* RW */
#define IB_FE_DC_PRE_Y_YQ_SHIFT         16
#define IB_FE_DC_PRE_Y_YQ_MASK          0xFFFF0000u /* RW */

#define IB_FE_IQ_PRE                    0x054u
#define IB_FE_IQ_PRE_RESET              0x00000000u
#define IB_FE_IQ_PRE_X_SHIFT            0
#define IB_FE_IQ_PRE_X_MASK             0x0000FFFFu /* RW */
#define IB_FE_IQ_PRE_Y_SHIFT            16
#define IB_FE_IQ_PRE_Y_MASK             0xFFFF0000u /* RW */

#define IB_FE_AGC_PRE_X                 0x058u
#define IB_FE_AGC_PRE_X_RESET           0x09000900u
#define IB_FE_AGC_PRE_X_XI_SHIFT        0
#define IB_FE_AGC_PRE_X_XI_MASK         0x0000FFFFu /* RW */
#define IB_FE_AGC_PRE_X_XQ_SHIFT        16
#define IB_FE_AGC_PRE_X_XQ_MASK         0xFFFF0000u /* RW */

#define IB_FE_AGC_PRE_Y                 0x05Cu
#define IB_FE_AGC_PRE_Y_RESET           0x09000900u
#define IB_FE_AGC_PRE_Y_YI_SHIFT        0
#define IB_FE_AGC_PRE_Y_YI_MASK         0x0000FFFFu /* RW */
#define IB_FE_AGC_PRE_Y_YQ_SHIFT        16
#define IB_FE_AGC_PRE_Y_YQ_MASK         0xFFFF0000u /* RW */

/* Loop state, two 16-bit lanes or polarizations per register */
#define IB_FE_DC_X                      0x060u
#define IB_FE_DC_X_RESET                0x00000000u
#define IB_FE_DC_Y                      0x064u
#define IB_FE_DC_Y_RESET                0x00000000u
#define IB_FE_IQ                        0x068u
#define IB_FE_IQ_RESET                  0x00000000u
#define IB_FE_AGC_X                     0x06Cu
#define IB_FE_AGC_X_RESET               0x00000000u
#define IB_FE_AGC_Y                     0x070u
#define IB_FE_AGC_Y_RESET               0x00000000u
#define IB_FE_STATE_LOW_SHIFT           0
#define IB_FE_STATE_LOW_MASK            0x0000FFFFu /* RO */
#define IB_FE_STATE_HIGH_SHIFT          16
#define IB_FE_STATE_HIGH_MASK           0xFFFF0000u /* RO */

/* -----------------------------------------------------------------------------
 * Dispersion compensation, immediate
 * -------------------------------------------------------------------------- */
#define IB_CD_CTRL                      0x080u
#define IB_CD_CTRL_RESET                0x00000000u
#define IB_CD_CTRL_SRC_SHIFT            0
#define IB_CD_CTRL_SRC_MASK             0x00000001u /* RW */
#define IB_CD_CTRL_WINDOW_SHIFT         1
#define IB_CD_CTRL_WINDOW_MASK          0x00000002u /* RW */
#define IB_CD_CTRL_SCAN_SHIFT           2
#define IB_CD_CTRL_SCAN_MASK            0x00000004u /* RW */
#define IB_CD_CTRL_GEN_SHIFT            8
#define IB_CD_CTRL_GEN_MASK             0x00000100u /* W1 */
#define IB_CD_CTRL_SWAP_SHIFT           9
#define IB_CD_CTRL_SWAP_MASK            0x00000200u /* W1 */
#define IB_CD_CTRL_SCAN_GO_SHIFT        10
#define IB_CD_CTRL_SCAN_GO_MASK         0x00000400u /* W1 */

#define IB_CD_DISP                      0x084u
#define IB_CD_DISP_RESET                0x00000000u
#define IB_CD_DISP_DISP_SHIFT           0
#define IB_CD_DISP_DISP_MASK            0x0000FFFFu /* RW */

#define IB_CD_STATUS                    0x088u
#define IB_CD_STATUS_RESET              0x00000000u
#define IB_CD_STATUS_GEN_BUSY_SHIFT     0
#define IB_CD_STATUS_GEN_BUSY_MASK      0x00000001u /* RO */
#define IB_CD_STATUS_SCAN_BUSY_SHIFT    1
#define IB_CD_STATUS_SCAN_BUSY_MASK     0x00000002u /* RO */
#define IB_CD_STATUS_SWAP_PENDING_SHIFT 2
#define IB_CD_STATUS_SWAP_PENDING_MASK  0x00000004u /* RO */
#define IB_CD_STATUS_BANK_SHIFT         3
#define IB_CD_STATUS_BANK_MASK          0x00000008u /* RO */
#define IB_CD_STATUS_DISP_USED_SHIFT    16
#define IB_CD_STATUS_DISP_USED_MASK     0xFFFF0000u /* RO */

#define IB_CD_WIN_INDEX                 0x08Cu
#define IB_CD_WIN_INDEX_RESET           0x00000000u
#define IB_CD_WIN_INDEX_INDEX_SHIFT     0
#define IB_CD_WIN_INDEX_INDEX_MASK      0x00000FFFu /* RW */
#define IB_CD_WIN_INDEX_POL_SHIFT       16
#define IB_CD_WIN_INDEX_POL_MASK        0x00010000u /* RW */

/* Entry of the inactive bank; values sign-extended to 16 bits on read */
#define IB_CD_WIN_DATA                  0x090u
#define IB_CD_WIN_DATA_RESET            0x00000000u
#define IB_CD_WIN_DATA_RE_SHIFT         0
#define IB_CD_WIN_DATA_RE_MASK          0x0000FFFFu /* RW */
#define IB_CD_WIN_DATA_IM_SHIFT         16
#define IB_CD_WIN_DATA_IM_MASK          0xFFFF0000u /* RW */

#define IB_CD_SCAN_CFG                  0x094u
#define IB_CD_SCAN_CFG_RESET            0x04100064u
#define IB_CD_SCAN_CFG_STEP_SHIFT       0
#define IB_CD_SCAN_CFG_STEP_MASK        0x0000FFFFu /* RW */
#define IB_CD_SCAN_CFG_COUNT_SHIFT      16
#define IB_CD_SCAN_CFG_COUNT_MASK       0x00FF0000u /* RW */
#define IB_CD_SCAN_CFG_BLOCKS_SHIFT     24
#define IB_CD_SCAN_CFG_BLOCKS_MASK      0xFF000000u /* RW */

#define IB_CD_SCAN_BASE                 0x098u
#define IB_CD_SCAN_BASE_RESET           0x00000000u
#define IB_CD_SCAN_BASE_BASE_SHIFT      0
#define IB_CD_SCAN_BASE_BASE_MASK       0x0000FFFFu /* RW */

#define IB_CD_TONE                      0x09Cu
#define IB_CD_TONE_RESET                0x00000000u
#define IB_CD_SCAN_DISP                 0x0A0u
#define IB_CD_SCAN_DISP_RESET           0x00000000u
#define IB_CD_SCAN_DISP_DISP_SHIFT      0
#define IB_CD_SCAN_DISP_DISP_MASK       0x0000FFFFu /* RO */

/* -----------------------------------------------------------------------------
 * Timing recovery, shadowed
 * -------------------------------------------------------------------------- */
#define IB_TR_CTRL                      0x0C0u
#define IB_TR_CTRL_RESET                0x0000A400u
#define IB_TR_CTRL_FREEZE_SHIFT         0
#define IB_TR_CTRL_FREEZE_MASK          0x00000001u /* RW */
#define IB_TR_CTRL_PRESET_SHIFT         1
#define IB_TR_CTRL_PRESET_MASK          0x00000002u /* RW */
#define IB_TR_CTRL_KP_SHIFT             8
#define IB_TR_CTRL_KP_MASK              0x00000F00u /* RW */
#define IB_TR_CTRL_KI_SHIFT             12
#define IB_TR_CTRL_KI_MASK              0x0000F000u /* RW */

#define IB_TR_BINS                      0x0C4u
#define IB_TR_BINS_RESET(n)             (((77u * (unsigned)(n) / 160u) << 16) | ((63u * (unsigned)(n) + 159u) / 160u))
#define IB_TR_BINS_LO_SHIFT             0
#define IB_TR_BINS_LO_MASK              0x000003FFu /* RW */
#define IB_TR_BINS_HI_SHIFT             16
#define IB_TR_BINS_HI_MASK              0x03FF0000u /* RW */

#define IB_TR_PERIOD                    0x0C8u
#define IB_TR_PERIOD_RESET              0x12492492u
#define IB_TR_PHASE                     0x0CCu
#define IB_TR_PHASE_RESET               0x00000000u
#define IB_TR_PERIOD_RD                 0x0D0u
#define IB_TR_PERIOD_RD_RESET           0x00000000u
#define IB_TR_TONE                      0x0D4u
#define IB_TR_TONE_RESET                0x00000000u

/* -----------------------------------------------------------------------------
 * Equalizer
 * -------------------------------------------------------------------------- */
#define IB_EQ_CTRL                      0x100u
/* MU_CMA is 10 above 15 taps and at N = 64 from 9 taps, and 9 otherwise */
#define IB_EQ_CTRL_RESET(n, taps)       (0x0140B900u + 0x100u * ((15u < (unsigned)(taps)) | \
                                         ((7u < (unsigned)(taps)) * ((unsigned)(n) < 65u))))
#define IB_EQ_CTRL_FREEZE_SHIFT         0
#define IB_EQ_CTRL_FREEZE_MASK          0x00000001u /* RW */
#define IB_EQ_CTRL_LOAD_TAPS_SHIFT      1
#define IB_EQ_CTRL_LOAD_TAPS_MASK       0x00000002u /* RW */
#define IB_EQ_CTRL_MODE_SHIFT           4
#define IB_EQ_CTRL_MODE_MASK            0x00000030u /* RW */
#define IB_EQ_CTRL_MU_CMA_SHIFT         8
#define IB_EQ_CTRL_MU_CMA_MASK          0x00000F00u /* RW */
#define IB_EQ_CTRL_MU_RDE_SHIFT         12
#define IB_EQ_CTRL_MU_RDE_MASK          0x0000F000u /* RW */
#define IB_EQ_CTRL_LEAK_SHIFT           16
#define IB_EQ_CTRL_LEAK_MASK            0x000F0000u /* RW */
#define IB_EQ_CTRL_SING_K_SHIFT         20
#define IB_EQ_CTRL_SING_K_MASK          0x00F00000u /* RW */
#define IB_EQ_CTRL_EST_SHIFT            24
#define IB_EQ_CTRL_EST_MASK             0x01000000u /* RW */

#define IB_EQ_SWITCH                    0x104u
/* ERR is 0x0120 (1.125) at N = 256 up to 15 taps, and 0x0100 (1.0) otherwise */
#define IB_EQ_SWITCH_RESET(n, taps)     (((0x0100u + 0x0020u * ((64u < (unsigned)(n)) * ((unsigned)(n) < 257u) * \
                                         ((unsigned)(taps) < 16u))) << 16) | 0x0800u)
#define IB_EQ_SWITCH_WORDS_SHIFT        0
#define IB_EQ_SWITCH_WORDS_MASK         0x0000FFFFu /* RW */
#define IB_EQ_SWITCH_ERR_SHIFT          16
#define IB_EQ_SWITCH_ERR_MASK           0xFFFF0000u /* RW */

#define IB_EQ_RADIUS                    0x108u
#define IB_EQ_RADIUS_RESET              0x00000D33u
#define IB_EQ_RADIUS_CMA_R2_SHIFT       0
#define IB_EQ_RADIUS_CMA_R2_MASK        0x0000FFFFu /* RW */

#define IB_EQ_RDE_R01                   0x10Cu
#define IB_EQ_RDE_R01_RESET             0x0A000200u
#define IB_EQ_RDE_R01_R0_SHIFT          0
#define IB_EQ_RDE_R01_R0_MASK           0x0000FFFFu /* RW */
#define IB_EQ_RDE_R01_R1_SHIFT          16
#define IB_EQ_RDE_R01_R1_MASK           0xFFFF0000u /* RW */

#define IB_EQ_RDE_R2                    0x110u
#define IB_EQ_RDE_R2_RESET              0x00001200u
#define IB_EQ_RDE_R2_R2_SHIFT           0
#define IB_EQ_RDE_R2_R2_MASK            0x0000FFFFu /* RW */

#define IB_EQ_SING                      0x114u
#define IB_EQ_SING_RESET                0x10002000u
#define IB_EQ_SING_THR_SHIFT            0
#define IB_EQ_SING_THR_MASK             0x0000FFFFu /* RW */
#define IB_EQ_SING_SEP_SHIFT            16
#define IB_EQ_SING_SEP_MASK             0xFFFF0000u /* RW */

/* Tap and snapshot windows; filters 0 xx, 1 xy, 2 yx, 3 yy */
#define IB_EQ_TAP_INDEX                 0x118u
#define IB_EQ_TAP_INDEX_RESET           0x00000000u
#define IB_EQ_TAP_INDEX_TAP_SHIFT       0
#define IB_EQ_TAP_INDEX_TAP_MASK        0x0000001Fu /* RW */
#define IB_EQ_TAP_INDEX_FILTER_SHIFT    8
#define IB_EQ_TAP_INDEX_FILTER_MASK     0x00000300u /* RW */

#define IB_EQ_TAP_DATA                  0x11Cu
#define IB_EQ_TAP_DATA_RESET            0x00000000u
#define IB_EQ_TAP_DATA_RE_SHIFT         0
#define IB_EQ_TAP_DATA_RE_MASK          0x0000FFFFu /* RW */
#define IB_EQ_TAP_DATA_IM_SHIFT         16
#define IB_EQ_TAP_DATA_IM_MASK          0xFFFF0000u /* RW */

#define IB_EQ_SNAP_CTRL                 0x120u
#define IB_EQ_SNAP_CTRL_RESET           0x00000000u
#define IB_EQ_SNAP_CTRL_TAKE_SHIFT      0
#define IB_EQ_SNAP_CTRL_TAKE_MASK       0x00000001u /* W1 */

#define IB_EQ_SNAP_INDEX                0x124u
#define IB_EQ_SNAP_INDEX_RESET          0x00000000u
#define IB_EQ_SNAP_INDEX_TAP_SHIFT      0
#define IB_EQ_SNAP_INDEX_TAP_MASK       0x0000001Fu /* RW */
#define IB_EQ_SNAP_INDEX_FILTER_SHIFT   8
#define IB_EQ_SNAP_INDEX_FILTER_MASK    0x00000300u /* RW */

#define IB_EQ_SNAP_DATA                 0x128u
#define IB_EQ_SNAP_DATA_RESET           0x00000000u
#define IB_EQ_SNAP_DATA_RE_SHIFT        0
#define IB_EQ_SNAP_DATA_RE_MASK         0x0000FFFFu /* RO */
#define IB_EQ_SNAP_DATA_IM_SHIFT        16
#define IB_EQ_SNAP_DATA_IM_MASK         0xFFFF0000u /* RO */

#define IB_EQ_STATUS                    0x12Cu
#define IB_EQ_STATUS_RESET              0x00000000u
#define IB_EQ_STATUS_MODE_SHIFT         0
#define IB_EQ_STATUS_MODE_MASK          0x00000003u /* RO */

/* -----------------------------------------------------------------------------
 * Frequency offset, carrier phase and demapper, shadowed
 * -------------------------------------------------------------------------- */
#define IB_CFO_CTRL                     0x140u
#define IB_CFO_CTRL_RESET               0x00064404u
#define IB_CFO_CTRL_FREEZE_SHIFT        0
#define IB_CFO_CTRL_FREEZE_MASK         0x00000001u /* RW */
#define IB_CFO_CTRL_PRESET_SHIFT        1
#define IB_CFO_CTRL_PRESET_MASK         0x00000002u /* RW */
#define IB_CFO_CTRL_GEAR_SHIFT          2
#define IB_CFO_CTRL_GEAR_MASK           0x00000004u /* RW */
#define IB_CFO_CTRL_GAIN_SHIFT          8
#define IB_CFO_CTRL_GAIN_MASK           0x00000F00u /* RW */
#define IB_CFO_CTRL_AVG_SHIFT           12
#define IB_CFO_CTRL_AVG_MASK            0x0000F000u /* RW */
#define IB_CFO_CTRL_FINE_SHIFT          16
#define IB_CFO_CTRL_FINE_MASK           0x000F0000u /* RW */

#define IB_CFO_FREQ                     0x144u
#define IB_CFO_FREQ_RESET               0x00000000u
#define IB_CFO_EST                      0x148u
#define IB_CFO_EST_RESET                0x00000000u
#define IB_CFO_EST_X                    0x14Cu
#define IB_CFO_EST_X_RESET              0x00000000u
#define IB_CFO_EST_Y                    0x150u
#define IB_CFO_EST_Y_RESET              0x00000000u

#define IB_CPR_CTRL                     0x180u
#define IB_CPR_CTRL_RESET               0x00001000u
#define IB_CPR_CTRL_BYPASS_SHIFT        0
#define IB_CPR_CTRL_BYPASS_MASK         0x00000001u /* RW */
#define IB_CPR_CTRL_SLIP_THR_SHIFT      8
#define IB_CPR_CTRL_SLIP_THR_MASK       0x0000FF00u /* RW */
#define IB_CPR_CTRL_PHASE_SHIFT         16
#define IB_CPR_CTRL_PHASE_MASK          0xFFFF0000u /* RW */

#define IB_DM_CTRL                      0x1C0u
#define IB_DM_CTRL_RESET                0x00000000u
#define IB_DM_CTRL_SCALE_OVR_SHIFT      0
#define IB_DM_CTRL_SCALE_OVR_MASK       0x00000001u /* RW */
#define IB_DM_CTRL_POL_SWAP_SHIFT       1
#define IB_DM_CTRL_POL_SWAP_MASK        0x00000002u /* RW */
#define IB_DM_CTRL_DIFF_SHIFT           2
#define IB_DM_CTRL_DIFF_MASK            0x00000004u /* RW */

#define IB_DM_SCALE                     0x1C4u
#define IB_DM_SCALE_RESET               0x00001000u
#define IB_DM_SCALE_SCALE_SHIFT         0
#define IB_DM_SCALE_SCALE_MASK          0x0000FFFFu /* RW */

#define IB_DM_SCALE_RD                  0x1C8u
#define IB_DM_SCALE_RD_RESET            0x00000000u
#define IB_DM_SCALE_RD_X_SHIFT          0
#define IB_DM_SCALE_RD_X_MASK           0x0000FFFFu /* RO */
#define IB_DM_SCALE_RD_Y_SHIFT          16
#define IB_DM_SCALE_RD_Y_MASK           0xFFFF0000u /* RO */

/* -----------------------------------------------------------------------------
 * Acquisition and lock, immediate
 * -------------------------------------------------------------------------- */
#define IB_ACQ_CTRL                     0x200u
#define IB_ACQ_CTRL_RESET               0x00001800u
#define IB_ACQ_CTRL_RUN_SHIFT           0
#define IB_ACQ_CTRL_RUN_MASK            0x00000001u /* RW */
#define IB_ACQ_CTRL_KEEP_BANK_SHIFT     2
#define IB_ACQ_CTRL_KEEP_BANK_MASK      0x00000004u /* RW */
#define IB_ACQ_CTRL_SETTLE_SHIFT        8
#define IB_ACQ_CTRL_SETTLE_MASK         0x0000FF00u /* RW */

#define IB_ACQ_STATUS                   0x204u
#define IB_ACQ_STATUS_RESET             0x00000000u
#define IB_ACQ_STATUS_STATE_SHIFT       0
#define IB_ACQ_STATUS_STATE_MASK        0x0000000Fu /* RO */
#define IB_ACQ_STATUS_TR_RUN_SHIFT      4
#define IB_ACQ_STATUS_TR_RUN_MASK       0x00000010u /* RO */
#define IB_ACQ_STATUS_EQ_RUN_SHIFT      5
#define IB_ACQ_STATUS_EQ_RUN_MASK       0x00000020u /* RO */
#define IB_ACQ_STATUS_CFO_RUN_SHIFT     6
#define IB_ACQ_STATUS_CFO_RUN_MASK      0x00000040u /* RO */
#define IB_ACQ_STATUS_LOCK_X_SHIFT      8
#define IB_ACQ_STATUS_LOCK_X_MASK       0x00000100u /* RO */
#define IB_ACQ_STATUS_LOCK_Y_SHIFT      9
#define IB_ACQ_STATUS_LOCK_Y_MASK       0x00000200u /* RO */

/* Values of ACQ_STATUS.STATE */
#define IB_ACQ_STATE_IDLE               0
#define IB_ACQ_STATE_SETTLE             1
#define IB_ACQ_STATE_SCAN               2
#define IB_ACQ_STATE_GEN                3
#define IB_ACQ_STATE_BANK               4
#define IB_ACQ_STATE_TRACK              5
#define IB_ACQ_STATE_LOCKED             6

#define IB_LOCK_CFG                     0x208u
/* WINDOWS and RISE are 48 and 77 at N = 64, 16 and 115 at N = 256, 8 and 90 at N = 448 */
#define IB_LOCK_CFG_RESET(n)            (((77u + 38u * (64u < (unsigned)(n)) - 25u * (256u < (unsigned)(n))) << 24) | \
                                         ((48u - 32u * (64u < (unsigned)(n)) - 8u * (256u < (unsigned)(n))) << 16) | \
                                         0x0C00u)
#define IB_LOCK_CFG_THRESHOLD_SHIFT     0
#define IB_LOCK_CFG_THRESHOLD_MASK      0x0000FFFFu /* RW */
#define IB_LOCK_CFG_WINDOWS_SHIFT       16
#define IB_LOCK_CFG_WINDOWS_MASK        0x00FF0000u /* RW */
#define IB_LOCK_CFG_RISE_SHIFT          24
#define IB_LOCK_CFG_RISE_MASK           0xFF000000u /* RW */

/* -----------------------------------------------------------------------------
 * Statistics
 * -------------------------------------------------------------------------- */
/* Every register from SNR_X on reads the snapshot taken by STATS_CTRL.SNAP */
#define IB_STATS_CTRL                   0x240u
#define IB_STATS_CTRL_RESET             0x00000000u
#define IB_STATS_CTRL_SNAP_SHIFT        0
#define IB_STATS_CTRL_SNAP_MASK         0x00000001u /* W1 */
#define IB_STATS_CTRL_CLEAR_SHIFT       1
#define IB_STATS_CTRL_CLEAR_MASK        0x00000002u /* W1 */

#define IB_SNR_X                        0x244u
#define IB_SNR_X_RESET                  0x00000000u
#define IB_SNR_Y                        0x248u
#define IB_SNR_Y_RESET                  0x00000000u
#define IB_SNR_ERR_POW_SHIFT            0
#define IB_SNR_ERR_POW_MASK             0x0000FFFFu /* RO */
#define IB_SNR_SIG_POW_SHIFT            16
#define IB_SNR_SIG_POW_MASK             0xFFFF0000u /* RO */

#define IB_SLIP_X                       0x24Cu
#define IB_SLIP_X_RESET                 0x00000000u
#define IB_SLIP_Y                       0x250u
#define IB_SLIP_Y_RESET                 0x00000000u
#define IB_SING_COUNT                   0x254u
#define IB_SING_COUNT_RESET             0x00000000u
#define IB_DROP_COUNT                   0x258u
#define IB_DROP_COUNT_RESET             0x00000000u
#define IB_LOSS_COUNT                   0x25Cu
#define IB_LOSS_COUNT_RESET             0x00000000u
#define IB_SNR_EST                      0x260u
#define IB_SNR_EST_RESET                0x00000000u
#define IB_SNR_EST_X_SHIFT              0
#define IB_SNR_EST_X_MASK               0x0000FFFFu /* RO */
#define IB_SNR_EST_Y_SHIFT              16
#define IB_SNR_EST_Y_MASK               0xFFFF0000u /* RO */
#define IB_STATS_CFO_X                  0x264u
#define IB_STATS_CFO_X_RESET            0x00000000u
#define IB_STATS_CFO_Y                  0x268u
#define IB_STATS_CFO_Y_RESET            0x00000000u
#define IB_STATS_LOCK                   0x26Cu
#define IB_STATS_LOCK_RESET             0x00000000u
#define IB_STATS_LOCK_STATE_SHIFT       0
#define IB_STATS_LOCK_STATE_MASK        0x0000000Fu /* RO */
#define IB_STATS_LOCK_LOCK_X_SHIFT      8
#define IB_STATS_LOCK_LOCK_X_MASK       0x00000100u /* RO */
#define IB_STATS_LOCK_LOCK_Y_SHIFT      9
#define IB_STATS_LOCK_LOCK_Y_MASK       0x00000200u /* RO */

/* Saturation counters, one word per stage */
#define IB_SAT_BASE                     0x280u
#define IB_SAT(k)                       (IB_SAT_BASE + 4u * (unsigned)(k))
#define IB_SAT_RESET                    0x00000000u
#define IB_SAT_COUNT                    10
#define IB_SAT_FE                       0
#define IB_SAT_FFT                      1
#define IB_SAT_CMUL                     2
#define IB_SAT_IFFT                     3
#define IB_SAT_IFO                      4
#define IB_SAT_TR                       5
#define IB_SAT_EQ                       6
#define IB_SAT_CFO                      7
#define IB_SAT_CPR                      8
#define IB_SAT_DEMAP                    9

#endif /* IB_RXEQ_REGS_H */
