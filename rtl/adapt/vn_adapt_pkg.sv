package vn_adapt_pkg;

  import vn_eq_pkg::*;

  // update schedule in vectors
  localparam int unsigned ADAPT_D = 96;
  localparam int unsigned ADAPT_D_SHORT = 32;
  localparam int unsigned ADAPT_K_MIN = 88;
  localparam int unsigned DELAY_W = 7;

  // clocks from a filter's vec_i to its coef_o showing that vector
  localparam int unsigned COEF_O_LAT = 2;

  // center taps are captured once every 2**CTAP_BLOCK_LOG2 vectors
  localparam int unsigned CTAP_BLOCK_LOG2 = 6;

  // the guard mirrors the x filters as they stood this many output vectors before the write
  localparam int unsigned GUARD_LAG = 8;

  localparam int unsigned ERR_W = 16;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned DET_W = 16;
  // decision error power and dispersion of one symbol, both exact
  localparam int unsigned EYE_W = 32;
  localparam int unsigned DISP_W = 27;

  typedef struct packed {
    logic signed [ERR_W-1:0] re;
    logic signed [ERR_W-1:0] im;
  } vn_cerr_t;

  typedef vn_ccoef_t [BFLY_FILTERS-1:0] vn_ctap_t;

  // a regressor history read as given one clock ahead
  typedef struct packed {
    logic              re;
    logic              first;
    logic [VIDX_W-1:0] vidx;
  } vn_hist_read_t;

  // controller
  localparam int unsigned GEN_W = 2;
  localparam int unsigned HIST_ENTRIES = 15;
  localparam int unsigned COUNT_W = 9;
  // per-update sums over intervals of up to 255 vectors
  localparam int unsigned MEASURE_W = EYE_W + 1 + 8;
  localparam int unsigned MEASURE_COUNT_W = 8;
  localparam int unsigned FOE_BLOCK_LOG2_MIN = 4;

  // adaptation settings copy
  typedef struct packed {
    vn_adapt_mode_e         mode;
    logic [SHIFT_W-1:0]     mu_cma_shift;
    logic [SHIFT_W-1:0]     mu_dd_shift;
    logic [SHIFT_W-1:0]     mu_mimo_shift;
    logic [SHIFT_W-1:0]     mu_rde_shift;
    logic [7:0]             interval;
    logic [15:0]            guard_updates;
    logic [15:0]            cma_updates;
    logic [15:0]            rde_updates;
    logic                   mimo_frozen;
    logic                   guard_rearm;
    logic [DET_W-1:0]       det_thresh;
    logic [15:0]            lock_updates;
    logic [BFLY_TAPS_W-1:0] acq_bfly_taps;
    logic [MIMO_TAPS_W-1:0] acq_mimo_taps;
    logic                   acq_mimo_cross;
    logic                   mimo_dd_cross;
    logic [3:0]             attempts;
    logic [3:0]             measure_updates;
    logic [15:0]            cma_thresh;
    logic [15:0]            rde_thresh;
    logic [15:0]            eye_thresh;
    logic [7:0]             foe_blocks;
    logic [3:0]             foe_block_log2;
    logic [SHIFT_W-1:0]     mu_da_shift;
    logic [SHIFT_W-1:0]     mu_mimo_dd_shift;
    logic [SHIFT_W-1:0]     mu_cma_step1_shift;
    logic [SHIFT_W-1:0]     mu_cma_step2_shift;
    logic [15:0]            cma_step1_updates;
    logic [15:0]            cma_step2_updates;
    logic [7:0][2:0]        acq_initial;
    logic                   cal_enable;
    logic                   cal_hold;
    logic [15:0]            alias_eye;
    logic [7:0]             blind_interval;
    logic [7:0]             blind_delay;
  } vn_adapt_cfg_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic vn_adapt_cfg_t adapt_cfg(vn_blk_cfg_t blk);
    vn_adapt_cfg_t cfg;
    cfg.mode               = blk.adapt_mode;
    cfg.mu_cma_shift       = blk.adapt_mu_cma_shift;
    cfg.mu_dd_shift        = blk.adapt_mu_dd_shift;
    cfg.mu_mimo_shift      = blk.adapt_mu_mimo_shift;
    cfg.mu_rde_shift       = blk.adapt_mu_rde_shift;
    cfg.interval           = blk.adapt_interval;
    cfg.guard_updates      = blk.adapt_guard_updates;
    cfg.cma_updates        = blk.adapt_cma_updates;
    cfg.rde_updates        = blk.adapt_rde_updates;
    cfg.mimo_frozen        = blk.adapt_mimo_frozen;
    cfg.guard_rearm        = blk.adapt_guard_rearm;
    cfg.det_thresh         = blk.adapt_det_thresh;
    cfg.lock_updates       = blk.adapt_lock_updates;
    cfg.acq_bfly_taps      = blk.acq_bfly_taps;
    cfg.acq_mimo_taps      = blk.acq_mimo_taps;
    cfg.acq_mimo_cross     = blk.acq_mimo_cross;
    cfg.mimo_dd_cross      = blk.adapt_mimo_dd_cross;
    cfg.attempts           = blk.acq_attempts;
    cfg.measure_updates    = blk.acq_measure_updates;
    cfg.cma_thresh         = blk.acq_cma_thresh;
    cfg.rde_thresh         = blk.acq_rde_thresh;
    cfg.eye_thresh         = blk.acq_eye_thresh;
    cfg.foe_blocks         = blk.acq_foe_blocks;
    cfg.foe_block_log2     = blk.foe_block_log2;
    cfg.mu_da_shift        = blk.adapt_mu_da_shift;
    cfg.mu_mimo_dd_shift   = blk.adapt_mu_mimo_dd_shift;
    cfg.mu_cma_step1_shift = blk.adapt_mu_cma_step1_shift;
    cfg.mu_cma_step2_shift = blk.adapt_mu_cma_step2_shift;
    cfg.cma_step1_updates  = blk.adapt_cma_step1_updates;
    cfg.cma_step2_updates  = blk.adapt_cma_step2_updates;
    cfg.acq_initial        = blk.acq_initial;
    cfg.cal_enable         = blk.cal_enable;
    cfg.cal_hold           = blk.cal_hold;
    cfg.alias_eye          = blk.cal_alias_eye;
    cfg.blind_interval     = blk.acq_blind_interval;
    cfg.blind_delay        = blk.acq_blind_delay;
    return cfg;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // handover vector of the timing loop, h = P + 63 from the pull-in fields
  localparam int unsigned ADAPT_HANDOVER_LAG = 63;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [VIDX_W-1:0] adapt_handover(vn_blk_cfg_t blk);
    return (VIDX_W'(blk.timing_pull_blocks) << blk.timing_pull_sub_log2) + VIDX_W'(ADAPT_HANDOVER_LAG);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // sequencer decisions for one vector, carried alongside its error
  typedef struct packed {
    logic                   int_end;
    logic                   upd;
    logic                   short_loop;
    logic [DELAY_W-1:0]     delay;
    logic                   discard;
    logic                   empty;
    logic                   guarded;
    logic                   auto_mode;
    vn_acq_stage_e          stage;
    logic [SHIFT_W-1:0]     bfly_shift;
    logic [SHIFT_W-1:0]     da_shift;
    logic                   da_allowed;
    logic [SHIFT_W-1:0]     mimo_shift;
    logic                   mimo_frozen;
    logic [BFLY_TAPS_W-1:0] acq_bfly_taps;
    logic [MIMO_TAPS_W-1:0] acq_mimo_taps;
    logic                   acq_mimo_cross;
    logic                   mimo_dd_cross;
  } vn_adapt_dec_t;

  // what the controller needs of an update, taken when its last vector leaves the phase search
  typedef struct packed {
    logic [VIDX_W-1:0] vidx;
    logic [GEN_W-1:0]  gen;
    logic              empty;
    logic              fire;
    logic              auto_mode;
    logic              short_loop;
    vn_adapt_cfg_t     cfg;
  } vn_adapt_upd_t;

  // ring energies of the blind errors, 2**23 per squared level unit
  localparam int unsigned ADAPT_SQ_W = 28;
  localparam int unsigned ADAPT_RING_W = 25;

  localparam logic [ADAPT_RING_W-1:0] R2_QPSK = ADAPT_RING_W'(8388608);
  localparam logic [ADAPT_RING_W-1:0] R2_QAM16 = ADAPT_RING_W'(11075539);
  localparam logic [ADAPT_RING_W-1:0] R2_QAM64 = ADAPT_RING_W'(11588922);

  localparam logic [ADAPT_RING_W-1:0] RING16[3] = '{
      ADAPT_RING_W'(1678112),
      ADAPT_RING_W'(8390560),
      ADAPT_RING_W'(15103008)
  };
  localparam logic [ADAPT_SQ_W-1:0] THRESH16[2] = '{ADAPT_SQ_W'(5034336), ADAPT_SQ_W'(11746784)};

  localparam logic [ADAPT_RING_W-1:0] RING64[9] = '{
      ADAPT_RING_W'(399618),
      ADAPT_RING_W'(1998090),
      ADAPT_RING_W'(3596562),
      ADAPT_RING_W'(5195034),
      ADAPT_RING_W'(6793506),
      ADAPT_RING_W'(9990450),
      ADAPT_RING_W'(11588922),
      ADAPT_RING_W'(14785866),
      ADAPT_RING_W'(19581282)
  };
  localparam logic [ADAPT_SQ_W-1:0] THRESH64[8] = '{
      ADAPT_SQ_W'(1198854),
      ADAPT_SQ_W'(2797326),
      ADAPT_SQ_W'(4395798),
      ADAPT_SQ_W'(5994270),
      ADAPT_SQ_W'(8391978),
      ADAPT_SQ_W'(10789686),
      ADAPT_SQ_W'(13187394),
      ADAPT_SQ_W'(17183574)
  };

  // radius-directed ring of a symbol energy
  function automatic logic [ADAPT_RING_W-1:0] adapt_ring(vn_mod_e modulation,
                                                         logic [ADAPT_SQ_W-1:0] energy);
    int unsigned count;
    count = 0;
    unique case (modulation)
      MOD_QAM16: begin
        for (int t = 0; t < 2; t++) count += int'(energy >= THRESH16[t]);
        return RING16[count];
      end
      MOD_QAM64: begin
        for (int t = 0; t < 8; t++) count += int'(energy >= THRESH64[t]);
        return RING64[count];
      end
      default: return R2_QPSK;
    endcase
  endfunction

  function automatic logic [ADAPT_RING_W-1:0] adapt_cma_radius(vn_mod_e modulation);
    unique case (modulation)
      MOD_QAM16: return R2_QAM16;
      MOD_QAM64: return R2_QAM64;
      default:   return R2_QPSK;
    endcase
  endfunction

  // gain of the energy error, (ring - energy) / 2**9 rounded half away from zero, saturated
  localparam int unsigned ADAPT_DIFF_W = 29;
  localparam int unsigned ADAPT_GAIN_W = 16;

  function automatic logic signed [ADAPT_GAIN_W-1:0] adapt_energy_gain(
      logic [ADAPT_RING_W-1:0] ring, logic [ADAPT_SQ_W-1:0] energy);
    logic signed [ADAPT_DIFF_W-1:0] diff;
    logic signed [ADAPT_DIFF_W-1:0] sum;
    logic signed [ADAPT_DIFF_W-1:0] shifted;
    diff    = $signed({4'b0, ring}) - $signed({1'b0, energy});
    sum     = diff + ADAPT_DIFF_W'(256) - ADAPT_DIFF_W'(diff < 0);
    shifted = sum >>> 9;
    if (shifted > $signed(ADAPT_DIFF_W'(32767))) return ADAPT_GAIN_W'(16'h7fff);
    if (shifted < -$signed(ADAPT_DIFF_W'(32768))) return ADAPT_GAIN_W'(16'h8000);
    return ADAPT_GAIN_W'(shifted);
  endfunction

  // acquisition tap masks: tap k lies within a window of taps taps about the center tap
  function automatic bit adapt_tap_kept(int unsigned k, int unsigned center, int unsigned taps);
    int unsigned distance;
    distance = (k > center) ? k - center : center - k;
    return distance <= (taps >> 1);
  endfunction

endpackage
