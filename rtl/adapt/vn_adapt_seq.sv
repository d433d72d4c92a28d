`include "vn_assert.svh"

module vn_adapt_seq
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
(
    input logic        clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic        clear_i,
    // the adaptation fields are used
    // verilator lint_off UNUSEDSIGNAL
    input vn_blk_cfg_t blk_act_i,
    input vn_blk_cfg_t blk_pend_i,
    // verilator lint_on UNUSEDSIGNAL

    // data vector leaving the phase search
    input logic              vec_valid_i,
    input logic              vec_sor_i,
    input logic              vec_commit_i,
    input logic [VIDX_W-1:0] vec_idx_i,

    // monitor value of the center taps of each 64-vector block parity
    input logic [1:0][DET_W-1:0] det_mag_i,

    // controller decisions and the attempt's blind update count
    input logic                 ctl_valid_i,
    // the strobe, the restart reason and the initial state are not needed here
    // verilator lint_off UNUSEDSIGNAL
    input vn_acq_event_t        ctl_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic          [15:0] ctl_guard_i,
    input logic          [15:0] blind_i,
    // a restart that enters stage 0, the controller's current attempt
    input logic                 ctl_cal_i,
    input logic          [ 2:0] ctl_attempt_i,

    // end of stage 0, from that vector on
    input logic                    cal_end_valid_i,
    input logic       [VIDX_W-1:0] cal_end_vidx_i,

    // decisions for that vector, one clock later
    output logic           valid_o,
    output vn_adapt_mode_e mode_o,
    output logic           aid_o,
    output vn_adapt_dec_t  dec_o,
    output logic           fire_o,

    // update summary for the controller, with valid_o
    output logic          upd_valid_o,
    output vn_adapt_upd_t upd_o,

    // end of stage 0 reached by its vector, one clock ago
    output logic             cal_end_o,

    // record start or initializing commit one clock ago, and the generation after this clock
    output logic             init_o,
    output logic             init_sor_o,
    output logic [GEN_W-1:0] gen_o,

    // host view
    output vn_adapt_mode_e              stat_mode_o,
    output vn_acq_stage_e               stat_stage_o,
    output logic           [       2:0] stat_attempt_o,
    output logic           [VIDX_W-1:0] stat_stage_vidx_o,
    output logic                        stat_guard_o,
    output logic                        stat_singular_o,
    output logic           [      31:0] stat_updates_o,
    output logic           [ DET_W-1:0] stat_det_o
);

  localparam logic [COUNT_W-1:0] K_MIN = COUNT_W'(ADAPT_K_MIN);
  localparam logic [DELAY_W-1:0] D_LONG = DELAY_W'(ADAPT_D);
  localparam int unsigned QUEUE = 2;
  // restart points, newest first: an initializing commit can void the latest two
  localparam int unsigned POINTS = 3;

  typedef struct packed {
    logic [VIDX_W-1:0] vidx;
    vn_acq_stage_e     stage;
    logic [2:0]        attempt;
    logic              cal_end;
    logic              restart;
    logic [15:0]       guard;
  } vn_pending_t;

  vn_adapt_cfg_t                            cfg_q;
  logic           [COUNT_W-1:0]             count_q;
  logic           [       31:0]             updates_q;
  logic           [       15:0]             guard_q;
  logic                                     singular_q;
  logic           [  DET_W-1:0]             det_q;
  vn_adapt_mode_e                           mode_q;
  logic           [  GEN_W-1:0]             gen_q;
  logic           [ POINTS-1:0]             point_valid_q;
  logic           [ POINTS-1:0][VIDX_W-1:0] point_q;
  vn_acq_stage_e                            stage_q;
  logic           [        2:0]             attempt_q;
  logic           [ VIDX_W-1:0]             stage_vidx_q;
  logic           [  QUEUE-1:0]             queue_valid_q;
  vn_pending_t    [  QUEUE-1:0]             queue_q;

  // settings copy, record start and initializing commit
  vn_adapt_cfg_t                            cfg;
  logic                                     init;
  logic                                     init_auto;
  logic           [COUNT_W-1:0]             count;
  logic           [       31:0]             updates;
  logic           [       15:0]             guard;
  logic                                     singular;
  logic           [  DET_W-1:0]             det;

  always_comb begin
    cfg = cfg_q;
    if (vec_commit_i) cfg = adapt_cfg(blk_pend_i);
    else if (vec_sor_i) cfg = adapt_cfg(blk_act_i);
  end

  assign init      = vec_sor_i || (vec_commit_i && blk_pend_i.coef_load);
  assign init_auto = vec_commit_i && blk_pend_i.coef_load && blk_pend_i.adapt_mode == ADAPT_AUTO;
  assign count     = vec_sor_i ? '0 : count_q;
  assign updates   = vec_sor_i ? '0 : updates_q;
  assign singular  = vec_sor_i ? 1'b0 : singular_q;
  assign det       = vec_sor_i ? '0 : det_q;

  // stage in effect: a decision applies from its vector on
  vn_acq_stage_e              stage;
  logic          [       2:0] attempt;
  logic          [VIDX_W-1:0] stage_vidx;
  logic                       apply;

  assign apply = !init && queue_valid_q[0] && vec_idx_i == queue_q[0].vidx;

  // An automatic entry before the timing handover without calibration waits in stage 0 for the
  // handover, and its end is queued here because the calibration unit sends none. The handover
  // of a record start and the point before it reach registers only, which keeps the shift out
  // of the decision path, and the record start itself always lies before it.
  logic [VIDX_W-1:0] handover_q;
  logic [VIDX_W-1:0] handover;
  logic              blind_wait;

  assign handover   = vec_sor_i ? adapt_handover(vec_commit_i ? blk_pend_i : blk_act_i) : handover_q;
  assign blind_wait = init && cfg.mode == ADAPT_AUTO && !cfg.cal_enable &&
      (vec_sor_i || vec_idx_i < handover_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) handover_q <= '0;
    else if (clear_i) handover_q <= '0;
    else if (vec_valid_i && vec_sor_i) handover_q <= handover;
  end

  always_comb begin
    stage      = stage_q;
    attempt    = attempt_q;
    stage_vidx = stage_vidx_q;
    if (init) begin
      stage      = (cfg.mode == ADAPT_AUTO && (cfg.cal_enable || blind_wait)) ? STAGE_CAL : STAGE_CMA;
      attempt    = '0;
      stage_vidx = vec_idx_i;
    end else if (apply) begin
      stage      = queue_q[0].stage;
      attempt    = queue_q[0].attempt;
      stage_vidx = queue_q[0].vidx;
    end
  end

  // A restart loads the guard counter when its vector w passes, not when it is decided, so an
  // initializing commit before w drops the load with the rest of the decision.
  always_comb begin
    guard = guard_q;
    if (vec_sor_i || init_auto) guard = cfg.guard_updates;
    else if (apply && queue_q[0].restart) guard = queue_q[0].guard;
  end

  // restart point: the sums restart after it
  logic [POINTS-1:0]             points_valid;
  logic [POINTS-1:0][VIDX_W-1:0] points;

  // An initializing commit at c voids the decisions of the interval ends from c - 96 on and the
  // end of a stage-0 run it cuts short. It drops their points after c - 1 before it adds its own.
  // A point c - 1 stays, whatever set it, because the sums have restarted after it already.
  always_comb begin
    points_valid = point_valid_q;
    points       = point_q;
    if (vec_sor_i) begin
      points_valid = '0;
    end else if (init) begin
      for (int drop = 0; drop < POINTS - 1; drop++) begin
        if (points_valid[0] && points[0] >= vec_idx_i) begin
          points_valid = {1'b0, points_valid[POINTS-1:1]};
          points       = {VIDX_W'(0), points[POINTS-1:1]};
        end
      end
    end

    // a commit on the record's first vector sets its point after the record start clears them
    if (init_auto) begin
      points_valid = {points_valid[POINTS-2:0], 1'b1};
      points       = {points[POINTS-2:0], vec_idx_i};
    end
  end

  // The sums restart at every point, because a later decision can be pushed before the vector of
  // an earlier one has passed.
  logic at_point;

  always_comb begin
    at_point = 1'b0;
    for (int i = 0; i < POINTS; i++) begin
      if (points_valid[i] && vec_idx_i == points[i]) at_point = 1'b1;
    end
  end

  // Restart point of the update: changes that take effect after its increments land do not
  // count, so the short loop never waits for a decision that is still in flight.
  logic [              DELAY_W-1:0] delay;
  logic                             pending;
  logic                             earlier_valid;
  logic [VIDX_W-CTAP_BLOCK_LOG2-1:0] earlier_block;

  always_comb begin
    pending       = 1'b0;
    earlier_valid = 1'b0;
    earlier_block = '0;
    for (int i = POINTS - 1; i >= 0; i--) begin
      if (points_valid[i] && points[i] >= vec_idx_i &&
          points[i] - vec_idx_i < VIDX_W'(delay)) begin
        pending = 1'b1;
      end
      if (points_valid[i] && points[i] < vec_idx_i) begin
        earlier_valid = 1'b1;
        earlier_block = points[i][VIDX_W-1:CTAP_BLOCK_LOG2];
      end
    end
  end

  // mode in use
  logic           auto_mode;
  vn_adapt_mode_e mode;

  assign auto_mode = cfg.mode == ADAPT_AUTO;

  always_comb begin
    mode = cfg.mode;
    if (auto_mode) begin
      unique case (stage)
        STAGE_RDE: mode = ADAPT_RDE;
        STAGE_FOE: mode = cfg.rde_updates != '0 ? ADAPT_RDE : ADAPT_CMA;
        STAGE_DD:  mode = ADAPT_DD;
        default:   mode = ADAPT_CMA;
      endcase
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
  logic               empty;
  logic               judged;
  logic               discard;
  logic [  DET_W-1:0] mag;

  // the blind interval and delay follow the stage in effect at the vector
  logic blind_interval;
  logic short_loop;
  logic hold;

  assign blind_interval = auto_mode && cfg.blind_interval != '0 && stage != STAGE_DD;
  assign short_loop     = auto_mode && cfg.blind_delay == 8'(ADAPT_D_SHORT) &&
      stage inside {STAGE_CMA, STAGE_RDE, STAGE_FOE};
  assign delay          = short_loop ? DELAY_W'(ADAPT_D_SHORT) : D_LONG;
  assign interval       = blind_interval ? COUNT_W'(cfg.blind_interval) :
      (COUNT_W'(cfg.interval) < K_MIN) ? K_MIN : COUNT_W'(cfg.interval);

  // The monitor skips an update whose capture block starts at or before the restart point,
  // because that capture still holds the center taps that the restart or commit replaced.
  logic [VIDX_W-CTAP_BLOCK_LOG2-1:0] capture_block;

  assign count_next = count + 1'b1;
  assign int_end    = count_next >= interval;
  assign upd        = int_end && mode != ADAPT_FROZEN && stage != STAGE_CAL;
  assign hold       = auto_mode && cfg.cal_enable && cfg.cal_hold &&
      stage inside {STAGE_CMA, STAGE_RDE, STAGE_FOE};
  assign guarded    = upd && guard != '0;
  assign mag        = det_mag_i[vec_idx_i[CTAP_BLOCK_LOG2]];
  assign empty      = pending;
  assign discard    = int_end || at_point;

  assign capture_block = vec_idx_i[VIDX_W-1:CTAP_BLOCK_LOG2];
  assign judged        = upd && !guarded && !empty &&
      !(earlier_valid && capture_block <= earlier_block);
  assign fire          = judged && mag < cfg.det_thresh;

  // Step shifts, the data-aided one is chosen with the last error. The short loop counts the
  // updates of the attempt in effect itself, because the controller's count lags by up to an
  // interval there.
  logic               blind_stage;
  logic [       15:0] attempt_updates_q;
  logic [       15:0] attempt_updates;
  logic [       15:0] blind_count;
  logic [SHIFT_W-1:0] cma_shift;
  logic [SHIFT_W-1:0] bfly_shift;

  assign blind_stage     = stage != STAGE_DD;
  assign attempt_updates = (init || (apply && queue_q[0].restart)) ? '0 : attempt_updates_q;
  assign blind_count     = short_loop ? attempt_updates : blind_i;

  always_comb begin
    cma_shift = cfg.mu_cma_shift;
    if (auto_mode) begin
      if (cfg.cma_step2_updates != '0 && blind_count >= cfg.cma_step2_updates) begin
        cma_shift = cfg.mu_cma_step2_shift;
      end else if (cfg.cma_step1_updates != '0 && blind_count >= cfg.cma_step1_updates) begin
        cma_shift = cfg.mu_cma_step1_shift;
      end
    end
    unique case (mode)
      ADAPT_RDE: bfly_shift = cfg.mu_rde_shift;
      ADAPT_DD:  bfly_shift = cfg.mu_dd_shift;
      default:   bfly_shift = cma_shift;
    endcase
  end

  // The sequencer of the short loop runs ahead of the controller, so an initializing commit can
  // pass it after an update and before that update's decision. The decision is void and is not
  // queued.
  logic [VIDX_W-1:0] init_idx_q;
  logic              stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) init_idx_q <= '0;
    else if (clear_i) init_idx_q <= '0;
    else if (vec_valid_i && init) init_idx_q <= vec_idx_i;
  end

  assign stale = ctl_i.vidx - VIDX_W'(ADAPT_D) < init_idx_q;

  // decisions of the controller and ends of stage 0 share the queue, and never come together
  logic        push;
  vn_pending_t pushed;

  assign push = (ctl_valid_i && !stale) || cal_end_valid_i;

  always_comb begin
    if (ctl_valid_i) begin
      pushed = '{
          vidx: ctl_i.vidx,
          stage: ctl_cal_i ? STAGE_CAL : ctl_i.stage,
          attempt: ctl_i.attempt,
          cal_end: 1'b0,
          restart: ctl_i.restart,
          guard: ctl_guard_i
      };
    end else begin
      pushed = '{
          vidx: cal_end_vidx_i,
          stage: STAGE_CMA,
          attempt: ctl_attempt_i,
          cal_end: 1'b1,
          restart: 1'b0,
          guard: '0
      };
    end
  end

  // state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q         <= '0;
      count_q       <= '0;
      updates_q     <= '0;
      guard_q       <= '0;
      singular_q    <= 1'b0;
      det_q         <= '0;
      mode_q        <= ADAPT_FROZEN;
      gen_q         <= '0;
      point_valid_q <= '0;
      point_q       <= '0;
      stage_q       <= STAGE_CMA;
      attempt_q     <= '0;
      stage_vidx_q  <= '0;
      queue_valid_q <= '0;
      queue_q       <= '0;
      attempt_updates_q <= '0;
    end else if (clear_i) begin
      cfg_q         <= '0;
      count_q       <= '0;
      updates_q     <= '0;
      guard_q       <= '0;
      singular_q    <= 1'b0;
      det_q         <= '0;
      mode_q        <= ADAPT_FROZEN;
      gen_q         <= '0;
      point_valid_q <= '0;
      point_q       <= '0;
      stage_q       <= STAGE_CMA;
      attempt_q     <= '0;
      stage_vidx_q  <= '0;
      queue_valid_q <= '0;
      queue_q       <= '0;
      attempt_updates_q <= '0;
    end else begin
      if (vec_valid_i) begin
        cfg_q        <= cfg;
        if (upd && attempt_updates != '1) attempt_updates_q <= attempt_updates + 1'b1;
        else attempt_updates_q <= attempt_updates;
        count_q      <= int_end ? '0 : count_next;
        updates_q    <= updates + 32'(upd);
        mode_q       <= mode;
        stage_q      <= stage;
        attempt_q    <= attempt;
        stage_vidx_q <= stage_vidx;

        if (fire && cfg.guard_rearm) guard_q <= cfg.guard_updates;
        else if (guarded) guard_q <= guard - 1'b1;
        else guard_q <= guard;

        if (fire) singular_q <= 1'b1;
        else if (judged) singular_q <= 1'b0;
        else singular_q <= singular;

        det_q <= upd ? mag : det;
      end

      // restart point and the queue of decisions, an initializing vector drops both
      if (vec_valid_i && init) begin
        gen_q         <= gen_q + 1'b1;
        point_valid_q <= blind_wait ? {points_valid[POINTS-2:0], 1'b1} : points_valid;
        point_q       <= blind_wait ? {points[POINTS-2:0], handover - 1'b1} : points;
        queue_valid_q <= {1'b0, blind_wait};
        queue_q[0]    <= '{
            vidx: handover,
            stage: STAGE_CMA,
            attempt: '0,
            cal_end: 1'b1,
            restart: 1'b0,
            guard: '0
        };
      end else begin
        if (push) begin
          point_valid_q <= {point_valid_q[POINTS-2:0], 1'b1};
          point_q       <= {point_q[POINTS-2:0], pushed.vidx - 1'b1};
        end
        if (vec_valid_i && apply) begin
          queue_valid_q <= {1'b0, queue_valid_q[QUEUE-1]};
          queue_q[0]    <= queue_q[QUEUE-1];
          if (push) begin
            queue_valid_q[queue_valid_q[QUEUE-1]] <= 1'b1;
            queue_q[queue_valid_q[QUEUE-1]]       <= pushed;
          end
        end else if (push) begin
          queue_valid_q[queue_valid_q[0]] <= 1'b1;
          queue_q[queue_valid_q[0]]       <= pushed;
        end
      end
    end
  end

  // per-vector decisions
  logic init_q;
  logic init_sor_q;
  logic cal_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o     <= 1'b0;
      fire_o      <= 1'b0;
      upd_valid_o <= 1'b0;
      init_q      <= 1'b0;
      init_sor_q  <= 1'b0;
      cal_end_q   <= 1'b0;
    end else begin
      valid_o     <= vec_valid_i && !clear_i;
      fire_o      <= vec_valid_i && !clear_i && fire;
      upd_valid_o <= vec_valid_i && !clear_i && upd;
      init_q      <= vec_valid_i && !clear_i && init;
      init_sor_q  <= vec_valid_i && !clear_i && vec_sor_i;
      cal_end_q   <= vec_valid_i && !clear_i && apply && queue_q[0].cal_end;
    end
  end

  always_ff @(posedge clk_i) begin
    mode_o <= mode;
    aid_o <= auto_mode && stage == STAGE_DD;
    dec_o <= '{
        int_end: int_end,
        upd: upd,
        short_loop: short_loop,
        delay: delay,
        discard: discard,
        empty: empty,
        guarded: guarded,
        auto_mode: auto_mode,
        stage: stage,
        bfly_shift: bfly_shift,
        da_shift: cfg.mu_da_shift,
        da_allowed: auto_mode && !blind_stage,
        mimo_shift: (auto_mode && !blind_stage) ? cfg.mu_mimo_dd_shift : cfg.mu_mimo_shift,
        mimo_frozen: cfg.mimo_frozen || hold,
        acq_bfly_taps: cfg.acq_bfly_taps,
        acq_mimo_taps: cfg.acq_mimo_taps,
        acq_mimo_cross: cfg.acq_mimo_cross,
        mimo_dd_cross: cfg.mimo_dd_cross
    };
    upd_o <= '{
        vidx: vec_idx_i,
        gen: (vec_valid_i && init) ? gen_q + 1'b1 : gen_q,
        empty: empty,
        fire: fire,
        auto_mode: auto_mode,
        short_loop: short_loop,
        cfg: cfg
    };
  end

  assign init_o            = init_q;
  assign cal_end_o         = cal_end_q;
  assign init_sor_o        = init_sor_q;
  assign gen_o             = gen_q + GEN_W'(vec_valid_i && init);

  assign stat_mode_o       = mode_q;
  assign stat_stage_o      = stage_q;
  assign stat_attempt_o    = attempt_q;
  assign stat_stage_vidx_o = stage_vidx_q;
  assign stat_guard_o      = guard_q != '0;
  assign stat_singular_o   = singular_q;
  assign stat_updates_o    = updates_q;
  assign stat_det_o        = det_q;

  // An end of stage 0 must come after the sequencer has taken the entry or alias restart of its
  // run, because the entry clears the queue. With the shortest run and vectors back to back the
  // end of an entry comes only 6 clocks after the entry vector, so a longer path from the MIMO
  // input to here would lose it.
`ifndef SYNTHESIS
  logic cal_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_wait_q <= 1'b0;
    end else if (clear_i) begin
      cal_wait_q <= 1'b0;
    end else if (vec_valid_i && init) begin
      cal_wait_q <= stage == STAGE_CAL;
    end else if (ctl_valid_i && !stale && ctl_cal_i) begin
      cal_wait_q <= 1'b1;
    end else if (cal_end_valid_i) begin
      cal_wait_q <= 1'b0;
    end
  end

  `VN_ASSERT(seq_cal_end_after_entry, cal_end_valid_i |-> cal_wait_q && !(vec_valid_i && init))
`endif
  `VN_ASSERT_KNOWN(seq_valid_known, valid_o)
  `VN_ASSERT(seq_count_below_interval, count_q < 9'(256))
  `VN_ASSERT(seq_fire_unguarded, fire_o |-> dec_o.upd && !dec_o.guarded)
  `VN_ASSERT(seq_queue_room, push |-> !queue_valid_q[QUEUE-1] || (vec_valid_i && apply))
  `VN_ASSERT(seq_push_alone, !(ctl_valid_i && cal_end_valid_i))
  `VN_ASSERT(seq_points_increasing,
             push && !(vec_valid_i && init) && point_valid_q[0] |-> pushed.vidx - 1'b1 > point_q[0])
  `VN_ASSERT(seq_cal_end_ahead, cal_end_valid_i && vec_valid_i |-> vec_idx_i < cal_end_vidx_i - 1'b1)
  `VN_ASSERT(seq_queue_ahead,
             vec_valid_i && queue_valid_q[0] && !init |-> vec_idx_i <= queue_q[0].vidx)
  `VN_ASSERT(seq_decision_ahead, ctl_valid_i && vec_valid_i |-> vec_idx_i < ctl_i.vidx - 1'b1)
  `VN_ASSERT(seq_guard_at_vector, !vec_valid_i && !clear_i |=> $stable(guard_q))
  `VN_COVER(seq_stale_decision_c, ctl_valid_i && stale)
  `VN_COVER(seq_guarded_update_c, valid_o && dec_o.guarded)
  `VN_COVER(seq_fire_c, fire_o)
  `VN_COVER(seq_empty_update_c, valid_o && dec_o.upd && dec_o.empty)
  `VN_COVER(seq_stage_apply_c, vec_valid_i && apply)
  `VN_COVER(seq_restart_guard_c, vec_valid_i && apply && queue_q[0].restart)
  `VN_COVER(seq_stale_capture_c, vec_valid_i && upd && !guarded && !judged)

endmodule
