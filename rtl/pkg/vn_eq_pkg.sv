package vn_eq_pkg;

  // bus geometry
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BEAT_BYTES_W = $clog2(BEAT_BYTES + 1);
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned MAX_OUTSTANDING = 16;
  localparam int unsigned AXIL_ADDR_W = 20;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXIL_STRB_W = AXIL_DATA_W / 8;
  localparam int unsigned REC_LEN_W = 32;

  // stream output beat: symbols, decisions and flags
  localparam int unsigned STREAM_USER_W = 8;

  // datapath geometry
  localparam int unsigned NUM_TRIB = 4;
  localparam int unsigned NUM_POL = 2;
  localparam int unsigned GRP_SAMPLES = 16;
  localparam int unsigned GRP_COUNT_W = $clog2(GRP_SAMPLES + 1);
  localparam int unsigned VEC_SAMPLES = 8;
  localparam int unsigned VEC_SYMBOLS = 4;
  localparam int unsigned NVALID_W = $clog2(VEC_SAMPLES + 1);
  localparam int unsigned VIDX_W = 32;

  // number formats
  localparam int unsigned ADC_BITS_MIN = 6;
  localparam int unsigned ADC_BITS_MAX = 10;
  localparam int unsigned SAMP_W = 12;
  localparam int unsigned RS_SAMP_W = 13;
  localparam int unsigned EQ_W = 14;
  localparam int unsigned SYM_W = 16;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned COEF_FRAC = 14;
  localparam int unsigned COEF_ACC_W = 32;
  localparam int unsigned DEC_W = 6;
  localparam int unsigned PHASE_W = 16;
  localparam int unsigned CNT_W = 48;

  // filter and search ranges
  localparam int unsigned MIMO_TAPS_MAX = 15;
  localparam int unsigned MIMO_CENTER = 7;
  localparam int unsigned MIMO_TAPS_W = 4;
  localparam int unsigned MIMO_FILTERS = NUM_TRIB * NUM_TRIB;
  localparam int unsigned BFLY_TAPS_MIN = 3;
  localparam int unsigned BFLY_TAPS_MAX = 31;
  localparam int unsigned BFLY_CENTER = 15;
  localparam int unsigned BFLY_TAPS_W = 5;
  localparam int unsigned BFLY_FILTERS = 4;
  localparam int unsigned BPS_LANES = 32;
  localparam int unsigned BPS_WIN_MIN = 9;
  localparam int unsigned BPS_WIN_MAX = 65;
  localparam int unsigned BPS_WIN_W = 7;

  // record control
  localparam int unsigned DESC_QUEUE_DEPTH = 8;
  localparam int unsigned DESKEW_MAX = 64;
  localparam int unsigned DESKEW_W = 8;
  localparam int unsigned BLOCK_LOG2_W = 4;

  // rate: input samples per output sample, unsigned, RATIO_FRAC fraction bits
  localparam int unsigned RATIO_W = 32;
  localparam int unsigned RATIO_FRAC = 28;

  // frequency and phase words: a full turn is 2**FREQ_W
  localparam int unsigned FREQ_W = 32;

  // flow control
  localparam int unsigned RS_BUF_SAMPLES = 256;
  localparam int unsigned OUTQ_DEPTH = 256;
  localparam int unsigned CREDIT_W = 16;

  typedef enum logic [1:0] {
    MOD_QPSK  = 2'd0,
    MOD_QAM16 = 2'd1,
    MOD_QAM64 = 2'd2
  } vn_mod_e;

  typedef enum logic {
    PACK_8  = 1'b0,
    PACK_16 = 1'b1
  } vn_pack_e;

  typedef enum logic [1:0] {
    PRBS_7  = 2'd0,
    PRBS_15 = 2'd1,
    PRBS_23 = 2'd2,
    PRBS_31 = 2'd3
  } vn_prbs_e;

  typedef enum logic [2:0] {
    ADAPT_FROZEN = 3'd0,
    ADAPT_CMA    = 3'd1,
    ADAPT_RDE    = 3'd2,
    ADAPT_DD     = 3'd3,
    ADAPT_AUTO   = 3'd4
  } vn_adapt_mode_e;

  // acquisition stages of the controller, 0 is held for a calibration stage
  typedef enum logic [2:0] {
    STAGE_CAL   = 3'd0,
    STAGE_CMA   = 3'd1,
    STAGE_RDE   = 3'd2,
    STAGE_FOE   = 3'd3,
    STAGE_DD    = 3'd4
  } vn_acq_stage_e;

  // word rule of the frequency unit
  typedef enum logic [1:0] {
    FOE_OPEN   = 2'd0,
    FOE_STAGED = 2'd1,
    FOE_COARSE = 2'd2,
    FOE_TRACK  = 2'd3
  } vn_foe_mode_e;

  typedef enum logic [1:0] {
    COEF_KEEP   = 2'd0,
    COEF_CENTER = 2'd1,
    COEF_HOST   = 2'd2
  } vn_coef_init_e;

  typedef enum logic [1:0] {
    BPS_PHASES_8  = 2'd0,
    BPS_PHASES_16 = 2'd1,
    BPS_PHASES_32 = 2'd2,
    BPS_PHASES_64 = 2'd3
  } vn_bps_phases_e;

  typedef enum logic [1:0] {
    SNAP_TRIG_SOR  = 2'd0,
    SNAP_TRIG_SLIP = 2'd1,
    SNAP_TRIG_LOSS = 2'd2,
    SNAP_TRIG_HOST = 2'd3
  } vn_snap_trig_e;

  // sample and symbol types
  typedef logic signed [SAMP_W-1:0] vn_samp_t;
  typedef logic signed [RS_SAMP_W-1:0] vn_rs_samp_t;
  typedef logic signed [EQ_W-1:0] vn_eq_t;

  typedef struct packed {
    vn_eq_t re;
    vn_eq_t im;
  } vn_ceq_t;

  typedef struct packed {
    logic signed [SYM_W-1:0] re;
    logic signed [SYM_W-1:0] im;
  } vn_sym_t;

  typedef logic signed [COEF_W-1:0] vn_coef_t;

  typedef struct packed {
    vn_coef_t re;
    vn_coef_t im;
  } vn_ccoef_t;

  // host coefficients: mimo filter index is out * NUM_TRIB + in,
  // butterfly filter index is 0 xx, 1 xy, 2 yx, 3 yy
  typedef vn_coef_t [MIMO_FILTERS-1:0][MIMO_TAPS_MAX-1:0] vn_mimo_coef_t;
  typedef vn_ccoef_t [BFLY_FILTERS-1:0][BFLY_TAPS_MAX-1:0] vn_bfly_coef_t;

  // coefficient registers at adaptation precision, same indexing
  typedef logic signed [COEF_ACC_W-1:0] vn_acc_t;

  typedef struct packed {
    vn_acc_t re;
    vn_acc_t im;
  } vn_cacc_t;

  typedef vn_acc_t [MIMO_FILTERS-1:0][MIMO_TAPS_MAX-1:0] vn_mimo_acc_t;
  typedef vn_cacc_t [BFLY_FILTERS-1:0][BFLY_TAPS_MAX-1:0] vn_bfly_acc_t;

  // vector sideband
  typedef struct packed {
    logic                sor;
    logic                eor;
    logic                commit;
    logic                err;
    logic                flush;
    logic                leadin;
    logic [NVALID_W-1:0] nvalid;
  } vn_side_t;

  // source beat into ingest; an error beat carries no data
  typedef struct packed {
    logic [AXI_DATA_W-1:0]   data;
    logic [BEAT_BYTES_W-1:0] nbytes;
    logic                    last;
    logic                    err;
  } vn_beat_t;

  // ingest to resampler, up to GRP_SAMPLES per tributary
  typedef struct packed {
    logic                                          valid;
    logic                                          first;
    logic                                          last;
    logic                                          err;
    logic [GRP_COUNT_W-1:0]                        count;
    vn_rs_samp_t [NUM_TRIB-1:0][GRP_SAMPLES-1:0]   samp;
  } vn_grp_t;

  // resampler to mimo
  typedef struct packed {
    logic                                          valid;
    vn_side_t                                      side;
    vn_rs_samp_t [NUM_TRIB-1:0][VEC_SAMPLES-1:0]   samp;
  } vn_vec_rs_t;

  // resampler to a calibration stage: the ten entries of the symmetric 4x4 timing-tone matrix,
  // (0,0) (1,1) (2,2) (3,3) (0,1) (0,2) (0,3) (1,2) (1,3) (2,3), as real and imaginary parts
  localparam int unsigned TONE_ENTRIES = 10;
  localparam int unsigned TONE_W = 31;

  typedef logic signed [TONE_W-1:0] vn_tone_part_t;

  typedef struct packed {
    logic                                 valid;
    logic                                 sor;
    logic                                 eor;
    logic                                 commit;
    vn_tone_part_t [TONE_ENTRIES-1:0][1:0] entry;
  } vn_rs_tones_t;

  // mimo to butterfly
  typedef struct packed {
    logic                                       valid;
    vn_side_t                                   side;
    vn_eq_t [NUM_TRIB-1:0][VEC_SAMPLES-1:0]     samp;
  } vn_vec_mimo_t;

  // butterfly to foe, foe to bps: one symbol per polarization and slot
  typedef struct packed {
    logic                                       valid;
    vn_side_t                                   side;
    vn_ceq_t [NUM_POL-1:0][VEC_SYMBOLS-1:0]     sym;
  } vn_vec_ceq_t;

  // bps to decide
  typedef struct packed {
    logic                                                   valid;
    vn_side_t                                               side;
    vn_sym_t [NUM_POL-1:0][VEC_SYMBOLS-1:0]                 sym;
    logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][PHASE_W-1:0]       phase;
    logic [NUM_POL-1:0][VEC_SYMBOLS-1:0]                    slip;
  } vn_vec_bps_t;

  // decide to output queue
  typedef struct packed {
    logic                                                   valid;
    vn_side_t                                               side;
    vn_sym_t [NUM_POL-1:0][VEC_SYMBOLS-1:0]                 sym;
    logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][7:0]               dec;
    logic [NUM_POL-1:0][VEC_SYMBOLS-1:0]                    slip;
    logic [NUM_POL-1:0]                                     lock;
  } vn_vec_out_t;

  // decision unit to adaptation engine, checkers by index p, references by output polarization
  typedef logic [VEC_SYMBOLS-1:0][2:0] vn_levels_t;

  typedef struct packed {
    logic                                                   valid;
    logic [NUM_POL-1:0]                                     lock;
    logic [NUM_POL-1:0]                                     loss;
    logic [NUM_POL-1:0][3:0]                                hypothesis;
    logic [NUM_POL-1:0]                                     aided;
    vn_levels_t [NUM_POL-1:0]                               level_i;
    vn_levels_t [NUM_POL-1:0]                               level_q;
  } vn_dec_ref_t;

  // adaptation engine to butterfly, mimo and frequency unit: a controller decision that applies
  // from vector vidx on
  typedef struct packed {
    logic              valid;
    logic [VIDX_W-1:0] vidx;
    vn_acq_stage_e     stage;
    logic [2:0]        attempt;
    logic              restart;
    logic              timeout;
    logic [2:0]        initial_state;
  } vn_acq_event_t;

  // output queue entry, lead-in and flush slots never enter
  typedef struct packed {
    logic                                                   sor;
    logic                                                   eor;
    logic                                                   err;
    logic [NVALID_W-1:0]                                    nvalid;
    logic [NUM_POL-1:0]                                     lock;
    logic [NUM_POL-1:0][VEC_SYMBOLS-1:0]                    slip;
    vn_sym_t [NUM_POL-1:0][VEC_SYMBOLS-1:0]                 sym;
    logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][7:0]               dec;
  } vn_outq_entry_t;

  // record descriptor
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] src_addr;
    logic [REC_LEN_W-1:0]  length;
    logic [AXI_ADDR_W-1:0] dst_sym_addr;
    logic [AXI_ADDR_W-1:0] dst_dec_addr;
    vn_coef_init_e         coef_init;
    logic                  irq_on_done;
  } vn_desc_t;

  // record-class settings, copied into the queue entry at push
  typedef struct packed {
    logic [RATIO_W-1:0]                     ratio;
    vn_pack_e                               pack;
    logic [3:0]                             adc_bits;
    logic [NUM_TRIB-1:0][DESKEW_W-1:0]      deskew;
    logic                                   dc_enable;
    logic                                   dc_freeze;
    logic [3:0]                             dc_shift;
    logic [NUM_TRIB-1:0][15:0]              dc_preset;
    logic                                   gain_enable;
    logic                                   gain_per_trib;
    logic                                   gain_freeze;
    logic [3:0]                             gain_shift;
    logic [15:0]                            gain_target;
    logic [NUM_TRIB-1:0][15:0]              gain_preset;
    vn_mod_e                                modulation;
    vn_prbs_e                               prbs_x;
    vn_prbs_e                               prbs_y;
  } vn_rec_cfg_t;

  // block-class settings, taken at a commit vector or a record start
  typedef struct packed {
    logic                       timing_closed;
    logic [4:0]                 timing_kp_shift;
    logic [4:0]                 timing_ki_shift;
    logic [15:0]                timing_clamp;
    logic [MIMO_TAPS_W-1:0]     mimo_taps;
    logic [BFLY_TAPS_W-1:0]     bfly_taps;
    logic                       coef_load;
    vn_foe_mode_e               foe_mode;
    logic [FREQ_W-1:0]          foe_freq;
    logic [4:0]                 foe_track_shift;
    logic [3:0]                 foe_block_log2;
    logic [FREQ_W-1:0]          foe_alias_margin;
    vn_bps_phases_e             bps_phases;
    logic [BPS_WIN_W-1:0]       bps_window;
    vn_adapt_mode_e             adapt_mode;
    logic [4:0]                 adapt_mu_cma_shift;
    logic [4:0]                 adapt_mu_dd_shift;
    logic [4:0]                 adapt_mu_mimo_shift;
    logic [4:0]                 adapt_mu_rde_shift;
    logic [7:0]                 adapt_interval;
    logic [15:0]                adapt_guard_updates;
    logic [15:0]                adapt_cma_updates;
    logic [15:0]                adapt_rde_updates;
    logic                       adapt_mimo_frozen;
    logic                       adapt_guard_rearm;
    logic [15:0]                adapt_det_thresh;
    logic [15:0]                adapt_lock_updates;
    logic [BFLY_TAPS_W-1:0]     acq_bfly_taps;
    logic [MIMO_TAPS_W-1:0]     acq_mimo_taps;
    logic                       acq_mimo_cross;
    logic                       adapt_mimo_dd_cross;
    logic [3:0]                 acq_attempts;
    logic [3:0]                 acq_measure_updates;
    logic [15:0]                acq_cma_thresh;
    logic [15:0]                acq_rde_thresh;
    logic [15:0]                acq_eye_thresh;
    logic [7:0]                 acq_foe_blocks;
    logic [4:0]                 adapt_mu_da_shift;
    logic [4:0]                 adapt_mu_mimo_dd_shift;
    logic [4:0]                 adapt_mu_cma_step1_shift;
    logic [4:0]                 adapt_mu_cma_step2_shift;
    logic [15:0]                adapt_cma_step1_updates;
    logic [15:0]                adapt_cma_step2_updates;
    logic [7:0][2:0]            acq_initial;
    logic [3:0]                 timing_pull_sub_log2;
    logic [3:0]                 timing_pull_lag;
    logic [3:0]                 timing_pull_blocks;
    logic [3:0]                 timing_smooth_shift;
    logic                       timing_diagonal;
    logic                       timing_pull_enable;
    logic [15:0]                timing_target;
    logic [4:0]                 timing_ramp_shift;
    logic                       timing_hold;
    logic                       cal_enable;
    logic                       cal_hold;
    logic [3:0]                 cal_tone_log2;
    logic [3:0]                 cal_tone_blocks;
    logic [3:0]                 cal_iq_log2;
    logic [3:0]                 cal_iq_blocks;
    logic [2:0]                 cal_iq_shift;
    logic [7:0]                 cal_tone_min;
    logic [7:0]                 cal_alias_skew;
    logic [15:0]                cal_alias_eye;
    logic [7:0]                 acq_blind_interval;
    logic [7:0]                 acq_blind_delay;
    logic                       stats_hist_run;
    logic                       stats_snap_arm;
    vn_snap_trig_e              stats_snap_trig;
  } vn_blk_cfg_t;

  // per-polarization decision and BER state
  typedef struct packed {
    logic              lock;
    logic [3:0]        hypothesis;
    logic [CNT_W-1:0]  bits;
    logic [CNT_W-1:0]  errors;
    logic [CNT_W-1:0]  sync_attempts;
    logic [CNT_W-1:0]  lock_losses;
    logic [CNT_W-1:0]  slips;
  } vn_ber_stat_t;

  // loop state read by the host
  typedef struct packed {
    logic [31:0] timing_step;
    logic [31:0] timing_integ;
    logic [31:0] foe_est;
    logic [31:0] foe_coarse;
    logic [31:0] timing_rate;
  } vn_loop_stat_t;

  // adaptation state read by the host
  typedef struct packed {
    vn_adapt_mode_e mode;
    logic           guard_active;
    logic           singular;
    logic           snap_valid;
    logic [31:0]    updates;
    logic [31:0]    det;
    logic [31:0]    snap_vidx;
    vn_acq_stage_e  stage;
    logic [2:0]     attempt;
    logic [NUM_POL-1:0] aided;
    logic           acq_failed;
    logic           acquired;
    logic [31:0]    stage_vidx;
    logic [31:0]    measure;
    logic           cal_done;
    logic [NUM_POL-1:0] cal_weak;
    logic [NUM_POL-1:0] cal_cand;
    logic [NUM_POL-1:0] cal_flip;
    logic [1:0]     cal_alias;
    logic [2:0]     cal_state;
    logic [NUM_POL-1:0][15:0] cal_skew;
    logic [NUM_POL-1:0][15:0] cal_cross;
    logic [NUM_POL-1:0][15:0] cal_gain;
  } vn_adapt_stat_t;

  // statistics accumulators of one polarization
  typedef struct packed {
    logic [CNT_W-1:0] count;
    logic [CNT_W-1:0] sig_pow;
    logic [CNT_W-1:0] err_pow;
  } vn_stats_pol_t;

  typedef struct packed {
    vn_stats_pol_t [NUM_POL-1:0] pol;
    logic                        hist_counting;
    logic                        snap_armed;
    logic                        snap_capturing;
    logic                        snap_full;
    logic [31:0]                 snap_vidx;
  } vn_stats_stat_t;

  // datapath events for interrupt status bits 16 to 24, one-clock pulses
  typedef struct packed {
    logic               acq_fail;
    logic               guard;
    logic               snap_done;
    logic [NUM_POL-1:0] slip;
    logic [NUM_POL-1:0] loss;
    logic [NUM_POL-1:0] lock;
  } vn_dp_irq_t;

  // host reads of unit storage through the readout windows
  localparam int unsigned WIN_INDEX_W = 13;

  typedef enum logic [1:0] {
    WIN_MIMO_RD = 2'd0,
    WIN_BFLY_RD = 2'd1,
    WIN_SNAP    = 2'd2,
    WIN_HIST    = 2'd3
  } vn_win_e;

  typedef struct packed {
    logic                   valid;
    vn_win_e                win;
    logic [WIN_INDEX_W-1:0] index;
  } vn_win_req_t;

  typedef struct packed {
    logic                   valid;
    logic                   err;
    logic [AXIL_DATA_W-1:0] data;
  } vn_win_rsp_t;

endpackage
