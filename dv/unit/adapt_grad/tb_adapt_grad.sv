module tb_adapt_grad;
  import vn_eq_pkg::*;

  // stage latencies and look-ahead from rs_vec
  localparam int MIMO_LAT = 8;
  localparam int BFLY_LAT = MIMO_LAT + 10;
  localparam int FOE_LAT = BFLY_LAT + 7;
  localparam int BPS_LAT = FOE_LAT + 22;
  localparam int COEF_LAT = MIMO_LAT + 2;
  localparam int MIMO_AHEAD = 1;
  localparam int BFLY_AHEAD = 3;
  localparam int BPS_AHEAD = 11;
  localparam int ADAPT_N = 9;
  localparam int DRAIN = 400;
  localparam int MAX_POSITIONS = 32768;

  typedef logic [NUM_TRIB-1:0][VEC_SAMPLES-1:0][RS_SAMP_W-1:0] rs_samp_t;
  typedef logic [NUM_TRIB-1:0][VEC_SAMPLES-1:0][EQ_W-1:0] eq_samp_t;
  typedef vn_ceq_t [NUM_POL-1:0][VEC_SYMBOLS-1:0] ceq_sym_t;
  typedef logic [VEC_SYMBOLS-1:0][PHASE_W-1:0] foe_phase_t;
  typedef vn_sym_t [NUM_POL-1:0][VEC_SYMBOLS-1:0] bps_sym_t;
  typedef logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][PHASE_W-1:0] bps_phase_t;
  typedef vn_cacc_t [BFLY_FILTERS-1:0] centers_t;

  logic           clk_i = 1'b0;
  logic           rst_ni = 1'b0;
  vn_rec_cfg_t    rec_cfg;
  vn_blk_cfg_t    blk_act;
  vn_blk_cfg_t    blk_pend;
  vn_vec_rs_t     rs_vec;
  vn_vec_mimo_t   mimo_vec;
  vn_vec_ceq_t    bfly_vec;
  vn_vec_ceq_t    foe_vec;
  foe_phase_t     foe_phase;
  vn_vec_bps_t    bps_vec;
  vn_mimo_acc_t   mimo_coef;
  vn_bfly_acc_t   bfly_coef;
  logic           mimo_inc_valid;
  vn_mimo_acc_t   mimo_inc;
  logic           bfly_inc_valid;
  vn_bfly_acc_t   bfly_inc;
  logic           bfly_wr_valid;
  vn_bfly_acc_t   bfly_wr;
  vn_win_rsp_t    win_rsp;
  vn_adapt_stat_t stat;
  logic           guard;

  always #1 clk_i = ~clk_i;

  // decision unit stand-in: no checker locks, the reference arrives 4 clocks after the phase search
  logic        [3:0] ref_valid_q;
  vn_dec_ref_t       dec_ref;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_valid_q <= '0;
    end else begin
      ref_valid_q <= {ref_valid_q[2:0], bps_vec.valid};
    end
  end

  always_comb begin
    dec_ref       = '0;
    dec_ref.valid = ref_valid_q[3];
  end

  vn_adapt dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (1'b0),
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
      .mimo_coef_i     (mimo_coef),
      .bfly_coef_i     (bfly_coef),
      .mimo_inc_valid_o(mimo_inc_valid),
      .mimo_inc_o      (mimo_inc),
      .bfly_inc_valid_o(bfly_inc_valid),
      .bfly_inc_o      (bfly_inc),
      .bfly_wr_valid_o (bfly_wr_valid),
      .bfly_wr_o       (bfly_wr),
      .mimo_acq_valid_o(),
      .bfly_acq_valid_o(),
      .acq_o           (),
      .coef_snap_req_i (1'b0),
      .win_req_i       ('0),
      .win_rsp_o       (win_rsp),
      .stat_o          (stat),
      .guard_o         (guard),
      .acq_fail_o      ()
  );

  // stimulus positions
  int         gap_of[MAX_POSITIONS];
  int         idle_of[MAX_POSITIONS];
  int         settings_of[MAX_POSITIONS];
  int         record_of[MAX_POSITIONS];
  int         index_of[MAX_POSITIONS];
  vn_side_t   side_of[MAX_POSITIONS];
  rs_samp_t   rs_of[MAX_POSITIONS];
  eq_samp_t   eq_of[MAX_POSITIONS];
  ceq_sym_t   bfly_of[MAX_POSITIONS];
  ceq_sym_t   foe_of[MAX_POSITIONS];
  foe_phase_t phase_of[MAX_POSITIONS];
  bps_sym_t   bps_of[MAX_POSITIONS];
  bps_phase_t bps_phase_of[MAX_POSITIONS];
  centers_t   centers_of[MAX_POSITIONS];
  int         clock_of[MAX_POSITIONS];
  int         positions = 0;

  // per record
  vn_bfly_acc_t base_q[$];
  int           modulation_q[$];
  int           act_q[$][ADAPT_N];
  int           pend_q[$][ADAPT_N];

  string kind_q[$], exp_q[$];
  string stim_name, exp_name;
  int    errors = 0, checked_mimo = 0, checked_bfly = 0;

  function automatic void error(string text);
    if (errors < 20) $display("error: %s", text);
    errors++;
  endfunction

  function automatic vn_blk_cfg_t settings(int values[ADAPT_N]);
    vn_blk_cfg_t blk;
    blk = '0;
    blk.mimo_taps           = MIMO_TAPS_W'(MIMO_TAPS_MAX);
    blk.bfly_taps           = BFLY_TAPS_W'(BFLY_TAPS_MAX);
    blk.bps_window          = BPS_WIN_W'(BPS_WIN_MIN);
    blk.adapt_mode          = vn_adapt_mode_e'(values[0]);
    blk.adapt_mu_cma_shift  = 5'(values[1]);
    blk.adapt_mu_dd_shift   = 5'(values[2]);
    blk.adapt_mu_mimo_shift = 5'(values[3]);
    blk.adapt_mu_rde_shift  = 5'(values[4]);
    blk.adapt_interval      = 8'(values[5]);
    blk.adapt_cma_updates   = 16'(values[6]);
    blk.adapt_rde_updates   = 16'(values[7]);
    blk.adapt_mimo_frozen   = values[8][0];
    return blk;
  endfunction

  function automatic string next_word(ref string rest);
    int start = 0, stop;
    while (start < rest.len() && rest[start] == " ") start++;
    stop = start;
    while (stop < rest.len() && rest[stop] != " " && rest[stop] != "\n") stop++;
    next_word = rest.substr(start, stop - 1);
    rest = rest.substr(stop, rest.len() - 1);
  endfunction

  task automatic read_files();
    string line, word, rest;
    int fd, record = -1, index = 0, idle = 0, pending_settings = -1;
    if (!$value$plusargs("stim=%s", stim_name)) $fatal(1, "no +stim file given");
    if (!$value$plusargs("exp=%s", exp_name)) $fatal(1, "no +exp file given");

    fd = $fopen(exp_name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", exp_name);
    while ($fgets(line, fd) != 0) begin
      if ($sscanf(line, "%s", word) != 1) continue;
      if (word != "mimo" && word != "bfly") $fatal(1, "unknown expected line '%s'", line);
      kind_q.push_back(word);
      exp_q.push_back(line);
    end
    $fclose(fd);

    fd = $fopen(stim_name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim_name);
    while ($fgets(line, fd) != 0) begin
      if ($sscanf(line, "%s", word) != 1) continue;
      rest = line.substr(word.len(), line.len() - 1);
      if (word == "m") begin
        if ($sscanf(rest, "%h", mimo_coef) != 1) $fatal(1, "short MIMO register line");
      end else if (word == "idle") begin
        if ($sscanf(rest, "%d", idle) != 1) $fatal(1, "short idle line");
      end else if (word == "s") begin
        int act[ADAPT_N], pend[ADAPT_N], modulation;
        modulation = next_word(rest).atoi();
        for (int i = 0; i < ADAPT_N; i++) act[i] = next_word(rest).atoi();
        for (int i = 0; i < ADAPT_N; i++) pend[i] = next_word(rest).atoi();
        if (next_word(rest) != "" || pend[ADAPT_N-1] > 1) $fatal(1, "malformed settings line");
        modulation_q.push_back(modulation);
        act_q.push_back(act);
        pend_q.push_back(pend);
        pending_settings = modulation_q.size() - 1;
        record++;
        index = 0;
      end else if (word == "c") begin
        vn_bfly_acc_t base;
        if ($sscanf(rest, "%h", base) != 1) $fatal(1, "short register line");
        base_q.push_back(base);
      end else if (word == "v") begin
        int p = positions;
        if (p == MAX_POSITIONS) $fatal(1, "more than %0d vectors", MAX_POSITIONS);
        if (record < 0 || base_q.size() != record + 1) $fatal(1, "vector before its record's settings");
        if ($sscanf(rest, "%d %h %h %h %h %h %h %h %h %h", gap_of[p], side_of[p], rs_of[p], eq_of[p],
                    bfly_of[p], foe_of[p], phase_of[p], bps_of[p], bps_phase_of[p], centers_of[p]) != 10)
          $fatal(1, "short vector line %0d", p);
        idle_of[p] = idle;
        settings_of[p] = pending_settings;
        record_of[p] = record;
        index_of[p] = index;
        idle = 0;
        pending_settings = -1;
        index++;
        positions++;
      end else begin
        $fatal(1, "unknown stimulus line '%s'", line);
      end
    end
    $fclose(fd);
  endtask

  function automatic vn_side_t leadin_side();
    vn_side_t side = '0;
    side.leadin = 1'b1;
    return side;
  endfunction

  // source position, or -1 for a lead-in slot
  function automatic int source(int p, int ahead);
    return index_of[p] >= ahead ? p - ahead : -1;
  endfunction

  int  clock = 0;
  int  next_position = 0;
  int  wait_left = -1;
  bit  started = 1'b0;
  bit  feeding_done = 1'b0;
  int  mimo_ptr = 0, bfly_ptr = 0, foe_ptr = 0, bps_ptr = 0, coef_ptr = 0;
  int  rs_now = -1, mimo_now = -1;
  int  finish_clock = 0;
  bit  trace = 1'b0;

  function automatic bit due(int ptr, int latency);
    return ptr < next_position && clock_of[ptr] + latency == clock;
  endfunction

  function automatic void check_outputs();
    string line, kind;
    int rec, w;
    if ($isunknown({mimo_inc_valid, bfly_inc_valid, bfly_wr_valid, guard})) error($sformatf("unknown strobe at clock %0d", clock));
    if (bfly_wr_valid) error($sformatf("guard write at clock %0d with the guard off", clock));
    if (guard) error($sformatf("guard event at clock %0d with a threshold of 0", clock));

    if (mimo_inc_valid) begin
      vn_mimo_acc_t want;
      checked_mimo++;
      if (rs_now < 0) begin
        error($sformatf("MIMO increments at clock %0d without an input vector", clock));
      end else begin
        int q[$] = kind_q.find_first_index(k) with (k == "mimo");
        if (trace) $display("clock %0d: MIMO increments with record %0d vector %0d", clock, record_of[rs_now], index_of[rs_now]);
        if (q.size() == 0) begin
          error($sformatf("unexpected MIMO increments with record %0d vector %0d", record_of[rs_now], index_of[rs_now]));
        end else begin
          line = exp_q[q[0]];
          kind_q.delete(q[0]);
          exp_q.delete(q[0]);
          void'($sscanf(line, "%s %d %d %h", kind, rec, w, want));
          if (rec != record_of[rs_now] || w + 1 != index_of[rs_now])
            error($sformatf("MIMO increments with record %0d vector %0d, expected with record %0d vector %0d",
                            record_of[rs_now], index_of[rs_now], rec, w + 1));
          else if (mimo_inc !== want) begin
            error($sformatf("MIMO increments of record %0d vector %0d differ", rec, w));
            for (int f = 0; f < MIMO_FILTERS; f++)
              for (int t = 0; t < MIMO_TAPS_MAX; t++)
                if (mimo_inc[f][t] !== want[f][t] && errors <= 20)
                  $display("       filter %0d tap %0d: %0d, expected %0d", f, t, mimo_inc[f][t], want[f][t]);
          end
        end
      end
    end

    if (bfly_inc_valid) begin
      vn_bfly_acc_t want;
      checked_bfly++;
      if (mimo_now < 0 || source(mimo_now, MIMO_AHEAD) < 0) begin
        error($sformatf("butterfly increments at clock %0d without a data or flush input vector", clock));
      end else begin
        int q[$] = kind_q.find_first_index(k) with (k == "bfly");
        int seen_index = index_of[mimo_now] - MIMO_AHEAD;
        if (trace) $display("clock %0d: butterfly increments with record %0d vector %0d", clock, record_of[mimo_now], seen_index);
        if (q.size() == 0) begin
          error($sformatf("unexpected butterfly increments with record %0d vector %0d", record_of[mimo_now], seen_index));
        end else begin
          line = exp_q[q[0]];
          kind_q.delete(q[0]);
          exp_q.delete(q[0]);
          void'($sscanf(line, "%s %d %d %h", kind, rec, w, want));
          if (rec != record_of[mimo_now] || w + 2 != seen_index)
            error($sformatf("butterfly increments with record %0d vector %0d, expected with record %0d vector %0d",
                            record_of[mimo_now], seen_index, rec, w + 2));
          else if (bfly_inc !== want) begin
            error($sformatf("butterfly increments of record %0d vector %0d differ", rec, w));
            for (int f = 0; f < BFLY_FILTERS; f++)
              for (int t = 0; t < BFLY_TAPS_MAX; t++)
                if (bfly_inc[f][t] !== want[f][t] && errors <= 20)
                  $display("       filter %0d tap %0d: (%0d, %0d), expected (%0d, %0d)", f, t, bfly_inc[f][t].re,
                           bfly_inc[f][t].im, want[f][t].re, want[f][t].im);
          end
        end
      end
    end
  endfunction

  always @(posedge clk_i) begin
    if (started) begin
      vn_vec_rs_t   rs_next;
      vn_vec_mimo_t mimo_next;
      vn_vec_ceq_t  bfly_next, foe_next;
      vn_vec_bps_t  bps_next;
      foe_phase_t   phase_next;

      check_outputs();
      clock++;
      rs_now = -1;
      mimo_now = -1;

      // resampler side
      rs_next = '0;
      if (next_position < positions) begin
        int p;
        p = next_position;
        if (wait_left < 0) wait_left = idle_of[p] + gap_of[p];
        if (wait_left == 0) begin
          // Settings change with the sor vector, once the idle clocks have let the previous
          // record's updates finish.
          if (settings_of[p] >= 0) begin
            int act[ADAPT_N], pend[ADAPT_N];
            vn_rec_cfg_t record_settings;
            act = act_q[settings_of[p]];
            pend = pend_q[settings_of[p]];
            record_settings = '0;
            record_settings.modulation = vn_mod_e'(modulation_q[settings_of[p]]);
            blk_act <= settings(act);
            blk_pend <= settings(pend);
            rec_cfg <= record_settings;
          end
          rs_next.valid = 1'b1;
          rs_next.side  = side_of[p];
          rs_next.samp  = rs_of[p];
          clock_of[p] = clock;
          rs_now = p;
          next_position++;
          wait_left = -1;
        end else begin
          wait_left--;
        end
      end else if (!feeding_done) begin
        feeding_done = 1'b1;
        finish_clock = clock + BPS_LAT + DRAIN;
      end
      rs_vec <= rs_next;

      // MIMO output
      mimo_next = '0;
      if (due(mimo_ptr, MIMO_LAT)) begin
        int from;
        from = source(mimo_ptr, MIMO_AHEAD);
        mimo_next.valid = 1'b1;
        mimo_next.side  = from < 0 ? leadin_side() : side_of[from];
        mimo_next.samp  = from < 0 ? '0 : eq_of[from];
        mimo_now = mimo_ptr;
        mimo_ptr++;
      end
      mimo_vec <= mimo_next;

      // butterfly output
      bfly_next = '0;
      if (due(bfly_ptr, BFLY_LAT)) begin
        int from;
        from = source(bfly_ptr, BFLY_AHEAD);
        bfly_next.valid = 1'b1;
        bfly_next.side  = from < 0 ? leadin_side() : side_of[from];
        bfly_next.sym   = from < 0 ? '0 : bfly_of[from];
        bfly_ptr++;
      end
      bfly_vec <= bfly_next;

      // frequency unit
      foe_next = '0;
      phase_next = '0;
      if (due(foe_ptr, FOE_LAT)) begin
        int from;
        from = source(foe_ptr, BFLY_AHEAD);
        foe_next.valid = 1'b1;
        foe_next.side  = from < 0 ? leadin_side() : side_of[from];
        foe_next.sym   = from < 0 ? '0 : foe_of[from];
        phase_next     = from < 0 ? '0 : phase_of[from];
        foe_ptr++;
      end
      foe_vec <= foe_next;
      foe_phase <= phase_next;

      // phase search
      bps_next = '0;
      if (due(bps_ptr, BPS_LAT)) begin
        int from;
        from = source(bps_ptr, BPS_AHEAD);
        bps_next.valid = 1'b1;
        bps_next.side  = from < 0 ? leadin_side() : side_of[from];
        bps_next.sym   = from < 0 ? '0 : bps_of[from];
        bps_next.phase = from < 0 ? '0 : bps_phase_of[from];
        bps_ptr++;
      end
      bps_vec <= bps_next;

      // butterfly registers
      if (due(coef_ptr, COEF_LAT)) begin
        int from;
        from = source(coef_ptr, BFLY_AHEAD);
        if (from >= 0) begin
          vn_bfly_acc_t registers;
          registers = base_q[record_of[from]];
          for (int f = 0; f < BFLY_FILTERS; f++) registers[f][BFLY_CENTER] = centers_of[from][f];
          bfly_coef <= registers;
        end
        coef_ptr++;
      end

      if (feeding_done && clock == finish_clock) finish();
    end
  end

  task automatic finish();
    if (exp_q.size() != 0) begin
      error($sformatf("%0d expected increment sets never came, the first: %s", exp_q.size(),
                      exp_q[0].substr(0, 24)));
    end
    if (checked_mimo + checked_bfly == 0) error("no increments were checked");
    $display("%s: %0d vectors, %0d MIMO and %0d butterfly increment sets, %0d mismatches", stim_name,
             positions, checked_mimo, checked_bfly, errors);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS %s", stim_name);
    $finish;
  endtask

  initial begin
    trace = $test$plusargs("trace");
    rec_cfg   = '0;
    blk_act   = '0;
    blk_pend  = '0;
    rs_vec    = '0;
    mimo_vec  = '0;
    bfly_vec  = '0;
    foe_vec   = '0;
    foe_phase = '0;
    bps_vec   = '0;
    mimo_coef = '0;
    bfly_coef = '0;
    read_files();
    repeat (10) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (4) @(posedge clk_i);
    started = 1'b1;
  end

  // cycle watchdog
  initial begin
    int budget;
    wait (positions > 0);
    budget = 2 * DRAIN + 64;
    for (int p = 0; p < positions; p++) budget += 1 + gap_of[p] + idle_of[p];
    repeat (budget + budget / 4) @(posedge clk_i);
    $fatal(1, "watchdog expired after %0d clocks with %0d of %0d vectors sent and %0d increment sets outstanding",
           clock, next_position, positions, exp_q.size());
  end

endmodule
