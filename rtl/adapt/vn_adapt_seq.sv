`include "vn_assert.svh"

module vn_adapt_seq
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
(
    input  logic                     clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                     clear_i,
    input  vn_mod_e                  modulation_i,
    // the adaptation fields are used
    // verilator lint_off UNUSEDSIGNAL
    input  vn_blk_cfg_t              blk_act_i,
    input  vn_blk_cfg_t              blk_pend_i,
    // verilator lint_on UNUSEDSIGNAL

    // data vector leaving the phase search
    input  logic                     vec_valid_i,
    input  logic                     vec_sor_i,
    input  logic                     vec_commit_i,
    input  logic [       VIDX_W-1:0] vec_idx_i,

    // monitor value of the center taps of each 64-vector block parity
    input  logic [1:0][DET_W-1:0]    det_mag_i,

    // decisions for that vector, one clock later
    output logic                     valid_o,
    output vn_adapt_mode_e           mode_o,
    output logic                     int_end_o,
    output logic                     upd_o,
    output logic                     guarded_o,
    output logic [      SHIFT_W-1:0] bfly_shift_o,
    output logic [      SHIFT_W-1:0] mimo_shift_o,
    output logic                     mimo_frozen_o,
    output logic                     fire_o,

    // host view
    output vn_adapt_mode_e           stat_mode_o,
    output logic                     stat_guard_o,
    output logic                     stat_singular_o,
    output logic [             31:0] stat_updates_o,
    output logic [        DET_W-1:0] stat_det_o
);

  localparam int unsigned COUNT_W = 9;
  localparam logic [COUNT_W-1:0] K_MIN = COUNT_W'(ADAPT_K_MIN);

  vn_adapt_cfg_t        cfg_q;
  logic [COUNT_W-1:0]   count_q;
  logic [31:0]          updates_q;
  logic [15:0]          guard_q;
  logic                 singular_q;
  logic [DET_W-1:0]     det_q;
  vn_adapt_mode_e       mode_q;

  // settings copy and record start
  vn_adapt_cfg_t        cfg;
  logic [COUNT_W-1:0]   count;
  logic [31:0]          updates;
  logic [15:0]          guard;
  logic                 singular;
  logic [DET_W-1:0]     det;

  always_comb begin
    cfg = cfg_q;
    if (vec_commit_i) cfg = adapt_cfg(blk_pend_i);
    else if (vec_sor_i) cfg = adapt_cfg(blk_act_i);
  end

  assign count    = vec_sor_i ? '0 : count_q;
  assign updates  = vec_sor_i ? '0 : updates_q;
  assign guard    = vec_sor_i ? cfg.guard_updates : guard_q;
  assign singular = vec_sor_i ? 1'b0 : singular_q;
  assign det      = vec_sor_i ? '0 : det_q;

  // mode in use
  vn_adapt_mode_e mode;
  logic [32:0]    cma_end;
  logic [32:0]    rde_end;

  assign cma_end = 33'(cfg.cma_updates);
  assign rde_end = 33'(cfg.cma_updates) + 33'(cfg.rde_updates);

  always_comb begin
    mode = cfg.mode;
    if (cfg.mode == ADAPT_AUTO) begin
      if (33'(updates) < cma_end) mode = ADAPT_CMA;
      else if (modulation_i != MOD_QPSK && 33'(updates) < rde_end) mode = ADAPT_RDE;
      else mode = ADAPT_DD;
    end else if (cfg.mode > ADAPT_AUTO) begin
      mode = ADAPT_FROZEN;
    end
  end

  // interval end and update
  logic [COUNT_W-1:0] interval;
  logic [COUNT_W-1:0] count_next;
  logic               int_end;
  logic               upd;
  logic               guarded;
  logic               fire;
  logic [DET_W-1:0]   mag;

  assign interval   = (COUNT_W'(cfg.interval) < K_MIN) ? K_MIN : COUNT_W'(cfg.interval);
  assign count_next = count + 1'b1;
  assign int_end    = count_next >= interval;
  assign upd        = int_end && mode != ADAPT_FROZEN;
  assign guarded    = upd && guard != '0;
  assign mag        = det_mag_i[vec_idx_i[CTAP_BLOCK_LOG2]];
  assign fire       = upd && !guarded && mag < cfg.det_thresh;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q      <= '0;
      count_q    <= '0;
      updates_q  <= '0;
      guard_q    <= '0;
      singular_q <= 1'b0;
      det_q      <= '0;
      mode_q     <= ADAPT_FROZEN;
    end else if (clear_i) begin
      cfg_q      <= '0;
      count_q    <= '0;
      updates_q  <= '0;
      guard_q    <= '0;
      singular_q <= 1'b0;
      det_q      <= '0;
      mode_q     <= ADAPT_FROZEN;
    end else if (vec_valid_i) begin
      cfg_q     <= cfg;
      count_q   <= int_end ? '0 : count_next;
      updates_q <= updates + 32'(upd);
      mode_q    <= mode;

      if (guarded) guard_q <= guard - 1'b1;
      else if (fire && cfg.guard_rearm) guard_q <= cfg.guard_updates;
      else guard_q <= guard;

      if (fire) singular_q <= 1'b1;
      else if (upd && !guarded) singular_q <= 1'b0;
      else singular_q <= singular;

      det_q <= upd ? mag : det;
    end
  end

  // per-vector decisions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      fire_o  <= 1'b0;
    end else begin
      valid_o <= vec_valid_i && !clear_i;
      fire_o  <= vec_valid_i && !clear_i && fire;
    end
  end

  always_ff @(posedge clk_i) begin
    mode_o        <= mode;
    int_end_o     <= int_end;
    upd_o         <= upd;
    guarded_o     <= guarded;
    mimo_shift_o  <= cfg.mu_mimo_shift;
    mimo_frozen_o <= cfg.mimo_frozen;
    unique case (mode)
      ADAPT_RDE: bfly_shift_o <= cfg.mu_rde_shift;
      ADAPT_DD:  bfly_shift_o <= cfg.mu_dd_shift;
      default:   bfly_shift_o <= cfg.mu_cma_shift;
    endcase
  end

  assign stat_mode_o     = mode_q;
  assign stat_guard_o    = guard_q != '0;
  assign stat_singular_o = singular_q;
  assign stat_updates_o  = updates_q;
  assign stat_det_o      = det_q;

  `VN_ASSERT_KNOWN(seq_valid_known, valid_o)
  `VN_ASSERT(seq_count_below_interval, count_q < 9'(256))
  `VN_ASSERT(seq_mode_in_use, valid_o |-> mode_o != ADAPT_AUTO)
  `VN_ASSERT(seq_fire_unguarded, fire_o |-> upd_o && !guarded_o)
  `VN_COVER(seq_guarded_update_c, valid_o && guarded_o)
  `VN_COVER(seq_fire_c, fire_o)

endmodule
