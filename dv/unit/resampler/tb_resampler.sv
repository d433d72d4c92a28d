`timescale 1ns / 1ps

module tb_resampler;
  import vn_eq_pkg::*;

  localparam int unsigned MAX_SAMPLES = 16384;
  localparam int unsigned MAX_GROUPS = 4096;
  localparam int unsigned MAX_VECTORS = 2048;
  localparam int unsigned WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #1.25 clk = ~clk;

  // design under test
  logic                           clear;
  logic                           rec_start;
  vn_rec_cfg_t                    rec_cfg;
  vn_blk_cfg_t                    blk_act;
  vn_blk_cfg_t                    blk_pend;
  logic        [BLOCK_LOG2_W-1:0] block_log2;
  vn_grp_t                        grp;
  logic        [ GRP_COUNT_W-1:0] samp_credit_ret;
  logic                           ocred_ret_valid;
  logic        [    CREDIT_W-1:0] ocred_ret;
  logic        [             5:0] s_min;
  logic                           s_min_valid;
  logic                           commit_req;
  logic                           commit_launch;
  logic        [      VIDX_W-1:0] commit_vidx;
  vn_vec_rs_t                     vec;
  logic        [     RATIO_W-1:0] timing_step;
  logic        [     RATIO_W-1:0] timing_integ;
  logic        [     RATIO_W-1:0] timing_rate;
  vn_rs_tones_t                   tones;

  vn_resampler u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .clear_i          (clear),
      .rec_start_i      (rec_start),
      .rec_cfg_i        (rec_cfg),
      .blk_pend_i       (blk_pend),
      .blk_act_i        (blk_act),
      .block_log2_i     (block_log2),
      .grp_i            (grp),
      .samp_credit_ret_o(samp_credit_ret),
      .ocred_ret_valid_o(ocred_ret_valid),
      .ocred_ret_o      (ocred_ret),
      .s_min_o          (s_min),
      .s_min_valid_o    (s_min_valid),
      .commit_req_i     (commit_req),
      .commit_launch_o  (commit_launch),
      .commit_vidx_o    (commit_vidx),
      .vec_o            (vec),
      .timing_step_o    (timing_step),
      .timing_integ_o   (timing_integ),
      .timing_rate_o    (timing_rate),
      .tones_o          (tones)
  );

  // current record
  int unsigned       ratio;
  int                count;
  int                rec_error;
  int                half;
  int                log2_block;
  int                commit_at;
  int                data_vectors;
  int                total_vectors;
  int                expect_s_min;
  logic [RATIO_W-1:0] expect_step;
  int                group_count;
  int                abort_kind;
  int                abort_at;
  int                loop_closed;
  int                loop_kp_shift;
  int                loop_ki_shift;
  int                loop_clamp;
  logic [RATIO_W-1:0] expect_integ;
  int                pull_sub_log2;
  int                pull_blocks;
  int                pull_lag;
  int                smooth_shift;
  int                diagonal;
  int                pull_enable;
  int                target;
  int                ramp_shift;
  int                hold;
  logic [RATIO_W-1:0] expect_rate;

  vn_rs_samp_t       samples            [MAX_SAMPLES] [NUM_TRIB];
  int                group_size         [ MAX_GROUPS];
  int                group_gap          [ MAX_GROUPS];
  logic        [7:0] exp_bits           [MAX_VECTORS];
  int                exp_nvalid         [MAX_VECTORS];
  int                exp_retired        [MAX_VECTORS];
  logic [RATIO_W-1:0] exp_step          [MAX_VECTORS];
  vn_rs_samp_t       exp_samp           [MAX_VECTORS] [NUM_TRIB] [VEC_SAMPLES];
  vn_tone_part_t     exp_tone           [MAX_VECTORS] [TONE_ENTRIES] [2];

  // scoreboard state
  int                errors = 0;
  int                checks = 0;
  int                records = 0;
  int                seen_vectors;
  int                seen_data;
  int                seen_tones;
  int                data_clock         [MAX_VECTORS];
  int                pulse_clock        [MAX_VECTORS];
  int                outstanding;
  int                launched_vidx;
  logic [RATIO_W-1:0] shown_step;
  int                expect_launch_vidx;
  int                issued_data;
  int                first_data_clock;
  int                last_data_clock;
  int                clock_count = 0;
  bit                active;
  bit                aborted;
  bit                prev_commit_req;
  bit                request_open;
  bit                prev_vec_valid;
  bit                launch_seen;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("error: record %0d: %s", records, what);
  endfunction

  function automatic bit check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
    return ok;
  endfunction

  // monitor
  always @(posedge clk) begin
    clock_count++;
    if (rst_ni && active) begin
      outstanding -= int'(samp_credit_ret);
      void'(check(outstanding >= 0, "sample credits returned beyond those sent"));

      // commit placement follows issue, seen one clock later on the credit pulse
      if (ocred_ret_valid) begin
        if (prev_commit_req && request_open && expect_launch_vidx < 0 &&
            (issued_data % (1 << log2_block)) == 0) begin
          expect_launch_vidx = issued_data;
        end
        if (issued_data < data_vectors) begin
          void'(check(
              ocred_ret == CREDIT_W'(exp_retired[issued_data] - expect_s_min),
              $sformatf(
                  "output credit of vector %0d: %0d, expected %0d",
                  issued_data,
                  $signed(
                      ocred_ret
                  ),
                  exp_retired[issued_data] - expect_s_min)
          ));
        end
        if (issued_data < data_vectors) shown_step = exp_step[issued_data];
        if (issued_data < MAX_VECTORS) pulse_clock[issued_data] = clock_count;
        issued_data++;
      end
      if (commit_launch) begin
        void'(check(!launch_seen, "second commit launch for one request"));
        void'(check(
            int'(commit_vidx) == expect_launch_vidx,
            $sformatf(
                "commit at vector %0d, expected %0d", commit_vidx, expect_launch_vidx)
        ));
        launch_seen   = 1'b1;
        launched_vidx = int'(commit_vidx);
      end
      void'(check(!commit_launch || ocred_ret_valid, "commit launch without a data vector"));

      if (vec.valid) begin
        if (half) void'(check(!prev_vec_valid, "two vectors in a row at 64 phases"));
        if (aborted) begin
          fail("vector after clear or reset");
        end else if (seen_vectors >= total_vectors) begin
          fail("more vectors than expected");
        end else begin
          automatic int n = seen_vectors;
          automatic
          logic [7:0]
          bits = {
            2'b00, vec.side.leadin, vec.side.flush, vec.side.err, 1'b0, vec.side.eor, vec.side.sor
          };
          automatic bit marked = vec.side.commit;
          void'(check(
              bits == exp_bits[n],
              $sformatf(
                  "sideband of vector %0d: %02x, expected %02x", n, bits, exp_bits[n])
          ));
          void'(check(
              int'(vec.side.nvalid) == exp_nvalid[n],
              $sformatf(
                  "nvalid of vector %0d: %0d, expected %0d", n, vec.side.nvalid, exp_nvalid[n])
          ));
          void'(check(
              marked == (launch_seen && n == launched_vidx && !vec.side.flush),
              $sformatf(
                  "commit mark on vector %0d", n)
          ));
          for (int k = 0; k < NUM_TRIB; k++) begin
            for (int s = 0; s < VEC_SAMPLES; s++) begin
              void'(check(
                  vec.samp[k][s] == exp_samp[n][k][s],
                  $sformatf(
                      "vector %0d tributary %0d sample %0d: %0d, expected %0d",
                      n,
                      k,
                      s,
                      vec.samp[k][s],
                      exp_samp[n][k][s])
              ));
            end
          end
          if (!vec.side.flush) begin
            void'(check(
                clock_count - pulse_clock[seen_data] == 11,
                $sformatf(
                    "vector %0d left %0d clocks after its credit pulse",
                    n,
                    clock_count - pulse_clock[seen_data])
            ));
            if (seen_data == 0) first_data_clock = clock_count;
            data_clock[seen_data] = clock_count;
            last_data_clock = clock_count;
            seen_data++;
          end
          seen_vectors++;
        end
      end
      if (tones.valid) begin
        if (aborted) begin
          fail("tones after clear or reset");
        end else if (seen_tones >= seen_data) begin
          fail($sformatf("tones of data vector %0d ahead of the vector", seen_tones));
        end else begin
          automatic int m = seen_tones;
          void'(check(
              clock_count - data_clock[m] == 4,
              $sformatf(
                  "tones of vector %0d left %0d clocks after the vector", m,
                  clock_count - data_clock[m])
          ));
          void'(check(
              tones.sor == exp_bits[m][0] && tones.eor == exp_bits[m][1],
              $sformatf(
                  "tone marks of vector %0d: sor %0d eor %0d, expected %0d %0d", m, tones.sor,
                  tones.eor, exp_bits[m][0], exp_bits[m][1])
          ));
          void'(check(
              tones.commit == (launch_seen && m == launched_vidx),
              $sformatf(
                  "tone commit mark on vector %0d", m)
          ));
          for (int e = 0; e < TONE_ENTRIES; e++) begin
            for (int part = 0; part < 2; part++) begin
              automatic vn_tone_part_t seen = tones.entry[e][part];
              automatic string name = part == 0 ? "real" : "imaginary";
              void'(check(
                  seen == exp_tone[m][e][part],
                  $sformatf(
                      "vector %0d tone %0d %s part: %0d, expected %0d",
                      m,
                      e,
                      name,
                      seen,
                      exp_tone[m][e][part])
              ));
            end
          end
          seen_tones++;
        end
      end
      if (s_min_valid) begin
        void'(check(int'(s_min) == expect_s_min,
                    $sformatf("s_min %0d, expected %0d", s_min, expect_s_min)));
        void'(check(timing_step == shown_step,
                    $sformatf("timing step %h after %0d issues, expected %h", timing_step,
                              issued_data, shown_step)));
        void'(check($signed(timing_integ) <= loop_clamp && $signed(timing_integ) >= -loop_clamp,
                    $sformatf("timing integrator %h outside the clamp %0d", timing_integ,
                              loop_clamp)));
      end
      prev_vec_valid  = vec.valid;
      prev_commit_req = commit_req;
    end else begin
      prev_vec_valid  = 1'b0;
      prev_commit_req = 1'b0;
    end
  end

  // stimulus
  int fd;

  task automatic read_record(output bit found);
    int code;
    int value[4];
    string tag;
    found = 1'b0;
    code  = $fscanf(fd, " %s", tag);
    if (code != 1) return;
    if (tag != "R") $fatal(1, "case file out of step: %s", tag);
    code = $fscanf(
        fd,
        " %h %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %h %d %d %d %d %d %d %d %d %d %h",
        ratio,
        count,
        rec_error,
        half,
        log2_block,
        commit_at,
        data_vectors,
        total_vectors,
        expect_s_min,
        group_count,
        abort_kind,
        abort_at,
        loop_closed,
        loop_kp_shift,
        loop_ki_shift,
        loop_clamp,
        expect_integ,
        pull_sub_log2,
        pull_blocks,
        pull_lag,
        smooth_shift,
        diagonal,
        pull_enable,
        target,
        ramp_shift,
        hold,
        expect_rate
    );
    if (code != 27) $fatal(1, "bad record line");
    if (ratio < 32'h0A00_0000) expect_step = 32'h0A00_0000;
    else if (ratio > 32'h4000_0000) expect_step = 32'h4000_0000;
    else expect_step = ratio;
    if (count > MAX_SAMPLES || group_count > MAX_GROUPS || total_vectors > MAX_VECTORS)
      $fatal(1, "record too large for the testbench");
    for (int t = 0; t < count; t++) begin
      code = $fscanf(fd, " S %h %h %h %h", value[0], value[1], value[2], value[3]);
      if (code != 4) $fatal(1, "bad sample line %0d", t);
      for (int k = 0; k < NUM_TRIB; k++) samples[t][k] = RS_SAMP_W'(value[k]);
    end
    for (int g = 0; g < group_count; g++) begin
      code = $fscanf(fd, " G %d %d", group_size[g], group_gap[g]);
      if (code != 2) $fatal(1, "bad group line %0d", g);
    end
    for (int n = 0; n < total_vectors; n++) begin
      code = $fscanf(fd, " V %h %d %d %h", exp_bits[n], exp_nvalid[n], exp_retired[n], exp_step[n]);
      if (code != 4) $fatal(1, "bad vector line %0d", n);
      for (int k = 0; k < NUM_TRIB; k++) begin
        for (int s = 0; s < VEC_SAMPLES; s++) begin
          code = $fscanf(fd, " %h", value[0]);
          if (code != 1) $fatal(1, "bad sample word of vector %0d", n);
          exp_samp[n][k][s] = RS_SAMP_W'(value[0]);
        end
      end
      if (n < data_vectors) begin
        for (int i = 0; i < 2 * TONE_ENTRIES; i++) begin
          code = i == 0 ? $fscanf(fd, " T %h", value[0]) : $fscanf(fd, " %h", value[0]);
          if (code != 1) $fatal(1, "bad tone line of vector %0d", n);
          exp_tone[n][i/2][i%2] = TONE_W'(value[0]);
        end
      end
    end
    found = 1'b1;
  endtask

  task automatic idle_inputs();
    grp = '0;
    rec_start = 1'b0;
    clear = 1'b0;
  endtask

  task automatic drive_groups();
    int next = 0;
    for (int g = 0; g < group_count; g++) begin
      repeat (group_gap[g]) @(negedge clk);
      while (outstanding + group_size[g] > RS_BUF_SAMPLES) @(negedge clk);
      grp = '0;
      grp.valid = 1'b1;
      grp.first = (g == 0);
      grp.last = (g == group_count - 1);
      grp.err = grp.last && rec_error != 0;
      grp.count = GRP_COUNT_W'(group_size[g]);
      for (int s = 0; s < group_size[g]; s++) begin
        for (int k = 0; k < NUM_TRIB; k++) grp.samp[k][s] = samples[next+s][k];
      end
      outstanding += group_size[g];
      next += group_size[g];
      @(negedge clk);
      grp = '0;
    end
  endtask

  task automatic drive_commit();
    if (commit_at < 0) return;
    repeat (commit_at) @(negedge clk);
    commit_req   = 1'b1;
    request_open = 1'b1;
    while (!launch_seen && seen_data < data_vectors) @(negedge clk);
    commit_req = 1'b0;
    @(negedge clk);
    request_open = 1'b0;
  endtask

  task automatic drive_abort();
    repeat (abort_at) @(negedge clk);
    if (abort_kind == 1) begin
      clear = 1'b1;
      @(negedge clk);
      clear   = 1'b0;
      aborted = 1'b1;
    end else begin
      rst_ni  = 1'b0;
      aborted = 1'b1;
      repeat (2) @(negedge clk);
      rst_ni = 1'b1;
    end
  endtask

  // groups of 16 without gaps, so up to 4 samples per symbol a vector issues every clock
  function automatic bit full_rate();
    for (int g = 0; g < group_count - 1; g++) begin
      if (group_size[g] != GRP_SAMPLES || group_gap[g] != 0) return 1'b0;
    end
    return group_gap[group_count-1] == 0;
  endfunction

  task automatic run_record();
    int start_clock;
    seen_vectors = 0;
    seen_data = 0;
    seen_tones = 0;
    issued_data = 0;
    launched_vidx = -1;
    expect_launch_vidx = -1;
    launch_seen = 1'b0;
    request_open = 1'b0;
    aborted = 1'b0;
    outstanding = 0;

    rec_cfg = '0;
    rec_cfg.ratio = ratio;
    blk_act = '0;
    blk_pend = '0;
    blk_act.bps_phases = half ? BPS_PHASES_64 : BPS_PHASES_8;
    blk_pend.bps_phases = half ? BPS_PHASES_64 : BPS_PHASES_32;
    blk_act.timing_closed = loop_closed != 0;
    blk_act.timing_kp_shift = 5'(loop_kp_shift);
    blk_act.timing_ki_shift = 5'(loop_ki_shift);
    blk_act.timing_clamp = 16'(loop_clamp);
    blk_pend.timing_closed = blk_act.timing_closed;
    blk_pend.timing_kp_shift = blk_act.timing_kp_shift;
    blk_pend.timing_ki_shift = blk_act.timing_ki_shift;
    blk_pend.timing_clamp = blk_act.timing_clamp;
    // pull-in fields of the record
    blk_act.timing_pull_sub_log2 = 4'(pull_sub_log2);
    blk_act.timing_pull_lag = 4'(pull_lag);
    blk_act.timing_pull_blocks = 4'(pull_blocks);
    blk_act.timing_smooth_shift = 4'(smooth_shift);
    blk_act.timing_diagonal = diagonal != 0;
    blk_act.timing_pull_enable = pull_enable != 0;
    blk_act.timing_target = 16'(target);
    blk_act.timing_ramp_shift = 5'(ramp_shift);
    blk_act.timing_hold = hold != 0;
    blk_pend.timing_pull_sub_log2 = blk_act.timing_pull_sub_log2;
    blk_pend.timing_pull_lag = blk_act.timing_pull_lag;
    blk_pend.timing_pull_blocks = blk_act.timing_pull_blocks;
    blk_pend.timing_smooth_shift = blk_act.timing_smooth_shift;
    blk_pend.timing_diagonal = blk_act.timing_diagonal;
    blk_pend.timing_pull_enable = blk_act.timing_pull_enable;
    blk_pend.timing_target = blk_act.timing_target;
    blk_pend.timing_ramp_shift = blk_act.timing_ramp_shift;
    blk_pend.timing_hold = blk_act.timing_hold;
    shown_step = expect_step;
    block_log2 = BLOCK_LOG2_W'(log2_block);
    active = 1'b1;

    @(negedge clk);
    rec_start = 1'b1;
    @(negedge clk);
    rec_start   = 1'b0;
    start_clock = clock_count;
    while (!s_min_valid) @(negedge clk);

    if (abort_kind != 0) begin
      fork
        drive_groups();
      join_none
      drive_abort();
      disable fork;
      grp = '0;
      clear = 1'b0;
      rst_ni = 1'b1;
      repeat (30) @(negedge clk);
      void'(check(
          !s_min_valid && !ocred_ret_valid && !commit_launch && samp_credit_ret == '0 &&
              !tones.valid,
          "outputs quiet after clear or reset"
      ));
      void'(check(timing_step == '0 && timing_integ == '0,
                  $sformatf("timing step %h and integrator %h after clear or reset",
                            timing_step, timing_integ)));
      void'(check(seen_vectors < total_vectors, "abort came after the record had finished"));
    end else begin
      fork
        drive_groups();
        drive_commit();
      join
      while (seen_vectors < total_vectors && clock_count - start_clock < WATCHDOG) @(negedge clk);
      repeat (20) @(negedge clk);
      void'(check(
          seen_vectors == total_vectors,
          $sformatf(
              "%0d vectors, expected %0d", seen_vectors, total_vectors)
      ));
      void'(check(
          issued_data == data_vectors,
          $sformatf(
              "%0d credit returns, expected %0d", issued_data, data_vectors)
      ));
      void'(check(outstanding == 0, $sformatf("%0d sample credits not returned", outstanding)));
      void'(check(seen_tones == data_vectors,
                  $sformatf("tones of %0d vectors, expected %0d", seen_tones, data_vectors)));
      void'(check(!s_min_valid, "s_min still valid after the record"));
      void'(check(timing_step == exp_step[data_vectors-1],
                  $sformatf("timing step %h after the record, expected %h", timing_step,
                            exp_step[data_vectors-1])));
      void'(check(timing_rate == expect_rate,
                  $sformatf("timing rate %h after the record, expected %h", timing_rate,
                            expect_rate)));
      void'(check(timing_integ == expect_integ,
                  $sformatf("timing integrator %h after the record, expected %h", timing_integ,
                            expect_integ)));
      if (commit_at >= 0 && expect_launch_vidx >= 0) begin
        void'(check(launch_seen, "commit requested but never launched"));
      end
      if (commit_at >= 0 && expect_launch_vidx < 0) begin
        void'(check(!launch_seen, "commit launched without a qualifying vector"));
      end
      if (full_rate() && data_vectors > 32 && ratio <= 32'h2000_0000 && !half) begin
        $display("record %0d: %0d data vectors in %0d clocks", records, data_vectors,
                 last_data_clock - first_data_clock + 1);
        void'(check(
            last_data_clock - first_data_clock < data_vectors + 4,
            $sformatf(
                "%0d data vectors took %0d clocks",
                data_vectors,
                last_data_clock - first_data_clock + 1)
        ));
      end
    end
    active = 1'b0;
    records++;
  endtask

  initial begin
    string path;
    bit found;
    if (!$value$plusargs("cases=%s", path)) path = "cases.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    idle_inputs();
    commit_req = 1'b0;
    rec_cfg = '0;
    blk_act = '0;
    blk_pend = '0;
    block_log2 = '0;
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
    $display("resampler: %0d records, %0d checks", records, checks);
    $display("%0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    if (errors != 0) $fatal(1, "resampler: %0d errors", errors);
    $finish;
  end

endmodule
