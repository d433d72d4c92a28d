package vn_regs_fields_pkg;

  import vn_eq_pkg::*;
  import vn_eq_regs_pkg::*;

  // word views of the configuration structs
  function automatic logic [31:0] desc_word(vn_desc_t desc, logic [3:0] index);
    case (index)
      4'd0: return desc.src_addr[31:0];
      4'd1: return 32'(desc.src_addr[AXI_ADDR_W-1:32]);
      4'd2: return desc.length;
      4'd3: return desc.dst_sym_addr[31:0];
      4'd4: return 32'(desc.dst_sym_addr[AXI_ADDR_W-1:32]);
      4'd5: return desc.dst_dec_addr[31:0];
      4'd6: return 32'(desc.dst_dec_addr[AXI_ADDR_W-1:32]);
      4'd7:
      return (32'(desc.coef_init) << DESC_FLAGS_COEF_INIT_LSB) |
                      (32'(desc.irq_on_done) << DESC_FLAGS_IRQ_ON_DONE);
      default: return '0;
    endcase
  endfunction

  function automatic vn_desc_t desc_set(vn_desc_t desc, logic [3:0] index, logic [31:0] value);
    vn_desc_t next;
    next = desc;
    case (index)
      4'd0:    next.src_addr[31:0] = value;
      4'd1:    next.src_addr[AXI_ADDR_W-1:32] = value[AXI_ADDR_W-33:0];
      4'd2:    next.length = value;
      4'd3:    next.dst_sym_addr[31:0] = value;
      4'd4:    next.dst_sym_addr[AXI_ADDR_W-1:32] = value[AXI_ADDR_W-33:0];
      4'd5:    next.dst_dec_addr[31:0] = value;
      4'd6:    next.dst_dec_addr[AXI_ADDR_W-1:32] = value[AXI_ADDR_W-33:0];
      4'd7: begin
        next.coef_init   = vn_coef_init_e'(value[DESC_FLAGS_COEF_INIT_LSB+:2]);
        next.irq_on_done = value[DESC_FLAGS_IRQ_ON_DONE];
      end
      default: next = desc;
    endcase
    return next;
  endfunction

  function automatic logic [31:0] rec_word(vn_rec_cfg_t cfg, logic [3:0] index);
    logic [31:0] value;
    value = '0;
    case (index)
      4'd0:    value = cfg.ratio;
      4'd1: begin
        value[REC_FORMAT_PACK]              = cfg.pack;
        value[REC_FORMAT_ADC_BITS_LSB+:4]   = cfg.adc_bits;
        value[REC_FORMAT_MODULATION_LSB+:2] = cfg.modulation;
        value[REC_FORMAT_PRBS_X_LSB+:2]     = cfg.prbs_x;
        value[REC_FORMAT_PRBS_Y_LSB+:2]     = cfg.prbs_y;
      end
      4'd2:    value = cfg.deskew;
      4'd3: begin
        value[REC_DC_ENABLE]       = cfg.dc_enable;
        value[REC_DC_FREEZE]       = cfg.dc_freeze;
        value[REC_DC_SHIFT_LSB+:4] = cfg.dc_shift;
      end
      4'd4:    value = {cfg.dc_preset[1], cfg.dc_preset[0]};
      4'd5:    value = {cfg.dc_preset[3], cfg.dc_preset[2]};
      4'd6: begin
        value[REC_GAIN_ENABLE]         = cfg.gain_enable;
        value[REC_GAIN_PER_TRIB]       = cfg.gain_per_trib;
        value[REC_GAIN_FREEZE]         = cfg.gain_freeze;
        value[REC_GAIN_SHIFT_LSB+:4]   = cfg.gain_shift;
        value[REC_GAIN_TARGET_LSB+:16] = cfg.gain_target;
      end
      4'd7:    value = {cfg.gain_preset[1], cfg.gain_preset[0]};
      4'd8:    value = {cfg.gain_preset[3], cfg.gain_preset[2]};
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic vn_rec_cfg_t rec_set(vn_rec_cfg_t cfg, logic [3:0] index, logic [31:0] value);
    vn_rec_cfg_t next;
    next = cfg;
    case (index)
      4'd0:    next.ratio = value;
      4'd1: begin
        next.pack       = vn_pack_e'(value[REC_FORMAT_PACK]);
        next.adc_bits   = value[REC_FORMAT_ADC_BITS_LSB+:4];
        next.modulation = vn_mod_e'(value[REC_FORMAT_MODULATION_LSB+:2]);
        next.prbs_x     = vn_prbs_e'(value[REC_FORMAT_PRBS_X_LSB+:2]);
        next.prbs_y     = vn_prbs_e'(value[REC_FORMAT_PRBS_Y_LSB+:2]);
      end
      4'd2:    next.deskew = value;
      4'd3: begin
        next.dc_enable = value[REC_DC_ENABLE];
        next.dc_freeze = value[REC_DC_FREEZE];
        next.dc_shift  = value[REC_DC_SHIFT_LSB+:4];
      end
      4'd4:    {next.dc_preset[1], next.dc_preset[0]} = value;
      4'd5:    {next.dc_preset[3], next.dc_preset[2]} = value;
      4'd6: begin
        next.gain_enable   = value[REC_GAIN_ENABLE];
        next.gain_per_trib = value[REC_GAIN_PER_TRIB];
        next.gain_freeze   = value[REC_GAIN_FREEZE];
        next.gain_shift    = value[REC_GAIN_SHIFT_LSB+:4];
        next.gain_target   = value[REC_GAIN_TARGET_LSB+:16];
      end
      4'd7:    {next.gain_preset[1], next.gain_preset[0]} = value;
      4'd8:    {next.gain_preset[3], next.gain_preset[2]} = value;
      default: next = cfg;
    endcase
    return next;
  endfunction

  // reset value of every block-class copy
  function automatic vn_blk_cfg_t blk_reset();
    vn_blk_cfg_t cfg;
    cfg                          = '0;
    cfg.mimo_taps                = MIMO_TAPS_RESET;
    cfg.bfly_taps                = BFLY_TAPS_RESET;
    cfg.bps_phases               = vn_bps_phases_e'(BPS_PHASES_RESET);
    cfg.bps_window               = BPS_WINDOW_RESET;
    cfg.adapt_interval           = ADAPT_INTERVAL_RESET;
    cfg.adapt_guard_updates      = ADAPT_GUARD_UPDATES_RESET;
    cfg.adapt_cma_updates        = ADAPT_CMA_UPDATES_RESET;
    cfg.adapt_lock_updates       = ADAPT_LOCK_UPDATES_RESET;
    cfg.adapt_mu_cma_shift       = ADAPT_MU_CMA_RESET;
    cfg.adapt_mu_rde_shift       = ADAPT_MU_RDE_RESET;
    cfg.adapt_mu_dd_shift        = ADAPT_MU_DD_RESET;
    cfg.adapt_mu_mimo_shift      = ADAPT_MU_MIMO_RESET;
    cfg.acq_bfly_taps            = ACQ_BFLY_TAPS_RESET;
    cfg.acq_mimo_taps            = ACQ_MIMO_TAPS_RESET;
    cfg.adapt_mimo_dd_cross      = 1'b1;
    cfg.acq_attempts             = ACQ_ATTEMPTS_RESET;
    cfg.acq_measure_updates      = ACQ_MEASURE_RESET;
    cfg.acq_foe_blocks           = ACQ_FOE_BLOCKS_RESET;
    cfg.adapt_mu_da_shift        = ADAPT_MU_DA_RESET;
    cfg.adapt_mu_mimo_dd_shift   = ADAPT_MU_MIMO_DD_RESET;
    cfg.adapt_mu_cma_step1_shift = ADAPT_MU_CMA_STEP1_RESET;
    cfg.adapt_mu_cma_step2_shift = ADAPT_MU_CMA_STEP2_RESET;
    cfg.acq_initial              = ACQ_INITIAL_RESET;
    cfg.foe_mode                 = vn_foe_mode_e'(FOE_MODE_RESET);
    cfg.foe_track_shift          = FOE_TRACK_SHIFT_RESET;
    cfg.foe_block_log2           = FOE_BLOCK_LOG2_RESET;
    cfg.foe_alias_margin         = FOE_ALIAS_MARGIN_RESET;
    cfg.timing_pull_sub_log2     = TIMING_PULL_SUB_RESET;
    cfg.timing_pull_lag          = TIMING_PULL_LAG_RESET;
    cfg.timing_pull_blocks       = TIMING_PULL_BLOCKS_RESET;
    cfg.timing_smooth_shift      = TIMING_SMOOTH_RESET;
    cfg.timing_pull_enable       = 1'b1;
    cfg.timing_target            = TIMING_TARGET_RESET;
    cfg.timing_hold              = 1'b1;
    cfg.cal_tone_log2            = CAL_TONE_LOG2_RESET;
    cfg.cal_tone_blocks          = CAL_TONE_BLOCKS_RESET;
    cfg.cal_iq_log2              = CAL_IQ_LOG2_RESET;
    cfg.cal_iq_blocks            = CAL_IQ_BLOCKS_RESET;
    cfg.cal_iq_shift             = CAL_IQ_SHIFT_RESET;
    cfg.cal_tone_min             = CAL_TONE_MIN_RESET;
    cfg.cal_alias_skew           = CAL_ALIAS_SKEW_RESET;
    cfg.cal_alias_eye            = CAL_ALIAS_EYE_RESET;
    cfg.acq_blind_delay          = ACQ_BLIND_DELAY_RESET;
    return cfg;
  endfunction

  function automatic logic [31:0] blk_word(vn_blk_cfg_t cfg, logic [4:0] index);
    logic [31:0] value;
    value = '0;
    case (index)
      5'(BLK_TIMING): begin
        value[BLK_TIMING_CLOSED]    = cfg.timing_closed;
        value[BLK_TIMING_KP_LSB+:5] = cfg.timing_kp_shift;
        value[BLK_TIMING_KI_LSB+:5] = cfg.timing_ki_shift;
      end
      5'(BLK_TIMING_CLAMP): value[15:0] = cfg.timing_clamp;
      5'(BLK_FILTER): begin
        value[BLK_FILTER_MIMO_TAPS_LSB+:MIMO_TAPS_W] = cfg.mimo_taps;
        value[BLK_FILTER_BFLY_TAPS_LSB+:BFLY_TAPS_W] = cfg.bfly_taps;
        value[BLK_FILTER_COEF_LOAD]                  = cfg.coef_load;
      end
      5'(BLK_FOE): begin
        value[BLK_FOE_MODE_LSB+:2]         = cfg.foe_mode;
        value[BLK_FOE_TRACK_LSB+:5]        = cfg.foe_track_shift;
        value[BLK_FOE_BLOCK_LOG2_LSB+:4]   = cfg.foe_block_log2;
      end
      5'(BLK_FOE_FREQ):     value = cfg.foe_freq;
      5'(BLK_BPS): begin
        value[BLK_BPS_PHASES_LSB+:2]         = cfg.bps_phases;
        value[BLK_BPS_WINDOW_LSB+:BPS_WIN_W] = cfg.bps_window;
      end
      5'(BLK_ADAPT): begin
        value[BLK_ADAPT_MODE_LSB+:3]     = cfg.adapt_mode;
        value[BLK_ADAPT_MIMO_FROZEN]     = cfg.adapt_mimo_frozen;
        value[BLK_ADAPT_GUARD_REARM]     = cfg.adapt_guard_rearm;
        value[BLK_ADAPT_INTERVAL_LSB+:8] = cfg.adapt_interval;
      end
      5'(BLK_ADAPT_MU): begin
        value[BLK_ADAPT_MU_CMA_LSB+:5]  = cfg.adapt_mu_cma_shift;
        value[BLK_ADAPT_MU_DD_LSB+:5]   = cfg.adapt_mu_dd_shift;
        value[BLK_ADAPT_MU_MIMO_LSB+:5] = cfg.adapt_mu_mimo_shift;
        value[BLK_ADAPT_MU_RDE_LSB+:5]  = cfg.adapt_mu_rde_shift;
      end
      5'(BLK_ADAPT_UPD0): begin
        value[BLK_ADAPT_UPD_GUARD_LSB+:16] = cfg.adapt_guard_updates;
        value[BLK_ADAPT_UPD_CMA_LSB+:16]   = cfg.adapt_cma_updates;
      end
      5'(BLK_ADAPT_UPD1):   value[BLK_ADAPT_UPD_RDE_LSB+:16] = cfg.adapt_rde_updates;
      5'(BLK_STATS): begin
        value[BLK_STATS_HIST_RUN] = cfg.stats_hist_run;
        value[BLK_STATS_SNAP_ARM] = cfg.stats_snap_arm;
        value[BLK_STATS_SNAP_TRIG_LSB+:2] = cfg.stats_snap_trig;
      end
      5'(BLK_ADAPT_DET):    value[BLK_ADAPT_DET_THRESH_LSB+:16] = cfg.adapt_det_thresh;
      5'(BLK_ACQ): begin
        value[BLK_ACQ_BFLY_TAPS_LSB+:BFLY_TAPS_W] = cfg.acq_bfly_taps;
        value[BLK_ACQ_MIMO_TAPS_LSB+:MIMO_TAPS_W] = cfg.acq_mimo_taps;
        value[BLK_ACQ_MIMO_CROSS]                 = cfg.acq_mimo_cross;
        value[BLK_ACQ_DD_MIMO_CROSS]              = cfg.adapt_mimo_dd_cross;
        value[BLK_ACQ_ATTEMPTS_LSB+:4]            = cfg.acq_attempts;
        value[BLK_ACQ_MEASURE_LSB+:4]             = cfg.acq_measure_updates;
      end
      5'(BLK_ACQ_THRESH): begin
        value[BLK_ACQ_THRESH_CMA_LSB+:16] = cfg.acq_cma_thresh;
        value[BLK_ACQ_THRESH_RDE_LSB+:16] = cfg.acq_rde_thresh;
      end
      5'(BLK_ACQ_EYE): begin
        value[BLK_ACQ_EYE_THRESH_LSB+:16]    = cfg.acq_eye_thresh;
        value[BLK_ACQ_EYE_FOE_BLOCKS_LSB+:8] = cfg.acq_foe_blocks;
      end
      5'(BLK_ACQ_MU): begin
        value[BLK_ACQ_MU_DA_LSB+:5]        = cfg.adapt_mu_da_shift;
        value[BLK_ACQ_MU_MIMO_DD_LSB+:5]   = cfg.adapt_mu_mimo_dd_shift;
        value[BLK_ACQ_MU_CMA_STEP1_LSB+:5] = cfg.adapt_mu_cma_step1_shift;
        value[BLK_ACQ_MU_CMA_STEP2_LSB+:5] = cfg.adapt_mu_cma_step2_shift;
      end
      5'(BLK_ACQ_STEPS): begin
        value[BLK_ACQ_STEPS_CMA1_LSB+:16] = cfg.adapt_cma_step1_updates;
        value[BLK_ACQ_STEPS_CMA2_LSB+:16] = cfg.adapt_cma_step2_updates;
      end
      5'(BLK_ACQ_INIT):     value[23:0] = cfg.acq_initial;
      5'(BLK_FOE_ALIAS):    value = cfg.foe_alias_margin;
      5'(BLK_ADAPT_LOCK):   value[BLK_ADAPT_LOCK_UPDATES_LSB+:16] = cfg.adapt_lock_updates;
      5'(BLK_TIMING_PULL): begin
        value[BLK_TIMING_PULL_SUB_LSB+:4]    = cfg.timing_pull_sub_log2;
        value[BLK_TIMING_PULL_LAG_LSB+:4]    = cfg.timing_pull_lag;
        value[BLK_TIMING_PULL_BLOCKS_LSB+:4] = cfg.timing_pull_blocks;
        value[BLK_TIMING_PULL_SMOOTH_LSB+:4] = cfg.timing_smooth_shift;
        value[BLK_TIMING_PULL_DIAGONAL]      = cfg.timing_diagonal;
        value[BLK_TIMING_PULL_ENABLE]        = cfg.timing_pull_enable;
      end
      5'(BLK_TIMING_TARGET): begin
        value[BLK_TIMING_TARGET_LSB+:16]     = cfg.timing_target;
        value[BLK_TIMING_TARGET_RAMP_LSB+:5] = cfg.timing_ramp_shift;
        value[BLK_TIMING_TARGET_HOLD]        = cfg.timing_hold;
      end
      5'(BLK_CAL): begin
        value[BLK_CAL_ENABLE]             = cfg.cal_enable;
        value[BLK_CAL_HOLD]               = cfg.cal_hold;
        value[BLK_CAL_TONE_LOG2_LSB+:4]   = cfg.cal_tone_log2;
        value[BLK_CAL_TONE_BLOCKS_LSB+:4] = cfg.cal_tone_blocks;
        value[BLK_CAL_IQ_LOG2_LSB+:4]     = cfg.cal_iq_log2;
        value[BLK_CAL_IQ_BLOCKS_LSB+:4]   = cfg.cal_iq_blocks;
        value[BLK_CAL_IQ_SHIFT_LSB+:3]    = cfg.cal_iq_shift;
        value[BLK_CAL_TONE_MIN_LSB+:8]    = cfg.cal_tone_min;
      end
      5'(BLK_CAL_ALIAS): begin
        value[BLK_CAL_ALIAS_SKEW_LSB+:8] = cfg.cal_alias_skew;
        value[BLK_CAL_ALIAS_EYE_LSB+:16] = cfg.cal_alias_eye;
      end
      5'(BLK_ACQ_BLIND): begin
        value[BLK_ACQ_BLIND_INTERVAL_LSB+:8] = cfg.acq_blind_interval;
        value[BLK_ACQ_BLIND_DELAY_LSB+:8]    = cfg.acq_blind_delay;
      end
      default:              value = '0;
    endcase
    return value;
  endfunction

  function automatic vn_blk_cfg_t blk_set(vn_blk_cfg_t cfg, logic [4:0] index, logic [31:0] value);
    vn_blk_cfg_t next;
    next = cfg;
    case (index)
      5'(BLK_TIMING): begin
        next.timing_closed   = value[BLK_TIMING_CLOSED];
        next.timing_kp_shift = value[BLK_TIMING_KP_LSB+:5];
        next.timing_ki_shift = value[BLK_TIMING_KI_LSB+:5];
      end
      5'(BLK_TIMING_CLAMP): next.timing_clamp = value[15:0];
      5'(BLK_FILTER): begin
        next.mimo_taps = value[BLK_FILTER_MIMO_TAPS_LSB+:MIMO_TAPS_W];
        next.bfly_taps = value[BLK_FILTER_BFLY_TAPS_LSB+:BFLY_TAPS_W];
        next.coef_load = value[BLK_FILTER_COEF_LOAD];
      end
      5'(BLK_FOE): begin
        next.foe_mode        = vn_foe_mode_e'(value[BLK_FOE_MODE_LSB+:2]);
        next.foe_track_shift = value[BLK_FOE_TRACK_LSB+:5];
        next.foe_block_log2 = value[BLK_FOE_BLOCK_LOG2_LSB+:4];
      end
      5'(BLK_FOE_FREQ):     next.foe_freq = value;
      5'(BLK_BPS): begin
        next.bps_phases = vn_bps_phases_e'(value[BLK_BPS_PHASES_LSB+:2]);
        next.bps_window = value[BLK_BPS_WINDOW_LSB+:BPS_WIN_W];
      end
      5'(BLK_ADAPT): begin
        next.adapt_mode        = vn_adapt_mode_e'(value[BLK_ADAPT_MODE_LSB+:3]);
        next.adapt_mimo_frozen = value[BLK_ADAPT_MIMO_FROZEN];
        next.adapt_guard_rearm = value[BLK_ADAPT_GUARD_REARM];
        next.adapt_interval    = value[BLK_ADAPT_INTERVAL_LSB+:8];
      end
      5'(BLK_ADAPT_MU): begin
        next.adapt_mu_cma_shift  = value[BLK_ADAPT_MU_CMA_LSB+:5];
        next.adapt_mu_dd_shift   = value[BLK_ADAPT_MU_DD_LSB+:5];
        next.adapt_mu_mimo_shift = value[BLK_ADAPT_MU_MIMO_LSB+:5];
        next.adapt_mu_rde_shift  = value[BLK_ADAPT_MU_RDE_LSB+:5];
      end
      5'(BLK_ADAPT_UPD0): begin
        next.adapt_guard_updates = value[BLK_ADAPT_UPD_GUARD_LSB+:16];
        next.adapt_cma_updates   = value[BLK_ADAPT_UPD_CMA_LSB+:16];
      end
      5'(BLK_ADAPT_UPD1):   next.adapt_rde_updates = value[BLK_ADAPT_UPD_RDE_LSB+:16];
      5'(BLK_STATS): begin
        next.stats_hist_run  = value[BLK_STATS_HIST_RUN];
        next.stats_snap_arm  = value[BLK_STATS_SNAP_ARM];
        next.stats_snap_trig = vn_snap_trig_e'(value[BLK_STATS_SNAP_TRIG_LSB+:2]);
      end
      5'(BLK_ADAPT_DET):    next.adapt_det_thresh = value[BLK_ADAPT_DET_THRESH_LSB+:16];
      5'(BLK_ACQ): begin
        next.acq_bfly_taps       = value[BLK_ACQ_BFLY_TAPS_LSB+:BFLY_TAPS_W];
        next.acq_mimo_taps       = value[BLK_ACQ_MIMO_TAPS_LSB+:MIMO_TAPS_W];
        next.acq_mimo_cross      = value[BLK_ACQ_MIMO_CROSS];
        next.adapt_mimo_dd_cross = value[BLK_ACQ_DD_MIMO_CROSS];
        next.acq_attempts        = value[BLK_ACQ_ATTEMPTS_LSB+:4];
        next.acq_measure_updates = value[BLK_ACQ_MEASURE_LSB+:4];
      end
      5'(BLK_ACQ_THRESH): begin
        next.acq_cma_thresh = value[BLK_ACQ_THRESH_CMA_LSB+:16];
        next.acq_rde_thresh = value[BLK_ACQ_THRESH_RDE_LSB+:16];
      end
      5'(BLK_ACQ_EYE): begin
        next.acq_eye_thresh = value[BLK_ACQ_EYE_THRESH_LSB+:16];
        next.acq_foe_blocks = value[BLK_ACQ_EYE_FOE_BLOCKS_LSB+:8];
      end
      5'(BLK_ACQ_MU): begin
        next.adapt_mu_da_shift        = value[BLK_ACQ_MU_DA_LSB+:5];
        next.adapt_mu_mimo_dd_shift   = value[BLK_ACQ_MU_MIMO_DD_LSB+:5];
        next.adapt_mu_cma_step1_shift = value[BLK_ACQ_MU_CMA_STEP1_LSB+:5];
        next.adapt_mu_cma_step2_shift = value[BLK_ACQ_MU_CMA_STEP2_LSB+:5];
      end
      5'(BLK_ACQ_STEPS): begin
        next.adapt_cma_step1_updates = value[BLK_ACQ_STEPS_CMA1_LSB+:16];
        next.adapt_cma_step2_updates = value[BLK_ACQ_STEPS_CMA2_LSB+:16];
      end
      5'(BLK_ACQ_INIT):     next.acq_initial = value[23:0];
      5'(BLK_FOE_ALIAS):    next.foe_alias_margin = value;
      5'(BLK_ADAPT_LOCK):   next.adapt_lock_updates = value[BLK_ADAPT_LOCK_UPDATES_LSB+:16];
      5'(BLK_TIMING_PULL): begin
        next.timing_pull_sub_log2 = value[BLK_TIMING_PULL_SUB_LSB+:4];
        next.timing_pull_lag      = value[BLK_TIMING_PULL_LAG_LSB+:4];
        next.timing_pull_blocks   = value[BLK_TIMING_PULL_BLOCKS_LSB+:4];
        next.timing_smooth_shift  = value[BLK_TIMING_PULL_SMOOTH_LSB+:4];
        next.timing_diagonal      = value[BLK_TIMING_PULL_DIAGONAL];
        next.timing_pull_enable   = value[BLK_TIMING_PULL_ENABLE];
      end
      5'(BLK_TIMING_TARGET): begin
        next.timing_target     = value[BLK_TIMING_TARGET_LSB+:16];
        next.timing_ramp_shift = value[BLK_TIMING_TARGET_RAMP_LSB+:5];
        next.timing_hold       = value[BLK_TIMING_TARGET_HOLD];
      end
      5'(BLK_CAL): begin
        next.cal_enable      = value[BLK_CAL_ENABLE];
        next.cal_hold        = value[BLK_CAL_HOLD];
        next.cal_tone_log2   = value[BLK_CAL_TONE_LOG2_LSB+:4];
        next.cal_tone_blocks = value[BLK_CAL_TONE_BLOCKS_LSB+:4];
        next.cal_iq_log2     = value[BLK_CAL_IQ_LOG2_LSB+:4];
        next.cal_iq_blocks   = value[BLK_CAL_IQ_BLOCKS_LSB+:4];
        next.cal_iq_shift    = value[BLK_CAL_IQ_SHIFT_LSB+:3];
        next.cal_tone_min    = value[BLK_CAL_TONE_MIN_LSB+:8];
      end
      5'(BLK_CAL_ALIAS): begin
        next.cal_alias_skew = value[BLK_CAL_ALIAS_SKEW_LSB+:8];
        next.cal_alias_eye  = value[BLK_CAL_ALIAS_EYE_LSB+:16];
      end
      5'(BLK_ACQ_BLIND): begin
        next.acq_blind_interval = value[BLK_ACQ_BLIND_INTERVAL_LSB+:8];
        next.acq_blind_delay    = value[BLK_ACQ_BLIND_DELAY_LSB+:8];
      end
      default:              next = cfg;
    endcase
    return next;
  endfunction

endpackage
