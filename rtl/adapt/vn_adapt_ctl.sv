`include "vn_assert.svh"

module vn_adapt_ctl
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
(
    input logic    clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic    clear_i,
    input vn_mod_e modulation_i,

    // update summary from the sequencer, when the interval's last vector leaves the phase search
    input logic                      upd_valid_i,
    input vn_adapt_upd_t             upd_i,
    input logic                      init_i,
    input logic                      init_sor_i,
    input logic                      cal_end_i,
    input logic          [GEN_W-1:0] gen_i,

    // error of each data vector with its sequencer decisions
    input logic                                    err_valid_i,
    input logic                                    err_first_i,
    // only the flags and the stage are read here
    // verilator lint_off UNUSEDSIGNAL
    input vn_adapt_dec_t                           dec_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                    err_contrib_i,
    input logic          [NUM_POL-1:0]             err_lock_i,
    input logic          [NUM_POL-1:0]             err_aided_i,
    input logic          [NUM_POL-1:0][ EYE_W-1:0] err_eye_i,
    input logic          [NUM_POL-1:0][DISP_W-1:0] err_disp_i,

    // alias list of stage 0 and whether an alias restart reruns its imbalance step
    input logic [2:0] alias_count_i,
    input logic [1:0] alias_index_i,
    input logic       rerun_i,

    // butterfly step shift of the update ending with this error
    output logic [SHIFT_W-1:0] bfly_shift_o,

    // decisions
    output logic                 acq_valid_o,
    output vn_acq_event_t        acq_o,
    output logic                 acq_short_o,
    output logic          [15:0] guard_updates_o,
    output logic          [15:0] blind_o,
    output logic                 alias_o,
    output logic [    GEN_W-1:0] alias_gen_o,
    output logic                 cal_o,
    output logic          [ 2:0] attempt_o,
    output logic          [ 2:0] state_o,

    // host view
    output logic               acquired_o,
    output logic               failed_o,
    output logic               fail_o,
    output logic [NUM_POL-1:0] aided_o,
    output logic [       31:0] measure_o
);

  localparam int unsigned E2_W = EYE_W + 1;
  localparam int unsigned SUM_L_W = MEASURE_W + 4;
  localparam int unsigned COUNT_L_W = MEASURE_COUNT_W + 4;
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = (HIST_ENTRIES + GROUP - 1) / GROUP;
  localparam int unsigned PRODUCT_W = 16 + COUNT_L_W;
  localparam int unsigned BLOCK_W = VIDX_W + 1;

  typedef logic [MEASURE_W-1:0] vn_measure_t;
  typedef logic [MEASURE_COUNT_W-1:0] vn_mcount_t;

  // interval sums after the restart point
  vn_measure_t               vsum_q;
  vn_measure_t               esum_q;
  vn_mcount_t                count_q;
  logic        [NUM_POL-1:0] aided_any_q;
  vn_measure_t               vsum;
  vn_measure_t               esum;
  vn_mcount_t                count;
  logic        [NUM_POL-1:0] aided_any;

  always_comb begin
    vsum      = err_first_i ? '0 : vsum_q;
    esum      = err_first_i ? '0 : esum_q;
    count     = err_first_i ? '0 : count_q;
    aided_any = err_first_i ? '0 : aided_any_q;
    vsum      = vsum + MEASURE_W'(err_disp_i[0]) + MEASURE_W'(err_disp_i[1]);
    esum      = esum + MEASURE_W'(E2_W'(err_eye_i[0]) + E2_W'(err_eye_i[1]));
    count     = count + MEASURE_COUNT_W'(err_contrib_i);
    aided_any = aided_any | err_aided_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vsum_q      <= '0;
      esum_q      <= '0;
      count_q     <= '0;
      aided_any_q <= '0;
    end else if (clear_i) begin
      vsum_q      <= '0;
      esum_q      <= '0;
      count_q     <= '0;
      aided_any_q <= '0;
    end else if (err_valid_i) begin
      vsum_q      <= dec_i.discard ? '0 : vsum;
      esum_q      <= dec_i.discard ? '0 : esum;
      count_q     <= dec_i.discard ? '0 : count;
      aided_any_q <= dec_i.discard ? '0 : aided_any;
    end
  end

  assign bfly_shift_o = (dec_i.da_allowed && &aided_any) ? dec_i.da_shift : dec_i.bfly_shift;

  // Update taken at its last vector and moved on with that vector's error, so that the next
  // update can arrive while this one is being decided.
  logic          upd_move;
  logic          upd_pend_q;
  vn_adapt_upd_t upd_next_q;
  vn_adapt_upd_t upd_q;

  assign upd_move = err_valid_i && dec_i.upd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) upd_pend_q <= 1'b0;
    else if (clear_i) upd_pend_q <= 1'b0;
    else if (upd_valid_i) upd_pend_q <= 1'b1;
    else if (upd_move) upd_pend_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (upd_valid_i) upd_next_q <= upd_i;
    if (upd_move) upd_q <= upd_next_q;
  end

  // controller state
  vn_acq_stage_e               stage_q;
  logic          [        2:0] attempt_q;
  logic          [        2:0] state_q;
  logic          [       15:0] n_q;
  logic          [       15:0] blind_q;
  logic                        acquired_q;
  logic                        failed_q;
  logic          [ VIDX_W-1:0] w3_q;
  logic                        cal_rerun_q;
  logic                        cal_over;
  vn_acq_stage_e               stage;
  logic          [       15:0] n_cur;

  // 1: update values and block counts
  logic                        valid1_q;
  vn_measure_t                 s1_q;
  vn_mcount_t                  c1_q;
  logic                        lock1_q;
  logic          [BLOCK_W-1:0] done1_q;
  logic          [BLOCK_W-1:0] start1_q;
  logic          [        3:0] block_log2;

  assign block_log2 = upd_next_q.cfg.foe_block_log2 < 4'(FOE_BLOCK_LOG2_MIN) ?
      4'(FOE_BLOCK_LOG2_MIN) : upd_next_q.cfg.foe_block_log2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid1_q <= 1'b0;
    else valid1_q <= err_valid_i && dec_i.upd && !clear_i;
  end

  always_ff @(posedge clk_i) begin
    s1_q     <= (dec_i.stage == STAGE_CMA || dec_i.stage == STAGE_RDE) ? vsum : esum;
    c1_q     <= count;
    lock1_q  <= &err_lock_i;
    done1_q  <= (BLOCK_W'(upd_next_q.vidx) + 1'b1) >> block_log2;
    start1_q <= (BLOCK_W'(w3_q) + (BLOCK_W'(1) << block_log2) - 1'b1) >> block_log2;
  end

  // 2: measure history
  logic                                          live;
  logic                                          push;
  logic                                          clear_history;
  logic        [HIST_ENTRIES-1:0][MEASURE_W-1:0] hist_s_q;
  vn_mcount_t  [HIST_ENTRIES-1:0]                hist_c_q;
  logic        [             3:0]                hist_count_q;
  logic                                          valid2_q;
  logic                                          lock2_q;
  logic signed [       BLOCK_W:0]                blocks2_q;

  // A short update before the latest decision takes effect is passed over.
  logic              passed;
  logic              wlast_valid_q;
  logic [VIDX_W-1:0] wlast_q;

  assign passed = upd_q.short_loop && wlast_valid_q && upd_q.vidx < wlast_q;
  assign live   = upd_q.gen == gen_i && upd_q.auto_mode;
  assign push   = valid1_q && live && !passed && !upd_q.empty && c1_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_count_q <= '0;
    end else if (clear_i || init_i || clear_history || cal_end_i) begin
      hist_count_q <= '0;
    end else if (push && hist_count_q != 4'(HIST_ENTRIES)) begin
      hist_count_q <= hist_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid2_q <= 1'b0;
    else valid2_q <= valid1_q && !clear_i && !init_i;
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      hist_s_q <= {hist_s_q[HIST_ENTRIES-2:0], s1_q};
      hist_c_q <= {hist_c_q[HIST_ENTRIES-2:0], c1_q};
    end
    lock2_q   <= lock1_q;
    blocks2_q <= $signed({1'b0, done1_q}) - $signed({1'b0, start1_q});
  end

  // 3 and 4: sums of the newest L entries
  logic        [   GROUPS-1:0][  SUM_L_W-1:0] group_s_q;
  logic        [   GROUPS-1:0][COUNT_L_W-1:0] group_c_q;
  logic                                       valid3_q;
  logic                                       have3_q;
  logic                                       lock3_q;
  logic signed [    BLOCK_W:0]                blocks3_q;
  logic        [  SUM_L_W-1:0]                sum_l_q;
  logic        [COUNT_L_W-1:0]                count_l_q;
  logic                                       valid4_q;
  logic                                       have4_q;
  logic                                       lock4_q;
  logic signed [    BLOCK_W:0]                blocks4_q;

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [  SUM_L_W-1:0] group_s;
      logic [COUNT_L_W-1:0] group_c;
      group_s = '0;
      group_c = '0;
      for (int e = g * GROUP; e < (g + 1) * GROUP && e < HIST_ENTRIES; e++) begin
        if (4'(e) < upd_q.cfg.measure_updates) begin
          group_s = group_s + SUM_L_W'(hist_s_q[e]);
          group_c = group_c + COUNT_L_W'(hist_c_q[e]);
        end
      end
      group_s_q[g] <= group_s;
      group_c_q[g] <= group_c;
    end
    have3_q   <= hist_count_q >= upd_q.cfg.measure_updates;
    lock3_q   <= lock2_q;
    blocks3_q <= blocks2_q;
  end

  always_ff @(posedge clk_i) begin
    logic [  SUM_L_W-1:0] total_s;
    logic [COUNT_L_W-1:0] total_c;
    total_s = '0;
    total_c = '0;
    for (int g = 0; g < GROUPS; g++) begin
      total_s = total_s + group_s_q[g];
      total_c = total_c + group_c_q[g];
    end
    sum_l_q   <= total_s;
    count_l_q <= total_c;
    have4_q   <= have3_q;
    lock4_q   <= lock3_q;
    blocks4_q <= blocks3_q;
  end

  // 5: threshold of the current stage times the count
  logic [         15:0] thresh;
  logic [PRODUCT_W-1:0] product5_q;
  logic [  SUM_L_W-1:0] sum5_q;
  logic [COUNT_L_W-1:0] count5_q;
  logic                 valid5_q;
  logic                 have5_q;
  logic                 lock5_q;
  logic                 blocks_met5_q;

  always_comb begin
    unique case (stage)
      STAGE_CMA: thresh = upd_q.cfg.cma_thresh;
      STAGE_RDE: thresh = upd_q.cfg.rde_thresh;
      STAGE_FOE: thresh = upd_q.cfg.eye_thresh;
      STAGE_DD:  thresh = upd_q.cfg.alias_eye;
      default:   thresh = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    product5_q <= PRODUCT_W'(thresh) * PRODUCT_W'(count_l_q);
    sum5_q <= sum_l_q;
    count5_q <= count_l_q;
    have5_q <= have4_q;
    lock5_q <= lock4_q;
    blocks_met5_q <= upd_q.cfg.foe_blocks == '0 || blocks4_q >= $signed(
        (BLOCK_W + 1)'(upd_q.cfg.foe_blocks)
    );
  end

  // 6: comparison without a divide
  logic valid6_q;
  logic below6_q;
  logic have6_q;
  logic lock6_q;
  logic blocks_met6_q;
  logic [SUM_L_W-1:0] sum6_q;
  logic [COUNT_L_W-1:0] count6_q;

  always_ff @(posedge clk_i) begin
    below6_q      <= have5_q && SUM_L_W'(sum5_q) < SUM_L_W'({product5_q, 9'b0});
    have6_q       <= have5_q;
    lock6_q       <= lock5_q;
    blocks_met6_q <= blocks_met5_q;
    sum6_q        <= sum5_q;
    count6_q      <= count5_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
      valid4_q <= 1'b0;
      valid5_q <= 1'b0;
      valid6_q <= 1'b0;
    end else if (clear_i || init_i) begin
      valid3_q <= 1'b0;
      valid4_q <= 1'b0;
      valid5_q <= 1'b0;
      valid6_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
      valid4_q <= valid3_q;
      valid5_q <= valid4_q;
      valid6_q <= valid5_q;
    end
  end

  // 7: decision
  logic                       decide;
  logic          [      15:0] n_next;
  logic                       acquired;
  logic                       timeout;
  logic                       due;
  logic                       restart;
  logic                       change;
  vn_acq_stage_e              next_stage;
  logic          [       2:0] next_attempt;
  logic                       alias_advance;
  logic          [       2:0] next_state;
  logic          [VIDX_W-1:0] w;

  // An alias restart without imbalance blocks has no end of stage 0 to wait for, and stage 1
  // takes over at its own w, so an update from w on is decided in stage 1 with n back at 0.
  assign cal_over = stage_q == STAGE_CAL && !cal_rerun_q && upd_q.vidx >= wlast_q;
  assign stage    = cal_over ? STAGE_CMA : stage_q;
  assign n_cur    = cal_over ? '0 : n_q;

  assign decide       = valid6_q && live && !passed;
  assign n_next       = n_cur == '1 ? n_cur : n_cur + 1'b1;
  assign acquired     = acquired_q || (stage == STAGE_DD && lock6_q);
  assign timeout      = stage == STAGE_DD && !acquired && n_next >= upd_q.cfg.lock_updates;
  assign due          = !acquired && (timeout || upd_q.fire);
  assign restart      = due && 4'(attempt_q) + 1'b1 < upd_q.cfg.attempts;
  assign next_attempt = restart ? attempt_q + 1'b1 : attempt_q;

  // An open eye without a lock at the timeout moves the alias schedule on, and so does any
  // timeout of an attempt that an alias restart began while the list has entries left, because
  // a closed eye there rejects the pairing on trial. Anything else moves the initial state.
  logic alias_left;
  logic alias_trial_q;

  assign alias_left    = 3'(alias_index_i) + 3'd1 < alias_count_i;
  assign alias_advance = restart && !upd_q.fire && alias_count_i > 3'd1 &&
      (below6_q || (alias_trial_q && alias_left));
  assign next_state    = (restart && !alias_advance) ? state_q + 1'b1 : state_q;
  assign w            = upd_q.vidx + VIDX_W'(ADAPT_D);

  always_comb begin
    change     = 1'b0;
    next_stage = stage;
    unique case (stage)
      STAGE_CMA: begin
        change = below6_q || n_next >= upd_q.cfg.cma_updates;
        next_stage = (modulation_i != MOD_QPSK && upd_q.cfg.rde_updates != '0) ? STAGE_RDE :
            STAGE_FOE;
      end
      STAGE_RDE: begin
        change     = below6_q || n_next >= upd_q.cfg.rde_updates;
        next_stage = STAGE_FOE;
      end
      STAGE_FOE: begin
        change     = below6_q || blocks_met6_q;
        next_stage = STAGE_DD;
      end
      default: ;
    endcase
    if (restart) begin
      change     = 1'b0;
      next_stage = STAGE_CMA;
    end
  end

  assign clear_history = decide && (restart || change);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q         <= STAGE_CMA;
      attempt_q       <= '0;
      state_q         <= '0;
      n_q             <= '0;
      blind_q         <= '0;
      acquired_q      <= 1'b0;
      failed_q        <= 1'b0;
      w3_q            <= '0;
      cal_rerun_q     <= 1'b0;
      acq_valid_o     <= 1'b0;
      acq_short_o     <= 1'b0;
      alias_o         <= 1'b0;
      alias_trial_q   <= 1'b0;
      cal_o           <= 1'b0;
      acq_o           <= '0;
      fail_o          <= 1'b0;
      guard_updates_o <= '0;
      wlast_valid_q   <= 1'b0;
      wlast_q         <= '0;
    end else if (clear_i || init_i) begin
      wlast_valid_q <= 1'b0;
      stage_q     <= STAGE_CMA;
      attempt_q   <= '0;
      state_q     <= '0;
      n_q         <= '0;
      blind_q     <= '0;
      acquired_q  <= 1'b0;
      failed_q    <= 1'b0;
      w3_q        <= '0;
      cal_rerun_q <= 1'b0;
      acq_valid_o <= 1'b0;
      alias_o       <= 1'b0;
      alias_trial_q <= 1'b0;
      cal_o         <= 1'b0;
      fail_o      <= 1'b0;
    end else begin
      acq_valid_o <= 1'b0;
      alias_o     <= 1'b0;
      cal_o       <= 1'b0;
      fail_o      <= 1'b0;
      if (decide) begin
        if (stage inside {STAGE_CMA, STAGE_RDE, STAGE_FOE} && blind_q != '1) begin
          blind_q <= blind_q + 1'b1;
        end
        acquired_q <= acquired;
        n_q        <= n_next;
        stage_q    <= stage;
        if (due && !restart) begin
          failed_q <= 1'b1;
          fail_o   <= !failed_q;
        end
        if (restart || change) begin
          stage_q <= alias_advance ? STAGE_CAL : next_stage;
          attempt_q <= next_attempt;
          state_q <= next_state;
          n_q <= '0;
          acq_valid_o <= 1'b1;
          acq_short_o <= upd_q.short_loop;
          alias_o <= alias_advance;
          if (restart) alias_trial_q <= alias_advance;
          if (alias_advance) cal_rerun_q <= rerun_i;
          cal_o <= alias_advance && rerun_i;
          acq_o <= '{
              valid: 1'b1,
              vidx: w,
              stage: next_stage,
              attempt: next_attempt,
              restart: restart,
              timeout: restart && !upd_q.fire,
              initial_state: upd_q.cfg.acq_initial[next_state]
          };
          guard_updates_o <= upd_q.cfg.guard_updates;
          wlast_valid_q   <= 1'b1;
          wlast_q         <= w;
        end
        if (change && next_stage == STAGE_FOE) w3_q <= w;
        if (restart) begin
          blind_q    <= '0;
          acquired_q <= 1'b0;
        end
      end

      // the end of stage 0 is a change to stage 1, which restarts the count of the stage
      if (cal_end_i) begin
        n_q <= '0;
        if (stage_q == STAGE_CAL) stage_q <= STAGE_CMA;
      end
    end
  end

  // host view
  logic [NUM_POL-1:0] aided_q;
  logic [       31:0] measure_q;
  logic [       19:0] measure_sum;

  assign measure_sum = (sum6_q >> 16) > SUM_L_W'(20'hfffff) ? 20'hfffff : 20'(sum6_q >> 16);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aided_q   <= '0;
      measure_q <= '0;
    end else if (clear_i || init_sor_i) begin
      aided_q   <= '0;
      measure_q <= '0;
    end else begin
      if (err_valid_i && err_contrib_i) aided_q <= err_aided_i;
      if (decide && have6_q) measure_q <= {measure_sum, count6_q};
    end
  end

  assign blind_o     = blind_q;
  assign alias_gen_o = upd_q.gen;
  assign attempt_o  = attempt_q;
  assign state_o    = state_q;
  assign acquired_o = acquired_q;
  assign failed_o   = failed_q;
  assign aided_o    = aided_q;
  assign measure_o  = measure_q;

  `VN_ASSERT_KNOWN(ctl_acq_valid_known, acq_valid_o)
  `VN_ASSERT(ctl_update_slot_free, upd_valid_i |-> !upd_pend_q)
  `VN_ASSERT(ctl_update_taken, upd_move |-> upd_pend_q)
  `VN_ASSERT(ctl_one_update_deciding,
             upd_move |-> !valid1_q && !valid2_q && !valid3_q && !valid4_q && !valid5_q && !valid6_q)
  `VN_COVER(ctl_passed_c, valid6_q && live && passed)
  `VN_ASSERT(ctl_event_is_change, acq_valid_o |-> acq_o.restart || acq_o.stage != STAGE_CMA)
  `VN_ASSERT(ctl_cal_on_alias_trial, stage_q == STAGE_CAL |-> alias_trial_q && attempt_q != '0)
  `VN_ASSERT(ctl_restart_sends_stage1, acq_valid_o && acq_o.restart |-> acq_o.stage == STAGE_CMA)
  `VN_COVER(ctl_cal_decide_c, decide && stage_q == STAGE_CAL && !cal_over)
  `VN_COVER(ctl_cal_over_c, decide && cal_over)
  `VN_ASSERT(ctl_state_behind_attempt, state_q <= attempt_q)
  `VN_ASSERT(ctl_alias_on_restart, alias_o |-> acq_valid_o && acq_o.restart && acq_o.timeout)
  `VN_COVER(ctl_alias_c, alias_o)
  `VN_COVER(ctl_alias_trial_c, decide && alias_advance && !below6_q)
  `VN_ASSERT(ctl_cal_end_alone, cal_end_i |-> !decide)
  `VN_COVER(ctl_restart_c, acq_valid_o && acq_o.restart)
  `VN_COVER(ctl_change_c, acq_valid_o && !acq_o.restart)
  `VN_COVER(ctl_failed_c, fail_o)
  `VN_COVER(ctl_measure_below_c, decide && below6_q)

endmodule
