package vn_adapt_pkg;

  import vn_eq_pkg::*;

  // update schedule in vectors
  localparam int unsigned ADAPT_D = 96;
  localparam int unsigned ADAPT_K_MIN = 88;

  // clocks from a filter's vec_i to its coef_o showing that vector
  localparam int unsigned COEF_O_LAT = 2;

  // center taps are captured once every 2**CTAP_BLOCK_LOG2 vectors
  localparam int unsigned CTAP_BLOCK_LOG2 = 6;

  // the guard mirrors the x filters as they stood this many output vectors before the write
  localparam int unsigned GUARD_LAG = 8;

  localparam int unsigned ERR_W = 16;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned DET_W = 16;

  typedef struct packed {
    logic signed [ERR_W-1:0] re;
    logic signed [ERR_W-1:0] im;
  } vn_cerr_t;

  typedef vn_ccoef_t [BFLY_FILTERS-1:0] vn_ctap_t;

  // adaptation settings copy carried with the error stage
  typedef struct packed {
    vn_adapt_mode_e        mode;
    logic [SHIFT_W-1:0]    mu_cma_shift;
    logic [SHIFT_W-1:0]    mu_dd_shift;
    logic [SHIFT_W-1:0]    mu_mimo_shift;
    logic [SHIFT_W-1:0]    mu_rde_shift;
    logic [7:0]            interval;
    logic [15:0]           guard_updates;
    logic [15:0]           cma_updates;
    logic [15:0]           rde_updates;
    logic                  mimo_frozen;
    logic                  guard_rearm;
    logic [DET_W-1:0]      det_thresh;
  } vn_adapt_cfg_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic vn_adapt_cfg_t adapt_cfg(vn_blk_cfg_t blk);
    vn_adapt_cfg_t cfg;
    cfg.mode          = blk.adapt_mode;
    cfg.mu_cma_shift  = blk.adapt_mu_cma_shift;
    cfg.mu_dd_shift   = blk.adapt_mu_dd_shift;
    cfg.mu_mimo_shift = blk.adapt_mu_mimo_shift;
    cfg.mu_rde_shift  = blk.adapt_mu_rde_shift;
    cfg.interval      = blk.adapt_interval;
    cfg.guard_updates = blk.adapt_guard_updates;
    cfg.cma_updates   = blk.adapt_cma_updates;
    cfg.rde_updates   = blk.adapt_rde_updates;
    cfg.mimo_frozen   = blk.adapt_mimo_frozen;
    cfg.guard_rearm   = blk.adapt_guard_rearm;
    cfg.det_thresh    = blk.adapt_det_thresh;
    return cfg;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
