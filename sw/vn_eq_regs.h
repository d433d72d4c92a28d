#ifndef VN_EQ_REGS_H
#define VN_EQ_REGS_H

/* byte offsets from the block's base address, 32-bit registers */

#define VN_EQ_ID_VALUE 0x564E4551u

/* control and status */
#define VN_EQ_ID            0x00000u
#define VN_EQ_CTRL          0x00004u
#define VN_EQ_STATUS        0x00008u
#define VN_EQ_BLOCK_LOG2    0x0000Cu
#define VN_EQ_INT_STATUS    0x00010u
#define VN_EQ_INT_ENABLE    0x00014u
#define VN_EQ_COMMIT_STATUS 0x00020u
#define VN_EQ_COMMIT_VIDX   0x00024u
#define VN_EQ_REC_STATUS    0x00028u
#define VN_EQ_REC_COUNT     0x0002Cu
#define VN_EQ_PUSH_STATUS   0x00030u

/* descriptor staging */
#define VN_EQ_DESC_SRC_LO     0x00100u
#define VN_EQ_DESC_SRC_HI     0x00104u
#define VN_EQ_DESC_LENGTH     0x00108u
#define VN_EQ_DESC_DST_SYM_LO 0x0010Cu
#define VN_EQ_DESC_DST_SYM_HI 0x00110u
#define VN_EQ_DESC_DST_DEC_LO 0x00114u
#define VN_EQ_DESC_DST_DEC_HI 0x00118u
#define VN_EQ_DESC_FLAGS      0x0011Cu
#define VN_EQ_DESC_PUSH       0x00120u

/* record-class shadow */
#define VN_EQ_REC_RATIO        0x00200u
#define VN_EQ_REC_FORMAT       0x00204u
#define VN_EQ_REC_DESKEW       0x00208u
#define VN_EQ_REC_DC_CTRL      0x0020Cu
#define VN_EQ_REC_DC_PRESET0   0x00210u
#define VN_EQ_REC_DC_PRESET1   0x00214u
#define VN_EQ_REC_GAIN_CTRL    0x00218u
#define VN_EQ_REC_GAIN_PRESET0 0x0021Cu
#define VN_EQ_REC_GAIN_PRESET1 0x00220u

/* block-class copies, add a BLK word offset below; words from 0x40 on sit 0x400 higher */
#define VN_EQ_BLK_SHADOW 0x00300u
#define VN_EQ_BLK_PEND   0x00340u
#define VN_EQ_BLK_ACT    0x00380u
#define VN_EQ_BLK_ADDR(copy, word) \
  ((copy) + ((word) < 0x40u ? (word) : (word) + 0x3C0u))

#define VN_EQ_BLK_TIMING       0x00u
#define VN_EQ_BLK_TIMING_CLAMP 0x04u
#define VN_EQ_BLK_FILTER       0x08u
#define VN_EQ_BLK_FOE          0x0Cu
#define VN_EQ_BLK_FOE_FREQ     0x10u
#define VN_EQ_BLK_BPS          0x14u
#define VN_EQ_BLK_ADAPT        0x18u
#define VN_EQ_BLK_ADAPT_MU     0x1Cu
#define VN_EQ_BLK_ADAPT_UPD0   0x20u
#define VN_EQ_BLK_ADAPT_UPD1   0x24u
#define VN_EQ_BLK_STATS        0x28u
#define VN_EQ_BLK_ADAPT_DET    0x2Cu
#define VN_EQ_BLK_ACQ          0x30u
#define VN_EQ_BLK_ACQ_THRESH   0x34u
#define VN_EQ_BLK_ACQ_EYE      0x38u
#define VN_EQ_BLK_ACQ_MU       0x3Cu
#define VN_EQ_BLK_ACQ_STEPS    0x40u
#define VN_EQ_BLK_ACQ_INIT     0x44u
#define VN_EQ_BLK_FOE_ALIAS    0x48u
#define VN_EQ_BLK_ADAPT_LOCK   0x4Cu
#define VN_EQ_BLK_TIMING_PULL  0x50u
#define VN_EQ_BLK_TIMING_TARGET 0x54u
#define VN_EQ_BLK_CAL          0x58u
#define VN_EQ_BLK_CAL_ALIAS    0x5Cu
#define VN_EQ_BLK_ACQ_BLIND    0x60u

/* estimates and loops */
#define VN_EQ_DC_EST0        0x00400u
#define VN_EQ_DC_EST1        0x00404u
#define VN_EQ_GAIN_EST0      0x00408u
#define VN_EQ_GAIN_EST1      0x0040Cu
#define VN_EQ_TIMING_STEP    0x00410u
#define VN_EQ_TIMING_INTEG   0x00414u
#define VN_EQ_FOE_EST        0x00418u
#define VN_EQ_FOE_COARSE     0x0041Cu
#define VN_EQ_ADAPT_STATUS   0x00420u
#define VN_EQ_ADAPT_UPDATES  0x00424u
#define VN_EQ_ADAPT_DET      0x00428u
#define VN_EQ_ADAPT_SNAP_VIDX 0x0042Cu
#define VN_EQ_ADAPT_STAGE_VIDX 0x00430u
#define VN_EQ_ADAPT_MEASURE  0x00434u
#define VN_EQ_TIMING_RATE    0x00438u
#define VN_EQ_CAL_STATUS     0x0043Cu
#define VN_EQ_CAL_SKEW       0x00440u
#define VN_EQ_CAL_X          0x00444u
#define VN_EQ_CAL_Y          0x00448u

/* bit-error counters, pol is 0 for X and 1 for Y; read LO before HI */
#define VN_EQ_BER_BASE(pol)   (0x00500u + 0x40u * (pol))
#define VN_EQ_BER_STATUS      0x00u
#define VN_EQ_BER_BITS_LO     0x08u
#define VN_EQ_BER_BITS_HI     0x0Cu
#define VN_EQ_BER_ERRORS_LO   0x10u
#define VN_EQ_BER_ERRORS_HI   0x14u
#define VN_EQ_BER_SYNC_LO     0x18u
#define VN_EQ_BER_SYNC_HI     0x1Cu
#define VN_EQ_BER_LOSS_LO     0x20u
#define VN_EQ_BER_LOSS_HI     0x24u
#define VN_EQ_BER_SLIPS_LO    0x28u
#define VN_EQ_BER_SLIPS_HI    0x2Cu

/* statistics, pol is 0 for X and 1 for Y; read LO before HI */
#define VN_EQ_STATS_BASE(pol)  (0x00600u + 0x40u * (pol))
#define VN_EQ_STATS_COUNT_LO   0x00u
#define VN_EQ_STATS_COUNT_HI   0x04u
#define VN_EQ_STATS_SIG_POW_LO 0x08u
#define VN_EQ_STATS_SIG_POW_HI 0x0Cu
#define VN_EQ_STATS_ERR_POW_LO 0x10u
#define VN_EQ_STATS_ERR_POW_HI 0x14u
#define VN_EQ_STATS_STATUS     0x00680u
#define VN_EQ_STATS_SNAP_VIDX  0x00684u

/* windows */
#define VN_EQ_MIMO_COEF(out, in, tap) \
  (0x01000u + 4u * (16u * (4u * (out) + (in)) + (tap)))
#define VN_EQ_BFLY_COEF(filter, tap) (0x02000u + 4u * (32u * (filter) + (tap)))
#define VN_EQ_MIMO_COEF_RD(out, in, tap) \
  (0x03000u + 4u * (16u * (4u * (out) + (in)) + (tap)))
#define VN_EQ_BFLY_COEF_RD(filter, tap) (0x04000u + 4u * (32u * (filter) + (tap)))
#define VN_EQ_SNAP(sym, pol) (0x08000u + 4u * (2u * (sym) + (pol)))
#define VN_EQ_HIST(pol, bin) (0x10000u + 0x4000u * (pol) + 4u * (bin))

#define VN_EQ_BFLY_XX 0u
#define VN_EQ_BFLY_XY 1u
#define VN_EQ_BFLY_YX 2u
#define VN_EQ_BFLY_YY 3u

/* CTRL */
#define VN_EQ_CTRL_COMMIT     (1u << 0)
#define VN_EQ_CTRL_SOFT_RESET (1u << 1)
#define VN_EQ_CTRL_COEF_SNAP  (1u << 2)
#define VN_EQ_CTRL_SNAP_TRIGGER (1u << 3)
#define VN_EQ_CTRL_STATS_CLEAR (1u << 4)

/* STATUS */
#define VN_EQ_STATUS_RUNNING          (1u << 0)
#define VN_EQ_STATUS_SRST_BUSY        (1u << 1)
#define VN_EQ_STATUS_HALTED           (1u << 2)
#define VN_EQ_STATUS_COMMIT_BUSY      (1u << 3)
#define VN_EQ_STATUS_COMMIT_LAUNCHED  (1u << 4)
#define VN_EQ_STATUS_SRC_STOP         (1u << 5)
#define VN_EQ_STATUS_QUEUE_COUNT_SHIFT 8
#define VN_EQ_STATUS_QUEUE_COUNT_MASK (0xFu << 8)
#define VN_EQ_STATUS_QUEUE_FULL       (1u << 12)
#define VN_EQ_STATUS_QUEUE_EMPTY      (1u << 13)

/* INT_STATUS and INT_ENABLE */
#define VN_EQ_INT_REC_DONE       (1u << 0)
#define VN_EQ_INT_QUEUE_EMPTY    (1u << 1)
#define VN_EQ_INT_RD_ERR         (1u << 2)
#define VN_EQ_INT_WR_ERR         (1u << 3)
#define VN_EQ_INT_LEN_ERR        (1u << 4)
#define VN_EQ_INT_QUEUE_OVERFLOW (1u << 5)
#define VN_EQ_INT_DESC_REJECT    (1u << 6)
#define VN_EQ_INT_COMMIT_DONE    (1u << 7)
#define VN_EQ_INT_COMMIT_REJECT  (1u << 8)
#define VN_EQ_INT_COMMIT_ABORT   (1u << 9)
#define VN_EQ_INT_SRST_DONE      (1u << 10)
#define VN_EQ_INT_PRBS_LOCK_X    (1u << 16)
#define VN_EQ_INT_PRBS_LOCK_Y    (1u << 17)
#define VN_EQ_INT_PRBS_LOSS_X    (1u << 18)
#define VN_EQ_INT_PRBS_LOSS_Y    (1u << 19)
#define VN_EQ_INT_SLIP_X         (1u << 20)
#define VN_EQ_INT_SLIP_Y         (1u << 21)
#define VN_EQ_INT_SNAP_DONE      (1u << 22)
#define VN_EQ_INT_GUARD          (1u << 23)
#define VN_EQ_INT_ACQ_FAIL       (1u << 24)

/* COMMIT_STATUS */
#define VN_EQ_COMMIT_DIRECT             (1u << 0)
#define VN_EQ_COMMIT_REJ_BUSY           (1u << 8)
#define VN_EQ_COMMIT_REJ_SRST           (1u << 9)
#define VN_EQ_COMMIT_REJ_MIMO_TAPS      (1u << 10)
#define VN_EQ_COMMIT_REJ_BFLY_TAPS      (1u << 11)
#define VN_EQ_COMMIT_REJ_BPS_WINDOW     (1u << 12)
#define VN_EQ_COMMIT_REJ_ADAPT_MODE     (1u << 13)
#define VN_EQ_COMMIT_REJ_ADAPT_INTERVAL (1u << 14)
#define VN_EQ_COMMIT_REJ_ACQ            (1u << 15)
#define VN_EQ_COMMIT_REJ_TIMING_PULL    (1u << 16)
#define VN_EQ_COMMIT_VIDX_DIRECT        0xFFFFFFFFu

/* REC_STATUS */
#define VN_EQ_REC_RD_ERR  (1u << 0)
#define VN_EQ_REC_WR_ERR  (1u << 1)
#define VN_EQ_REC_LEN_ERR (1u << 2)

/* PUSH_STATUS */
#define VN_EQ_PUSH_REJ_SRST       (1u << 0)
#define VN_EQ_PUSH_REJ_LENGTH     (1u << 1)
#define VN_EQ_PUSH_REJ_ALIGN      (1u << 2)
#define VN_EQ_PUSH_REJ_COEF_INIT  (1u << 3)
#define VN_EQ_PUSH_REJ_RATIO      (1u << 4)
#define VN_EQ_PUSH_REJ_ADC_BITS   (1u << 5)
#define VN_EQ_PUSH_REJ_DESKEW     (1u << 6)
#define VN_EQ_PUSH_REJ_MODULATION (1u << 7)

/* DESC_FLAGS */
#define VN_EQ_DESC_FLAGS_COEF_INIT_SHIFT 0
#define VN_EQ_DESC_FLAGS_COEF_INIT_MASK  (0x3u << 0)
#define VN_EQ_DESC_FLAGS_IRQ_ON_DONE     (1u << 4)
#define VN_EQ_COEF_KEEP   0u
#define VN_EQ_COEF_CENTER 1u
#define VN_EQ_COEF_HOST   2u

/* DESC_PUSH */
#define VN_EQ_DESC_PUSH_PUSH (1u << 0)

/* REC_FORMAT */
#define VN_EQ_REC_FORMAT_PACK16           (1u << 0)
#define VN_EQ_REC_FORMAT_ADC_BITS_SHIFT   4
#define VN_EQ_REC_FORMAT_ADC_BITS_MASK    (0xFu << 4)
#define VN_EQ_REC_FORMAT_MODULATION_SHIFT 8
#define VN_EQ_REC_FORMAT_MODULATION_MASK  (0x3u << 8)
#define VN_EQ_REC_FORMAT_PRBS_X_SHIFT     12
#define VN_EQ_REC_FORMAT_PRBS_X_MASK      (0x3u << 12)
#define VN_EQ_REC_FORMAT_PRBS_Y_SHIFT     14
#define VN_EQ_REC_FORMAT_PRBS_Y_MASK      (0x3u << 14)
#define VN_EQ_MOD_QPSK  0u
#define VN_EQ_MOD_QAM16 1u
#define VN_EQ_MOD_QAM64 2u
#define VN_EQ_PRBS_7  0u
#define VN_EQ_PRBS_15 1u
#define VN_EQ_PRBS_23 2u
#define VN_EQ_PRBS_31 3u

/* REC_DESKEW, one signed byte per tributary: 0 XI, 1 XQ, 2 YI, 3 YQ */
#define VN_EQ_REC_DESKEW_SHIFT(trib) (8 * (trib))

/* REC_DC_CTRL */
#define VN_EQ_REC_DC_ENABLE      (1u << 0)
#define VN_EQ_REC_DC_FREEZE      (1u << 1)
#define VN_EQ_REC_DC_SHIFT_SHIFT 4
#define VN_EQ_REC_DC_SHIFT_MASK  (0xFu << 4)

/* REC_GAIN_CTRL */
#define VN_EQ_REC_GAIN_ENABLE       (1u << 0)
#define VN_EQ_REC_GAIN_PER_TRIB     (1u << 1)
#define VN_EQ_REC_GAIN_FREEZE       (1u << 2)
#define VN_EQ_REC_GAIN_SHIFT_SHIFT  4
#define VN_EQ_REC_GAIN_SHIFT_MASK   (0xFu << 4)
#define VN_EQ_REC_GAIN_TARGET_SHIFT 16
#define VN_EQ_REC_GAIN_TARGET_MASK  (0xFFFFu << 16)

/* BLK_TIMING */
#define VN_EQ_BLK_TIMING_CLOSED   (1u << 0)
#define VN_EQ_BLK_TIMING_KP_SHIFT 8
#define VN_EQ_BLK_TIMING_KP_MASK  (0x1Fu << 8)
#define VN_EQ_BLK_TIMING_KI_SHIFT 16
#define VN_EQ_BLK_TIMING_KI_MASK  (0x1Fu << 16)

/* BLK_FILTER */
#define VN_EQ_BLK_FILTER_MIMO_TAPS_SHIFT 0
#define VN_EQ_BLK_FILTER_MIMO_TAPS_MASK  (0xFu << 0)
#define VN_EQ_BLK_FILTER_BFLY_TAPS_SHIFT 8
#define VN_EQ_BLK_FILTER_BFLY_TAPS_MASK  (0x1Fu << 8)
#define VN_EQ_BLK_FILTER_COEF_LOAD       (1u << 16)

/* BLK_FOE */
#define VN_EQ_BLK_FOE_MODE_SHIFT  0
#define VN_EQ_BLK_FOE_MODE_MASK   (0x3u << 0)
#define VN_EQ_BLK_FOE_TRACK_SHIFT 8
#define VN_EQ_BLK_FOE_TRACK_MASK  (0x1Fu << 8)
#define VN_EQ_BLK_FOE_BLOCK_LOG2_SHIFT 16
#define VN_EQ_BLK_FOE_BLOCK_LOG2_MASK  (0xFu << 16)

/* BLK_BPS */
#define VN_EQ_BLK_BPS_PHASES_SHIFT 0
#define VN_EQ_BLK_BPS_PHASES_MASK  (0x3u << 0)
#define VN_EQ_BLK_BPS_WINDOW_SHIFT 8
#define VN_EQ_BLK_BPS_WINDOW_MASK  (0x7Fu << 8)

/* BLK_ADAPT */
#define VN_EQ_BLK_ADAPT_MODE_SHIFT     0
#define VN_EQ_BLK_ADAPT_MODE_MASK      (0x7u << 0)
#define VN_EQ_BLK_ADAPT_MIMO_FROZEN    (1u << 4)
#define VN_EQ_BLK_ADAPT_GUARD_REARM    (1u << 5)
#define VN_EQ_BLK_ADAPT_INTERVAL_SHIFT 8
#define VN_EQ_BLK_ADAPT_INTERVAL_MASK  (0xFFu << 8)
#define VN_EQ_ADAPT_FROZEN 0u
#define VN_EQ_ADAPT_CMA    1u
#define VN_EQ_ADAPT_RDE    2u
#define VN_EQ_ADAPT_DD     3u
#define VN_EQ_ADAPT_AUTO   4u

/* BLK_ADAPT_MU */
#define VN_EQ_BLK_ADAPT_MU_CMA_SHIFT  0
#define VN_EQ_BLK_ADAPT_MU_DD_SHIFT   8
#define VN_EQ_BLK_ADAPT_MU_MIMO_SHIFT 16
#define VN_EQ_BLK_ADAPT_MU_RDE_SHIFT  24
#define VN_EQ_BLK_ADAPT_MU_MASK       0x1Fu

/* BLK_ADAPT_UPD0 and BLK_ADAPT_UPD1 */
#define VN_EQ_BLK_ADAPT_UPD_GUARD_SHIFT 0
#define VN_EQ_BLK_ADAPT_UPD_CMA_SHIFT   16
#define VN_EQ_BLK_ADAPT_UPD_RDE_SHIFT   0

/* BLK_STATS */
#define VN_EQ_BLK_STATS_HIST_RUN (1u << 0)
#define VN_EQ_BLK_STATS_SNAP_ARM (1u << 1)
#define VN_EQ_BLK_STATS_SNAP_TRIG_SHIFT 4
#define VN_EQ_BLK_STATS_SNAP_TRIG_MASK  0x3u
#define VN_EQ_SNAP_TRIG_SOR  0u
#define VN_EQ_SNAP_TRIG_SLIP 1u
#define VN_EQ_SNAP_TRIG_LOSS 2u
#define VN_EQ_SNAP_TRIG_HOST 3u

/* BLK_ADAPT_DET */
#define VN_EQ_BLK_ADAPT_DET_THRESH_MASK 0xFFFFu

/* BLK_ACQ */
#define VN_EQ_BLK_ACQ_BFLY_TAPS_SHIFT 0
#define VN_EQ_BLK_ACQ_BFLY_TAPS_MASK  (0x1Fu << 0)
#define VN_EQ_BLK_ACQ_MIMO_TAPS_SHIFT 8
#define VN_EQ_BLK_ACQ_MIMO_TAPS_MASK  (0xFu << 8)
#define VN_EQ_BLK_ACQ_MIMO_CROSS      (1u << 12)
#define VN_EQ_BLK_ACQ_DD_MIMO_CROSS   (1u << 13)
#define VN_EQ_BLK_ACQ_ATTEMPTS_SHIFT  16
#define VN_EQ_BLK_ACQ_ATTEMPTS_MASK   (0xFu << 16)
#define VN_EQ_BLK_ACQ_MEASURE_SHIFT   24
#define VN_EQ_BLK_ACQ_MEASURE_MASK    (0xFu << 24)

/* BLK_ACQ_THRESH and BLK_ACQ_EYE */
#define VN_EQ_BLK_ACQ_THRESH_CMA_SHIFT     0
#define VN_EQ_BLK_ACQ_THRESH_RDE_SHIFT     16
#define VN_EQ_BLK_ACQ_EYE_THRESH_SHIFT     0
#define VN_EQ_BLK_ACQ_EYE_FOE_BLOCKS_SHIFT 16
#define VN_EQ_BLK_ACQ_EYE_FOE_BLOCKS_MASK  (0xFFu << 16)

/* BLK_ACQ_MU, each field 5 bits */
#define VN_EQ_BLK_ACQ_MU_DA_SHIFT        0
#define VN_EQ_BLK_ACQ_MU_MIMO_DD_SHIFT   8
#define VN_EQ_BLK_ACQ_MU_CMA_STEP1_SHIFT 16
#define VN_EQ_BLK_ACQ_MU_CMA_STEP2_SHIFT 24

/* BLK_ACQ_STEPS */
#define VN_EQ_BLK_ACQ_STEPS_CMA1_SHIFT 0
#define VN_EQ_BLK_ACQ_STEPS_CMA2_SHIFT 16

/* BLK_ACQ_INIT: 3-bit code of attempt a in bits 3a+2:3a */
#define VN_EQ_ACQ_INIT_SHIFT(attempt) (3u * (attempt))
#define VN_EQ_ACQ_INIT_IDENTITY       0u
#define VN_EQ_ACQ_INIT_ROTATION       1u
#define VN_EQ_ACQ_INIT_CIRCULAR       2u
#define VN_EQ_ACQ_INIT_ROTATION_MINUS 3u
#define VN_EQ_ACQ_INIT_CIRCULAR_MINUS 4u

/* BLK_ADAPT_LOCK */
#define VN_EQ_BLK_ADAPT_LOCK_UPDATES_MASK 0xFFFFu

/* BLK_TIMING_PULL */
#define VN_EQ_BLK_TIMING_PULL_SUB_SHIFT    0
#define VN_EQ_BLK_TIMING_PULL_LAG_SHIFT    8
#define VN_EQ_BLK_TIMING_PULL_BLOCKS_SHIFT 16
#define VN_EQ_BLK_TIMING_PULL_SMOOTH_SHIFT 24
#define VN_EQ_BLK_TIMING_PULL_FIELD_MASK   0xFu
#define VN_EQ_BLK_TIMING_PULL_DIAGONAL     (1u << 28)
#define VN_EQ_BLK_TIMING_PULL_ENABLE       (1u << 29)

/* BLK_TIMING_TARGET */
#define VN_EQ_BLK_TIMING_TARGET_SHIFT      0
#define VN_EQ_BLK_TIMING_TARGET_MASK       0xFFFFu
#define VN_EQ_BLK_TIMING_TARGET_RAMP_SHIFT 16
#define VN_EQ_BLK_TIMING_TARGET_RAMP_MASK  (0x1Fu << 16)
#define VN_EQ_BLK_TIMING_TARGET_HOLD       (1u << 31)

/* BLK_CAL */
#define VN_EQ_BLK_CAL_ENABLE            (1u << 0)
#define VN_EQ_BLK_CAL_HOLD              (1u << 1)
#define VN_EQ_BLK_CAL_TONE_LOG2_SHIFT   4
#define VN_EQ_BLK_CAL_TONE_BLOCKS_SHIFT 8
#define VN_EQ_BLK_CAL_IQ_LOG2_SHIFT     12
#define VN_EQ_BLK_CAL_IQ_BLOCKS_SHIFT   16
#define VN_EQ_BLK_CAL_FIELD_MASK        0xFu
#define VN_EQ_BLK_CAL_IQ_SHIFT_SHIFT    20
#define VN_EQ_BLK_CAL_IQ_SHIFT_MASK     (0x7u << 20)
#define VN_EQ_BLK_CAL_TONE_MIN_SHIFT    24
#define VN_EQ_BLK_CAL_TONE_MIN_MASK     (0xFFu << 24)

/* BLK_CAL_ALIAS */
#define VN_EQ_BLK_CAL_ALIAS_SKEW_SHIFT 0
#define VN_EQ_BLK_CAL_ALIAS_SKEW_MASK  (0xFFu << 0)
#define VN_EQ_BLK_CAL_ALIAS_EYE_SHIFT  16
#define VN_EQ_BLK_CAL_ALIAS_EYE_MASK   (0xFFFFu << 16)

/* BLK_ACQ_BLIND */
#define VN_EQ_BLK_ACQ_BLIND_INTERVAL_SHIFT 0
#define VN_EQ_BLK_ACQ_BLIND_INTERVAL_MASK  (0xFFu << 0)
#define VN_EQ_BLK_ACQ_BLIND_DELAY_SHIFT    8
#define VN_EQ_BLK_ACQ_BLIND_DELAY_MASK     (0xFFu << 8)

/* CAL_STATUS, CAL_SKEW, CAL_X and CAL_Y */
#define VN_EQ_CAL_STATUS_DONE        (1u << 0)
#define VN_EQ_CAL_STATUS_WEAK_X      (1u << 1)
#define VN_EQ_CAL_STATUS_WEAK_Y      (1u << 2)
#define VN_EQ_CAL_STATUS_CAND_X      (1u << 3)
#define VN_EQ_CAL_STATUS_CAND_Y      (1u << 4)
#define VN_EQ_CAL_STATUS_FLIP_X      (1u << 5)
#define VN_EQ_CAL_STATUS_FLIP_Y      (1u << 6)
#define VN_EQ_CAL_STATUS_ALIAS_SHIFT 8
#define VN_EQ_CAL_STATUS_ALIAS_MASK  (0x3u << 8)
#define VN_EQ_CAL_STATUS_STATE_SHIFT 12
#define VN_EQ_CAL_STATUS_STATE_MASK  (0x7u << 12)
#define VN_EQ_CAL_SKEW_X_SHIFT       0
#define VN_EQ_CAL_SKEW_Y_SHIFT       16
#define VN_EQ_CAL_CROSS_SHIFT        0
#define VN_EQ_CAL_GAIN_SHIFT         16

/* ADAPT_STATUS */
#define VN_EQ_ADAPT_STATUS_MODE_SHIFT   0
#define VN_EQ_ADAPT_STATUS_MODE_MASK    (0x7u << 0)
#define VN_EQ_ADAPT_STATUS_GUARD_ACTIVE (1u << 4)
#define VN_EQ_ADAPT_STATUS_SINGULAR     (1u << 5)
#define VN_EQ_ADAPT_STATUS_SNAP_VALID   (1u << 6)
#define VN_EQ_ADAPT_STATUS_STAGE_SHIFT  8
#define VN_EQ_ADAPT_STATUS_STAGE_MASK   (0x7u << 8)
#define VN_EQ_ADAPT_STATUS_ATTEMPT_SHIFT 12
#define VN_EQ_ADAPT_STATUS_ATTEMPT_MASK (0x7u << 12)
#define VN_EQ_ADAPT_STATUS_AIDED_X      (1u << 16)
#define VN_EQ_ADAPT_STATUS_AIDED_Y      (1u << 17)
#define VN_EQ_ADAPT_STATUS_ACQ_FAILED   (1u << 18)
#define VN_EQ_ADAPT_STATUS_ACQUIRED     (1u << 19)
#define VN_EQ_STAGE_CAL 0u
#define VN_EQ_STAGE_CMA 1u
#define VN_EQ_STAGE_RDE 2u
#define VN_EQ_STAGE_FOE 3u
#define VN_EQ_STAGE_DD  4u

/* STATS_STATUS */
#define VN_EQ_STATS_STATUS_COUNTING  (1u << 0)
#define VN_EQ_STATS_STATUS_ARMED     (1u << 1)
#define VN_EQ_STATS_STATUS_CAPTURING (1u << 2)
#define VN_EQ_STATS_STATUS_FULL      (1u << 3)
#define VN_EQ_STATS_STATUS_CLEARING  (1u << 4)

/* BER_STATUS */
#define VN_EQ_BER_STATUS_LOCK      (1u << 0)
#define VN_EQ_BER_STATUS_HYP_SHIFT 4
#define VN_EQ_BER_STATUS_HYP_MASK  (0xFu << 4)

#endif
