`include "vn_assert.svh"

module vn_resampler
  import vn_eq_pkg::*;
(
    input logic clk_i,
    // the checks sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear_i,

    input logic                           rec_start_i,
    // only the ratio, the timing fields and the phase-search size are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input vn_rec_cfg_t                    rec_cfg_i,
    input vn_blk_cfg_t                    blk_pend_i,
    input vn_blk_cfg_t                    blk_act_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [BLOCK_LOG2_W-1:0] block_log2_i,

    input  vn_grp_t                   grp_i,
    output logic    [GRP_COUNT_W-1:0] samp_credit_ret_o,

    output logic                ocred_ret_valid_o,
    output logic [CREDIT_W-1:0] ocred_ret_o,
    output logic [         5:0] s_min_o,
    output logic                s_min_valid_o,

    input  logic              commit_req_i,
    output logic              commit_launch_o,
    output logic [VIDX_W-1:0] commit_vidx_o,

    output vn_vec_rs_t vec_o,

    output logic [RATIO_W-1:0] timing_step_o,
    output logic [RATIO_W-1:0] timing_integ_o,
    output logic [RATIO_W-1:0] timing_rate_o,

    output vn_rs_tones_t tones_o
);

  localparam int unsigned FLUSH_VECTORS = 11;
  localparam int unsigned WINDOW = 32;
  localparam int unsigned MU_W = 12;
  localparam int unsigned POS_W = RATIO_FRAC + 6;
  localparam int unsigned OCC_W = $clog2(RS_BUF_SAMPLES + 1);
  localparam int unsigned FARROW_STAGES = 9;

  typedef enum logic [1:0] {
    REC_IDLE,
    REC_DATA,
    REC_FLUSH
  } rec_state_e;

  rec_state_e              state_q;
  logic       [       3:0] flush_left_q;
  logic       [VIDX_W-1:0] vidx_q;
  logic                    issued_q;

  logic                    restart;

  assign restart = clear_i || rec_start_i;

  // buffer
  logic                                   buf_read;
  logic        [   OCC_W-1:0]             buf_retire;
  logic        [   OCC_W-1:0]             occupancy;
  logic                                   in_ended;
  logic                                   in_error;
  vn_rs_samp_t [NUM_TRIB-1:0][WINDOW-1:0] window;
  vn_rs_samp_t [NUM_TRIB-1:0]             head;
  logic        [         2:0]             skip;

  vn_rs_buffer #(
      .DEPTH (RS_BUF_SAMPLES),
      .WINDOW(WINDOW)
  ) u_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (restart),
      .grp_i      (grp_i),
      .read_i     (buf_read),
      .skip_i     (skip),
      .retire_i   (buf_retire),
      .occupancy_o(occupancy),
      .ended_o    (in_ended),
      .error_o    (in_error),
      .window_o   (window),
      .head_o     (head)
  );

  // nco
  logic                  nco_ready;
  logic                  nco_advance;
  logic [           5:0] s_min;
  logic [   RATIO_W-1:0] step_rec;
  logic [   RATIO_W+1:0] step7_rec;
  logic [   RATIO_W-1:0] step_low;
  logic [   RATIO_W-1:0] step;
  logic [RATIO_FRAC-1:0] phase;
  logic [           5:0] stride;
  logic [           5:0] need;
  logic [          15:0] start_clamp;
  logic                  loop_push;
  logic [   RATIO_W-1:0] loop_step;
  logic [   RATIO_W+1:0] loop_step7;
  logic                  start_closed;
  logic                  start_closed_q;

  assign start_clamp = blk_act_i.timing_closed ? blk_act_i.timing_clamp : '0;

  vn_rs_nco #(
      .POS_W(POS_W)
  ) u_nco (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .start_i      (rec_start_i && !clear_i),
      .ratio_i      (rec_cfg_i.ratio),
      .start_clamp_i(start_clamp),
      .half_i       (start_closed),
      .advance_i    (nco_advance),
      .loop_push_i  (loop_push),
      .loop_step_i  (loop_step),
      .loop_step7_i (loop_step7),
      .ready_o      (nco_ready),
      .s_min_o      (s_min),
      .step_rec_o   (step_rec),
      .step7_rec_o  (step7_rec),
      .step_low_o   (step_low),
      .step_o       (step),
      .phase_o      (phase),
      .stride_o     (stride),
      .need_o       (need),
      .skip_o       (skip)
  );

  // issue
  logic                    half_rate;
  logic                    rate_ok;
  logic                    issue_data;
  logic                    issue_flush;
  logic                    last;
  logic [       OCC_W-1:0] retire;
  logic                    commit_block;
  logic                    commit_hold_q;
  logic                    commit_place;
  logic [BLOCK_LOG2_W-1:0] commit_log2_q;

  assign half_rate   = (blk_act_i.bps_phases == BPS_PHASES_64) ||
                       (blk_pend_i.bps_phases == BPS_PHASES_64);
  assign rate_ok = !(half_rate && issued_q);

  // need counts the first sample of the next vector as well, so a vector issued before the
  // input ends is never the last one and the end mark always lands on real data
  assign issue_data  = (state_q == REC_DATA) && nco_ready && rate_ok &&
                       (in_ended || occupancy >= OCC_W'(need));
  assign issue_flush = (state_q == REC_FLUSH) && rate_ok;
  assign last = in_ended && occupancy <= OCC_W'(stride);
  assign retire = last ? occupancy : OCC_W'(stride);

  assign buf_read = issue_data && !restart;
  assign buf_retire = retire;
  assign nco_advance = issue_data && !last && !clear_i;

  assign commit_block = (vidx_q & ((VIDX_W'(1) << block_log2_i) - VIDX_W'(1))) == '0;
  assign commit_place = issue_data && commit_req_i && !commit_hold_q && commit_block;

  // loop closed in the copy of vector 0, the pending set when it carries the marker
  assign start_closed = (commit_req_i && !commit_hold_q) ?
      blk_pend_i.timing_closed :
      blk_act_i.timing_closed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= REC_IDLE;
      flush_left_q   <= '0;
      vidx_q         <= '0;
      issued_q       <= 1'b0;
      start_closed_q <= 1'b0;
    end else if (clear_i) begin
      state_q        <= REC_IDLE;
      flush_left_q   <= '0;
      vidx_q         <= '0;
      issued_q       <= 1'b0;
      start_closed_q <= 1'b0;
    end else if (rec_start_i) begin
      state_q        <= REC_DATA;
      flush_left_q   <= '0;
      vidx_q         <= '0;
      issued_q       <= 1'b0;
    end else begin
      issued_q <= issue_data || issue_flush;
      if (issue_data) begin
        vidx_q <= vidx_q + VIDX_W'(1);
        if (vidx_q == '0) begin
          start_closed_q <= start_closed;
        end
        if (last) begin
          state_q      <= REC_FLUSH;
          flush_left_q <= 4'(FLUSH_VECTORS);
        end
      end
      if (issue_flush) begin
        flush_left_q <= flush_left_q - 4'd1;
        if (flush_left_q == 4'd1) begin
          state_q <= REC_IDLE;
        end
      end
    end
  end

  // commit markers
  // the request stays high for a few clocks after the launch, so hold off until it drops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_hold_q   <= 1'b0;
      commit_launch_o <= 1'b0;
      commit_vidx_o   <= '0;
      commit_log2_q   <= '0;
    end else if (clear_i) begin
      commit_hold_q   <= 1'b0;
      commit_launch_o <= 1'b0;
      commit_vidx_o   <= '0;
      commit_log2_q   <= '0;
    end else begin
      commit_launch_o <= commit_place;
      if (commit_place) begin
        commit_hold_q <= 1'b1;
        commit_vidx_o <= vidx_q;
        commit_log2_q <= block_log2_i;
      end else if (!commit_req_i) begin
        commit_hold_q <= 1'b0;
      end
    end
  end

  // output credits
  logic s_min_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_min_valid_q     <= 1'b0;
      ocred_ret_valid_o <= 1'b0;
      ocred_ret_o       <= '0;
    end else if (clear_i) begin
      s_min_valid_q     <= 1'b0;
      ocred_ret_valid_o <= 1'b0;
      ocred_ret_o       <= '0;
    end else begin
      if (rec_start_i) begin
        s_min_valid_q <= 1'b1;
      end else if (issue_flush && flush_left_q == 4'd1) begin
        s_min_valid_q <= 1'b0;
      end
      ocred_ret_valid_o <= issue_data;
      if (issue_data) begin
        ocred_ret_o <= CREDIT_W'(retire) - CREDIT_W'(s_min);
      end
    end
  end

  assign s_min_o       = s_min;
  assign s_min_valid_o = s_min_valid_q;

  // sample credits
  logic [OCC_W-1:0] credit_pending_q;
  logic [OCC_W-1:0] credit_total;
  logic [OCC_W-1:0] credit_now;

  assign credit_total = credit_pending_q + (issue_data ? retire : '0);
  assign credit_now   = (credit_total > OCC_W'(GRP_SAMPLES)) ? OCC_W'(GRP_SAMPLES) : credit_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_pending_q  <= '0;
      samp_credit_ret_o <= '0;
    end else if (clear_i) begin
      credit_pending_q  <= '0;
      samp_credit_ret_o <= '0;
    end else begin
      credit_pending_q  <= credit_total - credit_now;
      samp_credit_ret_o <= GRP_COUNT_W'(credit_now);
    end
  end

  // pipeline: issue, window, tap select, interpolators
  typedef struct packed {
    vn_side_t              side;
    logic                  ended;
    logic                  lead;
    logic [RATIO_FRAC-1:0] phase;
    logic [RATIO_W-1:0]    step;
    logic [OCC_W-1:0]      occupancy;
    logic [5:0]            stride;
  } issue_t;

  // occupancy and stride as seen from the window, which a skip moves
  logic [OCC_W-1:0] window_occupancy;

  assign window_occupancy = (occupancy > OCC_W'(skip)) ? occupancy - OCC_W'(skip) : '0;

  logic   issue_valid_q;
  issue_t issue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
    end else if (clear_i) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= issue_data || issue_flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_data || issue_flush) begin
      issue_q.side        <= '0;
      issue_q.side.sor    <= issue_data && vidx_q == '0;
      issue_q.side.eor    <= issue_data && last;
      issue_q.side.err    <= issue_data && last && in_error;
      issue_q.side.commit <= commit_place;
      issue_q.side.flush  <= issue_flush;
      issue_q.side.nvalid <= NVALID_W'(VEC_SAMPLES);
      issue_q.ended       <= in_ended;
      issue_q.lead        <= issue_data && skip != '0;
      issue_q.phase       <= phase;
      issue_q.step        <= step;
      issue_q.occupancy   <= window_occupancy;
      issue_q.stride      <= stride - 6'(skip);
    end
  end

  // output positions relative to the vector start
  typedef logic [VEC_SAMPLES-1:0][POS_W-1:0] offsets_t;

  typedef struct packed {
    vn_side_t         side;
    logic             ended;
    logic             lead;
    logic [OCC_W-1:0] occupancy;
    logic [5:0]       stride;
  } place_t;

  logic     place_valid_q;
  place_t   place_q;
  offsets_t offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_valid_q <= 1'b0;
    end else if (clear_i) begin
      place_valid_q <= 1'b0;
    end else begin
      place_valid_q <= issue_valid_q;
    end
  end

  logic [POS_W-1:0] issue_phase;
  logic [POS_W-1:0] issue_step;

  assign issue_phase = POS_W'(issue_q.phase);
  assign issue_step  = POS_W'(issue_q.step);

  always_ff @(posedge clk_i) begin
    if (issue_valid_q) begin
      place_q.side      <= issue_q.side;
      place_q.ended     <= issue_q.ended;
      place_q.lead      <= issue_q.lead;
      place_q.occupancy <= issue_q.occupancy;
      place_q.stride    <= issue_q.stride;
      offset_q[0]       <= issue_phase;
      offset_q[1]       <= issue_phase + issue_step;
      offset_q[2]       <= issue_phase + (issue_step << 1);
      offset_q[3]       <= issue_phase + (issue_step << 1) + issue_step;
      offset_q[4]       <= issue_phase + (issue_step << 2);
      offset_q[5]       <= issue_phase + (issue_step << 2) + issue_step;
      offset_q[6]       <= issue_phase + (issue_step << 2) + (issue_step << 1);
      offset_q[7]       <= issue_phase + (issue_step << 3) - issue_step;
    end
  end

  // window past the record end reads as zero, index -1 is the held sample
  vn_rs_samp_t [   NUM_TRIB-1:0][WINDOW-1:0] window_masked;
  vn_rs_samp_t [   NUM_TRIB-1:0]             tail_q;
  logic        [VEC_SAMPLES-1:0]             slot_valid;

  always_comb begin
    for (int k = 0; k < NUM_TRIB; k++) begin
      for (int i = 0; i < WINDOW; i++) begin
        if (place_q.ended && OCC_W'(i) >= place_q.occupancy) begin
          window_masked[k][i] = '0;
        end else begin
          window_masked[k][i] = window[k][i];
        end
      end
    end
    for (int s = 0; s < VEC_SAMPLES; s++) begin
      slot_valid[s] = !place_q.side.flush &&
                      (!place_q.side.eor ||
                       OCC_W'(offset_q[s][RATIO_FRAC+:6]) < place_q.occupancy);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else if (clear_i) begin
      tail_q <= '0;
    end else if (place_valid_q && !place_q.side.flush) begin
      for (int k = 0; k < NUM_TRIB; k++) begin
        tail_q[k] <= window_masked[k][5'(place_q.stride-6'd1)];
      end
    end
  end

  // sample ahead of the window: zero at the record start unless the window was skipped in
  vn_rs_samp_t [NUM_TRIB-1:0] first_tail;

  always_comb begin
    if (!place_q.side.sor) begin
      first_tail = tail_q;
    end else if (place_q.lead) begin
      first_tail = head;
    end else begin
      first_tail = '0;
    end
  end

  // four taps per output, over the span of indices each slot can reach
  typedef vn_rs_samp_t [NUM_TRIB-1:0][VEC_SAMPLES-1:0][3:0] taps_t;

  logic                                 select_valid_q;
  vn_side_t                             select_side_q;
  taps_t                                taps_q;
  logic     [VEC_SAMPLES-1:0][MU_W-1:0] mu_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_valid_q <= 1'b0;
    end else if (clear_i) begin
      select_valid_q <= 1'b0;
    end else begin
      select_valid_q <= place_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (place_valid_q) begin
      select_side_q <= place_q.side;
      if (place_q.side.eor) begin
        select_side_q.nvalid <= NVALID_W'($countones(slot_valid));
      end
      if (place_q.side.flush) begin
        select_side_q.nvalid <= '0;
      end
      for (int s = 0; s < VEC_SAMPLES; s++) begin
        logic [5:0] base;
        base = offset_q[s][RATIO_FRAC+:6];
        mu_q[s] <= slot_valid[s] ? offset_q[s][RATIO_FRAC-1-:MU_W] : '0;
        for (int k = 0; k < NUM_TRIB; k++) begin
          for (int t = 0; t < 4; t++) begin
            vn_rs_samp_t picked;
            picked = '0;
            for (int c = (5 * s) / 8; c <= 4 * s; c++) begin
              if (base == 6'(c)) begin
                if (c + t == 0) begin
                  picked = first_tail[k];
                end else begin
                  picked = window_masked[k][c+t-1];
                end
              end
            end
            taps_q[k][s][t] <= slot_valid[s] ? picked : '0;
          end
        end
      end
    end
  end

  // interpolators
  logic        [NUM_TRIB-1:0][VEC_SAMPLES-1:0] farrow_valid;
  vn_rs_samp_t [NUM_TRIB-1:0][VEC_SAMPLES-1:0] farrow_samp;

  for (genvar k = 0; k < NUM_TRIB; k++) begin : g_trib
    for (genvar s = 0; s < VEC_SAMPLES; s++) begin : g_slot
      vn_farrow #(
          .MU_W(MU_W)
      ) u_farrow (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .clear_i(clear_i),
          .valid_i(select_valid_q),
          .tap_i  (taps_q[k][s]),
          .mu_i   (mu_q[s]),
          .valid_o(farrow_valid[k][s]),
          .samp_o (farrow_samp[k][s])
      );
    end
  end

  // sideband delay matching the interpolators
  logic     [FARROW_STAGES-1:0] side_valid_q;
  vn_side_t                     side_q       [FARROW_STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q <= '0;
    end else if (clear_i) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[FARROW_STAGES-2:0], select_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_valid_q) begin
      side_q[0] <= select_side_q;
    end
    for (int d = 1; d < FARROW_STAGES; d++) begin
      if (side_valid_q[d-1]) begin
        side_q[d] <= side_q[d-1];
      end
    end
  end

  assign vec_o.valid = side_valid_q[FARROW_STAGES-1];
  assign vec_o.side  = side_q[FARROW_STAGES-1];
  assign vec_o.samp  = farrow_samp;

  // timing loop: tones, pull-in and tracking detector, loop filter
  logic                                 tones_used;
  logic                                 pull_valid;
  logic                                 pull_sor;
  logic                                 pull_commit;
  vn_rs_pkg::vn_rs_loop_e               pull_mode;
  logic signed            [       15:0] pull_phase;
  logic signed            [       15:0] pull_target;
  logic signed            [RATIO_W-1:0] pull_load;
  logic signed            [RATIO_W-1:0] pull_provisional;
  logic signed            [RATIO_W-1:0] pull_rate;

  vn_ted u_ted (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(restart),
      .vec_i  (vec_o),
      .tones_o(tones_o),
      .used_o (tones_used)
  );

  vn_ted_pull u_pull (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (restart),
      .blk_pend_i   (blk_pend_i),
      .blk_act_i    (blk_act_i),
      .step_rec_i   (step_rec),
      .closed_i     (start_closed_q),
      .tones_i      (tones_o),
      .used_i       (tones_used),
      .valid_o      (pull_valid),
      .sor_o        (pull_sor),
      .commit_o     (pull_commit),
      .mode_o       (pull_mode),
      .phase_o      (pull_phase),
      .target_o     (pull_target),
      .load_o       (pull_load),
      .provisional_o(pull_provisional),
      .rate_o       (pull_rate)
  );

  assign timing_rate_o = pull_rate;

  vn_rs_loop u_loop (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (restart),
      .blk_pend_i   (blk_pend_i),
      .blk_act_i    (blk_act_i),
      .step_rec_i   (step_rec),
      .step7_rec_i  (step7_rec),
      .step_low_i   (step_low),
      .valid_i      (pull_valid),
      .sor_i        (pull_sor),
      .commit_i     (pull_commit),
      .mode_i       (pull_mode),
      .phase_i      (pull_phase),
      .target_i     (pull_target),
      .load_i       (pull_load),
      .provisional_i(pull_provisional),
      .push_o       (loop_push),
      .step_o       (loop_step),
      .step7_o      (loop_step7),
      .integ_o      (timing_integ_o)
  );

  // step of the vector issued last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_step_o <= '0;
    end else if (clear_i) begin
      timing_step_o <= '0;
    end else if (rec_start_i) begin
      if (rec_cfg_i.ratio < RATIO_W'(32'h0A00_0000)) begin
        timing_step_o <= RATIO_W'(32'h0A00_0000);
      end else if (rec_cfg_i.ratio > RATIO_W'(32'h4000_0000)) begin
        timing_step_o <= RATIO_W'(32'h4000_0000);
      end else begin
        timing_step_o <= rec_cfg_i.ratio;
      end
    end else if (issue_data) begin
      timing_step_o <= step;
    end
  end

  // checks
  `VN_ASSERT(rs_start_idle, rec_start_i |-> state_q == REC_IDLE)
  `VN_ASSERT(rs_group_in_record, grp_i.valid |-> state_q == REC_DATA && !in_ended)
  `VN_ASSERT(rs_issue_one, !(issue_data && issue_flush))
  `VN_ASSERT(rs_half_rate, half_rate && issued_q |-> !issue_data && !issue_flush)
  `VN_ASSERT(rs_retire_min, issue_data && !last |-> retire >= OCC_W'(s_min))
  `VN_ASSERT(rs_empty_only_first, issue_data && last && occupancy == '0 |-> vidx_q == '0)
  `VN_ASSERT(rs_skip_first, issue_data && skip != '0 |-> vidx_q == '0 && state_q == REC_DATA)
  `VN_ASSERT(rs_credit_pending_max, credit_pending_q <= OCC_W'(RS_BUF_SAMPLES))
  `VN_ASSERT(
      rs_slot_prefix,
      place_valid_q && place_q.side.eor |-> (slot_valid & (slot_valid + VEC_SAMPLES'(1))) == '0)
  `VN_ASSERT(rs_farrow_aligned, farrow_valid == {(NUM_TRIB * VEC_SAMPLES) {vec_o.valid}})
  `VN_ASSERT(
      rs_flush_side,
      vec_o.valid && vec_o.side.flush |-> !vec_o.side.sor && !vec_o.side.eor && !vec_o.side.commit && !vec_o.side.err && vec_o.side.nvalid == '0 && vec_o.samp == '0)
  `VN_ASSERT(
      rs_data_nvalid,
      vec_o.valid && !vec_o.side.flush && !vec_o.side.eor |-> vec_o.side.nvalid == NVALID_W'(VEC_SAMPLES))
  `VN_ASSERT(rs_no_leadin, vec_o.valid |-> !vec_o.side.leadin)
  `VN_ASSERT(rs_err_on_eor, vec_o.valid && vec_o.side.err |-> vec_o.side.eor)
  `VN_ASSERT(
      rs_commit_block,
      commit_launch_o |-> (commit_vidx_o & ((VIDX_W'(1) << commit_log2_q) - VIDX_W'(1))) == '0)
  `VN_ASSERT(rs_tap_base_range,
             place_valid_q |-> offset_q[VEC_SAMPLES-1][RATIO_FRAC+:6] <= 6'(4 * (VEC_SAMPLES - 1)))
  `VN_ASSERT_KNOWN(rs_vec_valid_known, vec_o.valid)
  `VN_ASSERT_KNOWN(rs_vec_side_known, vec_o.valid ? vec_o.side : '0)
  `VN_ASSERT_KNOWN(rs_credit_known, {samp_credit_ret_o, ocred_ret_valid_o, s_min_valid_o,
                                     commit_launch_o})
  `VN_COVER(rs_cover_empty, vec_o.valid && vec_o.side.eor && vec_o.side.nvalid == '0)
  `VN_COVER(rs_cover_sor_eor, vec_o.valid && vec_o.side.sor && vec_o.side.eor)
  `VN_COVER(rs_cover_err, vec_o.valid && vec_o.side.err)
  `VN_COVER(rs_cover_half_rate, half_rate && issue_data)
  `VN_COVER(rs_cover_commit_sor, vec_o.valid && vec_o.side.commit && vec_o.side.sor)
  `VN_COVER(rs_cover_half_start, issue_data && skip != '0)

endmodule
