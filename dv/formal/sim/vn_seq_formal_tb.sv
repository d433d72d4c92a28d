module vn_seq_formal_tb;

  import vn_eq_pkg::*;
  import vn_eq_regs_pkg::*;
  import vn_formal_sim_pkg::*;

  localparam int unsigned COVERS = 7;
  localparam int unsigned CLOCKS = 100000;

  logic                     clk;
  logic                     rst_n = 1'b0;
  logic                     push = 1'b0;
  vn_desc_t                 push_desc = '0;
  vn_rec_cfg_t              push_cfg = '0;
  logic                     commit = 1'b0;
  vn_blk_cfg_t              blk_shadow = '0;
  logic                     srst = 1'b0;
  logic                     halt = 1'b0;
  logic                     src_rd_err = 1'b0;
  logic                     src_len_err = 1'b0;
  logic                     src_idle = 1'b1;
  logic                     snk_wr_err = 1'b0;
  logic                     snk_done = 1'b0;
  logic                     snk_idle = 1'b1;
  logic                     commit_launch = 1'b0;
  logic        [VIDX_W-1:0] commit_vidx = '0;
  logic                     commit_exit = 1'b0;

  vn_seq_formal u_wrap (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .push_i         (push),
      .push_desc_i    (push_desc),
      .push_cfg_i     (push_cfg),
      .commit_i       (commit),
      .blk_shadow_i   (blk_shadow),
      .srst_i         (srst),
      .halt_i         (halt),
      .src_rd_err_i   (src_rd_err),
      .src_len_err_i  (src_len_err),
      .src_idle_i     (src_idle),
      .snk_wr_err_i   (snk_wr_err),
      .snk_done_i     (snk_done),
      .snk_idle_i     (snk_idle),
      .commit_launch_i(commit_launch),
      .commit_vidx_i  (commit_vidx),
      .commit_exit_i  (commit_exit)
  );

  vn_formal_sim_harness #(
      .COVERS(COVERS),
      .CLOCKS(CLOCKS),
      .NAME  ("vn_seq_formal_tb")
  ) u_harness (
      .clk_o   (clk),
      .rst_ni  (rst_n),
      .covers_i(u_wrap.covers)
  );

  // the output side reports one snk_done_i per record, after a random number of clocks
  int unsigned missed = 0;
  int unsigned records = 0;
  int unsigned commits = 0;
  int unsigned busy_pct = 50;
  logic        done_sent = 1'b0;

  initial begin
    seed_random();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned clock = 0; clock < CLOCKS; clock++) begin
      @(negedge clk);
      if (clock % 256 == 0) begin
        busy_pct = $urandom_range(100);
      end
      if (u_wrap.rec_start) begin
        done_sent = 1'b0;
        records++;
      end

      push       = $urandom_range(99) < 8;
      push_desc  = vn_desc_t'(random_bits(1024));
      push_cfg   = vn_rec_cfg_t'(random_bits(1024));
      commit     = $urandom_range(99) < 4;
      blk_shadow = vn_blk_cfg_t'(random_bits(1024));

      // most pushes and commits pass the range checks
      if ($urandom_range(9) != 0) begin
        push_desc.length = REC_LEN_W'($urandom_range(1, 4096) * 64);
        push_desc.src_addr[5:0] = '0;
        push_desc.dst_sym_addr[5:0] = '0;
        push_desc.dst_dec_addr[5:0] = '0;
        push_desc.coef_init = vn_coef_init_e'($urandom_range(2));
        push_cfg.ratio = RATIO_W'($urandom_range(RATIO_MIN, RATIO_MAX));
        push_cfg.adc_bits = 4'($urandom_range(ADC_BITS_LO, ADC_BITS_HI));
        push_cfg.deskew = '0;
        push_cfg.modulation = vn_mod_e'($urandom_range(2));
      end
      if ($urandom_range(9) != 0) begin
        blk_shadow.mimo_taps[0] = 1'b1;
        blk_shadow.bfly_taps = BFLY_TAPS_W'($urandom_range(BFLY_TAPS_LO, 7) | 1);
        blk_shadow.bps_window = BPS_WIN_W'($urandom_range(BPS_WINDOW_LO, BPS_WINDOW_HI) | 1);
        blk_shadow.adapt_mode = vn_adapt_mode_e'($urandom_range(ADAPT_MODE_HI));
        blk_shadow.adapt_interval[0] = 1'b1;
        blk_shadow.acq_bfly_taps = BFLY_TAPS_W'($urandom_range(BFLY_TAPS_LO, 7) | 1);
        blk_shadow.acq_mimo_taps[0] = 1'b1;
        blk_shadow.acq_attempts = 4'($urandom_range(ACQ_ATTEMPTS_LO, ACQ_ATTEMPTS_HI));
        blk_shadow.acq_measure_updates[0] = 1'b1;
        blk_shadow.timing_pull_blocks = 4'($urandom_range(2, 12));
        blk_shadow.timing_pull_lag = 4'($urandom_range(1, int'(blk_shadow.timing_pull_blocks) - 1));
        if ($urandom_range(1) == 0) begin
          blk_shadow.acq_blind_delay = 8'(ACQ_BLIND_DELAY);
          blk_shadow.acq_blind_interval = 8'($urandom_range(ACQ_BLIND_INTERVAL_MIN, 255));
        end else begin
          blk_shadow.acq_blind_delay = 8'(ACQ_SHORT_DELAY);
          blk_shadow.acq_blind_interval = 8'($urandom_range(ACQ_SHORT_INTERVAL_MIN, 255));
          blk_shadow.adapt_mimo_frozen = 1'b1;
        end
        blk_shadow.cal_tone_log2 = 4'($urandom_range(CAL_TONE_LOG2_LO, CAL_TONE_LOG2_HI));
        blk_shadow.cal_tone_blocks = 4'($urandom_range(1, 15));
        blk_shadow.cal_iq_log2 = 4'($urandom_range(CAL_IQ_LOG2_LO, CAL_IQ_LOG2_HI));
      end
      commits += 32'(commit);
      srst = $urandom_range(999) < 2;
      halt = $urandom_range(99) < 3;

      src_rd_err = u_wrap.running && $urandom_range(999) < 3;
      src_len_err = u_wrap.running && $urandom_range(999) < 3;
      snk_wr_err = u_wrap.running && $urandom_range(999) < 3;
      src_idle = $urandom_range(99) >= busy_pct;
      snk_idle = $urandom_range(99) >= busy_pct;

      snk_done = u_wrap.running && !done_sent && $urandom_range(99) < 5;
      // the marker rides on a data vector, so none is placed after the record's output is complete
      commit_launch = u_wrap.commit_req && !done_sent && !snk_done && $urandom_range(99) < 30;
      commit_vidx = VIDX_W'($urandom);
      commit_exit = u_wrap.marker_q && ($urandom_range(99) < 20 || (snk_done && !u_wrap.abort));
      done_sent |= snk_done;
    end
    @(negedge clk);

    missed = u_harness.covers_missed();
    $display("records %0d commits %0d", records, commits);
    u_harness.finish(missed);
  end

endmodule
