`timescale 1ns / 1ps

module tb_ted;
  import vn_eq_pkg::*;
  import vn_rs_pkg::*;

  localparam int unsigned TONE_LATENCY = 4;
  localparam int unsigned DRAIN = 200;

  typedef vn_rs_samp_t [NUM_TRIB-1:0][VEC_SAMPLES-1:0] samp_set_t;
  typedef vn_tone_part_t [TONE_ENTRIES-1:0][1:0] tone_set_t;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #1.25 clk = ~clk;

  // design under test
  logic                       clear;
  vn_vec_rs_t                 vec;
  vn_blk_cfg_t                blk;
  vn_rs_tones_t               tones;
  logic                       tones_used;
  logic                       pull_valid;
  logic                       pull_sor;
  logic                       pull_commit;
  vn_rs_loop_e                pull_mode;
  logic signed  [       15:0] pull_phase;
  logic signed  [       15:0] pull_target;
  logic signed  [RATIO_W-1:0] pull_load;
  logic signed  [RATIO_W-1:0] pull_provisional;
  logic signed  [RATIO_W-1:0] pull_rate;

  vn_ted u_ted (
      .clk_i  (clk),
      .rst_ni (rst_ni),
      .clear_i(clear),
      .vec_i  (vec),
      .tones_o(tones),
      .used_o (tones_used)
  );

  vn_ted_pull u_pull (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .blk_pend_i   (blk),
      .blk_act_i    (blk),
      .step_rec_i   (RATIO_W'(32'h2000_0000)),
      .closed_i     (blk.timing_closed),
      .tones_i      (tones),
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

  // current record
  int                 vectors;
  int                 gap;
  int                 flush_vectors;
  int                 handover;
  int                 provisional_start;
  int                 sub_log2;
  int                 blocks;
  int                 lag;
  int                 smooth;
  int                 diagonal;
  int                 enable;
  int                 closed;
  int                 hold;
  int                 target;
  int                 ramp_shift;
  int                 follow;
  bit                 following;
  bit                 tones_skip;
  bit                 pull_skip;
  logic [RATIO_W-1:0] expect_rate;
  logic [RATIO_W-1:0] expect_provisional;

  logic [        1:0] exp_bits  [];
  samp_set_t          exp_samp  [];
  tone_set_t          exp_tone  [];
  logic [       15:0] exp_phase [];
  logic [       15:0] exp_target[];
  int                 sent_clock[];

  // scoreboard
  int errors = 0;
  int checks = 0;
  int records = 0;
  int clock_count = 0;
  int sent;
  int seen_tones;
  int seen_pull;
  bit active;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("error: record %0d: %s", records, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  function automatic vn_rs_loop_e mode_of(int n);
    if (n < provisional_start - 32 || (closed == 0 && n < handover)) return LOOP_NONE;
    if (n < handover) return LOOP_PROVISIONAL;
    if (n == handover) return LOOP_LOAD;
    if (n < handover + 16) return LOOP_HOLD;
    return LOOP_TRACK;
  endfunction

  // monitor
  always @(posedge clk) begin
    clock_count++;
    if (rst_ni && active) begin
      // the last events of a record that the next one followed at once are not checked
      if (tones.valid && tones_skip && !tones.sor) begin
      end else if (tones.valid) begin
        tones_skip = 1'b0;
        if (seen_tones >= sent) begin
          fail($sformatf("tones of vector %0d ahead of the vector", seen_tones));
        end else begin
          automatic int m = seen_tones;
          check(clock_count - sent_clock[m] == TONE_LATENCY,
                $sformatf("tones of vector %0d left %0d clocks after the vector", m,
                          clock_count - sent_clock[m]));
          check(tones.sor == exp_bits[m][0] && tones.eor == exp_bits[m][1] && !tones.commit,
                $sformatf("tone marks of vector %0d", m));
          check(tones_used == !exp_bits[m][1], $sformatf("use flag of vector %0d", m));
          for (int e = 0; e < TONE_ENTRIES; e++) begin
            for (int part = 0; part < 2; part++) begin
              check(tones.entry[e][part] == exp_tone[m][e][part],
                    $sformatf("vector %0d tone %0d part %0d: %0d, expected %0d", m, e, part,
                              tones.entry[e][part], exp_tone[m][e][part]));
            end
          end
          seen_tones++;
        end
      end
      if (pull_valid && pull_skip && !pull_sor) begin
      end else if (pull_valid) begin
        pull_skip = 1'b0;
        if (seen_pull >= vectors - 1) begin
          fail($sformatf("loop event %0d beyond the used vectors", seen_pull));
        end else begin
          automatic int n = seen_pull;
          check(pull_mode == mode_of(n),
                $sformatf("mode of vector %0d: %0d, expected %0d", n, pull_mode, mode_of(n)));
          check(pull_sor == (n == 0) && !pull_commit, $sformatf("loop marks of vector %0d", n));
          if (n >= provisional_start - 32) begin
            check(pull_provisional == expect_provisional,
                  $sformatf("provisional correction at vector %0d: %h, expected %h", n,
                            pull_provisional, expect_provisional));
          end
          if (n >= handover) begin
            check(pull_phase == exp_phase[n],
                  $sformatf("phase of vector %0d: %h, expected %h", n, pull_phase,
                            exp_phase[n]));
          end
          if (n >= handover + 16) begin
            check(pull_target == exp_target[n],
                  $sformatf("target of vector %0d: %h, expected %h", n, pull_target,
                            exp_target[n]));
          end
          seen_pull++;
        end
      end
    end
  end

  // stimulus
  int fd;

  task automatic read_record(output bit found);
    int code;
    int value;
    string tag;
    found = 1'b0;
    code  = $fscanf(fd, " %s", tag);
    if (code != 1) return;
    if (tag != "R") $fatal(1, "case file out of step: %s", tag);
    code = $fscanf(fd, " %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %h %h %d", vectors, gap,
                   flush_vectors, handover, provisional_start, sub_log2, blocks, lag, smooth,
                   diagonal, enable, closed, hold, target, ramp_shift, expect_rate,
                   expect_provisional, follow);
    if (code != 18) $fatal(1, "bad record line");
    exp_bits   = new[vectors];
    exp_samp   = new[vectors];
    exp_tone   = new[vectors];
    exp_phase  = new[vectors];
    exp_target = new[vectors];
    sent_clock = new[vectors];
    for (int n = 0; n < vectors; n++) begin
      code = $fscanf(fd, " V %d", value);
      if (code != 1) $fatal(1, "bad vector line %0d", n);
      exp_bits[n] = 2'(value);
      for (int k = 0; k < NUM_TRIB; k++) begin
        for (int s = 0; s < VEC_SAMPLES; s++) begin
          code = $fscanf(fd, " %h", value);
          if (code != 1) $fatal(1, "bad sample word of vector %0d", n);
          exp_samp[n][k][s] = RS_SAMP_W'(value);
        end
      end
      for (int i = 0; i < 2 * TONE_ENTRIES; i++) begin
        code = i == 0 ? $fscanf(fd, " T %h", value) : $fscanf(fd, " %h", value);
        if (code != 1) $fatal(1, "bad tone line of vector %0d", n);
        exp_tone[n][i/2][i%2] = TONE_W'(value);
      end
      code = $fscanf(fd, " %h", value);
      if (code != 1) $fatal(1, "bad phase of vector %0d", n);
      exp_phase[n] = 16'(value);
      code = $fscanf(fd, " %h", value);
      if (code != 1) $fatal(1, "bad target of vector %0d", n);
      exp_target[n] = 16'(value);
    end
    found = 1'b1;
  endtask

  task automatic run_record();
    int start_clock;
    sent = 0;
    seen_tones = 0;
    seen_pull = 0;

    blk = '0;
    blk.timing_clamp = 16'h4000;
    blk.timing_pull_sub_log2 = 4'(sub_log2);
    blk.timing_pull_blocks = 4'(blocks);
    blk.timing_pull_lag = 4'(lag);
    blk.timing_smooth_shift = 4'(smooth);
    blk.timing_diagonal = diagonal != 0;
    blk.timing_pull_enable = enable != 0;
    blk.timing_closed = closed != 0;
    blk.timing_hold = hold != 0;
    blk.timing_target = 16'(target);
    blk.timing_ramp_shift = 5'(ramp_shift);

    // a following record starts while the pull-in passes of the one before still run
    if (!following) begin
      @(negedge clk);
      clear = 1'b1;
      @(negedge clk);
      clear = 1'b0;
    end
    tones_skip = following;
    pull_skip  = following;
    active     = 1'b1;

    for (int n = 0; n < vectors + flush_vectors; n++) begin
      vec = '0;
      vec.valid = 1'b1;
      if (n < vectors) begin
        vec.side.sor = exp_bits[n][0];
        vec.side.eor = exp_bits[n][1];
        vec.side.nvalid = NVALID_W'(VEC_SAMPLES);
        vec.samp = exp_samp[n];
        sent_clock[n] = clock_count + 1;
        sent++;
      end else begin
        vec.side.flush = 1'b1;
      end
      @(negedge clk);
      vec = '0;
      repeat (gap) @(negedge clk);
    end

    // a record followed at once leaves its last events and its rate unchecked
    following = follow != 0;
    if (!following) begin
      start_clock = clock_count;
      while ((seen_tones < vectors || seen_pull < vectors - 1) &&
             clock_count - start_clock < DRAIN) begin
        @(negedge clk);
      end
      repeat (DRAIN) @(negedge clk);
      check(seen_tones == vectors,
            $sformatf("tones of %0d vectors, expected %0d", seen_tones, vectors));
      check(seen_pull == vectors - 1,
            $sformatf("%0d loop events, expected %0d", seen_pull, vectors - 1));
      check(pull_rate == expect_rate,
            $sformatf("rate %h, expected %h", pull_rate, expect_rate));
    end
    active = 1'b0;
    records++;
  endtask

  initial begin
    string path;
    bit found;
    if (!$value$plusargs("cases=%s", path)) path = "ted_cases.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    vec = '0;
    blk = '0;
    clear = 1'b0;
    active = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    repeat (3) @(negedge clk);
    forever begin
      read_record(found);
      if (!found) break;
      run_record();
    end
    $fclose(fd);
    if (records == 0) fail("no records run");
    $display("ted: %0d records, %0d checks", records, checks);
    $display("%0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    if (errors != 0) $fatal(1, "ted: %0d errors", errors);
    $finish;
  end

endmodule
