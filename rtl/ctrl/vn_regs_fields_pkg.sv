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

  function automatic logic [31:0] blk_word(vn_blk_cfg_t cfg, logic [3:0] index);
    logic [31:0] value;
    value = '0;
    case (index)
      4'(BLK_TIMING): begin
        value[BLK_TIMING_CLOSED]    = cfg.timing_closed;
        value[BLK_TIMING_KP_LSB+:5] = cfg.timing_kp_shift;
        value[BLK_TIMING_KI_LSB+:5] = cfg.timing_ki_shift;
      end
      4'(BLK_TIMING_CLAMP): value[15:0] = cfg.timing_clamp;
      4'(BLK_FILTER): begin
        value[BLK_FILTER_MIMO_TAPS_LSB+:MIMO_TAPS_W] = cfg.mimo_taps;
        value[BLK_FILTER_BFLY_TAPS_LSB+:BFLY_TAPS_W] = cfg.bfly_taps;
        value[BLK_FILTER_COEF_LOAD]                  = cfg.coef_load;
      end
      4'(BLK_FOE): begin
        value[BLK_FOE_CLOSED]      = cfg.foe_closed;
        value[BLK_FOE_GAIN_LSB+:5] = cfg.foe_gain_shift;
      end
      4'(BLK_FOE_FREQ):     value = cfg.foe_freq;
      4'(BLK_BPS): begin
        value[BLK_BPS_PHASES_LSB+:2]         = cfg.bps_phases;
        value[BLK_BPS_WINDOW_LSB+:BPS_WIN_W] = cfg.bps_window;
      end
      4'(BLK_ADAPT): begin
        value[BLK_ADAPT_MODE_LSB+:3]     = cfg.adapt_mode;
        value[BLK_ADAPT_MIMO_FROZEN]     = cfg.adapt_mimo_frozen;
        value[BLK_ADAPT_GUARD_REARM]     = cfg.adapt_guard_rearm;
        value[BLK_ADAPT_INTERVAL_LSB+:8] = cfg.adapt_interval;
      end
      4'(BLK_ADAPT_MU): begin
        value[BLK_ADAPT_MU_CMA_LSB+:5]  = cfg.adapt_mu_cma_shift;
        value[BLK_ADAPT_MU_DD_LSB+:5]   = cfg.adapt_mu_dd_shift;
        value[BLK_ADAPT_MU_MIMO_LSB+:5] = cfg.adapt_mu_mimo_shift;
        value[BLK_ADAPT_MU_RDE_LSB+:5]  = cfg.adapt_mu_rde_shift;
      end
      4'(BLK_ADAPT_UPD0): begin
        value[BLK_ADAPT_UPD_GUARD_LSB+:16] = cfg.adapt_guard_updates;
        value[BLK_ADAPT_UPD_CMA_LSB+:16]   = cfg.adapt_cma_updates;
      end
      4'(BLK_ADAPT_UPD1):   value[BLK_ADAPT_UPD_RDE_LSB+:16] = cfg.adapt_rde_updates;
      4'(BLK_STATS): begin
        value[BLK_STATS_HIST_RUN] = cfg.stats_hist_run;
        value[BLK_STATS_SNAP_ARM] = cfg.stats_snap_arm;
        value[BLK_STATS_SNAP_TRIG_LSB+:2] = cfg.stats_snap_trig;
      end
      4'(BLK_ADAPT_DET):    value[BLK_ADAPT_DET_THRESH_LSB+:16] = cfg.adapt_det_thresh;
      default:              value = '0;
    endcase
    return value;
  endfunction

  function automatic vn_blk_cfg_t blk_set(vn_blk_cfg_t cfg, logic [3:0] index, logic [31:0] value);
    vn_blk_cfg_t next;
    next = cfg;
    case (index)
      4'(BLK_TIMING): begin
        next.timing_closed   = value[BLK_TIMING_CLOSED];
        next.timing_kp_shift = value[BLK_TIMING_KP_LSB+:5];
        next.timing_ki_shift = value[BLK_TIMING_KI_LSB+:5];
      end
      4'(BLK_TIMING_CLAMP): next.timing_clamp = value[15:0];
      4'(BLK_FILTER): begin
        next.mimo_taps = value[BLK_FILTER_MIMO_TAPS_LSB+:MIMO_TAPS_W];
        next.bfly_taps = value[BLK_FILTER_BFLY_TAPS_LSB+:BFLY_TAPS_W];
        next.coef_load = value[BLK_FILTER_COEF_LOAD];
      end
      4'(BLK_FOE): begin
        next.foe_closed     = value[BLK_FOE_CLOSED];
        next.foe_gain_shift = value[BLK_FOE_GAIN_LSB+:5];
      end
      4'(BLK_FOE_FREQ):     next.foe_freq = value;
      4'(BLK_BPS): begin
        next.bps_phases = vn_bps_phases_e'(value[BLK_BPS_PHASES_LSB+:2]);
        next.bps_window = value[BLK_BPS_WINDOW_LSB+:BPS_WIN_W];
      end
      4'(BLK_ADAPT): begin
        next.adapt_mode        = vn_adapt_mode_e'(value[BLK_ADAPT_MODE_LSB+:3]);
        next.adapt_mimo_frozen = value[BLK_ADAPT_MIMO_FROZEN];
        next.adapt_guard_rearm = value[BLK_ADAPT_GUARD_REARM];
        next.adapt_interval    = value[BLK_ADAPT_INTERVAL_LSB+:8];
      end
      4'(BLK_ADAPT_MU): begin
        next.adapt_mu_cma_shift  = value[BLK_ADAPT_MU_CMA_LSB+:5];
        next.adapt_mu_dd_shift   = value[BLK_ADAPT_MU_DD_LSB+:5];
        next.adapt_mu_mimo_shift = value[BLK_ADAPT_MU_MIMO_LSB+:5];
        next.adapt_mu_rde_shift  = value[BLK_ADAPT_MU_RDE_LSB+:5];
      end
      4'(BLK_ADAPT_UPD0): begin
        next.adapt_guard_updates = value[BLK_ADAPT_UPD_GUARD_LSB+:16];
        next.adapt_cma_updates   = value[BLK_ADAPT_UPD_CMA_LSB+:16];
      end
      4'(BLK_ADAPT_UPD1):   next.adapt_rde_updates = value[BLK_ADAPT_UPD_RDE_LSB+:16];
      4'(BLK_STATS): begin
        next.stats_hist_run  = value[BLK_STATS_HIST_RUN];
        next.stats_snap_arm  = value[BLK_STATS_SNAP_ARM];
        next.stats_snap_trig = vn_snap_trig_e'(value[BLK_STATS_SNAP_TRIG_LSB+:2]);
      end
      4'(BLK_ADAPT_DET):    next.adapt_det_thresh = value[BLK_ADAPT_DET_THRESH_LSB+:16];
      default:              next = cfg;
    endcase
    return next;
  endfunction

endpackage
