`include "vn_assert.svh"

module vn_adapt
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
(
    input logic        clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic        clear_i,
    // only the modulation is used
    // verilator lint_off UNUSEDSIGNAL
    input vn_rec_cfg_t rec_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input vn_blk_cfg_t blk_act_i,
    input vn_blk_cfg_t blk_pend_i,

    // datapath taps
    input vn_vec_rs_t                                  rs_vec_i,
    input vn_vec_mimo_t                                mimo_vec_i,
    input vn_vec_ceq_t                                 bfly_vec_i,
    input vn_vec_ceq_t                                 foe_vec_i,
    input logic         [VEC_SYMBOLS-1:0][PHASE_W-1:0] foe_phase_i,
    input vn_vec_bps_t                                 bps_vec_i,
    input vn_dec_ref_t                                 dec_ref_i,
    input vn_rs_tones_t                                tones_i,

    // filter coefficients
    input  vn_mimo_acc_t mimo_coef_i,
    input  vn_bfly_acc_t bfly_coef_i,
    output logic         mimo_inc_valid_o,
    output vn_mimo_acc_t mimo_inc_o,
    output logic         bfly_inc_valid_o,
    output vn_bfly_acc_t bfly_inc_o,
    output logic         bfly_wr_valid_o,
    output vn_bfly_acc_t bfly_wr_o,
    output logic         cal_load_valid_o,
    output vn_mimo_acc_t cal_coef_o,

    // controller decisions
    output logic          mimo_acq_valid_o,
    output logic          bfly_acq_valid_o,
    output vn_acq_event_t acq_o,

    // host
    input  logic           coef_snap_req_i,
    input  vn_win_req_t    win_req_i,
    output vn_win_rsp_t    win_rsp_o,
    output vn_adapt_stat_t stat_o,
    output logic           guard_o,
    output logic           acq_fail_o
);

  localparam int unsigned ALIGN = 7;

  // record index of the vectors entering the mimo and the butterfly
  logic              rs_valid;
  logic              rs_data;
  logic [VIDX_W-1:0] rs_idx;
  logic [VIDX_W-1:0] rs_next_q;
  logic              bf_valid;
  logic [VIDX_W-1:0] bf_idx;
  logic [VIDX_W-1:0] bf_next_q;

  assign rs_valid = rs_vec_i.valid && !rs_vec_i.side.leadin;
  assign rs_data  = rs_valid && !rs_vec_i.side.flush;
  assign rs_idx   = rs_vec_i.side.sor ? '0 : rs_next_q;
  assign bf_valid = mimo_vec_i.valid && !mimo_vec_i.side.leadin;
  assign bf_idx   = mimo_vec_i.side.sor ? '0 : bf_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_next_q <= '0;
      bf_next_q <= '0;
    end else if (clear_i) begin
      rs_next_q <= '0;
      bf_next_q <= '0;
    end else begin
      if (rs_valid) rs_next_q <= rs_idx + 1'b1;
      if (bf_valid) bf_next_q <= bf_idx + 1'b1;
    end
  end

  // error forming
  logic                                     vec_valid;
  logic                                     vec_sor;
  logic                                     vec_commit;
  logic           [ VIDX_W-1:0]             vec_idx;
  vn_adapt_mode_e                           seq_mode;
  logic                                     seq_aid;
  logic                                     err_valid;
  logic           [ VIDX_W-1:0]             err_vidx;
  logic                                     err_first;
  vn_cerr_t       [NUM_POL-1:0]             err;
  logic                                     err_contrib;
  logic           [NUM_POL-1:0]             err_lock;
  logic           [NUM_POL-1:0]             err_aided;
  logic           [NUM_POL-1:0][ EYE_W-1:0] err_eye;
  logic           [NUM_POL-1:0][DISP_W-1:0] err_disp;

  vn_adapt_err u_err (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .modulation_i (rec_cfg_i.modulation),
      .bfly_vec_i   (bfly_vec_i),
      .foe_vec_i    (foe_vec_i),
      .foe_phase_i  (foe_phase_i),
      .bps_vec_i    (bps_vec_i),
      .ref_i        (dec_ref_i),
      .vec_valid_o  (vec_valid),
      .vec_sor_o    (vec_sor),
      .vec_commit_o (vec_commit),
      .vec_idx_o    (vec_idx),
      .mode_i       (seq_mode),
      .aid_i        (seq_aid),
      .err_valid_o  (err_valid),
      .err_vidx_o   (err_vidx),
      .err_first_o  (err_first),
      .err_o        (err),
      .err_contrib_o(err_contrib),
      .err_lock_o   (err_lock),
      .err_aided_o  (err_aided),
      .err_eye_o    (err_eye),
      .err_disp_o   (err_disp)
  );

  // modes, intervals, stages, guard and monitor
  logic                                   seq_valid;
  vn_adapt_dec_t                          seq_dec;
  logic                                   seq_fire;
  logic                                   seq_upd_valid;
  vn_adapt_upd_t                          seq_upd;
  logic                                   seq_init;
  logic                                   seq_init_sor;
  logic                                   seq_cal_end;
  logic           [ GEN_W-1:0]            seq_gen;
  logic           [       1:0][DET_W-1:0] det_mag;
  vn_adapt_mode_e                         stat_mode;
  vn_acq_stage_e                          stat_stage;
  logic           [       2:0]            stat_attempt;
  logic           [VIDX_W-1:0]            stat_stage_vidx;
  logic                                   stat_guard;
  logic                                   stat_singular;
  logic           [      31:0]            stat_updates;
  logic           [ DET_W-1:0]            stat_det;
  logic                                   ctl_valid;
  vn_acq_event_t                          ctl_event;
  logic           [      15:0]            ctl_guard;
  logic           [      15:0]            ctl_blind;
  logic                                   ctl_alias;
  logic           [ GEN_W-1:0]            ctl_alias_gen;
  logic                                   ctl_cal;
  logic                                   ctl_short;
  logic           [       2:0]            ctl_attempt;
  logic           [       2:0]            ctl_state;
  logic                                   cal_end_valid;
  logic           [VIDX_W-1:0]            cal_end_vidx;
  logic           [       2:0]            cal_alias_count;
  logic           [       1:0]            cal_alias;
  logic                                   cal_rerun;

  vn_adapt_seq u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .blk_act_i        (blk_act_i),
      .blk_pend_i       (blk_pend_i),
      .vec_valid_i      (vec_valid),
      .vec_sor_i        (vec_sor),
      .vec_commit_i     (vec_commit),
      .vec_idx_i        (vec_idx),
      .det_mag_i        (det_mag),
      .ctl_valid_i      (ctl_valid),
      .ctl_i            (ctl_event),
      .ctl_guard_i      (ctl_guard),
      .blind_i          (ctl_blind),
      .ctl_cal_i        (ctl_cal),
      .ctl_attempt_i    (ctl_attempt),
      .cal_end_valid_i  (cal_end_valid),
      .cal_end_vidx_i   (cal_end_vidx),
      .valid_o          (seq_valid),
      .mode_o           (seq_mode),
      .aid_o            (seq_aid),
      .dec_o            (seq_dec),
      .fire_o           (seq_fire),
      .upd_valid_o      (seq_upd_valid),
      .upd_o            (seq_upd),
      .init_o           (seq_init),
      .init_sor_o       (seq_init_sor),
      .cal_end_o        (seq_cal_end),
      .gen_o            (seq_gen),
      .stat_mode_o      (stat_mode),
      .stat_stage_o     (stat_stage),
      .stat_attempt_o   (stat_attempt),
      .stat_stage_vidx_o(stat_stage_vidx),
      .stat_guard_o     (stat_guard),
      .stat_singular_o  (stat_singular),
      .stat_updates_o   (stat_updates),
      .stat_det_o       (stat_det)
  );

  // sequencer decisions travel with their error
  vn_adapt_dec_t [ALIGN-1:0] decision_q;
  vn_adapt_dec_t             decision;

  always_ff @(posedge clk_i) begin
    decision_q[0] <= seq_dec;
    for (int d = 1; d < ALIGN; d++) decision_q[d] <= decision_q[d-1];
  end

  assign decision = decision_q[ALIGN-1];

  // acquisition controller
  logic [SHIFT_W-1:0] bfly_shift;
  logic               ctl_acquired;
  logic               ctl_failed;
  logic [NUM_POL-1:0] ctl_aided;
  logic [       31:0] ctl_measure;

  vn_adapt_ctl u_ctl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .modulation_i   (rec_cfg_i.modulation),
      .upd_valid_i    (seq_upd_valid),
      .upd_i          (seq_upd),
      .init_i         (seq_init),
      .init_sor_i     (seq_init_sor),
      .cal_end_i      (seq_cal_end),
      .gen_i          (seq_gen),
      .err_valid_i    (err_valid),
      .err_first_i    (err_first),
      .dec_i          (decision),
      .err_contrib_i  (err_contrib),
      .err_lock_i     (err_lock),
      .err_aided_i    (err_aided),
      .err_eye_i      (err_eye),
      .err_disp_i     (err_disp),
      .alias_count_i  (cal_alias_count),
      .alias_index_i  (cal_alias),
      .rerun_i        (cal_rerun),
      .bfly_shift_o   (bfly_shift),
      .acq_valid_o    (ctl_valid),
      .acq_o          (ctl_event),
      .acq_short_o    (ctl_short),
      .guard_updates_o(ctl_guard),
      .blind_o        (ctl_blind),
      .alias_o        (ctl_alias),
      .alias_gen_o    (ctl_alias_gen),
      .cal_o          (ctl_cal),
      .attempt_o      (ctl_attempt),
      .state_o        (ctl_state),
      .acquired_o     (ctl_acquired),
      .failed_o       (ctl_failed),
      .fail_o         (acq_fail_o),
      .aided_o        (ctl_aided),
      .measure_o      (ctl_measure)
  );

  always_comb begin
    acq_o       = ctl_event;
    acq_o.valid = ctl_valid;
  end

  // center taps and determinant
  vn_ctap_t [1:0] ctap;

  vn_adapt_ctap u_ctap (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .vec_valid_i(bf_valid),
      .vec_idx_i  (bf_idx),
      .bfly_coef_i(bfly_coef_i),
      .ctap_o     (ctap),
      .det_mag_o  (det_mag)
  );

  // gradients
  logic         upd_valid;
  logic         inc_valid;
  vn_mimo_acc_t mimo_inc;
  vn_bfly_acc_t bfly_inc;

  // the short loop sends the increments of its updates itself
  logic long_upd;

  assign long_upd  = decision.upd && !decision.short_loop;
  assign upd_valid = err_valid && long_upd;

  vn_adapt_grad u_grad (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .rs_vec_i    (rs_vec_i),
      .mimo_vec_i  (mimo_vec_i),
      .err_valid_i (err_valid),
      .err_vidx_i  (err_vidx),
      .err_first_i (err_first),
      .err_i       (err),
      .ctap_i      (ctap[err_vidx[CTAP_BLOCK_LOG2]]),
      .int_end_i   (decision.discard),
      .upd_i       (long_upd),
      .bfly_shift_i(bfly_shift),
      .mimo_shift_i(decision.mimo_shift),
      .inc_valid_o (inc_valid),
      .mimo_inc_o  (mimo_inc),
      .bfly_inc_o  (bfly_inc)
  );

  // update schedule, masks, decisions and guard writes
  logic         long_inc_valid;
  logic [BFLY_FILTERS-1:0][BFLY_TAPS_MAX-1:0] long_sel;
  logic [BFLY_FILTERS-1:0][BFLY_TAPS_MAX-1:0] long_keep;
  logic         long_wr_valid;
  vn_bfly_acc_t long_wr;

  vn_adapt_sched u_sched (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .blk_pend_i      (blk_pend_i),
      .upd_valid_i     (upd_valid),
      .upd_vidx_i      (err_vidx),
      .upd_i           (decision),
      .acq_valid_i     (ctl_valid),
      .acq_restart_i   (ctl_event.restart),
      .acq_short_i     (ctl_short),
      .acq_vidx_i      (ctl_event.vidx),
      .inc_valid_i     (inc_valid),
      .mimo_inc_i      (mimo_inc),
      .rs_valid_i      (rs_valid),
      .rs_sor_i        (rs_vec_i.side.sor),
      .rs_commit_i     (rs_vec_i.side.commit),
      .rs_idx_i        (rs_idx),
      .bf_valid_i      (bf_valid),
      .bf_sor_i        (mimo_vec_i.side.sor),
      .bf_commit_i     (mimo_vec_i.side.commit),
      .bf_idx_i        (bf_idx),
      .bfly_coef_i     (bfly_coef_i),
      .mimo_inc_valid_o(mimo_inc_valid_o),
      .mimo_inc_o      (mimo_inc_o),
      .bfly_inc_valid_o(long_inc_valid),
      .bfly_sel_o      (long_sel),
      .bfly_keep_o     (long_keep),
      .bfly_wr_valid_o (long_wr_valid),
      .bfly_wr_o       (long_wr),
      .mimo_acq_valid_o(mimo_acq_valid_o),
      .bfly_acq_valid_o(bfly_acq_valid_o)
  );

  // short blind loop from the butterfly output
  logic         short_inc_valid;
  vn_bfly_acc_t short_inc;
  logic [BFLY_FILTERS-1:0][BFLY_TAPS_MAX-1:0] short_keep;
  logic         short_wr_valid;
  vn_bfly_acc_t short_wr;

  vn_adapt_short u_short (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .modulation_i   (rec_cfg_i.modulation),
      .blk_act_i      (blk_act_i),
      .blk_pend_i     (blk_pend_i),
      .bfly_vec_i     (bfly_vec_i),
      .mimo_vec_i     (mimo_vec_i),
      .bf_valid_i     (bf_valid),
      .bf_sor_i       (mimo_vec_i.side.sor),
      .bf_commit_i    (mimo_vec_i.side.commit),
      .bf_idx_i       (bf_idx),
      .det_mag_i      (det_mag),
      .ctl_valid_i    (ctl_valid),
      .ctl_i          (ctl_event),
      .ctl_guard_i    (ctl_guard),
      .blind_i        (ctl_blind),
      .ctl_cal_i      (ctl_cal),
      .ctl_attempt_i  (ctl_attempt),
      .cal_end_valid_i(cal_end_valid),
      .cal_end_vidx_i (cal_end_vidx),
      .bfly_coef_i    (bfly_coef_i),
      .inc_valid_o    (short_inc_valid),
      .inc_o          (short_inc),
      .keep_o         (short_keep),
      .wr_valid_o     (short_wr_valid),
      .wr_o           (short_wr)
  );

  // Increments of the long loop landing on the same vector take precedence. The data select is a
  // register of the scheduler, set a clock ahead when the pending update lands on the vector that
  // the butterfly takes next, so that neither the vector's own valid and index nor a compare reach
  // the wide output multiplexers. Off a start of record, bf_idx equals the scheduler's count of
  // vectors, and neither path lands on a start of record. Select and tap masks come as registers
  // with a copy for each tap of each filter, each read by that tap's multiplexers alone.
  always_comb begin
    for (int f = 0; f < BFLY_FILTERS; f++) begin
      for (int k = 0; k < BFLY_TAPS_MAX; k++) begin
        if (long_sel[f][k]) begin
          bfly_inc_o[f][k] = long_keep[f][k] ? bfly_inc[f][k] : '0;
          bfly_wr_o[f][k]  = long_wr[f][k];
        end else begin
          bfly_inc_o[f][k] = short_keep[f][k] ? short_inc[f][k] : '0;
          bfly_wr_o[f][k]  = short_wr[f][k];
        end
      end
    end
  end

  assign bfly_inc_valid_o = long_inc_valid || short_inc_valid;
  assign bfly_wr_valid_o  = long_inc_valid ? long_wr_valid : short_wr_valid;

  // first-stage calibration
  logic                           cal_done;
  logic [NUM_POL-1:0]             cal_weak;
  logic [NUM_POL-1:0]             cal_cand;
  logic [NUM_POL-1:0]             cal_flip;
  logic [        2:0]             cal_state;
  logic [NUM_POL-1:0][      15:0] cal_skew;
  logic [NUM_POL-1:0][COEF_W-1:0] cal_cross;
  logic [NUM_POL-1:0][COEF_W-1:0] cal_gain;

  vn_adapt_cal u_cal (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .blk_act_i    (blk_act_i),
      .blk_pend_i   (blk_pend_i),
      .rs_valid_i   (rs_valid),
      .rs_vec_i     (rs_vec_i),
      .tones_i      (tones_i),
      .rs_idx_i     (rs_idx),
      .bf_valid_i   (bf_valid),
      .mimo_vec_i   (mimo_vec_i),
      .bf_idx_i     (bf_idx),
      .alias_valid_i(ctl_alias),
      .alias_gen_i  (ctl_alias_gen),
      .alias_vidx_i (ctl_event.vidx),
      .restart_load_i(mimo_acq_valid_o && acq_o.restart),
      .restart_valid_i(ctl_valid && ctl_event.restart),
      .state_i      (ctl_state),
      .load_valid_o (cal_load_valid_o),
      .image_o      (cal_coef_o),
      .end_valid_o  (cal_end_valid),
      .end_vidx_o   (cal_end_vidx),
      .alias_count_o(cal_alias_count),
      .rerun_o      (cal_rerun),
      .done_o       (cal_done),
      .weak_o       (cal_weak),
      .cand_o       (cal_cand),
      .flip_o       (cal_flip),
      .alias_o      (cal_alias),
      .state_o      (cal_state),
      .skew_o       (cal_skew),
      .cross_o      (cal_cross),
      .gain_o       (cal_gain)
  );

  // snapshot and readout windows
  logic              snap_valid;
  logic [VIDX_W-1:0] snap_vidx;

  vn_adapt_snap u_snap (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .req_i       (coef_snap_req_i),
      .rs_data_i   (rs_data),
      .rs_sor_i    (rs_vec_i.side.sor),
      .rs_idx_i    (rs_idx),
      .bf_valid_i  (bf_valid),
      .bf_idx_i    (bf_idx),
      .mimo_coef_i (mimo_coef_i),
      .bfly_coef_i (bfly_coef_i),
      .win_req_i   (win_req_i),
      .win_rsp_o   (win_rsp_o),
      .snap_valid_o(snap_valid),
      .snap_vidx_o (snap_vidx)
  );

  // host view
  always_comb begin
    stat_o              = '0;
    stat_o.mode         = stat_mode;
    stat_o.guard_active = stat_guard;
    stat_o.singular     = stat_singular;
    stat_o.snap_valid   = snap_valid;
    stat_o.updates      = stat_updates;
    stat_o.det          = 32'(stat_det);
    stat_o.snap_vidx    = snap_vidx;
    stat_o.stage        = stat_stage;
    stat_o.attempt      = stat_attempt;
    stat_o.aided        = ctl_aided;
    stat_o.acq_failed   = ctl_failed;
    stat_o.acquired     = ctl_acquired;
    stat_o.stage_vidx   = stat_stage_vidx;
    stat_o.measure      = ctl_measure;
    stat_o.cal_done     = cal_done;
    stat_o.cal_weak     = cal_weak;
    stat_o.cal_cand     = cal_cand;
    stat_o.cal_flip     = cal_flip;
    stat_o.cal_alias    = cal_alias;
    stat_o.cal_state    = cal_state;
    stat_o.cal_skew     = cal_skew;
    stat_o.cal_cross    = cal_cross;
    stat_o.cal_gain     = cal_gain;
  end

  assign guard_o = seq_fire;

  `VN_ASSERT_KNOWN(adapt_err_valid_known, err_valid)
  `VN_ASSERT(adapt_decision_aligned, err_valid |-> $past(seq_valid, ALIGN))
  `VN_ASSERT(adapt_inc_with_vector, mimo_inc_valid_o |-> rs_vec_i.valid)
  `VN_ASSERT(adapt_bfly_with_vector, bfly_inc_valid_o |-> mimo_vec_i.valid)
  `VN_ASSERT(adapt_write_with_update, bfly_wr_valid_o |-> bfly_inc_valid_o)
  `VN_ASSERT(adapt_long_select, long_inc_valid |-> long_sel[0][0])
  `VN_COVER(adapt_short_and_long_c, long_inc_valid && short_inc_valid)
  `VN_ASSERT(adapt_acq_with_vector, bfly_acq_valid_o |-> mimo_vec_i.valid)
  `VN_ASSERT(adapt_cal_load_with_vector, cal_load_valid_o |-> rs_vec_i.valid)

endmodule
