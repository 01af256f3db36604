/* ========================================================================== */
/* nt_regs.h : Nitre-DSP register map                                         */
/* ========================================================================== */

#ifndef NT_REGS_H
#define NT_REGS_H

/* -------------------------------------------------------------------------- */
/* Addresses                                                                  */
/* -------------------------------------------------------------------------- */
#define NT_ID                   0x000u
#define NT_CTRL                 0x004u
#define NT_CMD                  0x008u
#define NT_STATUS               0x00Cu
#define NT_INT_STATUS           0x010u
#define NT_INT_ENABLE           0x014u
#define NT_TX_FIR               0x018u
#define NT_SIGDET               0x01Cu
#define NT_ADC_SAT_CNT          0x020u
#define NT_TX_UNDERRUN_CNT      0x024u
#define NT_SLICE_CTRL           0x028u
#define NT_PROF_CDR(n)          (0x030u + 0x10u * (n))
#define NT_PROF_ADAPT(n)        (0x034u + 0x10u * (n))
#define NT_PROF_TIMEOUT(n)      (0x038u + 0x10u * (n))
#define NT_PROF_SNAP(n)         (0x03Cu + 0x10u * (n))
#define NT_CDR_LOCK0            0x050u
#define NT_CDR_LOCK1            0x054u
#define NT_CDR_STATUS           0x058u
#define NT_CDR_INTEG            0x05Cu
#define NT_ADAPT_FREEZE         0x060u
#define NT_ADAPT_CTRL           0x064u
#define NT_GUARD                0x068u
#define NT_SEQ_CTRL             0x06Cu
#define NT_SEQ_STATUS           0x070u
#define NT_MON_CTRL             0x080u
#define NT_MSE                  0x084u
#define NT_SNR                  0x088u
#define NT_CHK_STATUS           0x08Cu
#define NT_CHK_ERR_BITS         0x090u
#define NT_CHK_ERR_WORDS        0x094u
#define NT_CHK_CTRL             0x098u
#define NT_CDR_EYE              0x0A4u
#define NT_PROF_CDR212(n)       (0x0A8u + 4u * (n))

#define NT_BANK_SHADOW          0x100u
#define NT_BANK_LIVE            0x180u
#define NT_BANK_COMMITTED       0x200u
#define NT_BANK_LASTGOOD        0x280u
#define NT_SLICE(s)             (0x400u + 4u * (s))
#define NT_SLICE_LG(s)          (0x480u + 4u * (s))
#define NT_EYE(b)               (0x600u + 4u * (b))
#define NT_BURST(l)             (0x700u + 4u * (l))

/* Bank offsets */
#define NT_BANK_FFE_TAP(k)      (0x00u + 4u * (k))
#define NT_BANK_DFE             0x60u
#define NT_BANK_A               0x64u
#define NT_BANK_LEVEL(q)        (0x68u + 4u * (q))
#define NT_BANK_ANALOG          0x78u
#define NT_BANK_CFG             0x7Cu

#define NT_ID_VALUE             0x4E540100u

/* -------------------------------------------------------------------------- */
/* Fields: NAME_SHIFT and NAME_MASK (mask in place)                           */
/* -------------------------------------------------------------------------- */
#define NT_CTRL_LOOPBACK_SHIFT        0
#define NT_CTRL_LOOPBACK_MASK         0x00000001u
#define NT_CTRL_RX_PRECODE_SHIFT      1
#define NT_CTRL_RX_PRECODE_MASK       0x00000002u
#define NT_CTRL_RX_INVERT_SHIFT       2
#define NT_CTRL_RX_INVERT_MASK        0x00000004u
#define NT_CTRL_TX_PRECODE_SHIFT      3
#define NT_CTRL_TX_PRECODE_MASK       0x00000008u
#define NT_CTRL_TX_SRC_SHIFT          4
#define NT_CTRL_TX_SRC_MASK           0x00000030u
#define NT_CTRL_CHK_PAT_SHIFT         6
#define NT_CTRL_CHK_PAT_MASK          0x00000040u
#define NT_CTRL_CHK_EN_SHIFT          7
#define NT_CTRL_CHK_EN_MASK           0x00000080u
#define NT_CTRL_PROFILE_SHIFT         8
#define NT_CTRL_PROFILE_MASK          0x00000100u
#define NT_CTRL_SEQ_EN_SHIFT          9
#define NT_CTRL_SEQ_EN_MASK           0x00000200u
#define NT_CTRL_CDR_EN_SHIFT          10
#define NT_CTRL_CDR_EN_MASK           0x00000400u
#define NT_CTRL_CDR_TRACK_SHIFT       11
#define NT_CTRL_CDR_TRACK_MASK        0x00000800u
#define NT_CTRL_ADAPT_EN_SHIFT        12
#define NT_CTRL_ADAPT_EN_MASK         0x00001000u
#define NT_CTRL_SLICE_ADAPT_EN_SHIFT  13
#define NT_CTRL_SLICE_ADAPT_EN_MASK   0x00002000u
#define NT_CTRL_EYE_EN_SHIFT          14
#define NT_CTRL_EYE_EN_MASK           0x00004000u
#define NT_CTRL_RATE_SHIFT            15
#define NT_CTRL_RATE_MASK             0x00008000u

#define NT_RATE_R106                  0u
#define NT_RATE_R212                  1u

#define NT_TX_SRC_HOST                0u
#define NT_TX_SRC_PRBS15              1u
#define NT_TX_SRC_PRBS31              2u
#define NT_TX_SRC_ZERO                3u

#define NT_CMD_COMMIT_MASK            0x00000001u
#define NT_CMD_SEQ_RESTART_MASK       0x00000002u
#define NT_CMD_CLR_CNT_MASK           0x00000004u
#define NT_CMD_CHK_RESEED_MASK        0x00000008u

#define NT_STATUS_SIG_DET_MASK        0x00000001u
#define NT_STATUS_CDR_LOCK_MASK       0x00000002u
#define NT_STATUS_LINK_UP_MASK        0x00000004u
#define NT_STATUS_COMMIT_PEND_MASK    0x00000008u
#define NT_STATUS_CHK_LOCK_MASK       0x00000010u
#define NT_STATUS_DIVERGED_MASK       0x00000020u
#define NT_STATUS_RATE_SHIFT          6
#define NT_STATUS_RATE_MASK           0x00000040u
#define NT_STATUS_RATE_CHANGE_MASK    0x00000080u
#define NT_STATUS_SEQ_STATE_SHIFT     8
#define NT_STATUS_SEQ_STATE_MASK      0x00000F00u

#define NT_INT_COMMIT_DONE_MASK       0x00000001u
#define NT_INT_LOS_MASK               0x00000002u
#define NT_INT_LOL_MASK               0x00000004u
#define NT_INT_DIVERGE_MASK           0x00000008u
#define NT_INT_ROLLBACK_MASK          0x00000010u
#define NT_INT_FALLBACK_MASK          0x00000020u
#define NT_INT_TIMEOUT_MASK           0x00000040u
#define NT_INT_TX_UNDERRUN_MASK       0x00000080u
#define NT_INT_CHK_LOL_MASK           0x00000100u
#define NT_INT_LINK_UP_MASK           0x00000200u
#define NT_INT_ADC_SAT_MASK           0x00000400u

#define NT_TX_FIR_PRE_SHIFT           0
#define NT_TX_FIR_PRE_MASK            0x0000003Fu
#define NT_TX_FIR_MAIN_SHIFT          8
#define NT_TX_FIR_MAIN_MASK           0x00003F00u
#define NT_TX_FIR_POST1_SHIFT         16
#define NT_TX_FIR_POST1_MASK          0x003F0000u
#define NT_TX_FIR_POST2_SHIFT         24
#define NT_TX_FIR_POST2_MASK          0x3F000000u

#define NT_SIGDET_WIN_SHIFT           0
#define NT_SIGDET_WIN_MASK            0x0000000Fu
#define NT_SIGDET_ON_SHIFT            8
#define NT_SIGDET_ON_MASK             0x0000FF00u
#define NT_SIGDET_OFF_SHIFT           16
#define NT_SIGDET_OFF_MASK            0x00FF0000u

#define NT_SLICE_CTRL_OFFSET_FREEZE_MASK 0x00000001u
#define NT_SLICE_CTRL_GAIN_FREEZE_MASK   0x00000002u

#define NT_PROF_CDR_KP_ACQ_SHIFT      0
#define NT_PROF_CDR_KP_ACQ_MASK       0x0000001Fu
#define NT_PROF_CDR_FD_STEP_SHIFT     5
#define NT_PROF_CDR_FD_STEP_MASK      0x000000E0u
#define NT_PROF_CDR_KI_ACQ_SHIFT      8
#define NT_PROF_CDR_KI_ACQ_MASK       0x00001F00u
#define NT_PROF_CDR_FD_THR_SHIFT      13
#define NT_PROF_CDR_FD_THR_MASK       0x0000E000u
#define NT_PROF_CDR_KP_TRK_SHIFT      16
#define NT_PROF_CDR_KP_TRK_MASK       0x001F0000u
#define NT_PROF_CDR_KI_TRK_SHIFT      24
#define NT_PROF_CDR_KI_TRK_MASK       0x1F000000u
#define NT_PROF_CDR212_KP_ACQ_SHIFT   0
#define NT_PROF_CDR212_KP_ACQ_MASK    0x0000001Fu
#define NT_PROF_CDR212_FD_STEP_SHIFT  5
#define NT_PROF_CDR212_FD_STEP_MASK   0x000000E0u
#define NT_PROF_CDR212_KI_ACQ_SHIFT   8
#define NT_PROF_CDR212_KI_ACQ_MASK    0x00001F00u
#define NT_PROF_CDR212_FD_THR_SHIFT   13
#define NT_PROF_CDR212_FD_THR_MASK    0x0000E000u
#define NT_PROF_CDR212_KP_TRK_SHIFT   16
#define NT_PROF_CDR212_KP_TRK_MASK    0x001F0000u
#define NT_PROF_CDR212_KI_TRK_SHIFT   24
#define NT_PROF_CDR212_KI_TRK_MASK    0x1F000000u
#define NT_PROF_ADAPT_WIN_SHIFT       0
#define NT_PROF_ADAPT_WIN_MASK        0x0000000Fu
#define NT_PROF_ADAPT_DEAD_ZONE_SHIFT 8
#define NT_PROF_ADAPT_DEAD_ZONE_MASK  0x0000FF00u
#define NT_PROF_ADAPT_SLICE_WIN_SHIFT 16
#define NT_PROF_ADAPT_SLICE_WIN_MASK  0x000F0000u
#define NT_PROF_ADAPT_TRK_WIN_SHIFT   20
#define NT_PROF_ADAPT_TRK_WIN_MASK    0x00700000u
#define NT_PROF_ADAPT_TRK_DZ_SHIFT    24
#define NT_PROF_ADAPT_TRK_DZ_MASK     0x07000000u
#define NT_PROF_ADAPT_TRK_SLICE_SHIFT 28
#define NT_PROF_ADAPT_TRK_SLICE_MASK  0x70000000u
#define NT_PROF_TIMEOUT_SD_SHIFT      0
#define NT_PROF_TIMEOUT_SD_MASK       0x000000FFu
#define NT_PROF_TIMEOUT_VGA_SHIFT     8
#define NT_PROF_TIMEOUT_VGA_MASK      0x0000FF00u
#define NT_PROF_TIMEOUT_CDR_SHIFT     16
#define NT_PROF_TIMEOUT_CDR_MASK      0x00FF0000u
#define NT_PROF_TIMEOUT_ADAPT_SHIFT   24
#define NT_PROF_TIMEOUT_ADAPT_MASK    0xFF000000u
#define NT_PROF_SNAP_INTERVAL_SHIFT   0
#define NT_PROF_SNAP_INTERVAL_MASK    0x000000FFu
#define NT_PROF_SNAP_CLEAN_SHIFT      8
#define NT_PROF_SNAP_CLEAN_MASK       0x0000FF00u

#define NT_CDR_LOCK0_BAL_LOCK_SHIFT   0
#define NT_CDR_LOCK0_BAL_LOCK_MASK    0x000000FFu
#define NT_CDR_LOCK0_BAL_UNLOCK_SHIFT 8
#define NT_CDR_LOCK0_BAL_UNLOCK_MASK  0x0000FF00u
#define NT_CDR_LOCK0_MOV_LOCK_SHIFT   16
#define NT_CDR_LOCK0_MOV_LOCK_MASK    0x00FF0000u
#define NT_CDR_LOCK0_MOV_UNLOCK_SHIFT 24
#define NT_CDR_LOCK0_MOV_UNLOCK_MASK  0xFF000000u
#define NT_CDR_LOCK1_WIN_SHIFT        0
#define NT_CDR_LOCK1_WIN_MASK         0x0000000Fu
#define NT_CDR_STATUS_PI_CODE_SHIFT   0
#define NT_CDR_STATUS_PI_CODE_MASK    0x0000007Fu
#define NT_CDR_STATUS_LOCK_MASK       0x00000100u

#define NT_ADAPT_FREEZE_TAP_MASK      0x00FFFFFFu
#define NT_ADAPT_FREEZE_H1_MASK       0x01000000u
#define NT_ADAPT_FREEZE_A_MASK        0x02000000u
#define NT_ADAPT_FREEZE_LEVELS_MASK   0x04000000u
#define NT_ADAPT_FREEZE_VGA_MASK      0x08000000u
#define NT_ADAPT_FREEZE_H2_MASK       0x10000000u
#define NT_ADAPT_CTRL_MAIN_EN_MASK    0x00000001u
#define NT_ADAPT_CTRL_VGA_TARGET_SHIFT 8
#define NT_ADAPT_CTRL_VGA_TARGET_MASK 0x0000FF00u
#define NT_GUARD_MSE_LIMIT_SHIFT      0
#define NT_GUARD_MSE_LIMIT_MASK       0x0000FFFFu
#define NT_GUARD_MIN_SPACING_SHIFT    16
#define NT_GUARD_MIN_SPACING_MASK     0x03FF0000u
#define NT_SEQ_CTRL_MAX_ROLLBACK_SHIFT 0
#define NT_SEQ_CTRL_MAX_ROLLBACK_MASK 0x0000000Fu
#define NT_SEQ_CTRL_SEARCH_EN_SHIFT   4
#define NT_SEQ_CTRL_SEARCH_EN_MASK    0x00000010u
#define NT_SEQ_CTRL_SEARCH_TRIES_SHIFT 8
#define NT_SEQ_CTRL_SEARCH_TRIES_MASK 0x00000300u
#define NT_SEQ_STATUS_STATE_SHIFT     0
#define NT_SEQ_STATUS_STATE_MASK      0x0000000Fu
#define NT_SEQ_STATUS_PRESET_SHIFT    4
#define NT_SEQ_STATUS_PRESET_MASK     0x00000030u
#define NT_SEQ_STATUS_SEARCH_SHIFT    6
#define NT_SEQ_STATUS_SEARCH_MASK     0x00000040u
#define NT_SEQ_STATUS_PRESET_FLAG_SHIFT 7
#define NT_SEQ_STATUS_PRESET_FLAG_MASK 0x00000080u
#define NT_SEQ_STATUS_ROLLBACKS_SHIFT 8
#define NT_SEQ_STATUS_ROLLBACKS_MASK  0x0000FF00u
#define NT_SEQ_STATUS_FALLBACKS_SHIFT 16
#define NT_SEQ_STATUS_FALLBACKS_MASK  0x00FF0000u
#define NT_SEQ_STATUS_TIMEOUTS_SHIFT  24
#define NT_SEQ_STATUS_TIMEOUTS_MASK   0xFF000000u
#define NT_MON_CTRL_MSE_WIN_SHIFT     0
#define NT_MON_CTRL_MSE_WIN_MASK      0x0000000Fu
#define NT_MON_CTRL_EYE_DWELL_SHIFT   8
#define NT_MON_CTRL_EYE_DWELL_MASK    0x00000F00u
#define NT_CHK_STATUS_LOCK_MASK       0x00000001u
#define NT_CHK_CTRL_LIMIT_SHIFT       0
#define NT_CHK_CTRL_LIMIT_MASK        0x0000000Fu
#define NT_CDR_EYE_THR_SHIFT          0
#define NT_CDR_EYE_THR_MASK           0x000000FFu
#define NT_CDR_EYE_LOCK_SHIFT         8
#define NT_CDR_EYE_LOCK_MASK          0x0000FF00u
#define NT_CDR_EYE_UNLOCK_SHIFT       16
#define NT_CDR_EYE_UNLOCK_MASK        0x00FF0000u

#define NT_BANK_TAP_MASK              0x000003FFu
#define NT_BANK_A_MASK                0x000000FFu
#define NT_BANK_DFE_H1_SHIFT          0
#define NT_BANK_DFE_H1_MASK           0x000003FFu
#define NT_BANK_DFE_H2_SHIFT          16
#define NT_BANK_DFE_H2_MASK           0x03FF0000u
#define NT_BANK_ANALOG_VGA_SHIFT      0
#define NT_BANK_ANALOG_VGA_MASK       0x0000003Fu
#define NT_BANK_ANALOG_CTLE_SHIFT     8
#define NT_BANK_ANALOG_CTLE_MASK      0x00000F00u
#define NT_BANK_CFG_MAIN_POS_SHIFT    0
#define NT_BANK_CFG_MAIN_POS_MASK     0x00000007u
#define NT_BANK_CFG_MODE_SHIFT        8
#define NT_BANK_CFG_MODE_MASK         0x00000100u

#define NT_SLICE_OFFSET_SHIFT         0
#define NT_SLICE_OFFSET_MASK          0x000003FFu
#define NT_SLICE_GAIN_SHIFT           16
#define NT_SLICE_GAIN_MASK            0x03FF0000u

#endif
