module tb_adapt;
  import vn_eq_pkg::*;

  localparam int unsigned SETTINGS_N = 43;
  localparam int unsigned CAL_N = 12;
  localparam int unsigned SIDE_N = 7;
  localparam int unsigned SAMP_N = NUM_TRIB * VEC_SAMPLES;
  localparam int unsigned DRAIN = 300;
  localparam int unsigned RSP_DELAY = 2;

  logic           clk_i = 1'b0;
  logic           rst_ni = 1'b0;
  logic           clear_i = 1'b0;
  vn_rec_cfg_t    rec_cfg;
  vn_blk_cfg_t    blk_act;
  vn_blk_cfg_t    blk_pend;
  vn_coef_init_e  coef_init;
  vn_mimo_coef_t  mimo_host;
  vn_bfly_coef_t  bfly_host;
  vn_vec_rs_t     rs_vec;
  vn_vec_mimo_t   mimo_vec;
  vn_vec_ceq_t    bfly_vec;
  vn_vec_ceq_t    foe_vec;
  vn_vec_bps_t    bps_vec;
  logic [VEC_SYMBOLS-1:0][PHASE_W-1:0] foe_phase;
  logic [31:0]    foe_est;
  logic [31:0]    foe_coarse;
  vn_mimo_acc_t   mimo_coef;
  vn_bfly_acc_t   bfly_coef;
  logic           mimo_inc_valid;
  vn_mimo_acc_t   mimo_inc;
  logic           bfly_inc_valid;
  vn_bfly_acc_t   bfly_inc;
  logic           bfly_wr_valid;
  vn_bfly_acc_t   bfly_wr;
  logic           snap_req;
  vn_win_req_t    win_req;
  vn_win_rsp_t    win_rsp;
  vn_adapt_stat_t stat;
  logic           guard;
  logic           acq_fail;
  logic           mimo_acq_valid;
  logic           bfly_acq_valid;
  vn_acq_event_t  acq_event;
  vn_rs_tones_t   tones;
  logic           cal_load_valid;
  vn_mimo_acc_t   cal_coef;
  logic           tones_used;
  vn_dec_ref_t    dec_ref;
  vn_vec_out_t    dec_vec;
  vn_ber_stat_t [NUM_POL-1:0] ber_stat;

  always #1 clk_i = ~clk_i;

  // the units around the engine, wired as in the core
  vn_mimo u_mimo (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .coef_init_i     (coef_init),
      .blk_act_i       (blk_act),
      .blk_pend_i      (blk_pend),
      .host_coef_i     (mimo_host),
      .vec_i           (rs_vec),
      .vec_o           (mimo_vec),
      .coef_inc_valid_i(mimo_inc_valid),
      .coef_inc_i      (mimo_inc),
      .acq_valid_i     (mimo_acq_valid),
      .acq_i           (acq_event),
      .cal_load_valid_i(cal_load_valid),
      .cal_coef_i      (cal_coef),
      .coef_o          (mimo_coef)
  );

  // the resampler's tones of the same vectors
  vn_ted u_ted (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .vec_i  (rs_vec),
      .tones_o(tones),
      .used_o (tones_used)
  );

  vn_butterfly u_bfly (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .coef_init_i     (coef_init),
      .blk_act_i       (blk_act),
      .blk_pend_i      (blk_pend),
      .host_coef_i     (bfly_host),
      .vec_i           (mimo_vec),
      .vec_o           (bfly_vec),
      .coef_inc_valid_i(bfly_inc_valid),
      .coef_inc_i      (bfly_inc),
      .coef_wr_valid_i (bfly_wr_valid),
      .coef_wr_i       (bfly_wr),
      .acq_valid_i     (bfly_acq_valid),
      .acq_i           (acq_event),
      .coef_o          (bfly_coef)
  );

  vn_foe u_foe (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .rec_cfg_i (rec_cfg),
      .blk_act_i (blk_act),
      .blk_pend_i(blk_pend),
      .acq_event_i(acq_event),
      .vec_i     (bfly_vec),
      .bps_vec_i (bps_vec),
      .vec_o     (foe_vec),
      .phase_o   (foe_phase),
      .foe_est_o (foe_est),
      .foe_coarse_o(foe_coarse)
  );

  vn_bps u_bps (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .rec_cfg_i (rec_cfg),
      .blk_act_i (blk_act),
      .blk_pend_i(blk_pend),
      .vec_i     (foe_vec),
      .vec_o     (bps_vec)
  );

  vn_decide u_decide (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .rec_cfg_i (rec_cfg),
      .vec_i     (bps_vec),
      .vec_o     (dec_vec),
      .ref_o     (dec_ref),
      .ber_stat_o(ber_stat)
  );

  vn_adapt dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .rec_cfg_i       (rec_cfg),
      .blk_act_i       (blk_act),
      .blk_pend_i      (blk_pend),
      .rs_vec_i        (rs_vec),
      .mimo_vec_i      (mimo_vec),
      .bfly_vec_i      (bfly_vec),
      .foe_vec_i       (foe_vec),
      .foe_phase_i     (foe_phase),
      .bps_vec_i       (bps_vec),
      .dec_ref_i       (dec_ref),
      .tones_i         (tones),
      .mimo_coef_i     (mimo_coef),
      .bfly_coef_i     (bfly_coef),
      .mimo_inc_valid_o(mimo_inc_valid),
      .mimo_inc_o      (mimo_inc),
      .bfly_inc_valid_o(bfly_inc_valid),
      .bfly_inc_o      (bfly_inc),
      .bfly_wr_valid_o (bfly_wr_valid),
      .bfly_wr_o       (bfly_wr),
      .cal_load_valid_o(cal_load_valid),
      .cal_coef_o      (cal_coef),
      .mimo_acq_valid_o(mimo_acq_valid),
      .bfly_acq_valid_o(bfly_acq_valid),
      .acq_o           (acq_event),
      .coef_snap_req_i (snap_req),
      .win_req_i       (win_req),
      .win_rsp_o       (win_rsp),
      .stat_o          (stat),
      .guard_o         (guard),
      .acq_fail_o      (acq_fail)
  );

  string stim_name, exp_name;
  int stim_fd, exp_fd;
  int errors = 0, sent = 0, checked = 0, reads = 0, stats = 0, pulses = 0, fail_pulses = 0;
  bit stim_done = 1'b0;

  string mimo_q[$], bfly_q[$], wr_q[$], stat_q[$], rsp_q[$], cal_q[$], mimo_acq_q[$], bfly_acq_q[$];
  int rsp_due[$];
  int clock = 0;
  bit trace = 1'b0;
  initial trace = $test$plusargs("trace");

  function automatic void error(string text);
    if (errors < 30) $display("error: %s", text);
    errors++;
  endfunction

  function automatic vn_blk_cfg_t settings(int values[SETTINGS_N]);
    vn_blk_cfg_t blk;
    blk = '0;
    blk.mimo_taps           = MIMO_TAPS_W'(values[0]);
    blk.bfly_taps           = BFLY_TAPS_W'(values[1]);
    blk.coef_load           = values[2][0];
    blk.foe_freq            = FREQ_W'(values[3]);
    blk.bps_phases          = vn_bps_phases_e'(values[4]);
    blk.bps_window          = BPS_WIN_W'(values[5]);
    blk.adapt_mode          = vn_adapt_mode_e'(values[6]);
    blk.adapt_mu_cma_shift  = 5'(values[7]);
    blk.adapt_mu_dd_shift   = 5'(values[8]);
    blk.adapt_mu_mimo_shift = 5'(values[9]);
    blk.adapt_mu_rde_shift  = 5'(values[10]);
    blk.adapt_interval      = 8'(values[11]);
    blk.adapt_guard_updates = 16'(values[12]);
    blk.adapt_cma_updates   = 16'(values[13]);
    blk.adapt_rde_updates   = 16'(values[14]);
    blk.adapt_mimo_frozen   = values[15][0];
    blk.adapt_guard_rearm   = values[16][0];
    blk.adapt_det_thresh    = 16'(values[17]);
    blk.foe_mode                 = vn_foe_mode_e'(values[18]);
    blk.foe_track_shift          = 5'(values[19]);
    blk.foe_block_log2           = 4'(values[20]);
    blk.foe_alias_margin         = FREQ_W'(values[21]);
    blk.adapt_lock_updates       = 16'(values[22]);
    blk.acq_bfly_taps            = BFLY_TAPS_W'(values[23]);
    blk.acq_mimo_taps            = MIMO_TAPS_W'(values[24]);
    blk.acq_mimo_cross           = values[25][0];
    blk.adapt_mimo_dd_cross      = values[26][0];
    blk.acq_attempts             = 4'(values[27]);
    blk.acq_measure_updates      = 4'(values[28]);
    blk.acq_cma_thresh           = 16'(values[29]);
    blk.acq_rde_thresh           = 16'(values[30]);
    blk.acq_eye_thresh           = 16'(values[31]);
    blk.acq_foe_blocks           = 8'(values[32]);
    blk.adapt_mu_da_shift        = 5'(values[33]);
    blk.adapt_mu_mimo_dd_shift   = 5'(values[34]);
    blk.adapt_mu_cma_step1_shift = 5'(values[35]);
    blk.adapt_mu_cma_step2_shift = 5'(values[36]);
    blk.adapt_cma_step1_updates  = 16'(values[37]);
    blk.adapt_cma_step2_updates  = 16'(values[38]);
    blk.acq_initial              = 24'(values[39]);
    blk.timing_pull_sub_log2     = 4'(values[40]);
    blk.timing_pull_lag          = 4'(values[41]);
    blk.timing_pull_blocks       = 4'(values[42]);
    return blk;
  endfunction

  function automatic vn_blk_cfg_t cal_settings(vn_blk_cfg_t base, int values[CAL_N]);
    vn_blk_cfg_t blk;
    blk                    = base;
    blk.cal_enable         = values[0][0];
    blk.cal_hold           = values[1][0];
    blk.cal_tone_log2      = 4'(values[2]);
    blk.cal_tone_blocks    = 4'(values[3]);
    blk.cal_iq_log2        = 4'(values[4]);
    blk.cal_iq_blocks      = 4'(values[5]);
    blk.cal_iq_shift       = 3'(values[6]);
    blk.cal_tone_min       = 8'(values[7]);
    blk.cal_alias_skew     = 8'(values[8]);
    blk.cal_alias_eye      = 16'(values[9]);
    blk.acq_blind_interval = 8'(values[10]);
    blk.acq_blind_delay    = 8'(values[11]);
    return blk;
  endfunction

  task automatic idle(int clocks);
    repeat (clocks) begin
      rs_vec   <= '0;
      snap_req <= 1'b0;
      win_req  <= '0;
      @(posedge clk_i);
    end
  endtask

  // stimulus, one command a line
  initial begin
    string line, word;
    if (!$value$plusargs("stim=%s", stim_name)) $fatal(1, "no +stim file given");
    if (!$value$plusargs("exp=%s", exp_name)) $fatal(1, "no +exp file given");
    stim_fd = $fopen(stim_name, "r");
    exp_fd  = $fopen(exp_name, "r");
    if (stim_fd == 0 || exp_fd == 0) $fatal(1, "cannot open %s or %s", stim_name, exp_name);
    while ($fgets(line, exp_fd) != 0) begin
      if ($sscanf(line, "%s", word) != 1) continue;
      case (word)
        "mimo": mimo_q.push_back(line);
        "cal": cal_q.push_back(line);
        "bfly": bfly_q.push_back(line);
        "wr": wr_q.push_back(line);
        "mimo_acq": mimo_acq_q.push_back(line);
        "bfly_acq": bfly_acq_q.push_back(line);
        "stat": stat_q.push_back(line);
        "rsp": rsp_q.push_back(line);
        default: $fatal(1, "unknown expected line '%s'", line);
      endcase
    end

    rec_cfg   = '0;
    blk_act   = '0;
    blk_pend  = '0;
    coef_init = COEF_CENTER;
    mimo_host = '0;
    bfly_host = '0;
    rs_vec    = '0;
    snap_req  = 1'b0;
    win_req   = '0;
    repeat (10) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);

    while ($fgets(line, stim_fd) != 0) begin
      if ($sscanf(line, "%s", word) != 1) continue;
      // every struct is driven whole: a vector or a read holds for one clock unless another of
      // its kind follows. Verilator was seen to lose a member assignment that followed a clear of
      // the whole struct in the same time step.
      if (word != "read") win_req <= '0;
      if (word != "v") rs_vec <= '0;
      if (word == "v") begin
        int gap, fields[SIDE_N], samples[SAMP_N], count, offset;
        vn_vec_rs_t vector;
        string rest;
        count = $sscanf(line, "v %d %d %d %d %d %d %d %d %s", gap, fields[0], fields[1], fields[2],
                        fields[3], fields[4], fields[5], fields[6], rest);
        if (count != 9) $fatal(1, "short vector line after %0d vectors", sent);
        // the samples follow the sideband
        offset = 0;
        for (int skip = 0; skip < 9; skip++) begin
          while (offset < line.len() && line[offset] != " ") offset++;
          while (offset < line.len() && line[offset] == " ") offset++;
        end
        rest = line.substr(offset, line.len() - 1);
        for (int i = 0; i < SAMP_N; i++) begin
          if ($sscanf(rest, "%d", samples[i]) != 1) $fatal(1, "short vector line after %0d vectors", sent);
          offset = 0;
          while (offset < rest.len() && rest[offset] == " ") offset++;
          while (offset < rest.len() && rest[offset] != " ") offset++;
          rest = rest.substr(offset, rest.len() - 1);
        end
        idle(gap);
        vector = '0;
        vector.valid       = 1'b1;
        vector.side.sor    = fields[0][0];
        vector.side.eor    = fields[1][0];
        vector.side.commit = fields[2][0];
        vector.side.err    = fields[3][0];
        vector.side.flush  = fields[4][0];
        vector.side.leadin = fields[5][0];
        vector.side.nvalid = NVALID_W'(fields[6]);
        for (int t = 0; t < NUM_TRIB; t++)
          for (int s = 0; s < VEC_SAMPLES; s++) vector.samp[t][s] = RS_SAMP_W'(samples[t*VEC_SAMPLES+s]);
        rs_vec <= vector;
        sent++;
        @(posedge clk_i);
      end else if (word == "s") begin
        int act[SETTINGS_N], pend[SETTINGS_N], modulation, init, prbs_x, prbs_y, count, offset;
        int cal_act[CAL_N], cal_pend[CAL_N], cal_count;
        vn_blk_cfg_t act_blk, pend_blk;
        string rest;
        rest = line.substr(2, line.len() - 1);
        count = 0;
        prbs_x = 0;
        prbs_y = 0;
        for (int i = 0; i < 2 * SETTINGS_N + 4; i++) begin
          int value;
          count += $sscanf(rest, "%d", value);
          if (i < SETTINGS_N) act[i] = value;
          else if (i < 2 * SETTINGS_N) pend[i-SETTINGS_N] = value;
          else if (i == 2 * SETTINGS_N) modulation = value;
          else if (i == 2 * SETTINGS_N + 1) init = value;
          else if (i == 2 * SETTINGS_N + 2) prbs_x = value;
          else prbs_y = value;
          offset = 0;
          while (offset < rest.len() && rest[offset] == " ") offset++;
          while (offset < rest.len() && rest[offset] != " ") offset++;
          rest = rest.substr(offset, rest.len() - 1);
        end
        if (count != 2 * SETTINGS_N + 4) $fatal(1, "short settings line");
        // stage-0 settings follow, active then pending, and default to off
        cal_count = 0;
        for (int i = 0; i < 2 * CAL_N; i++) begin
          int value;
          value = 0;
          cal_count += $sscanf(rest, "%d", value);
          if (i < CAL_N) cal_act[i] = value;
          else cal_pend[i-CAL_N] = value;
          offset = 0;
          while (offset < rest.len() && rest[offset] == " ") offset++;
          while (offset < rest.len() && rest[offset] != " ") offset++;
          rest = rest.substr(offset, rest.len() - 1);
        end
        if (cal_count != 0 && cal_count != 2 * CAL_N) $fatal(1, "short stage-0 settings");
        act_blk  = settings(act);
        pend_blk = settings(pend);
        if (cal_count != 0) begin
          act_blk  = cal_settings(act_blk, cal_act);
          pend_blk = cal_settings(pend_blk, cal_pend);
        end
        blk_act            <= act_blk;
        blk_pend           <= pend_blk;
        rec_cfg.modulation <= vn_mod_e'(modulation);
        rec_cfg.prbs_x     <= vn_prbs_e'(prbs_x);
        rec_cfg.prbs_y     <= vn_prbs_e'(prbs_y);
        coef_init          <= vn_coef_init_e'(init);
      end else if (word == "h") begin
        vn_mimo_coef_t mimo;
        vn_bfly_coef_t bfly;
        if ($sscanf(line, "h %h %h", mimo, bfly) != 2) $fatal(1, "short host line");
        mimo_host <= mimo;
        bfly_host <= bfly;
      end else if (word == "snap") begin
        snap_req <= 1'b1;
        @(posedge clk_i);
        snap_req <= 1'b0;
      end else if (word == "read") begin
        int window, index;
        vn_win_req_t request;
        if ($sscanf(line, "read %d %d", window, index) != 2) $fatal(1, "short read line");
        request.valid = 1'b1;
        request.win   = vn_win_e'(window);
        request.index = WIN_INDEX_W'(index);
        win_req <= request;
        reads++;
        @(posedge clk_i);
      end else if (word == "clear" || word == "reset") begin
        int wait_clocks;
        if ($sscanf(line, "%s %d", word, wait_clocks) != 2) $fatal(1, "short reset line");
        idle(wait_clocks);
        if (word == "clear") begin
          clear_i <= 1'b1;
          @(posedge clk_i);
          clear_i <= 1'b0;
        end else begin
          rst_ni <= 1'b0;
          repeat (2) @(posedge clk_i);
          rst_ni <= 1'b1;
        end
      end else if (word == "idle") begin
        int clocks;
        if ($sscanf(line, "idle %d", clocks) != 1) $fatal(1, "short idle line");
        idle(clocks);
      end else if (word == "stat") begin
        check_stat();
      end else begin
        $fatal(1, "unknown command '%s'", line);
      end
    end
    idle(DRAIN);
    stim_done = 1'b1;
  end

  task automatic check_stat();
    int mode, active, singular, snap_valid, pulses_expected, fields;
    int stage, attempt, aided_x, aided_y, failed, acquired, fail_expected;
    longint updates, det, snap_vidx, stage_vidx, measure;
    longint cal_status, cal_skew, cal_x, cal_y;
    logic [31:0] seen_status, seen_skew, seen_x, seen_y;
    string line;
    if (stat_q.size() == 0) begin
      error("status check without an expected line");
      return;
    end
    line = stat_q.pop_front();
    fields = $sscanf(line, "stat %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d", mode,
                     active, singular, snap_valid, updates, det, snap_vidx, pulses_expected, stage, attempt,
                     aided_x, aided_y, failed, acquired, stage_vidx, measure, fail_expected, cal_status,
                     cal_skew, cal_x, cal_y);
    if (int'(stat.mode) != mode || int'(stat.guard_active) != active || int'(stat.singular) != singular
        || int'(stat.snap_valid) != snap_valid || longint'(stat.updates) != updates
        || longint'(stat.det) != det || longint'(stat.snap_vidx) != snap_vidx)
      error($sformatf("status %0d: mode %0d guard %0d singular %0d snap %0d updates %0d det %0d vidx %0d, expected %s",
                      stats, stat.mode, stat.guard_active, stat.singular, stat.snap_valid, stat.updates,
                      stat.det, stat.snap_vidx, line));
    if (pulses != pulses_expected)
      error($sformatf("status %0d: %0d guard pulses, expected %0d", stats, pulses, pulses_expected));

    // stage-0 readouts in the register layout
    seen_status = '0;
    seen_status[0] = stat.cal_done;
    seen_status[2:1] = stat.cal_weak;
    seen_status[4:3] = stat.cal_cand;
    seen_status[6:5] = stat.cal_flip;
    seen_status[9:8] = stat.cal_alias;
    seen_status[14:12] = stat.cal_state;
    seen_skew = stat.cal_skew;
    seen_x = {stat.cal_gain[0], stat.cal_cross[0]};
    seen_y = {stat.cal_gain[1], stat.cal_cross[1]};
    if (fields == 21 && (longint'(seen_status) != cal_status || longint'(seen_skew) != cal_skew
        || longint'(seen_x) != cal_x || longint'(seen_y) != cal_y))
      error($sformatf("status %0d: stage 0 %0d skew %08h x %08h y %08h, expected %s", stats, seen_status,
                      seen_skew, seen_x, seen_y, line));

    // controller fields
    if (fields >= 17) begin
      if (int'(stat.stage) != stage || int'(stat.attempt) != attempt || int'(stat.aided[0]) != aided_x
          || int'(stat.aided[1]) != aided_y || int'(stat.acq_failed) != failed
          || int'(stat.acquired) != acquired || longint'(stat.stage_vidx) != stage_vidx
          || longint'(stat.measure) != measure)
        error($sformatf("status %0d: stage %0d attempt %0d aided %0d%0d failed %0d acquired %0d stage vidx %0d measure %0h, expected %s",
                        stats, stat.stage, stat.attempt, stat.aided[0], stat.aided[1], stat.acq_failed,
                        stat.acquired, stat.stage_vidx, stat.measure, line));
      if (fail_pulses != fail_expected)
        error($sformatf("status %0d: %0d acquisition failure pulses, expected %0d", stats, fail_pulses, fail_expected));
    end
    fail_pulses = 0;
    pulses = 0;
    stats++;
  endtask

  // vector indices at the two filter inputs, counted from each record's sor vector
  int rec_m = -1, idx_m = 0, rec_b = -1, idx_b = 0;

  function automatic void first_mimo_difference(vn_mimo_acc_t seen, vn_mimo_acc_t want);
    for (int f = 0; f < MIMO_FILTERS; f++)
      for (int t = 0; t < MIMO_TAPS_MAX; t++)
        if (seen[f][t] !== want[f][t]) begin
          $display("       first difference filter %0d tap %0d: %0d, expected %0d", f, t, seen[f][t],
                   want[f][t]);
          return;
        end
  endfunction

  function automatic void first_bfly_difference(vn_bfly_acc_t seen, vn_bfly_acc_t want, int first);
    for (int f = first; f < BFLY_FILTERS; f++)
      for (int t = 0; t < BFLY_TAPS_MAX; t++)
        if (seen[f][t] !== want[f][t]) begin
          $display("       first difference filter %0d tap %0d: (%0d, %0d), expected (%0d, %0d)", f, t,
                   seen[f][t].re, seen[f][t].im, want[f][t].re, want[f][t].im);
          return;
        end
  endfunction

  // A decision reaches a filter with its input vector. The initial state matters only to a restart.
  function automatic void check_decision(string unit, ref string queue[$], input int rec_seen, input int vidx_seen);
    int rec, vidx, stage, attempt, restart, initial_state;
    string word;
    if (queue.size() == 0) begin
      error($sformatf("unexpected %s decision at record %0d vector %0d", unit, rec_seen, vidx_seen));
      return;
    end
    void'($sscanf(queue.pop_front(), "%s %d %d %d %d %d %d", word, rec, vidx, stage, attempt, restart,
                  initial_state));
    if (rec != rec_seen || vidx != vidx_seen || int'(acq_event.stage) != stage
        || int'(acq_event.attempt) != attempt || int'(acq_event.restart) != restart
        || (restart != 0 && int'(acq_event.initial_state) != initial_state))
      error($sformatf("%s decision at record %0d vector %0d: stage %0d attempt %0d restart %0d initial %0d, expected record %0d vector %0d stage %0d attempt %0d restart %0d initial %0d",
                      unit, rec_seen, vidx_seen, acq_event.stage, acq_event.attempt, acq_event.restart,
                      acq_event.initial_state, rec, vidx, stage, attempt, restart, initial_state));
  endfunction

  function automatic void advance(input logic sor, input logic leadin, ref int rec, ref int idx);
    if (sor) begin
      rec++;
      idx = 0;
    end else if (!leadin) begin
      idx++;
    end
  endfunction

  always @(posedge clk_i) begin
    clock++;
    if (!rst_ni) begin
      rsp_due.delete();
    end else begin
      if (rs_vec.valid) advance(rs_vec.side.sor, rs_vec.side.leadin, rec_m, idx_m);
      if (mimo_vec.valid) advance(mimo_vec.side.sor, mimo_vec.side.leadin, rec_b, idx_b);
      if (guard) pulses++;
      if (acq_fail) fail_pulses++;
      if (trace && (mimo_inc_valid || bfly_inc_valid || bfly_wr_valid || guard))
        $display("clock %0d: MIMO input %0d.%0d strobe %0d, butterfly input %0d.%0d strobe %0d write %0d, guard %0d",
                 clock, rec_m, idx_m, mimo_inc_valid, rec_b, idx_b, bfly_inc_valid, bfly_wr_valid, guard);

      if (trace && dut.u_sched.upd_valid_i)
        $display("clock %0d: update %0d, MIMO input %0d.%0d valid %0d, butterfly input %0d.%0d valid %0d", clock,
                 dut.u_sched.upd_vidx_i, rec_m, idx_m, rs_vec.valid, rec_b, idx_b, mimo_vec.valid);
      if (trace && dut.ctl_valid)
        $display("clock %0d: decision w %0d short %0d restart %0d, MIMO input %0d.%0d, butterfly input %0d.%0d", clock,
                 dut.ctl_event.vidx, dut.ctl_short, dut.ctl_event.restart, rec_m, idx_m, rec_b, idx_b);
      if ($isunknown({mimo_inc_valid, bfly_inc_valid, bfly_wr_valid, guard, win_rsp.valid}))
        error("unknown strobe");

      // an all-zero increment changes nothing, and the engine may leave it out (an update that
      // uses no vector), so neither side lists one. The filters drop the increments that come
      // with a restart, because the restart load replaces them.
      if (mimo_inc_valid && mimo_inc != '0 && !(mimo_acq_valid && acq_event.restart)) begin
        int rec, vidx;
        vn_mimo_acc_t want;
        if (!rs_vec.valid) error("MIMO increments without an input vector");
        if (mimo_q.size() == 0) begin
          error($sformatf("unexpected MIMO increments at record %0d vector %0d", rec_m, idx_m - 1));
        end else begin
          void'($sscanf(mimo_q.pop_front(), "mimo %d %d %h", rec, vidx, want));
          if (rec != rec_m || vidx != idx_m - 1 || mimo_inc !== want)
          begin
            error($sformatf("MIMO increments at record %0d vector %0d%s, expected record %0d vector %0d",
                            rec_m, idx_m - 1, mimo_inc !== want ? " with other values" : "", rec, vidx));
            if (errors <= 30) first_mimo_difference(mimo_inc, want);
          end
        end
        checked++;
      end

      if (mimo_acq_valid) begin
        if (!rs_vec.valid) error("MIMO decision without an input vector");
        check_decision("mimo", mimo_acq_q, rec_m, idx_m - 1);
        checked++;
      end
      if (bfly_acq_valid) begin
        if (!mimo_vec.valid) error("butterfly decision without an input vector");
        check_decision("bfly", bfly_acq_q, rec_b, idx_b - 2);
        checked++;
      end

      // first-stage loads of stage 0, with MIMO input vector w + 1
      if (cal_load_valid) begin
        int rec, vidx;
        vn_mimo_acc_t want;
        if (!rs_vec.valid) error("first-stage load without an input vector");
        if (cal_q.size() == 0) begin
          error($sformatf("unexpected first-stage load at record %0d vector %0d", rec_m, idx_m - 1));
        end else begin
          void'($sscanf(cal_q.pop_front(), "cal %d %d %h", rec, vidx, want));
          if (rec != rec_m || vidx != idx_m - 1 || cal_coef !== want) begin
            error($sformatf("first-stage load at record %0d vector %0d%s, expected record %0d vector %0d",
                            rec_m, idx_m - 1, cal_coef !== want ? " with other values" : "", rec, vidx));
            if (errors <= 30) first_mimo_difference(cal_coef, want);
          end
        end
        checked++;
      end

      if (bfly_inc_valid && bfly_inc != '0 && !(bfly_acq_valid && acq_event.restart)) begin
        int rec, vidx, masked;
        vn_bfly_acc_t want;
        if (!mimo_vec.valid) error("butterfly increments without an input vector");
        if (bfly_q.size() == 0) begin
          error($sformatf("unexpected butterfly increments at record %0d vector %0d", rec_b, idx_b - 2));
        end else begin
          void'($sscanf(bfly_q.pop_front(), "bfly %d %d %d %h", rec, vidx, masked, want));
          // a guard write replaces the increments of filters 2 and 3
          if (rec != rec_b || vidx != idx_b - 2 || bfly_inc[1:0] !== want[1:0]
              || (masked == 0 && bfly_inc[3:2] !== want[3:2]))
          begin
            error($sformatf("butterfly increments at record %0d vector %0d%s, expected record %0d vector %0d",
                            rec_b, idx_b - 2, bfly_inc !== want ? " with other values" : "", rec, vidx));
            if (errors <= 30) first_bfly_difference(bfly_inc, want, 0);
          end
        end
        checked++;
      end

      if (bfly_wr_valid) begin
        int rec, vidx;
        vn_bfly_acc_t want;
        if (!mimo_vec.valid) error("guard write without an input vector");
        if (wr_q.size() == 0) begin
          error($sformatf("unexpected guard write at record %0d vector %0d", rec_b, idx_b - 2));
        end else begin
          void'($sscanf(wr_q.pop_front(), "wr %d %d %h", rec, vidx, want));
          if (rec != rec_b || vidx != idx_b - 2 || bfly_wr[3:2] !== want[3:2])
          begin
            error($sformatf("guard write at record %0d vector %0d%s, expected record %0d vector %0d",
                            rec_b, idx_b - 2, bfly_wr[3:2] !== want[3:2] ? " with other values" : "",
                            rec, vidx));
            if (errors <= 30) first_bfly_difference(bfly_wr, want, 2);
          end
        end
        checked++;
      end

      // window answers exactly two clocks after the request
      if (win_req.valid) rsp_due.push_back(clock + RSP_DELAY);
      if (trace && (win_req.valid || win_rsp.valid))
        $display("clock %0d: request %0d window %0d index %0d, answer %0d err %0d data %08h", clock,
                 win_req.valid, win_req.win, win_req.index, win_rsp.valid, win_rsp.err, win_rsp.data);
      if (rsp_due.size() != 0 && rsp_due[0] == clock) begin
        int err;
        logic [31:0] data;
        void'(rsp_due.pop_front());
        void'($sscanf(rsp_q.pop_front(), "rsp %d %h", err, data));
        if (!win_rsp.valid) error($sformatf("no window answer at clock %0d", clock));
        else if (int'(win_rsp.err) != err || (err == 0 && win_rsp.data !== data))
          error($sformatf("window answer err %0d data %08h, expected err %0d data %08h", win_rsp.err,
                          win_rsp.data, err, data));
      end else if (win_rsp.valid) begin
        error($sformatf("window answer without a request at clock %0d", clock));
      end
    end
  end

  initial begin
    wait (stim_done);
    if (mimo_q.size() + bfly_q.size() + wr_q.size() + stat_q.size() + rsp_q.size() + cal_q.size()
        + mimo_acq_q.size() + bfly_acq_q.size() != 0)
      error($sformatf({"expected events left: %0d MIMO, %0d butterfly, %0d writes, %0d status, ",
                       "%0d answers, %0d first-stage loads, %0d MIMO and %0d butterfly decisions"},
                      mimo_q.size(), bfly_q.size(), wr_q.size(), stat_q.size(), rsp_q.size(),
                      cal_q.size(), mimo_acq_q.size(), bfly_acq_q.size()));
    if (checked == 0) error("no update was checked");
    $display("%s: %0d vectors, %0d updates, %0d reads, %0d status checks, %0d mismatches", stim_name,
             sent, checked, reads, stats, errors);
    if (errors == 0) begin
      $display("1 passed, 0 failed");
      $finish;
    end else begin
      $display("0 passed, 1 failed");
      $fatal(1, "%0d mismatches", errors);
    end
  end

  initial begin
    #4000000;
    $fatal(1, "watchdog expired");
  end

endmodule
