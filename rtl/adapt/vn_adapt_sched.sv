`include "vn_assert.svh"

module vn_adapt_sched
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
(
    input logic        clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic        clear_i,
    // only coef_load and the mode of the pending set are read
    // verilator lint_off UNUSEDSIGNAL
    input vn_blk_cfg_t blk_pend_i,
    // verilator lint_on UNUSEDSIGNAL

    // update decided at the interval's last error
    input logic                       upd_valid_i,
    input logic          [VIDX_W-1:0] upd_vidx_i,
    // the shifts are not used here
    // verilator lint_off UNUSEDSIGNAL
    input vn_adapt_dec_t              upd_i,
    // verilator lint_on UNUSEDSIGNAL

    // controller decision of that update, a few clocks later, or of a short update alone
    input logic              acq_valid_i,
    input logic              acq_restart_i,
    input logic              acq_short_i,
    input logic [VIDX_W-1:0] acq_vidx_i,

    // increments loaded by the gradient engine
    input logic         inc_valid_i,
    input vn_mimo_acc_t mimo_inc_i,

    // vectors accepted by the mimo and by the butterfly, with their record index
    input logic              rs_valid_i,
    input logic              rs_sor_i,
    input logic              rs_commit_i,
    input logic [VIDX_W-1:0] rs_idx_i,
    input logic              bf_valid_i,
    input logic              bf_sor_i,
    input logic              bf_commit_i,
    input logic [VIDX_W-1:0] bf_idx_i,

    input vn_bfly_acc_t bfly_coef_i,

    output logic                                               mimo_inc_valid_o,
    output vn_mimo_acc_t                                       mimo_inc_o,
    output logic                                               bfly_inc_valid_o,
    // Copies of one register, a bit for each tap of each filter, set a clock ahead: the pending
    // update lands on the butterfly's next vector.
    output logic         [BFLY_FILTERS-1:0][BFLY_TAPS_MAX-1:0] bfly_sel_o,
    // Copies for each filter of the tap mask of the pending update: the tap keeps its increment.
    output logic         [BFLY_FILTERS-1:0][BFLY_TAPS_MAX-1:0] bfly_keep_o,
    output logic                                               bfly_wr_valid_o,
    output vn_bfly_acc_t                                       bfly_wr_o,
    output logic                                               mimo_acq_valid_o,
    output logic                                               bfly_acq_valid_o
);

  localparam int unsigned MIMO_LEAD = 1;
  localparam int unsigned BFLY_LEAD = 2;
  localparam logic [VIDX_W-1:0] MIMO_OFFSET = VIDX_W'(ADAPT_D + MIMO_LEAD);
  localparam logic [VIDX_W-1:0] BFLY_OFFSET = VIDX_W'(ADAPT_D + BFLY_LEAD);
  localparam logic [VIDX_W-1:0] MIRROR_OFFSET = VIDX_W'(ADAPT_D - GUARD_LAG + BFLY_LEAD);

  // pending update
  logic              mimo_pend_q;
  logic              bfly_pend_q;
  logic              mirror_pend_q;
  logic              guarded_q;
  logic              mimo_inc_ok_q;
  logic              bfly_inc_ok_q;
  logic              mimo_acq_ok_q;
  logic              bfly_acq_ok_q;
  logic              mimo_acq_q;
  logic              bfly_acq_q;
  logic              restart_q;
  logic [VIDX_W-1:0] mimo_target_q;
  logic [VIDX_W-1:0] bfly_target_q;
  logic [VIDX_W-1:0] mirror_target_q;
  logic              inc_ready_q;

  // latest initializing commit seen by each filter
  logic              mimo_commit_q;
  logic              mimo_commit_auto_q;
  logic [VIDX_W-1:0] mimo_commit_idx_q;
  logic              bfly_commit_q;
  logic              bfly_commit_auto_q;
  logic [VIDX_W-1:0] bfly_commit_idx_q;

  logic              mimo_hit;
  logic              bfly_hit;
  logic              mirror_hit;
  logic              mimo_init;
  logic              bfly_init;
  logic              commit_auto;
  logic              mimo_seen;
  logic              mimo_seen_auto;
  logic [VIDX_W-1:0] mimo_seen_idx;
  logic              bfly_seen;
  logic              bfly_seen_auto;
  logic [VIDX_W-1:0] bfly_seen_idx;
  logic              mimo_void;
  logic              bfly_void;
  logic              mimo_drop;
  logic              bfly_drop;

  // A pending update lands where its target equals the vector's index. The compares are made a
  // clock ahead against the index of the next vector (below), so that the vectors' valid and
  // index reach the strobes through gates alone. Off a start of record the index of a vector is
  // the count of vectors before it in the record.
  logic              mimo_match_q;
  logic              bfly_match_q;
  logic              mirror_match_q;
  logic              mimo_dmatch_q;
  logic              bfly_dmatch_q;

  assign mimo_hit    = mimo_pend_q && rs_valid_i && !rs_sor_i && mimo_match_q;
  assign bfly_hit    = bfly_pend_q && bf_valid_i && !bf_sor_i && bfly_match_q;
  assign mirror_hit  = mirror_pend_q && bf_valid_i && !bf_sor_i && mirror_match_q;
  assign commit_auto = blk_pend_i.adapt_mode == ADAPT_AUTO;
  assign mimo_init   = rs_valid_i && !rs_sor_i && rs_commit_i && blk_pend_i.coef_load;
  assign bfly_init   = bf_valid_i && !bf_sor_i && bf_commit_i && blk_pend_i.coef_load;

  // The butterfly takes an update one input vector after the commit vector when it lands on the
  // output vector just before the commit, so the commit leaves that one alone.
  logic bfly_before;

  assign bfly_before    = bf_idx_i + 1'b1 == bfly_target_q;

  // An initializing commit at a filter input in the clock of a strobe counts as passed, because
  // the commit registers take it only at the end of that clock.
  assign mimo_seen      = mimo_init || mimo_commit_q;
  assign mimo_seen_auto = mimo_init ? commit_auto : mimo_commit_auto_q;
  assign mimo_seen_idx  = mimo_init ? rs_idx_i : mimo_commit_idx_q;
  assign bfly_seen      = bfly_init || bfly_commit_q;
  assign bfly_seen_auto = bfly_init ? commit_auto : bfly_commit_auto_q;
  assign bfly_seen_idx  = bfly_init ? bf_idx_i : bfly_commit_idx_q;

  // an update formed before an initializing commit that the filter has passed
  assign mimo_void      = mimo_seen && upd_vidx_i < mimo_seen_idx;
  assign bfly_void      = bfly_seen && upd_vidx_i < bfly_seen_idx;
  assign mimo_drop      = mimo_void && mimo_seen_auto;
  assign bfly_drop      = bfly_void && bfly_seen_auto;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mimo_pend_q        <= 1'b0;
      mirror_pend_q      <= 1'b0;
      guarded_q          <= 1'b0;
      mimo_inc_ok_q      <= 1'b0;
      mimo_acq_ok_q      <= 1'b0;
      bfly_acq_ok_q      <= 1'b0;
      mimo_acq_q         <= 1'b0;
      bfly_acq_q         <= 1'b0;
      restart_q          <= 1'b0;
      inc_ready_q        <= 1'b0;
      mimo_commit_q      <= 1'b0;
      mimo_commit_auto_q <= 1'b0;
      mimo_commit_idx_q  <= '0;
      bfly_commit_q      <= 1'b0;
      bfly_commit_auto_q <= 1'b0;
      bfly_commit_idx_q  <= '0;
    end else if (clear_i) begin
      mimo_pend_q        <= 1'b0;
      mirror_pend_q      <= 1'b0;
      guarded_q          <= 1'b0;
      mimo_inc_ok_q      <= 1'b0;
      mimo_acq_ok_q      <= 1'b0;
      bfly_acq_ok_q      <= 1'b0;
      mimo_acq_q         <= 1'b0;
      bfly_acq_q         <= 1'b0;
      restart_q          <= 1'b0;
      inc_ready_q        <= 1'b0;
      mimo_commit_q      <= 1'b0;
      mimo_commit_auto_q <= 1'b0;
      mimo_commit_idx_q  <= '0;
      bfly_commit_q      <= 1'b0;
      bfly_commit_auto_q <= 1'b0;
      bfly_commit_idx_q  <= '0;
    end else begin
      // mimo side
      if (rs_valid_i && rs_sor_i) begin
        mimo_pend_q   <= 1'b0;
        mimo_commit_q <= 1'b0;
        mimo_acq_q    <= 1'b0;
      end else begin
        if (upd_valid_i) begin
          mimo_pend_q <= 1'b1;
          mimo_inc_ok_q <= !upd_i.mimo_frozen && !upd_i.empty && !mimo_drop;
          mimo_acq_ok_q <= !mimo_void;
          mimo_acq_q <= 1'b0;
        end else if (mimo_hit) begin
          mimo_pend_q <= 1'b0;
          mimo_acq_q  <= 1'b0;
        end else if (mimo_init && mimo_pend_q) begin
          mimo_acq_ok_q <= 1'b0;
          mimo_acq_q    <= 1'b0;
          if (commit_auto) mimo_inc_ok_q <= 1'b0;
        end else if (acq_valid_i && !acq_short_i) begin
          mimo_acq_q <= mimo_acq_ok_q && mimo_pend_q;
        end
        if (mimo_init) begin
          mimo_commit_q      <= 1'b1;
          mimo_commit_auto_q <= commit_auto;
          mimo_commit_idx_q  <= rs_idx_i;
        end
      end

      // butterfly side, with the guard mirror
      if (bf_valid_i && bf_sor_i) begin
        mirror_pend_q <= 1'b0;
        bfly_commit_q <= 1'b0;
        bfly_acq_q    <= 1'b0;
      end else begin
        if (upd_valid_i) begin
          mirror_pend_q <= upd_i.guarded && !upd_i.empty && !bfly_drop;
          bfly_acq_ok_q <= !bfly_void;
          bfly_acq_q    <= 1'b0;
          restart_q     <= 1'b0;
        end else begin
          if (bfly_hit) begin
            bfly_acq_q <= 1'b0;
          end else if (bfly_init && bfly_pend_q && !bfly_before) begin
            bfly_acq_ok_q <= 1'b0;
            bfly_acq_q    <= 1'b0;
          end else if (acq_valid_i && !acq_short_i) begin
            bfly_acq_q <= bfly_acq_ok_q && bfly_pend_q;
            restart_q  <= acq_restart_i;
          end
          if (mirror_hit) mirror_pend_q <= 1'b0;
        end
        if (bfly_init) begin
          bfly_commit_q      <= 1'b1;
          bfly_commit_auto_q <= commit_auto;
          bfly_commit_idx_q  <= bf_idx_i;
        end
      end

      if (upd_valid_i) guarded_q <= upd_i.guarded;

      if (upd_valid_i) inc_ready_q <= 1'b0;
      else if (inc_valid_i) inc_ready_q <= 1'b1;
    end
  end

  logic [VIDX_W-1:0] mimo_target_d;
  logic [VIDX_W-1:0] mirror_target_d;

  assign mimo_target_d   = upd_valid_i ? upd_vidx_i + MIMO_OFFSET : mimo_target_q;
  assign mirror_target_d = upd_valid_i ? upd_vidx_i + MIRROR_OFFSET : mirror_target_q;

  // The butterfly's pending update in next-state form, so that its select towards the wide write
  // multiplexers of the parent can be a register: bfly_sel_q holds whether the pending update
  // lands on the vector that the butterfly takes next, as bf_next_q counts them. The parent's
  // multiplexers spread over its whole width, so the register has a copy for each tap of each
  // filter, which synthesis keeps apart (keep) and layout places beside that tap's multiplexers.
  logic                                       bfly_pend_d;
  logic                                       bfly_inc_ok_d;
  logic [      VIDX_W-1:0]                    bfly_target_d;
  logic [      VIDX_W-1:0]                    bf_next_q;
  logic [      VIDX_W-1:0]                    bf_next_d;
  logic [      VIDX_W-1:0]                    rs_next_q;
  logic [      VIDX_W-1:0]                    rs_next_d;
  logic                                       bfly_match_d;
  (* keep *)logic [BFLY_FILTERS-1:0][BFLY_TAPS_MAX-1:0] bfly_sel_q;

  always_comb begin
    bfly_pend_d   = bfly_pend_q;
    bfly_inc_ok_d = bfly_inc_ok_q;
    if (clear_i) begin
      bfly_pend_d   = 1'b0;
      bfly_inc_ok_d = 1'b0;
    end else if (bf_valid_i && bf_sor_i) begin
      bfly_pend_d = 1'b0;
    end else if (upd_valid_i) begin
      bfly_pend_d   = 1'b1;
      bfly_inc_ok_d = !upd_i.empty && !bfly_drop;
    end else if (bfly_hit) begin
      bfly_pend_d = 1'b0;
    end else if (bfly_init && bfly_pend_q && !bfly_before && commit_auto) begin
      bfly_inc_ok_d = 1'b0;
    end
  end

  assign bfly_target_d = upd_valid_i ? upd_vidx_i + BFLY_OFFSET : bfly_target_q;
  assign bf_next_d     = clear_i ? '0 : (bf_valid_i ? bf_idx_i + 1'b1 : bf_next_q);
  assign rs_next_d     = clear_i ? '0 : (rs_valid_i ? rs_idx_i + 1'b1 : rs_next_q);
  assign bfly_match_d  = bfly_target_d == bf_next_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bfly_pend_q   <= 1'b0;
      bfly_inc_ok_q <= 1'b0;
      bf_next_q     <= '0;
      rs_next_q     <= '0;
      bfly_sel_q    <= '0;
    end else begin
      bfly_pend_q   <= bfly_pend_d;
      bfly_inc_ok_q <= bfly_inc_ok_d;
      bf_next_q     <= bf_next_d;
      rs_next_q     <= rs_next_d;
      bfly_sel_q    <= {BFLY_FILTERS * BFLY_TAPS_MAX{bfly_pend_d && bfly_inc_ok_d && bfly_match_d}};
    end
  end

  always_ff @(posedge clk_i) begin
    mimo_target_q   <= mimo_target_d;
    bfly_target_q   <= bfly_target_d;
    mirror_target_q <= mirror_target_d;
  end

  assign mimo_inc_valid_o = mimo_hit && mimo_inc_ok_q;
  assign bfly_inc_valid_o = bfly_hit && bfly_inc_ok_q;
  assign bfly_sel_o       = bfly_sel_q;
  assign bfly_wr_valid_o  = bfly_hit && bfly_inc_ok_q && guarded_q && !(bfly_acq_q && restart_q);
  // Decisions of short updates travel on their own, because the increments have already left
  // through the short loop. An initializing commit before the decision's vector drops it.
  logic              mimo_dpend_q;
  logic              bfly_dpend_q;
  logic [VIDX_W-1:0] mimo_dtarget_q;
  logic [VIDX_W-1:0] bfly_dtarget_q;
  logic              mimo_dhit;
  logic              bfly_dhit;
  logic              short_acq;
  logic [VIDX_W-1:0] short_vidx;
  logic              mimo_dvoid;
  logic              bfly_dvoid;

  assign short_acq  = acq_valid_i && acq_short_i;
  assign short_vidx = acq_vidx_i - VIDX_W'(ADAPT_D);

  // a commit that a filter has passed since the update's last vector drops the decision there
  assign mimo_dvoid = mimo_seen && short_vidx < mimo_seen_idx;
  assign bfly_dvoid = bfly_seen && short_vidx < bfly_seen_idx;

  assign mimo_dhit  = mimo_dpend_q && rs_valid_i && !rs_sor_i && mimo_dmatch_q;
  assign bfly_dhit  = bfly_dpend_q && bf_valid_i && !bf_sor_i && bfly_dmatch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mimo_dpend_q <= 1'b0;
      bfly_dpend_q <= 1'b0;
    end else if (clear_i) begin
      mimo_dpend_q <= 1'b0;
      bfly_dpend_q <= 1'b0;
    end else begin
      if (short_acq) mimo_dpend_q <= !mimo_dvoid;
      else if (mimo_dhit || (rs_valid_i && (rs_sor_i || mimo_init))) mimo_dpend_q <= 1'b0;
      if (short_acq) bfly_dpend_q <= !bfly_dvoid;
      else if (bfly_dhit || (bf_valid_i && bf_sor_i)) bfly_dpend_q <= 1'b0;
      else if (bfly_init && bf_idx_i + 1'b1 != bfly_dtarget_q) bfly_dpend_q <= 1'b0;
    end
  end

  logic [VIDX_W-1:0] mimo_dtarget_d;
  logic [VIDX_W-1:0] bfly_dtarget_d;

  assign mimo_dtarget_d = short_acq ? acq_vidx_i + VIDX_W'(MIMO_LEAD) : mimo_dtarget_q;
  assign bfly_dtarget_d = short_acq ? acq_vidx_i + VIDX_W'(BFLY_LEAD) : bfly_dtarget_q;

  always_ff @(posedge clk_i) begin
    mimo_dtarget_q <= mimo_dtarget_d;
    bfly_dtarget_q <= bfly_dtarget_d;
  end

  // targets against the index of the next vector of each filter, a clock ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mimo_match_q   <= 1'b0;
      bfly_match_q   <= 1'b0;
      mirror_match_q <= 1'b0;
      mimo_dmatch_q  <= 1'b0;
      bfly_dmatch_q  <= 1'b0;
    end else begin
      mimo_match_q   <= mimo_target_d == rs_next_d;
      bfly_match_q   <= bfly_match_d;
      mirror_match_q <= mirror_target_d == bf_next_d;
      mimo_dmatch_q  <= mimo_dtarget_d == rs_next_d;
      bfly_dmatch_q  <= bfly_dtarget_d == bf_next_d;
    end
  end

  assign mimo_acq_valid_o = (mimo_hit && mimo_acq_q) || mimo_dhit;
  assign bfly_acq_valid_o = (bfly_hit && bfly_acq_q) || bfly_dhit;

  // increment masks of the automatic mode, from the stage at the interval's last vector
  typedef struct packed {
    logic                   bfly_narrow;
    logic                   mimo_narrow;
    logic                   mimo_dd;
    logic [BFLY_TAPS_W-1:0] bfly_taps;
    logic [MIMO_TAPS_W-1:0] mimo_taps;
    logic                   acq_cross;
    logic                   dd_cross;
  } vn_mask_t;

  vn_mask_t mask_q;
  vn_mask_t mask_d;

  assign mask_d = upd_valid_i ?
      '{
          bfly_narrow: upd_i.auto_mode && upd_i.stage != STAGE_DD,
          mimo_narrow: upd_i.auto_mode && upd_i.stage != STAGE_DD,
          mimo_dd: upd_i.auto_mode && upd_i.stage == STAGE_DD,
          bfly_taps: upd_i.acq_bfly_taps,
          mimo_taps: upd_i.acq_mimo_taps,
          acq_cross: upd_i.acq_mimo_cross,
          dd_cross: upd_i.mimo_dd_cross
      }
      : mask_q;

  // the butterfly's mask in the same copies as the select: a tap keeps its increment unless
  // the mask is narrow and the tap lies outside it
  (* keep *) logic [BFLY_FILTERS-1:0][BFLY_TAPS_MAX-1:0] bfly_keep_q;

  always_ff @(posedge clk_i) begin
    mask_q <= mask_d;
    for (int f = 0; f < BFLY_FILTERS; f++) begin
      for (int k = 0; k < BFLY_TAPS_MAX; k++) begin
        bfly_keep_q[f][k] <= !mask_d.bfly_narrow ||
            adapt_tap_kept(k, BFLY_CENTER, 32'(mask_d.bfly_taps));
      end
    end
  end

  always_comb begin
    for (int f = 0; f < MIMO_FILTERS; f++) begin
      for (int k = 0; k < MIMO_TAPS_MAX; k++) begin
        logic same;
        same = (f / NUM_TRIB) / 2 == (f % NUM_TRIB) / 2;
        if (mask_q.mimo_narrow && !((same || mask_q.acq_cross) && adapt_tap_kept(
                k, MIMO_CENTER, 32'(mask_q.mimo_taps)
            ))) begin
          mimo_inc_o[f][k] = '0;
        end else if (mask_q.mimo_dd && !(same || mask_q.dd_cross)) begin
          mimo_inc_o[f][k] = '0;
        end else begin
          mimo_inc_o[f][k] = mimo_inc_i[f][k];
        end
      end
    end
  end

  // the parent applies the mask to the increments of the long loop
  assign bfly_keep_o = bfly_keep_q;

  // mirror of the x filters, read once coef_o shows the vector
  logic mirror_idle;

  vn_adapt_mirror u_mirror (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .hit_i      (mirror_hit),
      .bfly_coef_i(bfly_coef_i),
      .wr_o       (bfly_wr_o),
      .idle_o     (mirror_idle)
  );

`ifndef SYNTHESIS
  // whether the mirror holds a capture taken for the pending update
  logic mirror_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mirror_taken_q <= 1'b0;
    else if (clear_i || upd_valid_i || (bf_valid_i && bf_sor_i)) mirror_taken_q <= 1'b0;
    else if (mirror_hit) mirror_taken_q <= 1'b1;
  end

  `VN_ASSERT(sched_write_from_capture, bfly_wr_valid_o |-> mirror_taken_q && mirror_idle)
`endif

  // the mask copies hold the mask of the pending update
`ifndef SYNTHESIS
  logic [BFLY_FILTERS-1:0][BFLY_TAPS_MAX-1:0] keep_expected;

  always_comb begin
    for (int f = 0; f < BFLY_FILTERS; f++) begin
      for (int k = 0; k < BFLY_TAPS_MAX; k++) begin
        keep_expected[f][k] = !mask_q.bfly_narrow ||
            adapt_tap_kept(k, BFLY_CENTER, 32'(mask_q.bfly_taps));
      end
    end
  end

  `VN_ASSERT(sched_keep_copies, bfly_sel_q[0][0] |-> bfly_keep_q == keep_expected)
`endif

  `VN_ASSERT_KNOWN(sched_mimo_valid_known, mimo_inc_valid_o)
  `VN_ASSERT_KNOWN(sched_bfly_valid_known, bfly_inc_valid_o)
  // the compares made a clock ahead agree with the index of each vector that a pending update meets
  `VN_ASSERT(sched_mimo_match,
             mimo_pend_q && rs_valid_i && !rs_sor_i |-> mimo_match_q == (rs_idx_i == mimo_target_q))
  `VN_ASSERT(sched_bfly_match,
             bfly_pend_q && bf_valid_i && !bf_sor_i |-> bfly_match_q == (bf_idx_i == bfly_target_q))
  `VN_ASSERT(
      sched_mirror_match,
      mirror_pend_q && bf_valid_i && !bf_sor_i |-> mirror_match_q == (bf_idx_i == mirror_target_q))
  `VN_ASSERT(
      sched_mimo_dmatch,
      mimo_dpend_q && rs_valid_i && !rs_sor_i |-> mimo_dmatch_q == (rs_idx_i == mimo_dtarget_q))
  `VN_ASSERT(
      sched_bfly_dmatch,
      bfly_dpend_q && bf_valid_i && !bf_sor_i |-> bfly_dmatch_q == (bf_idx_i == bfly_dtarget_q))
  `VN_ASSERT(sched_one_pending, upd_valid_i |-> !mimo_pend_q && !bfly_pend_q && !mirror_pend_q)
  `VN_ASSERT(sched_mimo_inc_ready, mimo_hit |-> inc_ready_q || inc_valid_i)
  `VN_ASSERT(sched_bfly_inc_ready, bfly_hit |-> inc_ready_q || inc_valid_i)
  `VN_ASSERT(sched_decision_in_time,
             acq_valid_i && !acq_short_i |-> !upd_valid_i && mimo_pend_q && bfly_pend_q)
  `VN_ASSERT(sched_short_decision_room, short_acq |-> !mimo_dpend_q && !bfly_dpend_q)
  `VN_ASSERT(sched_short_decision_alone, mimo_dhit |-> !(mimo_hit && mimo_acq_q))
  `VN_ASSERT(sched_short_decision_alone_bfly, bfly_dhit |-> !(bfly_hit && bfly_acq_q))
  `VN_COVER(sched_short_decision_c, bfly_dhit)
  `VN_ASSERT(sched_mirror_first, bfly_hit && guarded_q |-> !mirror_pend_q && mirror_idle)
  `VN_COVER(sched_guard_write_c, bfly_wr_valid_o)
  `VN_COVER(sched_mimo_apply_c, mimo_inc_valid_o)
  `VN_COVER(sched_restart_c, bfly_acq_valid_o && restart_q)
  `VN_COVER(sched_void_c, upd_valid_i && bfly_void)

endmodule
