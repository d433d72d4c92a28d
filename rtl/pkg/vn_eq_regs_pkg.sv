package vn_eq_regs_pkg;

  // the map is also read by the testbench and software, so not every constant has a user in rtl
  // verilator lint_off UNUSEDPARAM

  localparam int unsigned REG_ADDR_W = 20;

  localparam logic [31:0] ID_VALUE = 32'h564E_4551;

  // control and status
  localparam logic [REG_ADDR_W-1:0] REG_ID = 20'h00000;
  localparam logic [REG_ADDR_W-1:0] REG_CTRL = 20'h00004;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 20'h00008;
  localparam logic [REG_ADDR_W-1:0] REG_BLOCK_LOG2 = 20'h0000C;
  localparam logic [REG_ADDR_W-1:0] REG_INT_STATUS = 20'h00010;
  localparam logic [REG_ADDR_W-1:0] REG_INT_ENABLE = 20'h00014;
  localparam logic [REG_ADDR_W-1:0] REG_COMMIT_STATUS = 20'h00020;
  localparam logic [REG_ADDR_W-1:0] REG_COMMIT_VIDX = 20'h00024;
  localparam logic [REG_ADDR_W-1:0] REG_REC_STATUS = 20'h00028;
  localparam logic [REG_ADDR_W-1:0] REG_REC_COUNT = 20'h0002C;
  localparam logic [REG_ADDR_W-1:0] REG_PUSH_STATUS = 20'h00030;

  // descriptor staging
  localparam logic [REG_ADDR_W-1:0] REG_DESC_SRC_LO = 20'h00100;
  localparam logic [REG_ADDR_W-1:0] REG_DESC_SRC_HI = 20'h00104;
  localparam logic [REG_ADDR_W-1:0] REG_DESC_LENGTH = 20'h00108;
  localparam logic [REG_ADDR_W-1:0] REG_DESC_DST_SYM_LO = 20'h0010C;
  localparam logic [REG_ADDR_W-1:0] REG_DESC_DST_SYM_HI = 20'h00110;
  localparam logic [REG_ADDR_W-1:0] REG_DESC_DST_DEC_LO = 20'h00114;
  localparam logic [REG_ADDR_W-1:0] REG_DESC_DST_DEC_HI = 20'h00118;
  localparam logic [REG_ADDR_W-1:0] REG_DESC_FLAGS = 20'h0011C;
  localparam logic [REG_ADDR_W-1:0] REG_DESC_PUSH = 20'h00120;

  // record-class shadow
  localparam logic [REG_ADDR_W-1:0] REG_REC_RATIO = 20'h00200;
  localparam logic [REG_ADDR_W-1:0] REG_REC_FORMAT = 20'h00204;
  localparam logic [REG_ADDR_W-1:0] REG_REC_DESKEW = 20'h00208;
  localparam logic [REG_ADDR_W-1:0] REG_REC_DC_CTRL = 20'h0020C;
  localparam logic [REG_ADDR_W-1:0] REG_REC_DC_PRESET0 = 20'h00210;
  localparam logic [REG_ADDR_W-1:0] REG_REC_DC_PRESET1 = 20'h00214;
  localparam logic [REG_ADDR_W-1:0] REG_REC_GAIN_CTRL = 20'h00218;
  localparam logic [REG_ADDR_W-1:0] REG_REC_GAIN_PRESET0 = 20'h0021C;
  localparam logic [REG_ADDR_W-1:0] REG_REC_GAIN_PRESET1 = 20'h00220;

  // block-class copies: host shadow, pending and active, same word order
  localparam logic [REG_ADDR_W-1:0] BLK_SHADOW_BASE = 20'h00300;
  localparam logic [REG_ADDR_W-1:0] BLK_PEND_BASE = 20'h00340;
  localparam logic [REG_ADDR_W-1:0] BLK_ACT_BASE = 20'h00380;
  localparam int unsigned BLK_WORDS = 25;

  // words from BLK_BANK_WORDS on sit in a second bank of the same three copies
  localparam int unsigned BLK_BANK_WORDS = 16;
  localparam logic [REG_ADDR_W-1:0] BLK2_SHADOW_BASE = 20'h00700;
  localparam logic [REG_ADDR_W-1:0] BLK2_PEND_BASE = 20'h00740;
  localparam logic [REG_ADDR_W-1:0] BLK2_ACT_BASE = 20'h00780;

  localparam int unsigned BLK_TIMING = 0;
  localparam int unsigned BLK_TIMING_CLAMP = 1;
  localparam int unsigned BLK_FILTER = 2;
  localparam int unsigned BLK_FOE = 3;
  localparam int unsigned BLK_FOE_FREQ = 4;
  localparam int unsigned BLK_BPS = 5;
  localparam int unsigned BLK_ADAPT = 6;
  localparam int unsigned BLK_ADAPT_MU = 7;
  localparam int unsigned BLK_ADAPT_UPD0 = 8;
  localparam int unsigned BLK_ADAPT_UPD1 = 9;
  localparam int unsigned BLK_STATS = 10;
  localparam int unsigned BLK_ADAPT_DET = 11;
  localparam int unsigned BLK_ACQ = 12;
  localparam int unsigned BLK_ACQ_THRESH = 13;
  localparam int unsigned BLK_ACQ_EYE = 14;
  localparam int unsigned BLK_ACQ_MU = 15;
  localparam int unsigned BLK_ACQ_STEPS = 16;
  localparam int unsigned BLK_ACQ_INIT = 17;
  localparam int unsigned BLK_FOE_ALIAS = 18;
  localparam int unsigned BLK_ADAPT_LOCK = 19;
  localparam int unsigned BLK_TIMING_PULL = 20;
  localparam int unsigned BLK_TIMING_TARGET = 21;
  localparam int unsigned BLK_CAL = 22;
  localparam int unsigned BLK_CAL_ALIAS = 23;
  localparam int unsigned BLK_ACQ_BLIND = 24;

  // readback of estimates and loops
  localparam logic [REG_ADDR_W-1:0] REG_DC_EST0 = 20'h00400;
  localparam logic [REG_ADDR_W-1:0] REG_DC_EST1 = 20'h00404;
  localparam logic [REG_ADDR_W-1:0] REG_GAIN_EST0 = 20'h00408;
  localparam logic [REG_ADDR_W-1:0] REG_GAIN_EST1 = 20'h0040C;
  localparam logic [REG_ADDR_W-1:0] REG_TIMING_STEP = 20'h00410;
  localparam logic [REG_ADDR_W-1:0] REG_TIMING_INTEG = 20'h00414;
  localparam logic [REG_ADDR_W-1:0] REG_FOE_EST = 20'h00418;
  localparam logic [REG_ADDR_W-1:0] REG_FOE_COARSE = 20'h0041C;
  localparam logic [REG_ADDR_W-1:0] REG_ADAPT_STATUS = 20'h00420;
  localparam logic [REG_ADDR_W-1:0] REG_ADAPT_UPDATES = 20'h00424;
  localparam logic [REG_ADDR_W-1:0] REG_ADAPT_DET = 20'h00428;
  localparam logic [REG_ADDR_W-1:0] REG_ADAPT_SNAP_VIDX = 20'h0042C;
  localparam logic [REG_ADDR_W-1:0] REG_ADAPT_STAGE_VIDX = 20'h00430;
  localparam logic [REG_ADDR_W-1:0] REG_ADAPT_MEASURE = 20'h00434;
  localparam logic [REG_ADDR_W-1:0] REG_TIMING_RATE = 20'h00438;
  localparam logic [REG_ADDR_W-1:0] REG_CAL_STATUS = 20'h0043C;
  localparam logic [REG_ADDR_W-1:0] REG_CAL_SKEW = 20'h00440;
  localparam logic [REG_ADDR_W-1:0] REG_CAL_X = 20'h00444;
  localparam logic [REG_ADDR_W-1:0] REG_CAL_Y = 20'h00448;

  // decision and bit-error counters, one block per polarization
  localparam logic [REG_ADDR_W-1:0] BER_X_BASE = 20'h00500;
  localparam logic [REG_ADDR_W-1:0] BER_Y_BASE = 20'h00540;
  localparam logic [REG_ADDR_W-1:0] BER_POL_STRIDE = 20'h00040;
  localparam int unsigned BER_STATUS_OFS = 'h00;
  localparam int unsigned BER_BITS_OFS = 'h08;
  localparam int unsigned BER_ERRORS_OFS = 'h10;
  localparam int unsigned BER_SYNC_OFS = 'h18;
  localparam int unsigned BER_LOSS_OFS = 'h20;
  localparam int unsigned BER_SLIPS_OFS = 'h28;
  localparam int unsigned BER_COUNTERS = 5;

  // statistics accumulators, one block per polarization
  localparam logic [REG_ADDR_W-1:0] STATS_X_BASE = 20'h00600;
  localparam logic [REG_ADDR_W-1:0] STATS_Y_BASE = 20'h00640;
  localparam int unsigned STATS_COUNT_OFS = 'h00;
  localparam int unsigned STATS_SIG_POW_OFS = 'h08;
  localparam int unsigned STATS_ERR_POW_OFS = 'h10;
  localparam logic [REG_ADDR_W-1:0] REG_STATS_STATUS = 20'h00680;
  localparam logic [REG_ADDR_W-1:0] REG_STATS_SNAP_VIDX = 20'h00684;

  // windows
  localparam logic [REG_ADDR_W-1:0] MIMO_COEF_BASE = 20'h01000;
  localparam logic [REG_ADDR_W-1:0] BFLY_COEF_BASE = 20'h02000;
  localparam logic [REG_ADDR_W-1:0] MIMO_COEF_RD_BASE = 20'h03000;
  localparam logic [REG_ADDR_W-1:0] BFLY_COEF_RD_BASE = 20'h04000;
  localparam logic [REG_ADDR_W-1:0] SNAP_BASE = 20'h08000;
  localparam logic [REG_ADDR_W-1:0] HIST_X_BASE = 20'h10000;
  localparam logic [REG_ADDR_W-1:0] HIST_Y_BASE = 20'h14000;
  localparam int unsigned MIMO_TAP_STRIDE = 16;
  localparam int unsigned BFLY_TAP_STRIDE = 32;
  localparam int unsigned SNAP_SYMBOLS = 4096;
  localparam int unsigned HIST_BINS = 4096;

  // ADAPT_STATUS
  localparam int unsigned ADAPT_STATUS_MODE_LSB = 0;
  localparam int unsigned ADAPT_STATUS_GUARD_ACTIVE = 4;
  localparam int unsigned ADAPT_STATUS_SINGULAR = 5;
  localparam int unsigned ADAPT_STATUS_SNAP_VALID = 6;
  localparam int unsigned ADAPT_STATUS_STAGE_LSB = 8;
  localparam int unsigned ADAPT_STATUS_ATTEMPT_LSB = 12;
  localparam int unsigned ADAPT_STATUS_AIDED_X = 16;
  localparam int unsigned ADAPT_STATUS_AIDED_Y = 17;
  localparam int unsigned ADAPT_STATUS_ACQ_FAILED = 18;
  localparam int unsigned ADAPT_STATUS_ACQUIRED = 19;

  // CAL_STATUS, CAL_X and CAL_Y
  localparam int unsigned CAL_STATUS_DONE = 0;
  localparam int unsigned CAL_STATUS_WEAK_LSB = 1;
  localparam int unsigned CAL_STATUS_CAND_LSB = 3;
  localparam int unsigned CAL_STATUS_FLIP_LSB = 5;
  localparam int unsigned CAL_STATUS_ALIAS_LSB = 8;
  localparam int unsigned CAL_STATUS_STATE_LSB = 12;
  localparam int unsigned CAL_FACTOR_CROSS_LSB = 0;
  localparam int unsigned CAL_FACTOR_GAIN_LSB = 16;

  // STATS_STATUS
  localparam int unsigned STATS_STATUS_COUNTING = 0;
  localparam int unsigned STATS_STATUS_ARMED = 1;
  localparam int unsigned STATS_STATUS_CAPTURING = 2;
  localparam int unsigned STATS_STATUS_FULL = 3;
  localparam int unsigned STATS_STATUS_CLEARING = 4;

  // CTRL
  localparam int unsigned CTRL_COMMIT = 0;
  localparam int unsigned CTRL_SOFT_RESET = 1;
  localparam int unsigned CTRL_COEF_SNAP = 2;
  localparam int unsigned CTRL_SNAP_TRIGGER = 3;
  localparam int unsigned CTRL_STATS_CLEAR = 4;

  // STATUS
  localparam int unsigned STATUS_RUNNING = 0;
  localparam int unsigned STATUS_SRST_BUSY = 1;
  localparam int unsigned STATUS_HALTED = 2;
  localparam int unsigned STATUS_COMMIT_BUSY = 3;
  localparam int unsigned STATUS_COMMIT_LAUNCHED = 4;
  localparam int unsigned STATUS_SRC_STOP = 5;
  localparam int unsigned STATUS_QUEUE_COUNT_LSB = 8;
  localparam int unsigned STATUS_QUEUE_COUNT_W = 4;
  localparam int unsigned STATUS_QUEUE_FULL = 12;
  localparam int unsigned STATUS_QUEUE_EMPTY = 13;

  // interrupt status and enable
  localparam int unsigned INT_W = 25;
  localparam int unsigned INT_REC_DONE = 0;
  localparam int unsigned INT_QUEUE_EMPTY = 1;
  localparam int unsigned INT_RD_ERR = 2;
  localparam int unsigned INT_WR_ERR = 3;
  localparam int unsigned INT_LEN_ERR = 4;
  localparam int unsigned INT_QUEUE_OVERFLOW = 5;
  localparam int unsigned INT_DESC_REJECT = 6;
  localparam int unsigned INT_COMMIT_DONE = 7;
  localparam int unsigned INT_COMMIT_REJECT = 8;
  localparam int unsigned INT_COMMIT_ABORT = 9;
  localparam int unsigned INT_SRST_DONE = 10;
  localparam int unsigned INT_PRBS_LOCK_X = 16;
  localparam int unsigned INT_PRBS_LOCK_Y = 17;
  localparam int unsigned INT_PRBS_LOSS_X = 18;
  localparam int unsigned INT_PRBS_LOSS_Y = 19;
  localparam int unsigned INT_SLIP_X = 20;
  localparam int unsigned INT_SLIP_Y = 21;
  localparam int unsigned INT_SNAP_DONE = 22;
  localparam int unsigned INT_GUARD = 23;
  localparam int unsigned INT_ACQ_FAIL = 24;
  localparam logic [INT_W-1:0] INT_ENABLE_MASK = 25'h1FF07FF;

  // COMMIT_STATUS
  localparam int unsigned COMMIT_DIRECT = 0;
  localparam int unsigned COMMIT_REJ_BUSY = 8;
  localparam int unsigned COMMIT_REJ_SRST = 9;
  localparam int unsigned COMMIT_REJ_MIMO_TAPS = 10;
  localparam int unsigned COMMIT_REJ_BFLY_TAPS = 11;
  localparam int unsigned COMMIT_REJ_BPS_WINDOW = 12;
  localparam int unsigned COMMIT_REJ_ADAPT_MODE = 13;
  localparam int unsigned COMMIT_REJ_ADAPT_INTERVAL = 14;
  localparam int unsigned COMMIT_REJ_ACQ = 15;
  localparam int unsigned COMMIT_REJ_TIMING_PULL = 16;
  localparam int unsigned COMMIT_REJ_LSB = 8;
  localparam int unsigned COMMIT_REJ_W = 9;
  localparam logic [31:0] COMMIT_VIDX_DIRECT = 32'hFFFF_FFFF;

  // REC_STATUS
  localparam int unsigned REC_RD_ERR = 0;
  localparam int unsigned REC_WR_ERR = 1;
  localparam int unsigned REC_LEN_ERR = 2;

  // PUSH_STATUS
  localparam int unsigned PUSH_REJ_SRST = 0;
  localparam int unsigned PUSH_REJ_LENGTH = 1;
  localparam int unsigned PUSH_REJ_ALIGN = 2;
  localparam int unsigned PUSH_REJ_COEF_INIT = 3;
  localparam int unsigned PUSH_REJ_RATIO = 4;
  localparam int unsigned PUSH_REJ_ADC_BITS = 5;
  localparam int unsigned PUSH_REJ_DESKEW = 6;
  localparam int unsigned PUSH_REJ_MODULATION = 7;
  localparam int unsigned PUSH_REJ_W = 8;

  // DESC_FLAGS
  localparam int unsigned DESC_FLAGS_COEF_INIT_LSB = 0;
  localparam int unsigned DESC_FLAGS_IRQ_ON_DONE = 4;

  // DESC_PUSH
  localparam int unsigned DESC_PUSH_PUSH = 0;

  // REC_FORMAT
  localparam int unsigned REC_FORMAT_PACK = 0;
  localparam int unsigned REC_FORMAT_ADC_BITS_LSB = 4;
  localparam int unsigned REC_FORMAT_MODULATION_LSB = 8;
  localparam int unsigned REC_FORMAT_PRBS_X_LSB = 12;
  localparam int unsigned REC_FORMAT_PRBS_Y_LSB = 14;

  // REC_DC_CTRL
  localparam int unsigned REC_DC_ENABLE = 0;
  localparam int unsigned REC_DC_FREEZE = 1;
  localparam int unsigned REC_DC_SHIFT_LSB = 4;

  // REC_GAIN_CTRL
  localparam int unsigned REC_GAIN_ENABLE = 0;
  localparam int unsigned REC_GAIN_PER_TRIB = 1;
  localparam int unsigned REC_GAIN_FREEZE = 2;
  localparam int unsigned REC_GAIN_SHIFT_LSB = 4;
  localparam int unsigned REC_GAIN_TARGET_LSB = 16;

  // record-class limits checked at push
  localparam logic [31:0] RATIO_MIN = 32'h0A00_0000;
  localparam logic [31:0] RATIO_MAX = 32'h4000_0000;
  localparam int unsigned ADC_BITS_LO = 6;
  localparam int unsigned ADC_BITS_HI = 10;
  localparam int signed DESKEW_LIMIT = 64;

  // BLK_TIMING
  localparam int unsigned BLK_TIMING_CLOSED = 0;
  localparam int unsigned BLK_TIMING_KP_LSB = 8;
  localparam int unsigned BLK_TIMING_KI_LSB = 16;

  // BLK_FILTER
  localparam int unsigned BLK_FILTER_MIMO_TAPS_LSB = 0;
  localparam int unsigned BLK_FILTER_BFLY_TAPS_LSB = 8;
  localparam int unsigned BLK_FILTER_COEF_LOAD = 16;

  // BLK_FOE
  localparam int unsigned BLK_FOE_MODE_LSB = 0;
  localparam int unsigned BLK_FOE_TRACK_LSB = 8;
  localparam int unsigned BLK_FOE_BLOCK_LOG2_LSB = 16;

  // BLK_BPS
  localparam int unsigned BLK_BPS_PHASES_LSB = 0;
  localparam int unsigned BLK_BPS_WINDOW_LSB = 8;

  // BLK_ADAPT
  localparam int unsigned BLK_ADAPT_MODE_LSB = 0;
  localparam int unsigned BLK_ADAPT_MIMO_FROZEN = 4;
  localparam int unsigned BLK_ADAPT_GUARD_REARM = 5;
  localparam int unsigned BLK_ADAPT_INTERVAL_LSB = 8;

  // BLK_ADAPT_MU
  localparam int unsigned BLK_ADAPT_MU_CMA_LSB = 0;
  localparam int unsigned BLK_ADAPT_MU_DD_LSB = 8;
  localparam int unsigned BLK_ADAPT_MU_MIMO_LSB = 16;
  localparam int unsigned BLK_ADAPT_MU_RDE_LSB = 24;

  // BLK_ADAPT_UPD0 and BLK_ADAPT_UPD1
  localparam int unsigned BLK_ADAPT_UPD_GUARD_LSB = 0;
  localparam int unsigned BLK_ADAPT_UPD_CMA_LSB = 16;
  localparam int unsigned BLK_ADAPT_UPD_RDE_LSB = 0;

  // BLK_ACQ
  localparam int unsigned BLK_ACQ_BFLY_TAPS_LSB = 0;
  localparam int unsigned BLK_ACQ_MIMO_TAPS_LSB = 8;
  localparam int unsigned BLK_ACQ_MIMO_CROSS = 12;
  localparam int unsigned BLK_ACQ_DD_MIMO_CROSS = 13;
  localparam int unsigned BLK_ACQ_ATTEMPTS_LSB = 16;
  localparam int unsigned BLK_ACQ_MEASURE_LSB = 24;

  // BLK_ACQ_THRESH
  localparam int unsigned BLK_ACQ_THRESH_CMA_LSB = 0;
  localparam int unsigned BLK_ACQ_THRESH_RDE_LSB = 16;

  // BLK_ACQ_EYE
  localparam int unsigned BLK_ACQ_EYE_THRESH_LSB = 0;
  localparam int unsigned BLK_ACQ_EYE_FOE_BLOCKS_LSB = 16;

  // BLK_ACQ_MU
  localparam int unsigned BLK_ACQ_MU_DA_LSB = 0;
  localparam int unsigned BLK_ACQ_MU_MIMO_DD_LSB = 8;
  localparam int unsigned BLK_ACQ_MU_CMA_STEP1_LSB = 16;
  localparam int unsigned BLK_ACQ_MU_CMA_STEP2_LSB = 24;

  // BLK_ACQ_STEPS
  localparam int unsigned BLK_ACQ_STEPS_CMA1_LSB = 0;
  localparam int unsigned BLK_ACQ_STEPS_CMA2_LSB = 16;

  // BLK_ACQ_INIT: one initial butterfly state code per attempt
  localparam int unsigned BLK_ACQ_INIT_CODE_W = 3;
  localparam int unsigned ACQ_ATTEMPTS_MAX = 8;

  // BLK_ADAPT_LOCK
  localparam int unsigned BLK_ADAPT_LOCK_UPDATES_LSB = 0;

  // BLK_TIMING_PULL
  localparam int unsigned BLK_TIMING_PULL_SUB_LSB = 0;
  localparam int unsigned BLK_TIMING_PULL_LAG_LSB = 8;
  localparam int unsigned BLK_TIMING_PULL_BLOCKS_LSB = 16;
  localparam int unsigned BLK_TIMING_PULL_SMOOTH_LSB = 24;
  localparam int unsigned BLK_TIMING_PULL_DIAGONAL = 28;
  localparam int unsigned BLK_TIMING_PULL_ENABLE = 29;

  // BLK_TIMING_TARGET
  localparam int unsigned BLK_TIMING_TARGET_LSB = 0;
  localparam int unsigned BLK_TIMING_TARGET_RAMP_LSB = 16;
  localparam int unsigned BLK_TIMING_TARGET_HOLD = 31;

  // BLK_STATS
  localparam int unsigned BLK_STATS_HIST_RUN = 0;
  localparam int unsigned BLK_STATS_SNAP_ARM = 1;
  localparam int unsigned BLK_STATS_SNAP_TRIG_LSB = 4;

  // BLK_ADAPT_DET
  localparam int unsigned BLK_ADAPT_DET_THRESH_LSB = 0;

  // BLK_CAL
  localparam int unsigned BLK_CAL_ENABLE = 0;
  localparam int unsigned BLK_CAL_HOLD = 1;
  localparam int unsigned BLK_CAL_TONE_LOG2_LSB = 4;
  localparam int unsigned BLK_CAL_TONE_BLOCKS_LSB = 8;
  localparam int unsigned BLK_CAL_IQ_LOG2_LSB = 12;
  localparam int unsigned BLK_CAL_IQ_BLOCKS_LSB = 16;
  localparam int unsigned BLK_CAL_IQ_SHIFT_LSB = 20;
  localparam int unsigned BLK_CAL_TONE_MIN_LSB = 24;

  // BLK_CAL_ALIAS
  localparam int unsigned BLK_CAL_ALIAS_SKEW_LSB = 0;
  localparam int unsigned BLK_CAL_ALIAS_EYE_LSB = 16;

  // BLK_ACQ_BLIND
  localparam int unsigned BLK_ACQ_BLIND_INTERVAL_LSB = 0;
  localparam int unsigned BLK_ACQ_BLIND_DELAY_LSB = 8;

  // block-class limits checked at commit
  localparam int unsigned MIMO_TAPS_LO = 1;
  localparam int unsigned MIMO_TAPS_HI = 15;
  localparam int unsigned BFLY_TAPS_LO = 3;
  localparam int unsigned BFLY_TAPS_HI = 31;
  localparam int unsigned BPS_WINDOW_LO = 9;
  localparam int unsigned BPS_WINDOW_HI = 65;
  localparam int unsigned ADAPT_MODE_HI = 4;
  localparam int unsigned ACQ_ATTEMPTS_LO = 1;
  localparam int unsigned ACQ_ATTEMPTS_HI = 8;
  localparam int unsigned ACQ_MEASURE_LO = 1;
  localparam int unsigned CAL_TONE_LOG2_LO = 6;
  localparam int unsigned CAL_TONE_LOG2_HI = 12;
  localparam int unsigned CAL_IQ_LOG2_LO = 4;
  localparam int unsigned CAL_IQ_LOG2_HI = 10;
  localparam int unsigned ACQ_BLIND_DELAY = 96;
  localparam int unsigned ACQ_BLIND_INTERVAL_MIN = 88;
  localparam int unsigned ACQ_SHORT_DELAY = 32;
  localparam int unsigned ACQ_SHORT_INTERVAL_MIN = 8;

  // BER_STATUS
  localparam int unsigned BER_STATUS_LOCK = 0;
  localparam int unsigned BER_STATUS_HYP_LSB = 4;

  // reset values of the shadows
  localparam logic [31:0] RATIO_RESET = 32'h1000_0000;
  localparam logic [3:0] ADC_BITS_RESET = 4'd8;
  localparam logic [3:0] MIMO_TAPS_RESET = 4'd15;
  localparam logic [4:0] BFLY_TAPS_RESET = 5'd31;
  localparam logic [6:0] BPS_WINDOW_RESET = 7'd33;
  localparam logic [1:0] BPS_PHASES_RESET = 2'd2;
  localparam logic [7:0] ADAPT_INTERVAL_RESET = 8'd1;

  // reset values of the acquisition settings, those of the twin's study
  localparam logic [15:0] ADAPT_GUARD_UPDATES_RESET = 16'd60;
  localparam logic [4:0] ADAPT_MU_CMA_RESET = 5'd2;
  localparam logic [4:0] ADAPT_MU_RDE_RESET = 5'd4;
  localparam logic [4:0] ADAPT_MU_DD_RESET = 5'd7;
  localparam logic [4:0] ADAPT_MU_MIMO_RESET = 5'd2;
  localparam logic [15:0] ADAPT_CMA_UPDATES_RESET = 16'd160;
  localparam logic [15:0] ADAPT_LOCK_UPDATES_RESET = 16'd200;
  localparam logic [4:0] ACQ_BFLY_TAPS_RESET = 5'd7;
  localparam logic [3:0] ACQ_MIMO_TAPS_RESET = 4'd5;
  localparam logic [3:0] ACQ_ATTEMPTS_RESET = 4'd5;
  localparam logic [3:0] ACQ_MEASURE_RESET = 4'd8;
  localparam logic [7:0] ACQ_FOE_BLOCKS_RESET = 8'd12;
  localparam logic [4:0] ADAPT_MU_DA_RESET = 5'd7;
  localparam logic [4:0] ADAPT_MU_MIMO_DD_RESET = 5'd7;
  localparam logic [4:0] ADAPT_MU_CMA_STEP1_RESET = 5'd3;
  localparam logic [4:0] ADAPT_MU_CMA_STEP2_RESET = 5'd4;
  localparam logic [23:0] ACQ_INITIAL_RESET = {3'd2, 3'd1, 3'd0, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0};
  localparam logic [1:0] FOE_MODE_RESET = 2'd1;
  localparam logic [4:0] FOE_TRACK_SHIFT_RESET = 5'd1;
  localparam logic [3:0] FOE_BLOCK_LOG2_RESET = 4'd8;
  localparam logic [31:0] FOE_ALIAS_MARGIN_RESET = 32'd42949673;
  localparam logic [3:0] TIMING_PULL_SUB_RESET = 4'd6;
  localparam logic [3:0] TIMING_PULL_LAG_RESET = 4'd4;
  localparam logic [3:0] TIMING_PULL_BLOCKS_RESET = 4'd12;
  localparam logic [3:0] TIMING_SMOOTH_RESET = 4'd6;
  localparam logic [15:0] TIMING_TARGET_RESET = 16'd32768;

  // stage 0 is off at reset, because the twin has not shown a net gain from it
  localparam logic [3:0] CAL_TONE_LOG2_RESET = 4'd10;
  localparam logic [3:0] CAL_TONE_BLOCKS_RESET = 4'd2;
  localparam logic [3:0] CAL_IQ_LOG2_RESET = 4'd7;
  localparam logic [3:0] CAL_IQ_BLOCKS_RESET = 4'd8;
  localparam logic [2:0] CAL_IQ_SHIFT_RESET = 3'd1;
  localparam logic [7:0] CAL_TONE_MIN_RESET = 8'd8;
  localparam logic [7:0] CAL_ALIAS_SKEW_RESET = 8'd51;
  localparam logic [15:0] CAL_ALIAS_EYE_RESET = 16'd1639;
  localparam logic [7:0] ACQ_BLIND_DELAY_RESET = 8'd96;

  // verilator lint_on UNUSEDPARAM

endpackage
