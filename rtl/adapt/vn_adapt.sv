`include "vn_assert.svh"

module vn_adapt
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
(
    input  logic                                clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                clear_i,
    // only the modulation is used
    // verilator lint_off UNUSEDSIGNAL
    input  vn_rec_cfg_t                         rec_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  vn_blk_cfg_t                         blk_act_i,
    input  vn_blk_cfg_t                         blk_pend_i,

    // datapath taps
    input  vn_vec_rs_t                          rs_vec_i,
    input  vn_vec_mimo_t                        mimo_vec_i,
    input  vn_vec_ceq_t                         bfly_vec_i,
    input  vn_vec_ceq_t                         foe_vec_i,
    input  logic [VEC_SYMBOLS-1:0][PHASE_W-1:0] foe_phase_i,
    input  vn_vec_bps_t                         bps_vec_i,

    // filter coefficients
    input  vn_mimo_acc_t                        mimo_coef_i,
    input  vn_bfly_acc_t                        bfly_coef_i,
    output logic                                mimo_inc_valid_o,
    output vn_mimo_acc_t                        mimo_inc_o,
    output logic                                bfly_inc_valid_o,
    output vn_bfly_acc_t                        bfly_inc_o,
    output logic                                bfly_wr_valid_o,
    output vn_bfly_acc_t                        bfly_wr_o,

    // host
    input  logic                                coef_snap_req_i,
    input  vn_win_req_t                         win_req_i,
    output vn_win_rsp_t                         win_rsp_o,
    output vn_adapt_stat_t                      stat_o,
    output logic                                guard_o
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
  logic                   vec_valid;
  logic                   vec_sor;
  logic                   vec_commit;
  logic [VIDX_W-1:0]      vec_idx;
  vn_adapt_mode_e         seq_mode;
  logic                   err_valid;
  logic [VIDX_W-1:0]      err_vidx;
  logic                   err_first;
  vn_cerr_t [NUM_POL-1:0] err;

  vn_adapt_err u_err (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .modulation_i(rec_cfg_i.modulation),
      .bfly_vec_i  (bfly_vec_i),
      .foe_vec_i   (foe_vec_i),
      .foe_phase_i (foe_phase_i),
      .bps_vec_i   (bps_vec_i),
      .vec_valid_o (vec_valid),
      .vec_sor_o   (vec_sor),
      .vec_commit_o(vec_commit),
      .vec_idx_o   (vec_idx),
      .mode_i      (seq_mode),
      .err_valid_o (err_valid),
      .err_vidx_o  (err_vidx),
      .err_first_o (err_first),
      .err_o       (err)
  );

  // modes, intervals, guard and monitor
  logic                     seq_valid;
  logic                     seq_int_end;
  logic                     seq_upd;
  logic                     seq_guarded;
  logic [SHIFT_W-1:0]       seq_bfly_shift;
  logic [SHIFT_W-1:0]       seq_mimo_shift;
  logic                     seq_mimo_frozen;
  logic                     seq_fire;
  logic [1:0][DET_W-1:0]    det_mag;
  vn_adapt_mode_e           stat_mode;
  logic                     stat_guard;
  logic                     stat_singular;
  logic [31:0]              stat_updates;
  logic [DET_W-1:0]         stat_det;

  vn_adapt_seq u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .modulation_i   (rec_cfg_i.modulation),
      .blk_act_i      (blk_act_i),
      .blk_pend_i     (blk_pend_i),
      .vec_valid_i    (vec_valid),
      .vec_sor_i      (vec_sor),
      .vec_commit_i   (vec_commit),
      .vec_idx_i      (vec_idx),
      .det_mag_i      (det_mag),
      .valid_o        (seq_valid),
      .mode_o         (seq_mode),
      .int_end_o      (seq_int_end),
      .upd_o          (seq_upd),
      .guarded_o      (seq_guarded),
      .bfly_shift_o   (seq_bfly_shift),
      .mimo_shift_o   (seq_mimo_shift),
      .mimo_frozen_o  (seq_mimo_frozen),
      .fire_o         (seq_fire),
      .stat_mode_o    (stat_mode),
      .stat_guard_o   (stat_guard),
      .stat_singular_o(stat_singular),
      .stat_updates_o (stat_updates),
      .stat_det_o     (stat_det)
  );

  // sequencer decisions travel with their error
  typedef struct packed {
    logic               int_end;
    logic               upd;
    logic               guarded;
    logic [SHIFT_W-1:0] bfly_shift;
    logic [SHIFT_W-1:0] mimo_shift;
    logic               mimo_frozen;
  } decision_t;

  decision_t [ALIGN-1:0] decision_q;
  decision_t             decision;

  always_ff @(posedge clk_i) begin
    decision_q[0] <= '{
        int_end: seq_int_end,
        upd: seq_upd,
        guarded: seq_guarded,
        bfly_shift: seq_bfly_shift,
        mimo_shift: seq_mimo_shift,
        mimo_frozen: seq_mimo_frozen
    };
    for (int d = 1; d < ALIGN; d++) decision_q[d] <= decision_q[d-1];
  end

  assign decision = decision_q[ALIGN-1];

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
  logic upd_valid;
  logic inc_valid;

  assign upd_valid = err_valid && decision.int_end && decision.upd;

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
      .int_end_i   (decision.int_end),
      .upd_i       (decision.upd),
      .bfly_shift_i(decision.bfly_shift),
      .mimo_shift_i(decision.mimo_shift),
      .inc_valid_o (inc_valid),
      .mimo_inc_o  (mimo_inc_o),
      .bfly_inc_o  (bfly_inc_o)
  );

  // update schedule and guard writes
  vn_adapt_sched u_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .upd_valid_i      (upd_valid),
      .upd_vidx_i       (err_vidx),
      .upd_guarded_i    (decision.guarded),
      .upd_mimo_frozen_i(decision.mimo_frozen),
      .inc_valid_i      (inc_valid),
      .rs_valid_i       (rs_valid),
      .rs_sor_i         (rs_vec_i.side.sor),
      .rs_idx_i         (rs_idx),
      .bf_valid_i       (bf_valid),
      .bf_sor_i         (mimo_vec_i.side.sor),
      .bf_idx_i         (bf_idx),
      .bfly_coef_i      (bfly_coef_i),
      .mimo_inc_valid_o (mimo_inc_valid_o),
      .bfly_inc_valid_o (bfly_inc_valid_o),
      .bfly_wr_valid_o  (bfly_wr_valid_o),
      .bfly_wr_o        (bfly_wr_o)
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
  end

  assign guard_o = seq_fire;

  `VN_ASSERT_KNOWN(adapt_err_valid_known, err_valid)
  `VN_ASSERT(adapt_decision_aligned, err_valid |-> $past(seq_valid, ALIGN))
  `VN_ASSERT(adapt_inc_with_vector, mimo_inc_valid_o |-> rs_vec_i.valid)
  `VN_ASSERT(adapt_bfly_with_vector, bfly_inc_valid_o |-> mimo_vec_i.valid)
  `VN_ASSERT(adapt_write_with_update, bfly_wr_valid_o |-> bfly_inc_valid_o)

endmodule
