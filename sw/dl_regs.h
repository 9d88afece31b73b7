/* =============================================================================
 * dl_regs.h : Dalian-DSP APB4 register addresses and fields
 * =============================================================================
 */
#ifndef DL_REGS_H
#define DL_REGS_H

/* Build sizes, select with DL_REDUCED as the RTL does */
#ifdef DL_REDUCED
#define DL_MAX_TAPS                          8u
#else
#define DL_MAX_TAPS                          24u
#endif
#define DL_TAP_WORDS                         (4u * DL_MAX_TAPS)
#define DL_PILOT_WORDS                       24u

#define DL_FIELD(reg, f)                     (((reg) & f##_MASK) >> f##_SHIFT)
#define DL_SET(f, v)                         (((unsigned)(v) << f##_SHIFT) & f##_MASK)

/* =============================================================================
 * Register offsets
 * =============================================================================
 */
#define DL_ID                                0x000u
#define DL_BUILD                             0x004u
#define DL_CTRL                              0x008u
#define DL_STATUS                            0x00Cu
#define DL_COMMIT_SEQ                        0x010u
#define DL_SEQ                               0x014u
#define DL_ERR_STATUS                        0x018u
#define DL_IRQ_MASK                          0x01Cu
#define DL_IRQ_PEND                          0x020u
#define DL_INGRESS                           0x040u
#define DL_IQ_GAIN                           0x044u
#define DL_IQ_PHASE                          0x048u
#define DL_SKEW                              0x04Cu
#define DL_AGC_TARGET                        0x050u
#define DL_TED_SPS                           0x054u
#define DL_TED_LOOP                          0x058u
#define DL_EQ_CTRL                           0x05Cu
#define DL_EQ_LEAK                           0x060u
#define DL_ERR_CTRL                          0x064u
#define DL_CENTROID                          0x068u
#define DL_SING                              0x06Cu
#define DL_FOE_LOOP                          0x070u
#define DL_CPR                               0x074u
#define DL_FRAME                             0x078u
#define DL_PILOT_SEL                         0x07Cu
#define DL_ACQ_LIMIT                         0x080u
#define DL_NV_DEFAULT                        0x084u
#define DL_ACQ_LOCK                          0x088u
#define DL_ACQ_TIME(s)                       (0x0A0u + 4u * (s))
#define DL_SIG_X                             0x100u
#define DL_NOISE_X                           0x104u
#define DL_SIG_Y                             0x108u
#define DL_NOISE_Y                           0x10Cu
#define DL_NV                                0x110u
#define DL_EST_COUNT                         0x114u
#define DL_CNT_HDR                           0x118u
#define DL_CNT_SHIFT                         0x11Cu
#define DL_CNT_SLIP                          0x120u
#define DL_CNT_LOCK                          0x124u
#define DL_CNT_EQ                            0x128u
#define DL_CNT_ACQ                           0x12Cu
#define DL_AGC_STAT                          0x130u
#define DL_FOE_STAT                          0x134u
#define DL_IQ_GAIN_EST                       0x138u
#define DL_IQ_PHASE_EST                      0x13Cu
#define DL_FRAME_STAT                        0x140u
#define DL_CNT_CSLIP                         0x148u
#define DL_TAP_CTRL                          0x200u
#define DL_SNAP_TARGET                       0x208u
#define DL_LOAD_TARGET                       0x20Cu
#define DL_SNAP_SEQ                          0x210u
#define DL_TAP_REQ_SEQ                       0x214u
#define DL_SNAP_TAP(k)                       (0x400u + 4u * (k))
#define DL_LOAD_TAP(k)                       (0x600u + 4u * (k))
#define DL_PILOT(b,                          w)              (0x800u + 0x80u * (b) + 4u * (w))

/* Tap word of filter h_ij (output i, input j), tap m */
#define DL_TAP_INDEX(i,                      j, m)       ((2u * (i) + (j)) * DL_MAX_TAPS + (m))

#define DL_ID_VALUE                          0x444C0001u

/* Acquisition states, the index of DL_ACQ_TIME */
#define DL_ACQ_AGC                           0u
#define DL_ACQ_TIMING                        1u
#define DL_ACQ_CMA                           2u
#define DL_ACQ_RDE                           3u
#define DL_ACQ_FRAME                         4u
#define DL_ACQ_FOE_DA                        5u
#define DL_ACQ_TRACK                         6u

/* =============================================================================
 * Fields: DL_<REG>_<FIELD>_SHIFT and _MASK. ERR_STATUS, IRQ_MASK and IRQ_PEND
 * share the DL_ERR_<FIELD> names.
 * =============================================================================
 */

/* BUILD */
#define DL_BUILD_LANES_SHIFT                 0u
#define DL_BUILD_LANES_MASK                  0x000000FFu
#define DL_BUILD_MAX_TAPS_SHIFT              8u
#define DL_BUILD_MAX_TAPS_MASK               0x0000FF00u
#define DL_BUILD_LEAD_K_SHIFT                16u
#define DL_BUILD_LEAD_K_MASK                 0xFFFF0000u

/* CTRL */
#define DL_CTRL_COMMIT_SHIFT                 0u
#define DL_CTRL_COMMIT_MASK                  0x00000001u
#define DL_CTRL_DP_RESET_SHIFT               1u
#define DL_CTRL_DP_RESET_MASK                0x00000002u
#define DL_CTRL_CNT_CLEAR_SHIFT              2u
#define DL_CTRL_CNT_CLEAR_MASK               0x00000004u

/* STATUS */
#define DL_STATUS_COMMIT_PEND_SHIFT          0u
#define DL_STATUS_COMMIT_PEND_MASK           0x00000001u
#define DL_STATUS_SMP_PEND_SHIFT             1u
#define DL_STATUS_SMP_PEND_MASK              0x00000002u
#define DL_STATUS_COMMIT_WAIT_SHIFT          2u
#define DL_STATUS_COMMIT_WAIT_MASK           0x00000004u
#define DL_STATUS_IDLE_BANK_WR_SHIFT         3u
#define DL_STATUS_IDLE_BANK_WR_MASK          0x00000008u
#define DL_STATUS_ACTIVE_BANK_SHIFT          4u
#define DL_STATUS_ACTIVE_BANK_MASK           0x00000010u
#define DL_STATUS_FOE_BANK_SHIFT             5u
#define DL_STATUS_FOE_BANK_MASK              0x00000020u
#define DL_STATUS_SNAP_PEND_SHIFT            6u
#define DL_STATUS_SNAP_PEND_MASK             0x00000040u
#define DL_STATUS_LOAD_PEND_SHIFT            7u
#define DL_STATUS_LOAD_PEND_MASK             0x00000080u
#define DL_STATUS_ACQ_STATE_SHIFT            8u
#define DL_STATUS_ACQ_STATE_MASK             0x00000700u
#define DL_STATUS_FRAME_LOCK_SHIFT           11u
#define DL_STATUS_FRAME_LOCK_MASK            0x00000800u
#define DL_STATUS_SF_VALID_SHIFT             12u
#define DL_STATUS_SF_VALID_MASK              0x00001000u
#define DL_STATUS_NV_VALID_SHIFT             13u
#define DL_STATUS_NV_VALID_MASK              0x00002000u
#define DL_STATUS_AGC_SETTLED_SHIFT          14u
#define DL_STATUS_AGC_SETTLED_MASK           0x00004000u
#define DL_STATUS_REL_VALID_SHIFT            15u
#define DL_STATUS_REL_VALID_MASK             0x00008000u

/* COMMIT_SEQ */
#define DL_COMMIT_SEQ_SEQ_SHIFT              0u
#define DL_COMMIT_SEQ_SEQ_MASK               0x0000FFFFu

/* SEQ */
#define DL_SEQ_REL_SEQ_SHIFT                 0u
#define DL_SEQ_REL_SEQ_MASK                  0x0000FFFFu
#define DL_SEQ_SF_SEQ_SHIFT                  16u
#define DL_SEQ_SF_SEQ_MASK                   0xFFFF0000u

/* ERR_STATUS, IRQ_MASK and IRQ_PEND */
#define DL_ERR_EB_SLIP_SHIFT                 0u
#define DL_ERR_EB_SLIP_MASK                  0x00000001u
#define DL_ERR_FIFO_DROP_SHIFT               1u
#define DL_ERR_FIFO_DROP_MASK                0x00000002u
#define DL_ERR_TED_CLAMP_SHIFT               2u
#define DL_ERR_TED_CLAMP_MASK                0x00000004u
#define DL_ERR_FOE_CLAMP_SHIFT               3u
#define DL_ERR_FOE_CLAMP_MASK                0x00000008u
#define DL_ERR_FRAME_LOSS_SHIFT              4u
#define DL_ERR_FRAME_LOSS_MASK               0x00000010u
#define DL_ERR_CYCLE_SLIP_SHIFT              5u
#define DL_ERR_CYCLE_SLIP_MASK               0x00000020u
#define DL_ERR_SING_SHIFT                    6u
#define DL_ERR_SING_MASK                     0x00000040u
#define DL_ERR_CENT_SHIFT_SHIFT              7u
#define DL_ERR_CENT_SHIFT_MASK               0x00000080u
#define DL_ERR_ACQ_RESTART_SHIFT             8u
#define DL_ERR_ACQ_RESTART_MASK              0x00000100u
#define DL_ERR_TRACK_SHIFT                   9u
#define DL_ERR_TRACK_MASK                    0x00000200u
#define DL_ERR_ACQ_TIMEOUT_SHIFT             10u
#define DL_ERR_ACQ_TIMEOUT_MASK              0x00000400u
#define DL_ERR_SLIP_BURST_SHIFT              11u
#define DL_ERR_SLIP_BURST_MASK               0x00000800u
#define DL_ERR_SNR_LOW_SHIFT                 12u
#define DL_ERR_SNR_LOW_MASK                  0x00001000u
#define DL_ERR_SNAP_DONE_SHIFT               16u
#define DL_ERR_SNAP_DONE_MASK                0x00010000u
#define DL_ERR_LOAD_DONE_SHIFT               17u
#define DL_ERR_LOAD_DONE_MASK                0x00020000u
#define DL_ERR_SNAP_CANCEL_SHIFT             18u
#define DL_ERR_SNAP_CANCEL_MASK              0x00040000u
#define DL_ERR_LOAD_CANCEL_SHIFT             19u
#define DL_ERR_LOAD_CANCEL_MASK              0x00080000u
#define DL_ERR_COMMIT_DONE_SHIFT             20u
#define DL_ERR_COMMIT_DONE_MASK              0x00100000u
#define DL_ERR_NV_UPDATE_SHIFT               21u
#define DL_ERR_NV_UPDATE_MASK                0x00200000u
#define DL_ERR_ALL_MASK                      0x003F1FFFu

/* INGRESS */
#define DL_INGRESS_DC_EN_SHIFT               0u
#define DL_INGRESS_DC_EN_MASK                0x00000001u
#define DL_INGRESS_DC_SHIFT_SHIFT            4u
#define DL_INGRESS_DC_SHIFT_MASK             0x000000F0u
#define DL_INGRESS_IQ_EN_SHIFT               8u
#define DL_INGRESS_IQ_EN_MASK                0x00000100u
#define DL_INGRESS_IQ_FREEZE_SHIFT           9u
#define DL_INGRESS_IQ_FREEZE_MASK            0x00000200u
#define DL_INGRESS_IQ_OVERRIDE_SHIFT         10u
#define DL_INGRESS_IQ_OVERRIDE_MASK          0x00000400u
#define DL_INGRESS_IQ_SHIFT_SHIFT            12u
#define DL_INGRESS_IQ_SHIFT_MASK             0x0000F000u
#define DL_INGRESS_AGC_FREEZE_SHIFT          16u
#define DL_INGRESS_AGC_FREEZE_MASK           0x00010000u
#define DL_INGRESS_AGC_SHIFT_SHIFT           20u
#define DL_INGRESS_AGC_SHIFT_MASK            0x00F00000u

/* IQ_GAIN (signed) */
#define DL_IQ_GAIN_X_SHIFT                   0u
#define DL_IQ_GAIN_X_MASK                    0x000003FFu
#define DL_IQ_GAIN_Y_SHIFT                   16u
#define DL_IQ_GAIN_Y_MASK                    0x03FF0000u

/* IQ_PHASE (signed) */
#define DL_IQ_PHASE_X_SHIFT                  0u
#define DL_IQ_PHASE_X_MASK                   0x000003FFu
#define DL_IQ_PHASE_Y_SHIFT                  16u
#define DL_IQ_PHASE_Y_MASK                   0x03FF0000u

/* IQ_GAIN_EST (signed) */
#define DL_IQ_GAIN_EST_X_SHIFT               0u
#define DL_IQ_GAIN_EST_X_MASK                0x000003FFu
#define DL_IQ_GAIN_EST_Y_SHIFT               16u
#define DL_IQ_GAIN_EST_Y_MASK                0x03FF0000u

/* IQ_PHASE_EST (signed) */
#define DL_IQ_PHASE_EST_X_SHIFT              0u
#define DL_IQ_PHASE_EST_X_MASK               0x000003FFu
#define DL_IQ_PHASE_EST_Y_SHIFT              16u
#define DL_IQ_PHASE_EST_Y_MASK               0x03FF0000u

/* SKEW, AGC_TARGET, TED_SPS */
#define DL_SKEW_SKEW_SHIFT                   0u
#define DL_SKEW_SKEW_MASK                    0x000001FFu
#define DL_AGC_TARGET_TARGET_SHIFT           0u
#define DL_AGC_TARGET_TARGET_MASK            0x0000FFFFu
#define DL_TED_SPS_SPS_SHIFT                 0u
#define DL_TED_SPS_SPS_MASK                  0x0000FFFFu

/* TED_LOOP */
#define DL_TED_LOOP_KP_SHIFT_SHIFT           0u
#define DL_TED_LOOP_KP_SHIFT_MASK            0x0000001Fu
#define DL_TED_LOOP_KI_SHIFT_SHIFT           8u
#define DL_TED_LOOP_KI_SHIFT_MASK            0x00001F00u
#define DL_TED_LOOP_FREEZE_SHIFT             16u
#define DL_TED_LOOP_FREEZE_MASK              0x00010000u

/* FOE_LOOP */
#define DL_FOE_LOOP_KP_SHIFT_SHIFT           0u
#define DL_FOE_LOOP_KP_SHIFT_MASK            0x0000001Fu
#define DL_FOE_LOOP_LOCK_TH_SHIFT            5u
#define DL_FOE_LOOP_LOCK_TH_MASK             0x000000E0u
#define DL_FOE_LOOP_KI_SHIFT_SHIFT           8u
#define DL_FOE_LOOP_KI_SHIFT_MASK            0x00001F00u
#define DL_FOE_LOOP_FREEZE_SHIFT             16u
#define DL_FOE_LOOP_FREEZE_MASK              0x00010000u
#define DL_FOE_LOOP_HDR_AVG_SHIFT            20u
#define DL_FOE_LOOP_HDR_AVG_MASK             0x00700000u
#define DL_FOE_LOOP_LOCK_LEN_SHIFT           28u
#define DL_FOE_LOOP_LOCK_LEN_MASK            0x70000000u

/* EQ_CTRL */
#define DL_EQ_CTRL_FMT_SHIFT                 0u
#define DL_EQ_CTRL_FMT_MASK                  0x00000003u
#define DL_EQ_CTRL_FREEZE_SHIFT              4u
#define DL_EQ_CTRL_FREEZE_MASK               0x00000010u
#define DL_EQ_CTRL_NUM_TAPS_SHIFT            8u
#define DL_EQ_CTRL_NUM_TAPS_MASK             0x00001F00u
#define DL_EQ_CTRL_NUM_SAMP_SHIFT            16u
#define DL_EQ_CTRL_NUM_SAMP_MASK             0x003F0000u
#define DL_EQ_CTRL_MU_SHIFT_SHIFT            24u
#define DL_EQ_CTRL_MU_SHIFT_MASK             0x1F000000u

/* EQ_LEAK */
#define DL_EQ_LEAK_LEAK_EN_SHIFT             0u
#define DL_EQ_LEAK_LEAK_EN_MASK              0x00000001u
#define DL_EQ_LEAK_LEAK_SHIFT_SHIFT          8u
#define DL_EQ_LEAK_LEAK_SHIFT_MASK           0x00001F00u

/* ERR_CTRL */
#define DL_ERR_CTRL_ERR_MODE_SHIFT           0u
#define DL_ERR_CTRL_ERR_MODE_MASK            0x00000003u
#define DL_ERR_CTRL_ERR_FORCE_SHIFT          4u
#define DL_ERR_CTRL_ERR_FORCE_MASK           0x00000010u
#define DL_ERR_CTRL_CMA_RADIUS_SHIFT         16u
#define DL_ERR_CTRL_CMA_RADIUS_MASK          0x0FFF0000u

/* CENTROID */
#define DL_CENTROID_EN_SHIFT                 0u
#define DL_CENTROID_EN_MASK                  0x00000001u
#define DL_CENTROID_PERSIST_SHIFT            8u
#define DL_CENTROID_PERSIST_MASK             0x0000FF00u
#define DL_CENTROID_THRESH_SHIFT             16u
#define DL_CENTROID_THRESH_MASK              0xFFFF0000u

/* SING */
#define DL_SING_EN_SHIFT                     0u
#define DL_SING_EN_MASK                      0x00000001u
#define DL_SING_THRESH_SHIFT                 8u
#define DL_SING_THRESH_MASK                  0x0000FF00u

/* CPR */
#define DL_CPR_WINDOW_SHIFT                  0u
#define DL_CPR_WINDOW_MASK                   0x0000007Fu
#define DL_CPR_BPS_SHIFT                     8u
#define DL_CPR_BPS_MASK                      0x00000100u

/* FRAME */
#define DL_FRAME_PILOT_PERIOD_SHIFT          0u
#define DL_FRAME_PILOT_PERIOD_MASK           0x000000FFu
#define DL_FRAME_PILOT_GROUPS_SHIFT          8u
#define DL_FRAME_PILOT_GROUPS_MASK           0x0000FF00u
#define DL_FRAME_MISS_LIMIT_SHIFT            16u
#define DL_FRAME_MISS_LIMIT_MASK             0x000F0000u
#define DL_FRAME_HDR_THRESH_SHIFT            24u
#define DL_FRAME_HDR_THRESH_MASK             0x7F000000u

/* PILOT_SEL */
#define DL_PILOT_SEL_BANK_SHIFT              0u
#define DL_PILOT_SEL_BANK_MASK               0x00000001u

/* ACQ_LIMIT */
#define DL_ACQ_LIMIT_SNR_FLOOR_SHIFT         0u
#define DL_ACQ_LIMIT_SNR_FLOOR_MASK          0x0000FFFFu
#define DL_ACQ_LIMIT_SLIP_BURST_SHIFT        16u
#define DL_ACQ_LIMIT_SLIP_BURST_MASK         0x00FF0000u
#define DL_ACQ_LIMIT_TED_LOCK_TH_SHIFT       24u
#define DL_ACQ_LIMIT_TED_LOCK_TH_MASK        0xFF000000u

/* NV_DEFAULT, NV, EST_COUNT */
#define DL_NV_DEFAULT_NV_SHIFT               0u
#define DL_NV_DEFAULT_NV_MASK                0x0000FFFFu
#define DL_NV_NV_SHIFT                       0u
#define DL_NV_NV_MASK                        0x0000FFFFu
#define DL_EST_COUNT_COUNT_SHIFT             0u
#define DL_EST_COUNT_COUNT_MASK              0x0000FFFFu

/* ACQ_LOCK */
#define DL_ACQ_LOCK_RDE_THRESH_SHIFT         0u
#define DL_ACQ_LOCK_RDE_THRESH_MASK          0x000001FFu
#define DL_ACQ_LOCK_RDE_WINDOW_SHIFT         12u
#define DL_ACQ_LOCK_RDE_WINDOW_MASK          0x0000F000u
#define DL_ACQ_LOCK_DA_BOUND_SHIFT           16u
#define DL_ACQ_LOCK_DA_BOUND_MASK            0xFFFF0000u

/* ACQ_TIME[s] */
#define DL_ACQ_TIME_DWELL_SHIFT              0u
#define DL_ACQ_TIME_DWELL_MASK               0x0000FFFFu
#define DL_ACQ_TIME_TIMEOUT_SHIFT            16u
#define DL_ACQ_TIME_TIMEOUT_MASK             0xFFFF0000u

/* Counters */
#define DL_CNT_HDR_HDR_SEEN_SHIFT            0u
#define DL_CNT_HDR_HDR_SEEN_MASK             0x0000FFFFu
#define DL_CNT_HDR_HDR_MISS_SHIFT            16u
#define DL_CNT_HDR_HDR_MISS_MASK             0xFFFF0000u
#define DL_CNT_SHIFT_SLIP_SYMS_SHIFT         0u
#define DL_CNT_SHIFT_SLIP_SYMS_MASK          0x0000FFFFu
#define DL_CNT_SHIFT_SHIFT_DONE_SHIFT        16u
#define DL_CNT_SHIFT_SHIFT_DONE_MASK         0xFFFF0000u
#define DL_CNT_SLIP_EB_SLIP_SHIFT            0u
#define DL_CNT_SLIP_EB_SLIP_MASK             0x0000FFFFu
#define DL_CNT_SLIP_FIFO_DROP_SHIFT          16u
#define DL_CNT_SLIP_FIFO_DROP_MASK           0xFFFF0000u
#define DL_CNT_LOCK_LOCK_SHIFT               0u
#define DL_CNT_LOCK_LOCK_MASK                0x0000FFFFu
#define DL_CNT_LOCK_LOSS_SHIFT               16u
#define DL_CNT_LOCK_LOSS_MASK                0xFFFF0000u
#define DL_CNT_EQ_CENT_SHIFT_SHIFT           0u
#define DL_CNT_EQ_CENT_SHIFT_MASK            0x0000FFFFu
#define DL_CNT_EQ_SING_SHIFT                 16u
#define DL_CNT_EQ_SING_MASK                  0xFFFF0000u
#define DL_CNT_ACQ_CYCLE_SLIP_SHIFT          0u
#define DL_CNT_ACQ_CYCLE_SLIP_MASK           0x0000FFFFu
#define DL_CNT_ACQ_RESTART_SHIFT             16u
#define DL_CNT_ACQ_RESTART_MASK              0xFFFF0000u
#define DL_CNT_CSLIP_X_SHIFT                 0u
#define DL_CNT_CSLIP_X_MASK                  0x0000FFFFu
#define DL_CNT_CSLIP_Y_SHIFT                 16u
#define DL_CNT_CSLIP_Y_MASK                  0xFFFF0000u

/* AGC_STAT */
#define DL_AGC_STAT_AGC_GAIN_SHIFT           0u
#define DL_AGC_STAT_AGC_GAIN_MASK            0x00000FFFu
#define DL_AGC_STAT_TED_LOCK_SHIFT           16u
#define DL_AGC_STAT_TED_LOCK_MASK            0x00FF0000u

/* FOE_STAT */
#define DL_FOE_STAT_FREQ_SHIFT               0u
#define DL_FOE_STAT_FREQ_MASK                0x0000FFFFu

/* FRAME_STAT */
#define DL_FRAME_STAT_SWAP_SHIFT             0u
#define DL_FRAME_STAT_SWAP_MASK              0x00000001u
#define DL_FRAME_STAT_ROT_X_SHIFT            2u
#define DL_FRAME_STAT_ROT_X_MASK             0x0000000Cu
#define DL_FRAME_STAT_ROT_Y_SHIFT            4u
#define DL_FRAME_STAT_ROT_Y_MASK             0x00000030u
#define DL_FRAME_STAT_OFFSET_SHIFT           8u
#define DL_FRAME_STAT_OFFSET_MASK            0x00003F00u

/* TAP_CTRL */
#define DL_TAP_CTRL_SNAP_REQ_SHIFT           0u
#define DL_TAP_CTRL_SNAP_REQ_MASK            0x00000001u
#define DL_TAP_CTRL_LOAD_REQ_SHIFT           1u
#define DL_TAP_CTRL_LOAD_REQ_MASK            0x00000002u
#define DL_TAP_CTRL_SNAP_AT_SHIFT            8u
#define DL_TAP_CTRL_SNAP_AT_MASK             0x00000100u
#define DL_TAP_CTRL_LOAD_AT_SHIFT            9u
#define DL_TAP_CTRL_LOAD_AT_MASK             0x00000200u

/* SNAP_TARGET, LOAD_TARGET, SNAP_SEQ */
#define DL_SNAP_TARGET_SEQ_SHIFT             0u
#define DL_SNAP_TARGET_SEQ_MASK              0x0000FFFFu
#define DL_LOAD_TARGET_SEQ_SHIFT             0u
#define DL_LOAD_TARGET_SEQ_MASK              0x0000FFFFu
#define DL_SNAP_SEQ_SEQ_SHIFT                0u
#define DL_SNAP_SEQ_SEQ_MASK                 0x0000FFFFu

/* TAP_REQ_SEQ */
#define DL_TAP_REQ_SEQ_SNAP_SHIFT            0u
#define DL_TAP_REQ_SEQ_SNAP_MASK             0x0000FFFFu
#define DL_TAP_REQ_SEQ_LOAD_SHIFT            16u
#define DL_TAP_REQ_SEQ_LOAD_MASK             0xFFFF0000u

/* SNAP_TAP[k] and LOAD_TAP[k] (signed 10-bit parts) */
#define DL_SNAP_TAP_RE_SHIFT                 0u
#define DL_SNAP_TAP_RE_MASK                  0x000003FFu
#define DL_SNAP_TAP_IM_SHIFT                 16u
#define DL_SNAP_TAP_IM_MASK                  0x03FF0000u
#define DL_LOAD_TAP_RE_SHIFT                 0u
#define DL_LOAD_TAP_RE_MASK                  0x000003FFu
#define DL_LOAD_TAP_IM_SHIFT                 16u
#define DL_LOAD_TAP_IM_MASK                  0x03FF0000u

#endif /* DL_REGS_H */
