`include "vn_assert.svh"

module vn_eq_core
  import vn_eq_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,

  // host port
  input  logic                     s_axil_awvalid_i,
  output logic                     s_axil_awready_o,
  input  logic [AXIL_ADDR_W-1:0]   s_axil_awaddr_i,
  input  logic [2:0]               s_axil_awprot_i,
  input  logic                     s_axil_wvalid_i,
  output logic                     s_axil_wready_o,
  input  logic [AXIL_DATA_W-1:0]   s_axil_wdata_i,
  input  logic [AXIL_STRB_W-1:0]   s_axil_wstrb_i,
  output logic                     s_axil_bvalid_o,
  input  logic                     s_axil_bready_i,
  output logic [1:0]               s_axil_bresp_o,
  input  logic                     s_axil_arvalid_i,
  output logic                     s_axil_arready_o,
  input  logic [AXIL_ADDR_W-1:0]   s_axil_araddr_i,
  input  logic [2:0]               s_axil_arprot_i,
  output logic                     s_axil_rvalid_o,
  input  logic                     s_axil_rready_i,
  output logic [AXIL_DATA_W-1:0]   s_axil_rdata_o,
  output logic [1:0]               s_axil_rresp_o,
  output logic                     irq_o,

  // record control to the bus units
  output logic                     rec_start_o,
  output vn_desc_t                 rec_desc_o,
  output logic                     src_stop_o,
  output logic                     bus_abort_o,
  output logic                     bus_clear_o,

  // source side
  input  logic                     src_beat_valid_i,
  input  vn_beat_t                 src_beat_i,
  output logic                     src_beat_ready_o,
  input  logic                     src_rd_err_i,
  input  logic                     src_len_err_i,
  input  logic                     src_idle_i,

  // sink side
  output logic                     snk_entry_valid_o,
  output vn_outq_entry_t           snk_entry_o,
  input  logic                     snk_entry_ready_i,
  input  logic                     snk_wr_err_i,
  input  logic                     snk_done_i,
  input  logic                     snk_idle_i
);

  vn_rec_cfg_t    rec_cfg;
  vn_blk_cfg_t    blk_pend;
  vn_blk_cfg_t    blk_act;
  vn_mimo_coef_t  mimo_coef;
  vn_bfly_coef_t  bfly_coef;
  logic [BLOCK_LOG2_W-1:0] block_log2;
  logic           dp_clear;
  logic           ingest_abort;

  logic           commit_req;
  logic           commit_launch;
  logic [VIDX_W-1:0] commit_vidx;
  logic           commit_exit;

  logic [NUM_TRIB-1:0][15:0] dc_est;
  logic [NUM_TRIB-1:0][15:0] gain_est;
  vn_ber_stat_t [NUM_POL-1:0] ber_stat;

  vn_grp_t        grp;
  logic [GRP_COUNT_W-1:0] samp_credit_ret;
  logic           ocred_ret_valid;
  logic [CREDIT_W-1:0] ocred_ret;
  logic           ocred_pop;
  logic [5:0]     s_min;
  logic           s_min_valid;

  vn_vec_rs_t     rs_vec;
  vn_vec_mimo_t   mimo_vec;
  vn_vec_ceq_t    bfly_vec;
  vn_vec_ceq_t    foe_vec;
  logic [VEC_SYMBOLS-1:0][PHASE_W-1:0] foe_phase;
  vn_vec_bps_t    bps_vec;
  vn_vec_out_t    dec_vec;
  vn_dec_ref_t    dec_ref;
  vn_mimo_acc_t   mimo_acc;
  vn_bfly_acc_t   bfly_acc;
  logic           mimo_inc_valid;
  vn_mimo_acc_t   mimo_inc;
  logic           bfly_inc_valid;
  vn_bfly_acc_t   bfly_inc;
  logic           bfly_wr_valid;
  vn_bfly_acc_t   bfly_wr;

  // host readback, windows and datapath events
  logic           coef_snap_req;
  logic           snap_trigger;
  logic           stats_clear;
  vn_loop_stat_t  loop_stat;
  logic [RATIO_W-1:0] timing_step;
  logic [RATIO_W-1:0] timing_integ;
  logic [FREQ_W-1:0]  foe_est;
  logic [FREQ_W-1:0]  foe_coarse;
  vn_acq_event_t  acq_event;
  logic           mimo_acq_valid;
  logic           bfly_acq_valid;
  logic [RATIO_W-1:0] timing_rate;
  vn_rs_tones_t   rs_tones;
  logic           cal_load_valid;
  vn_mimo_acc_t   cal_coef;
  logic           adapt_acq_fail;
  vn_adapt_stat_t adapt_stat;
  vn_stats_stat_t stats_stat;
  logic           stats_clearing;
  vn_dp_irq_t     dp_irq;
  vn_win_req_t    win_req;
  vn_win_rsp_t    adapt_win_rsp;
  vn_win_rsp_t    stats_win_rsp;
  logic           adapt_guard;
  logic [NUM_POL-1:0] stats_lock;
  logic [NUM_POL-1:0] stats_loss;
  logic [NUM_POL-1:0] stats_slip;
  logic           stats_snap_done;

  assign dp_irq = '{
    acq_fail:  adapt_acq_fail,
    guard:     adapt_guard,
    snap_done: stats_snap_done,
    slip:      stats_slip,
    loss:      stats_loss,
    lock:      stats_lock
  };

  // registers and sequencer
  vn_ctrl u_ctrl (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .s_axil_awvalid_i (s_axil_awvalid_i),
    .s_axil_awready_o (s_axil_awready_o),
    .s_axil_awaddr_i  (s_axil_awaddr_i),
    .s_axil_awprot_i  (s_axil_awprot_i),
    .s_axil_wvalid_i  (s_axil_wvalid_i),
    .s_axil_wready_o  (s_axil_wready_o),
    .s_axil_wdata_i   (s_axil_wdata_i),
    .s_axil_wstrb_i   (s_axil_wstrb_i),
    .s_axil_bvalid_o  (s_axil_bvalid_o),
    .s_axil_bready_i  (s_axil_bready_i),
    .s_axil_bresp_o   (s_axil_bresp_o),
    .s_axil_arvalid_i (s_axil_arvalid_i),
    .s_axil_arready_o (s_axil_arready_o),
    .s_axil_araddr_i  (s_axil_araddr_i),
    .s_axil_arprot_i  (s_axil_arprot_i),
    .s_axil_rvalid_o  (s_axil_rvalid_o),
    .s_axil_rready_i  (s_axil_rready_i),
    .s_axil_rdata_o   (s_axil_rdata_o),
    .s_axil_rresp_o   (s_axil_rresp_o),
    .irq_o            (irq_o),
    .rec_start_o      (rec_start_o),
    .rec_desc_o       (rec_desc_o),
    .rec_cfg_o        (rec_cfg),
    .blk_pend_o       (blk_pend),
    .blk_act_o        (blk_act),
    .block_log2_o     (block_log2),
    .mimo_coef_o      (mimo_coef),
    .bfly_coef_o      (bfly_coef),
    .src_stop_o       (src_stop_o),
    .abort_o          (bus_abort_o),
    .clear_o          (dp_clear),
    .src_rd_err_i     (src_rd_err_i),
    .src_len_err_i    (src_len_err_i),
    .src_idle_i       (src_idle_i),
    .snk_wr_err_i     (snk_wr_err_i),
    .snk_done_i       (snk_done_i),
    .snk_idle_i       (snk_idle_i),
    .commit_req_o     (commit_req),
    .commit_launch_i  (commit_launch),
    .commit_vidx_i    (commit_vidx),
    .commit_exit_i    (commit_exit),
    .dc_est_i         (dc_est),
    .gain_est_i       (gain_est),
    .ber_stat_i       (ber_stat),
    .coef_snap_req_o  (coef_snap_req),
    .snap_trigger_o   (snap_trigger),
    .stats_clear_o    (stats_clear),
    .loop_stat_i      (loop_stat),
    .adapt_stat_i     (adapt_stat),
    .stats_stat_i     (stats_stat),
    .stats_clearing_i (stats_clearing),
    .dp_irq_i         (dp_irq),
    .win_req_o        (win_req),
    .adapt_win_rsp_i  (adapt_win_rsp),
    .stats_win_rsp_i  (stats_win_rsp)
  );

  assign bus_clear_o  = dp_clear;
  assign ingest_abort = bus_abort_o;

  // ingest
  vn_ingest u_ingest (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .clear_i           (dp_clear),
    .abort_i           (ingest_abort),
    .rec_start_i       (rec_start_o),
    .rec_cfg_i         (rec_cfg),
    .beat_valid_i      (src_beat_valid_i),
    .beat_i            (src_beat_i),
    .beat_ready_o      (src_beat_ready_o),
    .grp_o             (grp),
    .samp_credit_ret_i (samp_credit_ret),
    .ocred_ret_valid_i (ocred_ret_valid),
    .ocred_ret_i       (ocred_ret),
    .ocred_pop_i       (ocred_pop),
    .s_min_i           (s_min),
    .s_min_valid_i     (s_min_valid),
    .dc_est_o          (dc_est),
    .gain_est_o        (gain_est)
  );

  // resampler and timing
  vn_resampler u_resampler (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .clear_i           (dp_clear),
    .rec_start_i       (rec_start_o),
    .rec_cfg_i         (rec_cfg),
    .blk_pend_i        (blk_pend),
    .blk_act_i         (blk_act),
    .block_log2_i      (block_log2),
    .grp_i             (grp),
    .samp_credit_ret_o (samp_credit_ret),
    .ocred_ret_valid_o (ocred_ret_valid),
    .ocred_ret_o       (ocred_ret),
    .s_min_o           (s_min),
    .s_min_valid_o     (s_min_valid),
    .commit_req_i      (commit_req),
    .commit_launch_o   (commit_launch),
    .commit_vidx_o     (commit_vidx),
    .vec_o             (rs_vec),
    .timing_step_o     (timing_step),
    .timing_integ_o    (timing_integ),
    .timing_rate_o     (timing_rate),
    .tones_o           (rs_tones)
  );

  assign loop_stat = '{
    timing_step:  timing_step,
    timing_integ: timing_integ,
    foe_est:      foe_est,
    foe_coarse:   foe_coarse,
    timing_rate:  timing_rate
  };

  // first stage
  vn_mimo u_mimo (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (dp_clear),
    .coef_init_i      (rec_desc_o.coef_init),
    .blk_pend_i       (blk_pend),
    .blk_act_i        (blk_act),
    .host_coef_i      (mimo_coef),
    .vec_i            (rs_vec),
    .vec_o            (mimo_vec),
    .coef_inc_valid_i (mimo_inc_valid),
    .coef_inc_i       (mimo_inc),
    .acq_valid_i      (mimo_acq_valid),
    .acq_i            (acq_event),
    .cal_load_valid_i (cal_load_valid),
    .cal_coef_i       (cal_coef),
    .coef_o           (mimo_acc)
  );

  // second stage
  vn_butterfly u_butterfly (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (dp_clear),
    .coef_init_i      (rec_desc_o.coef_init),
    .blk_pend_i       (blk_pend),
    .blk_act_i        (blk_act),
    .host_coef_i      (bfly_coef),
    .vec_i            (mimo_vec),
    .vec_o            (bfly_vec),
    .coef_inc_valid_i (bfly_inc_valid),
    .coef_inc_i       (bfly_inc),
    .coef_wr_valid_i  (bfly_wr_valid),
    .coef_wr_i        (bfly_wr),
    .acq_valid_i      (bfly_acq_valid),
    .acq_i            (acq_event),
    .coef_o           (bfly_acc)
  );

  // frequency offset
  vn_foe u_foe (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (dp_clear),
    .rec_cfg_i    (rec_cfg),
    .blk_pend_i   (blk_pend),
    .blk_act_i    (blk_act),
    .acq_event_i  (acq_event),
    .vec_i        (bfly_vec),
    .bps_vec_i    (bps_vec),
    .vec_o        (foe_vec),
    .phase_o      (foe_phase),
    .foe_est_o    (foe_est),
    .foe_coarse_o (foe_coarse)
  );

  // phase search
  vn_bps u_bps (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (dp_clear),
    .rec_cfg_i  (rec_cfg),
    .blk_pend_i (blk_pend),
    .blk_act_i  (blk_act),
    .vec_i      (foe_vec),
    .vec_o      (bps_vec)
  );

  // adaptation
  vn_adapt u_adapt (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (dp_clear),
    .rec_cfg_i        (rec_cfg),
    .blk_act_i        (blk_act),
    .blk_pend_i       (blk_pend),
    .rs_vec_i         (rs_vec),
    .mimo_vec_i       (mimo_vec),
    .bfly_vec_i       (bfly_vec),
    .foe_vec_i        (foe_vec),
    .foe_phase_i      (foe_phase),
    .bps_vec_i        (bps_vec),
    .dec_ref_i        (dec_ref),
    .tones_i          (rs_tones),
    .mimo_coef_i      (mimo_acc),
    .cal_load_valid_o (cal_load_valid),
    .cal_coef_o       (cal_coef),
    .bfly_coef_i      (bfly_acc),
    .mimo_inc_valid_o (mimo_inc_valid),
    .mimo_inc_o       (mimo_inc),
    .bfly_inc_valid_o (bfly_inc_valid),
    .bfly_inc_o       (bfly_inc),
    .bfly_wr_valid_o  (bfly_wr_valid),
    .bfly_wr_o        (bfly_wr),
    .mimo_acq_valid_o (mimo_acq_valid),
    .bfly_acq_valid_o (bfly_acq_valid),
    .acq_o            (acq_event),
    .coef_snap_req_i  (coef_snap_req),
    .win_req_i        (win_req),
    .win_rsp_o        (adapt_win_rsp),
    .stat_o           (adapt_stat),
    .guard_o          (adapt_guard),
    .acq_fail_o       (adapt_acq_fail)
  );

  // decisions and bit errors
  vn_decide u_decide (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (dp_clear),
    .rec_cfg_i  (rec_cfg),
    .vec_i      (bps_vec),
    .vec_o      (dec_vec),
    .ref_o      (dec_ref),
    .ber_stat_o (ber_stat)
  );

  assign commit_exit = dec_vec.valid && dec_vec.side.commit;

  // statistics
  vn_stats u_stats (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clear_i        (dp_clear),
    .rec_cfg_i      (rec_cfg),
    .blk_act_i      (blk_act),
    .blk_pend_i     (blk_pend),
    .vec_i          (dec_vec),
    .snap_trigger_i (snap_trigger),
    .stats_clear_i  (stats_clear),
    .win_req_i      (win_req),
    .win_rsp_o      (stats_win_rsp),
    .stat_o         (stats_stat),
    .clearing_o     (stats_clearing),
    .lock_o         (stats_lock),
    .loss_o         (stats_loss),
    .slip_o         (stats_slip),
    .snap_done_o    (stats_snap_done)
  );

  // output queue
  vn_outq u_outq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (dp_clear),
    .vec_i         (dec_vec),
    .entry_valid_o (snk_entry_valid_o),
    .entry_o       (snk_entry_o),
    .entry_ready_i (snk_entry_ready_i),
    .pop_credit_o  (ocred_pop)
  );

endmodule
