/* =============================================================================
 * gsv_regs.h : Geyserville-DSP register offsets and fields
 * ============================================================================= */

#ifndef GSV_REGS_H
#define GSV_REGS_H

#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Windows, byte offsets from the block base
 * ----------------------------------------------------------------------------- */
#define GSV_SCAN_BASE               0x00800u
#define GSV_SCAN_WORDS              512u
#define GSV_SNAP_BASE               0x10000u
#define GSV_SNAP_WORDS              16384u

#define GSV_SCAN_WORD(n)            (GSV_SCAN_BASE + 4u * (uint32_t)(n))
#define GSV_SNAP_WORD(n)            (GSV_SNAP_BASE + 4u * (uint32_t)(n))

/* Field access */
#define GSV_GET(reg, f, v)          (((uint32_t)(v) & GSV_##reg##_##f##_MASK) >> GSV_##reg##_##f##_SHIFT)
#define GSV_SET(reg, f, v)          (((uint32_t)(v) << GSV_##reg##_##f##_SHIFT) & GSV_##reg##_##f##_MASK)

/* -----------------------------------------------------------------------------
 * Identification and commit
 * ----------------------------------------------------------------------------- */
#define GSV_ID                      0x000u
#define GSV_ID_VALUE                0x47535644u

#define GSV_VERSION                 0x004u
#define GSV_VERSION_MINOR_SHIFT     0u
#define GSV_VERSION_MINOR_MASK      0x000000FFu
#define GSV_VERSION_MAJOR_SHIFT     8u
#define GSV_VERSION_MAJOR_MASK      0x0000FF00u

#define GSV_CONFIG                  0x008u
#define GSV_CONFIG_P_SHIFT          0u
#define GSV_CONFIG_P_MASK           0x0000FFFFu
#define GSV_CONFIG_FFT_T_SHIFT      16u
#define GSV_CONFIG_FFT_T_MASK       0x00FF0000u

#define GSV_CTRL                    0x010u
#define GSV_CTRL_SOFT_RST_SHIFT     0u
#define GSV_CTRL_SOFT_RST_MASK      0x00000001u
#define GSV_CTRL_DISP_SEL_SHIFT     1u
#define GSV_CTRL_DISP_SEL_MASK      0x00000002u

#define GSV_PSET_CMD                0x014u
#define GSV_PSET_CMD_COMMIT_SHIFT   0u
#define GSV_PSET_CMD_COMMIT_MASK    0x00000001u

#define GSV_PSET_STATUS                     0x018u
#define GSV_PSET_STATUS_PENDING_SHIFT       0u
#define GSV_PSET_STATUS_PENDING_MASK        0x00000001u
#define GSV_PSET_STATUS_SEQ_PENDING_SHIFT   1u
#define GSV_PSET_STATUS_SEQ_PENDING_MASK    0x00000002u
#define GSV_PSET_STATUS_GEN_BUSY_SHIFT      2u
#define GSV_PSET_STATUS_GEN_BUSY_MASK       0x00000004u
#define GSV_PSET_STATUS_GEN_READY_SHIFT     3u
#define GSV_PSET_STATUS_GEN_READY_MASK      0x00000008u
#define GSV_PSET_STATUS_IN_FLIGHT_SHIFT     4u
#define GSV_PSET_STATUS_IN_FLIGHT_MASK      0x00000010u
#define GSV_PSET_STATUS_TAG_SHIFT           5u
#define GSV_PSET_STATUS_TAG_MASK            0x00000020u
#define GSV_PSET_STATUS_TAIL_TAG_SHIFT      6u
#define GSV_PSET_STATUS_TAIL_TAG_MASK       0x00000040u
#define GSV_PSET_STATUS_RAMP_SHIFT          7u
#define GSV_PSET_STATUS_RAMP_MASK           0x00000080u

/* DISP reads sign extended through bit 30 */
#define GSV_SCAN_DISP               0x01Cu
#define GSV_SCAN_DISP_DISP_SHIFT    0u
#define GSV_SCAN_DISP_DISP_MASK     0x0003FFFFu
#define GSV_SCAN_DISP_VALID_SHIFT   31u
#define GSV_SCAN_DISP_VALID_MASK    0x80000000u

#define GSV_IRQ_STATUS              0x020u
#define GSV_IRQ_ENABLE              0x024u

/* -----------------------------------------------------------------------------
 * Interrupt sources, same bits in IRQ_STATUS and IRQ_ENABLE
 * ----------------------------------------------------------------------------- */
#define GSV_IRQ_COMMIT_DONE         (1u << 0)
#define GSV_IRQ_SEQ_LOCKED          (1u << 1)
#define GSV_IRQ_SEQ_RETRY           (1u << 2)
#define GSV_IRQ_LOS_ENTER           (1u << 3)
#define GSV_IRQ_LOS_EXIT            (1u << 4)
#define GSV_IRQ_ELASTIC             (1u << 5)
#define GSV_IRQ_SLIP                (1u << 6)
#define GSV_IRQ_HDR_LOST            (1u << 7)
#define GSV_IRQ_SING                (1u << 8)
#define GSV_IRQ_COLLAPSE            (1u << 9)
#define GSV_IRQ_DROP                (1u << 10)
#define GSV_IRQ_SNAP_DONE           (1u << 11)
#define GSV_IRQ_SCAN_DONE           (1u << 12)
#define GSV_IRQ_ADC_GAP             (1u << 13)
#define GSV_IRQ_STAGE_MET           (1u << 14)
#define GSV_IRQ_ALL                 0x00007FFFu

/* -----------------------------------------------------------------------------
 * Sequencer and loss of signal
 * ----------------------------------------------------------------------------- */
#define GSV_SEQ_CTRL                        0x030u
#define GSV_SEQ_CTRL_EN_SHIFT               0u
#define GSV_SEQ_CTRL_EN_MASK                0x00000001u
#define GSV_SEQ_CTRL_HOLD_SHIFT             1u
#define GSV_SEQ_CTRL_HOLD_MASK              0x00000002u
#define GSV_SEQ_CTRL_SKIP_SCAN_SHIFT        2u
#define GSV_SEQ_CTRL_SKIP_SCAN_MASK         0x00000004u
#define GSV_SEQ_CTRL_FORCE_SHIFT            3u
#define GSV_SEQ_CTRL_FORCE_MASK             0x00000008u
#define GSV_SEQ_CTRL_FORCE_STATE_SHIFT      4u
#define GSV_SEQ_CTRL_FORCE_STATE_MASK       0x000000F0u

#define GSV_SEQ_STATUS                      0x034u
#define GSV_SEQ_STATUS_STATE_SHIFT          0u
#define GSV_SEQ_STATUS_STATE_MASK           0x0000000Fu
#define GSV_SEQ_STATUS_LOS_SHIFT            4u
#define GSV_SEQ_STATUS_LOS_MASK             0x00000010u
#define GSV_SEQ_STATUS_STAGE_MET_SHIFT      5u
#define GSV_SEQ_STATUS_STAGE_MET_MASK       0x00000020u
#define GSV_SEQ_STATUS_RETRIES_SHIFT        8u
#define GSV_SEQ_STATUS_RETRIES_MASK         0x0000FF00u
#define GSV_SEQ_STATUS_STAGE_BLOCKS_SHIFT   16u
#define GSV_SEQ_STATUS_STAGE_BLOCKS_MASK    0xFFFF0000u

/* Sequencer states */
#define GSV_SEQ_IDLE                0u
#define GSV_SEQ_SCAN                1u
#define GSV_SEQ_TIMING              2u
#define GSV_SEQ_CMA                 3u
#define GSV_SEQ_FREQ                4u
#define GSV_SEQ_PHASE               5u
#define GSV_SEQ_FRAME               6u
#define GSV_SEQ_DD                  7u
#define GSV_SEQ_LOCKED              8u
#define GSV_SEQ_LOS                 9u

#define GSV_SEQ_TIMEOUT0                    0x038u
#define GSV_SEQ_TIMEOUT0_SCAN_SHIFT         0u
#define GSV_SEQ_TIMEOUT0_SCAN_MASK          0x000000FFu
#define GSV_SEQ_TIMEOUT0_TIMING_SHIFT       8u
#define GSV_SEQ_TIMEOUT0_TIMING_MASK        0x0000FF00u
#define GSV_SEQ_TIMEOUT0_CMA_SHIFT          16u
#define GSV_SEQ_TIMEOUT0_CMA_MASK           0x00FF0000u
#define GSV_SEQ_TIMEOUT0_FREQ_SHIFT         24u
#define GSV_SEQ_TIMEOUT0_FREQ_MASK          0xFF000000u

#define GSV_SEQ_TIMEOUT1                    0x03Cu
#define GSV_SEQ_TIMEOUT1_PHASE_SHIFT        0u
#define GSV_SEQ_TIMEOUT1_PHASE_MASK         0x000000FFu
#define GSV_SEQ_TIMEOUT1_FRAME_SHIFT        8u
#define GSV_SEQ_TIMEOUT1_FRAME_MASK         0x0000FF00u
#define GSV_SEQ_TIMEOUT1_DD_SHIFT           16u
#define GSV_SEQ_TIMEOUT1_DD_MASK            0x00FF0000u

#define GSV_SEQ_ACQ                         0x040u
#define GSV_SEQ_ACQ_CMA_BLOCKS_SHIFT        0u
#define GSV_SEQ_ACQ_CMA_BLOCKS_MASK         0x000000FFu
#define GSV_SEQ_ACQ_PHASE_BLOCKS_SHIFT      8u
#define GSV_SEQ_ACQ_PHASE_BLOCKS_MASK       0x0000FF00u

#define GSV_SEQ_THRESH                      0x044u
#define GSV_SEQ_THRESH_RDE_THRESH_SHIFT     0u
#define GSV_SEQ_THRESH_RDE_THRESH_MASK      0x0000FFFFu
#define GSV_SEQ_THRESH_DD_THRESH_SHIFT      16u
#define GSV_SEQ_THRESH_DD_THRESH_MASK       0xFFFF0000u

#define GSV_SEQ_FREQ_TOL                    0x048u
#define GSV_SEQ_FREQ_TOL_FREQ_TOL_SHIFT     0u
#define GSV_SEQ_FREQ_TOL_FREQ_TOL_MASK      0x00FFFFFFu

#define GSV_SCAN_STEP                       0x04Cu
#define GSV_SCAN_STEP_STEP_SHIFT            0u
#define GSV_SCAN_STEP_STEP_MASK             0x0000FFFFu

#define GSV_LOS_CFG                         0x050u
#define GSV_LOS_CFG_POWER_THRESH_SHIFT      0u
#define GSV_LOS_CFG_POWER_THRESH_MASK       0x0000FFFFu
#define GSV_LOS_CFG_BLOCKS_SHIFT            16u
#define GSV_LOS_CFG_BLOCKS_MASK             0x00FF0000u

#define GSV_SEQ_CRIT                        0x054u
#define GSV_SEQ_CRIT_RDE_UPDATES_SHIFT      0u
#define GSV_SEQ_CRIT_RDE_UPDATES_MASK       0x000000FFu
#define GSV_SEQ_CRIT_DD_UPDATES_SHIFT       8u
#define GSV_SEQ_CRIT_DD_UPDATES_MASK        0x0000FF00u
#define GSV_SEQ_CRIT_FREQ_BLOCKS_SHIFT      16u
#define GSV_SEQ_CRIT_FREQ_BLOCKS_MASK       0x00FF0000u

/* STEP in ps/nm, unsigned, 0 takes a change at once */
#define GSV_CD_RAMP                         0x058u
#define GSV_CD_RAMP_STEP_SHIFT              0u
#define GSV_CD_RAMP_STEP_MASK               0x0000FFFFu
#define GSV_CD_RAMP_BLOCKS_SHIFT            16u
#define GSV_CD_RAMP_BLOCKS_MASK             0x00FF0000u

/* -----------------------------------------------------------------------------
 * Parameter set: staging (RW, shadowed) and active copy (RO), same layout
 * ----------------------------------------------------------------------------- */
#define GSV_STAGE                           0x100u
#define GSV_ACTIVE                          0x200u
#define GSV_PS_WORDS                        10u

#define GSV_PS_MODE                         0x00u
#define GSV_PS_MODE_QPSK_SHIFT              0u
#define GSV_PS_MODE_QPSK_MASK               0x00000001u
#define GSV_PS_MODE_LLR_SHIFT_SHIFT         8u
#define GSV_PS_MODE_LLR_SHIFT_MASK          0x00000700u

/* DISP reads sign extended through bit 31 */
#define GSV_PS_DISP                         0x04u
#define GSV_PS_DISP_DISP_SHIFT              0u
#define GSV_PS_DISP_DISP_MASK               0x0003FFFFu

#define GSV_PS_CD_SCALE                     0x08u
#define GSV_PS_CD_SCALE_CD_SCALE_SHIFT      0u
#define GSV_PS_CD_SCALE_CD_SCALE_MASK       0x0000FFFFu

#define GSV_PS_SKEW_X                       0x0Cu
#define GSV_PS_SKEW_X_XI_SHIFT              0u
#define GSV_PS_SKEW_X_XI_MASK               0x000001FFu
#define GSV_PS_SKEW_X_XQ_SHIFT              16u
#define GSV_PS_SKEW_X_XQ_MASK               0x01FF0000u

#define GSV_PS_SKEW_Y                       0x10u
#define GSV_PS_SKEW_Y_YI_SHIFT              0u
#define GSV_PS_SKEW_Y_YI_MASK               0x000001FFu
#define GSV_PS_SKEW_Y_YQ_SHIFT              16u
#define GSV_PS_SKEW_Y_YQ_MASK               0x01FF0000u

#define GSV_PS_FE                           0x14u
#define GSV_PS_FE_DC_SHIFT_SHIFT            0u
#define GSV_PS_FE_DC_SHIFT_MASK             0x0000000Fu
#define GSV_PS_FE_AGC_TARGET_SHIFT          16u
#define GSV_PS_FE_AGC_TARGET_MASK           0xFFFF0000u

#define GSV_PS_MIMO                         0x18u
#define GSV_PS_MIMO_NUM_TAPS_SHIFT          0u
#define GSV_PS_MIMO_NUM_TAPS_MASK           0x0000001Fu

#define GSV_PS_CPE                          0x1Cu
#define GSV_PS_CPE_CPE_WIN_SHIFT            0u
#define GSV_PS_CPE_CPE_WIN_MASK             0x0000007Fu
#define GSV_PS_CPE_CPE_WIN2_SHIFT           8u
#define GSV_PS_CPE_CPE_WIN2_MASK            0x00007F00u
#define GSV_PS_CPE_CPE_JOINT_SHIFT          16u
#define GSV_PS_CPE_CPE_JOINT_MASK           0x00010000u
#define GSV_PS_CPE_WEIGHT_IN_SHIFT          20u
#define GSV_PS_CPE_WEIGHT_IN_MASK           0x00F00000u
#define GSV_PS_CPE_WEIGHT_OUT_SHIFT         24u
#define GSV_PS_CPE_WEIGHT_OUT_MASK          0x0F000000u

#define GSV_PS_RING                         0x20u
#define GSV_PS_RING_RING_RATIO_SHIFT        0u
#define GSV_PS_RING_RING_RATIO_MASK         0x000000FFu
#define GSV_PS_RING_RING_MIN_SHIFT          8u
#define GSV_PS_RING_RING_MIN_MASK           0x0000FF00u

#define GSV_PS_FRAME                        0x24u
#define GSV_PS_FRAME_PILOT_N_SHIFT          0u
#define GSV_PS_FRAME_PILOT_N_MASK           0x000001FFu
#define GSV_PS_FRAME_FRAME_K_SHIFT          16u
#define GSV_PS_FRAME_FRAME_K_MASK           0x007F0000u

/* -----------------------------------------------------------------------------
 * Unit controls, not shadowed
 * ----------------------------------------------------------------------------- */
#define GSV_FE_CTRL                         0x300u
#define GSV_FE_CTRL_HOLD_SHIFT              0u
#define GSV_FE_CTRL_HOLD_MASK               0x00000001u
#define GSV_FE_CTRL_DC_EN_SHIFT             1u
#define GSV_FE_CTRL_DC_EN_MASK              0x00000002u
#define GSV_FE_CTRL_GSOP_EN_SHIFT           2u
#define GSV_FE_CTRL_GSOP_EN_MASK            0x00000004u
#define GSV_FE_CTRL_AGC_EN_SHIFT            3u
#define GSV_FE_CTRL_AGC_EN_MASK             0x00000008u
#define GSV_FE_CTRL_GSOP_SHIFT_SHIFT        8u
#define GSV_FE_CTRL_GSOP_SHIFT_MASK         0x00000F00u
#define GSV_FE_CTRL_AGC_SHIFT_SHIFT         12u
#define GSV_FE_CTRL_AGC_SHIFT_MASK          0x0000F000u

#define GSV_CDC_CTRL                        0x304u
#define GSV_CDC_CTRL_SCAN_EN_SHIFT          0u
#define GSV_CDC_CTRL_SCAN_EN_MASK           0x00000001u
#define GSV_CDC_CTRL_SCAN_BLOCKS_SHIFT      8u
#define GSV_CDC_CTRL_SCAN_BLOCKS_MASK       0x0000FF00u

#define GSV_TR_CTRL                         0x308u
#define GSV_TR_CTRL_HOLD_SHIFT              0u
#define GSV_TR_CTRL_HOLD_MASK               0x00000001u
#define GSV_TR_CTRL_LOOP_EN_SHIFT           1u
#define GSV_TR_CTRL_LOOP_EN_MASK            0x00000002u
#define GSV_TR_CTRL_FREQ_EST_SHIFT          2u
#define GSV_TR_CTRL_FREQ_EST_MASK           0x00000004u
#define GSV_TR_CTRL_KP_SHIFT_SHIFT          4u
#define GSV_TR_CTRL_KP_SHIFT_MASK           0x000000F0u
#define GSV_TR_CTRL_KI_SHIFT_SHIFT          8u
#define GSV_TR_CTRL_KI_SHIFT_MASK           0x00000F00u
#define GSV_TR_CTRL_FREQ_BLOCKS_SHIFT       16u
#define GSV_TR_CTRL_FREQ_BLOCKS_MASK        0x00FF0000u
#define GSV_TR_CTRL_TED_GAIN_SHIFT          24u
#define GSV_TR_CTRL_TED_GAIN_MASK           0xFF000000u

#define GSV_ADAPT_CTRL                      0x30Cu
#define GSV_ADAPT_CTRL_MODE_SHIFT           0u
#define GSV_ADAPT_CTRL_MODE_MASK            0x00000003u
#define GSV_ADAPT_CTRL_HOLD_SHIFT           2u
#define GSV_ADAPT_CTRL_HOLD_MASK            0x00000004u
#define GSV_ADAPT_CTRL_CENTER_EN_SHIFT      3u
#define GSV_ADAPT_CTRL_CENTER_EN_MASK       0x00000008u
#define GSV_ADAPT_CTRL_SING_EN_SHIFT        4u
#define GSV_ADAPT_CTRL_SING_EN_MASK         0x00000010u
#define GSV_ADAPT_CTRL_REINIT_SHIFT         5u
#define GSV_ADAPT_CTRL_REINIT_MASK          0x00000020u
#define GSV_ADAPT_CTRL_SING_SHIFT_SHIFT     12u
#define GSV_ADAPT_CTRL_SING_SHIFT_MASK      0x0000F000u
#define GSV_ADAPT_CTRL_ACC_BEATS_SHIFT      16u
#define GSV_ADAPT_CTRL_ACC_BEATS_MASK       0x00FF0000u

/* Adaptation modes */
#define GSV_ADAPT_OFF               0u
#define GSV_ADAPT_CMA               1u
#define GSV_ADAPT_RDE               2u
#define GSV_ADAPT_DD                3u

#define GSV_FOE_CTRL                        0x310u
#define GSV_FOE_CTRL_EN_SHIFT               0u
#define GSV_FOE_CTRL_EN_MASK                0x00000001u
#define GSV_FOE_CTRL_HOLD_SHIFT             1u
#define GSV_FOE_CTRL_HOLD_MASK              0x00000002u
#define GSV_FOE_CTRL_FIRST_SHIFT            2u
#define GSV_FOE_CTRL_FIRST_MASK             0x00000004u
#define GSV_FOE_CTRL_SHIFT_SHIFT            4u
#define GSV_FOE_CTRL_SHIFT_MASK             0x000000F0u
#define GSV_FOE_CTRL_LENGTH_SHIFT           8u
#define GSV_FOE_CTRL_LENGTH_MASK            0x0000FF00u

#define GSV_CPE_CTRL                        0x314u
#define GSV_CPE_CTRL_EN_SHIFT               0u
#define GSV_CPE_CTRL_EN_MASK                0x00000001u
#define GSV_CPE_CTRL_HOLD_SHIFT             1u
#define GSV_CPE_CTRL_HOLD_MASK              0x00000002u
#define GSV_CPE_CTRL_TRACKER_EN_SHIFT       2u
#define GSV_CPE_CTRL_TRACKER_EN_MASK        0x00000004u
#define GSV_CPE_CTRL_RECOVER_BLOCKS_SHIFT   8u
#define GSV_CPE_CTRL_RECOVER_BLOCKS_MASK    0x0000FF00u

#define GSV_FS_CTRL                         0x318u
#define GSV_FS_CTRL_EN_SHIFT                0u
#define GSV_FS_CTRL_EN_MASK                 0x00000001u
#define GSV_FS_CTRL_REPAIR_EN_SHIFT         1u
#define GSV_FS_CTRL_REPAIR_EN_MASK          0x00000002u
#define GSV_FS_CTRL_MISS_MAX_SHIFT          4u
#define GSV_FS_CTRL_MISS_MAX_MASK           0x000000F0u
#define GSV_FS_CTRL_HDR_THRESH_SHIFT        8u
#define GSV_FS_CTRL_HDR_THRESH_MASK         0x00007F00u

#define GSV_OUT_CTRL                        0x31Cu
#define GSV_OUT_CTRL_EN_SHIFT               0u
#define GSV_OUT_CTRL_EN_MASK                0x00000001u
#define GSV_OUT_CTRL_FIFO_DEPTH_SHIFT       4u
#define GSV_OUT_CTRL_FIFO_DEPTH_MASK        0x000000F0u

#define GSV_MON_CTRL                        0x320u
#define GSV_MON_CTRL_LATCH_SHIFT            0u
#define GSV_MON_CTRL_LATCH_MASK             0x00000001u
#define GSV_MON_CTRL_SNAP_ARM_SHIFT         1u
#define GSV_MON_CTRL_SNAP_ARM_MASK          0x00000002u
#define GSV_MON_CTRL_SNAP_POINT_SHIFT       2u
#define GSV_MON_CTRL_SNAP_POINT_MASK        0x00000004u
#define GSV_MON_CTRL_SNAP_DECIM_SHIFT       8u
#define GSV_MON_CTRL_SNAP_DECIM_MASK        0x0000FF00u

#define GSV_ADAPT_STEP                      0x328u
#define GSV_ADAPT_STEP_CMA_STEP_SHIFT       0u
#define GSV_ADAPT_STEP_CMA_STEP_MASK        0x0000000Fu
#define GSV_ADAPT_STEP_RDE_STEP_SHIFT       4u
#define GSV_ADAPT_STEP_RDE_STEP_MASK        0x000000F0u
#define GSV_ADAPT_STEP_DD_STEP_SHIFT        8u
#define GSV_ADAPT_STEP_DD_STEP_MASK         0x00000F00u
#define GSV_ADAPT_STEP_GEAR_SHIFT           12u
#define GSV_ADAPT_STEP_GEAR_MASK            0x00003000u
#define GSV_ADAPT_STEP_GEAR_UPDATES_SHIFT   16u
#define GSV_ADAPT_STEP_GEAR_UPDATES_MASK    0x00FF0000u
#define GSV_ADAPT_STEP_LEAK_SHIFT_SHIFT     24u
#define GSV_ADAPT_STEP_LEAK_SHIFT_MASK      0x1F000000u

/* -----------------------------------------------------------------------------
 * Unit status, read only
 * ----------------------------------------------------------------------------- */
#define GSV_FE_POWER                        0x400u
#define GSV_FE_POWER_POWER_X_SHIFT          0u
#define GSV_FE_POWER_POWER_X_MASK           0x0000FFFFu
#define GSV_FE_POWER_POWER_Y_SHIFT          16u
#define GSV_FE_POWER_POWER_Y_MASK           0xFFFF0000u

#define GSV_FE_GAIN                         0x404u
#define GSV_FE_GAIN_AGC_GAIN_X_SHIFT        0u
#define GSV_FE_GAIN_AGC_GAIN_X_MASK         0x0000FFFFu
#define GSV_FE_GAIN_AGC_GAIN_Y_SHIFT        16u
#define GSV_FE_GAIN_AGC_GAIN_Y_MASK         0xFFFF0000u

#define GSV_CDC_STATUS                      0x408u
#define GSV_CDC_STATUS_GEN_BUSY_SHIFT       0u
#define GSV_CDC_STATUS_GEN_BUSY_MASK        0x00000001u
#define GSV_CDC_STATUS_SCAN_PEAK_SHIFT      16u
#define GSV_CDC_STATUS_SCAN_PEAK_MASK       0x01FF0000u

#define GSV_CDC_METRIC                      0x40Cu

#define GSV_TR_STATUS                       0x410u
#define GSV_TR_STATUS_LOCKED_SHIFT          0u
#define GSV_TR_STATUS_LOCKED_MASK           0x00000001u
#define GSV_TR_STATUS_FILL_SHIFT            8u
#define GSV_TR_STATUS_FILL_MASK             0x0000FF00u

/* DELTA reads sign extended from 24 bits */
#define GSV_TR_DELTA                        0x414u

#define GSV_ADAPT_STATUS                        0x418u
#define GSV_ADAPT_STATUS_OFFSET_SHIFT           0u
#define GSV_ADAPT_STATUS_OFFSET_MASK            0x0000000Fu
#define GSV_ADAPT_STATUS_CENTER_LIMIT_SHIFT     4u
#define GSV_ADAPT_STATUS_CENTER_LIMIT_MASK      0x00000010u
#define GSV_ADAPT_STATUS_UNEVEN_SHIFT           5u
#define GSV_ADAPT_STATUS_UNEVEN_MASK            0x00000020u
#define GSV_ADAPT_STATUS_ERROR_POWER_SHIFT      16u
#define GSV_ADAPT_STATUS_ERROR_POWER_MASK       0xFFFF0000u

#define GSV_FOE_FREQ                        0x41Cu

#define GSV_CPE_STATUS                      0x420u
#define GSV_CPE_STATUS_RADII_VALID_SHIFT    0u
#define GSV_CPE_STATUS_RADII_VALID_MASK     0x00000001u
#define GSV_CPE_STATUS_COLLAPSE_SHIFT       1u
#define GSV_CPE_STATUS_COLLAPSE_MASK        0x00000002u
#define GSV_CPE_STATUS_THRESH_SHIFT         16u
#define GSV_CPE_STATUS_THRESH_MASK          0x0FFF0000u

#define GSV_CPE_RADII                       0x424u
#define GSV_CPE_RADII_RADIUS_IN_SHIFT       0u
#define GSV_CPE_RADII_RADIUS_IN_MASK        0x00000FFFu
#define GSV_CPE_RADII_RADIUS_OUT_SHIFT      16u
#define GSV_CPE_RADII_RADIUS_OUT_MASK       0x0FFF0000u

#define GSV_FS_STATUS                       0x428u
#define GSV_FS_STATUS_LOCKED_SHIFT          0u
#define GSV_FS_STATUS_LOCKED_MASK           0x00000001u
#define GSV_FS_STATUS_SWAP_SHIFT            1u
#define GSV_FS_STATUS_SWAP_MASK             0x00000002u
#define GSV_FS_STATUS_QUADRANT_X_SHIFT      4u
#define GSV_FS_STATUS_QUADRANT_X_MASK       0x00000030u
#define GSV_FS_STATUS_QUADRANT_Y_SHIFT      6u
#define GSV_FS_STATUS_QUADRANT_Y_MASK       0x000000C0u

/* -----------------------------------------------------------------------------
 * Monitor counters, copied together by MON_CTRL.LATCH
 * ----------------------------------------------------------------------------- */
#define GSV_MON_BER_ERR                     0x500u
#define GSV_MON_BER_BITS                    0x504u
#define GSV_MON_EVM_SUM                     0x508u
#define GSV_MON_EVM_CNT                     0x50Cu

#define GSV_MON_NOISE                       0x510u
#define GSV_MON_NOISE_NOISE_VAR_SHIFT       0u
#define GSV_MON_NOISE_NOISE_VAR_MASK        0x0000FFFFu
#define GSV_MON_NOISE_INV_VAR_SHIFT         16u
#define GSV_MON_NOISE_INV_VAR_MASK          0xFFFF0000u

#define GSV_MON_EVENTS                      0x514u
#define GSV_MON_EVENTS_SLIPS_SHIFT          0u
#define GSV_MON_EVENTS_SLIPS_MASK           0x0000FFFFu
#define GSV_MON_EVENTS_SING_SHIFT           16u
#define GSV_MON_EVENTS_SING_MASK            0xFFFF0000u

#define GSV_MON_HDR_LOSS                    0x518u
#define GSV_MON_HDR_LOSS_HDR_LOSS_SHIFT     0u
#define GSV_MON_HDR_LOSS_HDR_LOSS_MASK      0x0000FFFFu

#define GSV_MON_DROPS                       0x51Cu

#define GSV_MON_SNAP                        0x520u
#define GSV_MON_SNAP_SNAP_BUSY_SHIFT        0u
#define GSV_MON_SNAP_SNAP_BUSY_MASK         0x00000001u

#define GSV_MON_SLIPS                       0x524u
#define GSV_MON_SLIPS_DETECTED_SHIFT        0u
#define GSV_MON_SLIPS_DETECTED_MASK         0x0000FFFFu
#define GSV_MON_SLIPS_UNREPAIRED_SHIFT      16u
#define GSV_MON_SLIPS_UNREPAIRED_MASK       0xFFFF0000u

#define GSV_MON_STEPS                       0x528u
#define GSV_MON_STEPS_STEPS_SHIFT           0u
#define GSV_MON_STEPS_STEPS_MASK            0x0000FFFFu

/* -----------------------------------------------------------------------------
 * Monitor estimates, live, changed only at block starts
 * ----------------------------------------------------------------------------- */
#define GSV_MON_FREQ                        0x52Cu    /* kHz, signed */

#define GSV_MON_SNR                         0x530u    /* 1/256 dB, signed */

#define GSV_MON_DGD                         0x534u
#define GSV_MON_DGD_DGD_SHIFT               0u        /* 0.01 ps */
#define GSV_MON_DGD_DGD_MASK                0x0000FFFFu
#define GSV_MON_DGD_VALID_SHIFT             31u
#define GSV_MON_DGD_VALID_MASK              0x80000000u

#define GSV_MON_CD                          0x538u    /* residual, ps/nm, signed */

#define GSV_MON_CD_TOTAL                    0x53Cu    /* ps/nm, signed */

#endif /* GSV_REGS_H */
