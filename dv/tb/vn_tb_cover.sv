`include "vn_assert.svh"

module vn_tb_cover_seq
  import vn_eq_pkg::*;
  import vn_eq_regs_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    push_i,
    input logic [  PUSH_REJ_W-1:0] push_rej_i,
    input logic                    push_overflow_i,
    input logic                    commit_i,
    input logic                    abort_i,
    input logic                    busy_i,
    input logic [COMMIT_REJ_W-1:0] commit_rej_i,
    input logic                    rec_start_i,
    input vn_desc_t                rec_desc_i,
    input vn_rec_cfg_t             rec_cfg_i
);

  // refused pushes
  `VN_COVER(push_refused_srst, push_i && push_rej_i[PUSH_REJ_SRST])
  `VN_COVER(push_refused_length, push_i && push_rej_i[PUSH_REJ_LENGTH])
  `VN_COVER(push_refused_align, push_i && push_rej_i[PUSH_REJ_ALIGN])
  `VN_COVER(push_refused_coef_init, push_i && push_rej_i[PUSH_REJ_COEF_INIT])
  `VN_COVER(push_refused_ratio, push_i && push_rej_i[PUSH_REJ_RATIO])
  `VN_COVER(push_refused_adc_bits, push_i && push_rej_i[PUSH_REJ_ADC_BITS])
  `VN_COVER(push_refused_deskew, push_i && push_rej_i[PUSH_REJ_DESKEW])
  `VN_COVER(push_refused_modulation, push_i && push_rej_i[PUSH_REJ_MODULATION])
  `VN_COVER(push_refused_full, push_overflow_i)

  // refused commits, where soft reset and busy hide the field checks
  logic commit_checked;

  assign commit_checked = commit_i && !abort_i && !busy_i;

  `VN_COVER(commit_refused_srst, commit_i && abort_i)
  `VN_COVER(commit_refused_busy, commit_i && !abort_i && busy_i)
  `VN_COVER(commit_refused_mimo_taps,
            commit_checked && commit_rej_i[COMMIT_REJ_MIMO_TAPS-COMMIT_REJ_LSB])
  `VN_COVER(commit_refused_bfly_taps,
            commit_checked && commit_rej_i[COMMIT_REJ_BFLY_TAPS-COMMIT_REJ_LSB])
  `VN_COVER(commit_refused_bps_window,
            commit_checked && commit_rej_i[COMMIT_REJ_BPS_WINDOW-COMMIT_REJ_LSB])
  `VN_COVER(commit_refused_adapt_mode,
            commit_checked && commit_rej_i[COMMIT_REJ_ADAPT_MODE-COMMIT_REJ_LSB])
  `VN_COVER(commit_refused_adapt_interval,
            commit_checked && commit_rej_i[COMMIT_REJ_ADAPT_INTERVAL-COMMIT_REJ_LSB])
  `VN_COVER(commit_refused_acq, commit_checked && commit_rej_i[COMMIT_REJ_ACQ-COMMIT_REJ_LSB])
  `VN_COVER(commit_refused_timing_pull,
            commit_checked && commit_rej_i[COMMIT_REJ_TIMING_PULL-COMMIT_REJ_LSB])

  // record of one time instant
  `VN_COVER(record_one_sample,
            rec_start_i && rec_desc_i.length == REC_LEN_W'(rec_cfg_i.pack == PACK_8 ? 4 : 8))

endmodule

module vn_tb_cover_ctl
  import vn_eq_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          decide_i,
    input logic          restart_i,
    input logic          change_i,
    input logic          below_i,
    input logic          fire_i,
    input vn_acq_stage_e stage_i,
    input logic          cal_end_i
);

  // stage changes
  logic stage_end;

  assign stage_end = decide_i && change_i;

  `VN_COVER(cma_end_threshold, stage_end && stage_i == STAGE_CMA && below_i)
  `VN_COVER(cma_end_limit, stage_end && stage_i == STAGE_CMA && !below_i)
  `VN_COVER(rde_end_threshold, stage_end && stage_i == STAGE_RDE && below_i)
  `VN_COVER(rde_end_limit, stage_end && stage_i == STAGE_RDE && !below_i)
  `VN_COVER(foe_end_threshold, stage_end && stage_i == STAGE_FOE && below_i)
  `VN_COVER(foe_end_limit, stage_end && stage_i == STAGE_FOE && !below_i)
  `VN_COVER(stage0_end, cal_end_i)

  // restarts
  `VN_COVER(restart_timeout, decide_i && restart_i && !fire_i)
  `VN_COVER(restart_monitor, decide_i && restart_i && fire_i)

endmodule

module vn_tb_cover_cal
  import vn_eq_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               read_i,
    input logic [NUM_POL-1:0] weak_i
);

  `VN_COVER(tone_weak, read_i && weak_i != '0)

endmodule
