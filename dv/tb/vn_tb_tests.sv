package vn_tb_tests_pkg;

  import vn_eq_pkg::*;
  import vn_tb_pkg::*;
  import vn_tb_env_pkg::*;

  typedef enum int {
    ACC_RW,
    ACC_RO,
    ACC_W1C,
    ACC_W1A
  } access_e;

  typedef struct {
    addr_t addr;
    string name;
    access_e access;
    word_t reset;
    word_t mask;
  } reg_t;

  class vn_tb_tests;
    vn_tb_env env;
    reg_t regs[$];
    addr_t unmapped[$];
    addr_t readout_samples[5] = '{20'h03000, 20'h03004, 20'h033B8, 20'h04000, 20'h041F8};
    addr_t stats_samples[4] = '{20'h08000, 20'h0FFFC, 20'h10000, 20'h17FFC};
    wr_order_e orders[3] = '{WR_AW_FIRST, WR_W_FIRST, WR_TOGETHER};
    addr_t staged[4] = '{20'h00100, 20'h00108, 20'h0011C, 20'h00208};

    // refused commits: shadow word, bad value, COMMIT_STATUS cause
    addr_t bad_addr[7] = '{
        20'h00308, 20'h00308, 20'h00314, 20'h00318, 20'h00330, 20'h00710, 20'h00318
    };
    word_t bad_value[7] = '{
        32'h0000_1F04,
        32'h0000_020F,
        32'h0000_0802,
        32'h0000_0105,
        32'h0800_2507,
        32'h2608_0006,
        32'h0000_0000
    };
    word_t bad_cause[7] = '{
        32'h0000_0400,
        32'h0000_0800,
        32'h0000_1000,
        32'h0000_2000,
        32'h0000_8000,
        32'h0001_0000,
        32'h0000_4000
    };

    function new(vn_tb_env env);
      this.env = env;
      build_map();
    endfunction

    local function void add(addr_t addr, string name, access_e access, word_t reset = 0,
                            word_t mask = '1);
      reg_t r;
      r.addr   = addr;
      r.name   = name;
      r.access = access;
      r.reset  = reset;
      r.mask   = mask;
      regs.push_back(r);
    endfunction

    // the register map as specified, one entry per word
    local function void build_map();
      string blk_names[BLK_WORDS] = '{
          "TIMING",
          "TIMING_CLAMP",
          "FILTER",
          "FOE",
          "FOE_FREQ",
          "BPS",
          "ADAPT",
          "ADAPT_MU",
          "ADAPT_UPD0",
          "ADAPT_UPD1",
          "STATS",
          "ADAPT_DET",
          "ACQ",
          "ACQ_THRESH",
          "ACQ_EYE",
          "ACQ_MU",
          "ACQ_STEPS",
          "ACQ_INIT",
          "FOE_ALIAS",
          "ADAPT_LOCK",
          "TIMING_PULL",
          "TIMING_TARGET",
          "CAL",
          "CAL_ALIAS",
          "ACQ_BLIND"
      };
      string ber_names[11] = '{
          "BER_STATUS",
          "BITS_LO",
          "BITS_HI",
          "ERRORS_LO",
          "ERRORS_HI",
          "SYNC_LO",
          "SYNC_HI",
          "LOSS_LO",
          "LOSS_HI",
          "SLIPS_LO",
          "SLIPS_HI"
      };
      int ber_offsets[11] = '{'h00, 'h08, 'h0C, 'h10, 'h14, 'h18, 'h1C, 'h20, 'h24, 'h28, 'h2C};

      add(REG_ID, "ID", ACC_RO, 32'h564E_4551);
      add(REG_CTRL, "CTRL", ACC_W1A);
      add(REG_STATUS, "STATUS", ACC_RO, 32'h0000_2000);
      add(REG_BLOCK_LOG2, "BLOCK_LOG2", ACC_RW, 0, 32'h0000_000F);
      add(REG_INT_STATUS, "INT_STATUS", ACC_W1C);
      add(REG_INT_ENABLE, "INT_ENABLE", ACC_RW, 0, 32'h01FF_07FF);
      add(REG_COMMIT_STATUS, "COMMIT_STATUS", ACC_RO);
      add(REG_COMMIT_VIDX, "COMMIT_VIDX", ACC_RO);
      add(REG_REC_STATUS, "REC_STATUS", ACC_RO);
      add(REG_REC_COUNT, "REC_COUNT", ACC_RO);
      add(REG_PUSH_STATUS, "PUSH_STATUS", ACC_RO);

      add(20'h00100, "DESC_SRC_LO", ACC_RW);
      add(20'h00104, "DESC_SRC_HI", ACC_RW, 0, 32'h0000_00FF);
      add(20'h00108, "DESC_LENGTH", ACC_RW);
      add(20'h0010C, "DESC_DST_SYM_LO", ACC_RW);
      add(20'h00110, "DESC_DST_SYM_HI", ACC_RW, 0, 32'h0000_00FF);
      add(20'h00114, "DESC_DST_DEC_LO", ACC_RW);
      add(20'h00118, "DESC_DST_DEC_HI", ACC_RW, 0, 32'h0000_00FF);
      add(20'h0011C, "DESC_FLAGS", ACC_RW, 0, 32'h0000_0013);
      add(REG_DESC_PUSH, "DESC_PUSH", ACC_W1A);

      add(20'h00200, "REC_RATIO", ACC_RW, 32'h1000_0000);
      add(20'h00204, "REC_FORMAT", ACC_RW, 32'h0000_0080, 32'h0000_F3F1);
      add(20'h00208, "REC_DESKEW", ACC_RW);
      add(20'h0020C, "REC_DC_CTRL", ACC_RW, 0, 32'h0000_00F3);
      add(20'h00210, "REC_DC_PRESET0", ACC_RW);
      add(20'h00214, "REC_DC_PRESET1", ACC_RW);
      add(20'h00218, "REC_GAIN_CTRL", ACC_RW, 0, 32'hFFFF_00F7);
      add(20'h0021C, "REC_GAIN_PRESET0", ACC_RW);
      add(20'h00220, "REC_GAIN_PRESET1", ACC_RW);

      for (int i = 0; i < BLK_WORDS; i++) begin
        add(blk_addr(REG_BLK_SHADOW, i), {"BLK_", blk_names[i]}, ACC_RW, BLK_RESET[i],
            BLK_MASK[i]);
        add(blk_addr(REG_BLK_PENDING, i), {"PEND_", blk_names[i]}, ACC_RO, BLK_RESET[i]);
        add(blk_addr(REG_BLK_ACTIVE, i), {"ACT_", blk_names[i]}, ACC_RO, BLK_RESET[i]);
      end

      add(20'h00400, "DC_EST0", ACC_RO);
      add(20'h00404, "DC_EST1", ACC_RO);
      add(20'h00408, "GAIN_EST0", ACC_RO);
      add(20'h0040C, "GAIN_EST1", ACC_RO);
      add(20'h00410, "TIMING_STEP", ACC_RO);
      add(20'h00414, "TIMING_INTEG", ACC_RO);
      add(20'h00418, "FOE_EST", ACC_RO);
      add(20'h0041C, "FOE_COARSE", ACC_RO);
      add(20'h00420, "ADAPT_STATUS", ACC_RO, 32'h0000_0100);
      add(20'h00424, "ADAPT_UPDATES", ACC_RO);
      add(20'h00428, "ADAPT_DET", ACC_RO);
      add(20'h0042C, "ADAPT_SNAP_VIDX", ACC_RO);
      add(20'h00430, "ADAPT_STAGE_VIDX", ACC_RO);
      add(20'h00434, "ADAPT_MEASURE", ACC_RO);
      add(20'h00438, "TIMING_RATE", ACC_RO);
      add(20'h0043C, "CAL_STATUS", ACC_RO);
      add(20'h00440, "CAL_SKEW", ACC_RO);
      add(20'h00444, "CAL_X", ACC_RO, 32'h4000_0000);
      add(20'h00448, "CAL_Y", ACC_RO, 32'h4000_0000);

      for (int pol = 0; pol < NUM_POL; pol++) begin
        addr_t base = pol == 0 ? REG_BER_X : REG_BER_Y;
        for (int i = 0; i < 11; i++)
        add(base + addr_t'(ber_offsets[i]), {pol == 0 ? "X_" : "Y_", ber_names[i]}, ACC_RO);
        for (int i = 0; i < 6; i++)
        add(20'h00600 + addr_t'(64 * pol + 4 * i), $sformatf("STATS_%0d_%0d", pol, i), ACC_RO);
      end
      add(20'h00680, "STATS_STATUS", ACC_RO);
      add(20'h00684, "STATS_SNAP_VIDX", ACC_RO);

      unmapped = '{
          20'h00018,
          20'h0001C,
          20'h00034,
          20'h000FC,
          20'h00124,
          20'h001FC,
          20'h00224,
          20'h003C0,
          20'h0044C,
          20'h00724,
          20'h0073C,
          20'h00764,
          20'h007A4,
          20'h007C0,
          20'h00504,
          20'h00530,
          20'h00544,
          20'h00570,
          20'h006C0,
          20'h00688,
          20'h00800,
          20'h0103C,
          20'h0107C,
          20'h013FC,
          20'h0207C,
          20'h021FC,
          20'h00FFC,
          20'h02200,
          20'h05000,
          20'h07FFC,
          20'h18000,
          20'hFFFFC
      };
    endfunction

    task automatic run();
      case (env.test_name)
        "reg_access": reg_access();
        "hw_reset": reset_test(0);
        "soft_reset": reset_test(1);
        "commit_srst": commit_srst();
        "queue8": data_test(1, 1);
        "queue_full": queue_full();
        "commit_first": held_commits(HOLD_FROM_PUSH);
        "commit_inc": held_commits(HOLD_FROM_RUNNING);
        "mem_slow_b": slow_write_response();
        "stream_empty": stream_empty();
        "taps_commit", "short_records", "mem_traffic", "stream_gaps": data_test(0, 0);
        "ratios", "ratio_long", "packing", "deskew", "deskew_dc", "equalizer", "phase_search",
          "prbs_sync", "prbs_zero", "cycle_slip":
        data_test(0, 0);
        "rerun": rerun();
        "mem_slverr": read_error(RESP_SLVERR);
        "mem_decerr": read_error(RESP_DECERR);
        "mem_bresp": write_error();
        "mem_stop": source_stop();
        "stream_tlast": stream_tlast();
        "throughput": throughput();
        "coef_access": coef_access();
        "dc_limits": data_test(0, 0);
        "stats": stats_test();
        "stats_hw_reset": stats_reset(0);
        "stats_soft_reset": stats_reset(1);
        "bps_small_phase", "bps_overshoot": data_test(0, 0);
        "loop_ppm", "loop_wrap", "loop_dgd", "loop_foe", "loop_commit", "accuracy", "acquisition",
          "pull_range", "pull_low", "pull_high", "pull_short":
          loop_test();
        "loop_srst": reset_test(1);
        "adapt_cma", "adapt_rde", "adapt_dd", "adapt_guard", "adapt_commit", "adapt_mimo": adapt_test();
        "adapt_hw_reset": reset_test(0);
        "adapt_srst": reset_test(1);
        "acq_stages", "acq_restart", "acq_monitor", "acq_aided", "acq_commit", "acq_commit_guard", "acq_freq",
          "cal_commit", "cal_freeze", "cal_readout",
          "acq_blind_short":
          acq_test();
        "cal_skew", "cal_restart", "cal_imbalance", "cal_pair", "cal_nearer", "cal_schedule", "rs_headroom":
          acq_test();
        "acq_hw_reset": reset_test(0, 1);
        "acq_srst": reset_test(1, 1);
        "cal_srst": reset_test(1, 1, 1);
        "acq_rerun": rerun();
        "loop_throughput": throughput();
        "commit_guard_mirror": timed_commits(GUARD_MIRROR_DELAY, 0);
        "commit_strobe_restart": timed_commits(RESTART_STROBE_DELAY, 1);
        "commit_strobe_update": timed_commits(UPDATE_STROBE_DELAY, 1);
        "foe_short_blocks": data_test(0, 0);
        "srst_aided": srst_sweep(400, 80, 12);
        "commit_block_write": timed_commits(BLOCK_WRITE_GAP, 0, 6);
        "pull_count", "pull_count_walk", "pull_count_ends", "pull_range_held": loop_test();
        default: fail($sformatf("no test named %s", env.test_name));
      endcase
    endtask

    task automatic enable_interrupts();
      env.host.wr(REG_INT_ENABLE, IRQ_ALL);
    endtask

    task automatic load_case();
      if (!env.load_script(env.case_dir)) env.finish();
    endtask

    function automatic run_opts_t options(bit back_to_back = 0);
      run_opts_t opt;
      opt.back_to_back = back_to_back;
      opt.skip_commits = 0;
      opt.host_noise = 0;
      opt.first = 0;
      opt.last = '1;
      opt.hold = HOLD_NONE;
      return opt;
    endfunction

    // register map: reset values, access types, strobes, ordering and errors
    task automatic reg_access();
      word_t data;
      word_t pattern;

      // the statistics RAMs clear for 4,096 clocks after reset, and their windows refuse reads
      env.expect_reg(20'h00680, 32'h0000_0010, '1, "STATS_STATUS while clearing after reset");
      foreach (stats_samples[i]) env.host.rd(stats_samples[i], data, RESP_SLVERR);
      env.clocks(4096);

      foreach (regs[i]) env.expect_reg(regs[i].addr, regs[i].reset, '1, {regs[i].name, " reset"});

      env.host.random_order = 1;
      foreach (regs[i]) begin
        reg_t r = regs[i];
        pattern = word_t'(env.rng.next());
        case (r.access)
          ACC_RW: begin
            env.host.wr(r.addr, pattern);
            env.expect_reg(r.addr, pattern & r.mask, '1, {r.name, " written"});
            env.host.wr(r.addr, ~pattern);
            env.expect_reg(r.addr, ~pattern & r.mask, '1, {r.name, " inverted"});
            env.host.wr(r.addr, r.reset);
          end
          ACC_RO: begin
            env.host.wr(r.addr, pattern);
            env.expect_reg(r.addr, r.reset, '1, {r.name, " after a write"});
          end
          ACC_W1C: begin
            env.host.wr(r.addr, '1);
            env.expect_reg(r.addr, 0, '1, {r.name, " after clearing"});
          end
          ACC_W1A: begin
            env.host.wr(r.addr, 0);
            env.expect_reg(r.addr, 0, '1, {r.name, " after a zero write"});
          end
          default: ;
        endcase
      end

      // byte strobes
      begin
        logic [1:0] resp;
        env.host.wr(20'h00208, 32'h1122_3344);
        env.host.write(20'h00208, 32'hAABB_CCDD, resp, 4'b0101);
        if (resp != RESP_OKAY) fail("strobed write answered an error");
        env.expect_reg(20'h00208, 32'h11BB_33DD, '1, "REC_DESKEW after a strobed write");
        env.host.write(20'h00004, 32'h0000_0003, resp, 4'b0010);
        env.expect_reg(REG_STATUS, 32'h0000_2000, '1, "STATUS after CTRL write without lane 0");
        env.host.wr(20'h00208, 0);
      end

      // coefficient windows
      for (int n = 0; n < 24; n++) begin
        int unsigned filter = env.rng.below(16);
        int unsigned tap = n < 4 ? 15 : env.rng.below(15);
        addr_t a = REG_MIMO_COEF + addr_t'(4 * (16 * filter + tap));
        pattern = word_t'(env.rng.next());
        if (tap == 15) begin
          env.host.wr(a, pattern, RESP_SLVERR);
          env.host.rd(a, data, RESP_SLVERR);
        end else begin
          env.host.wr(a, pattern);
          env.expect_reg(a, {{16{pattern[15]}}, pattern[15:0]}, '1, $sformatf(
                         "MIMO_COEF f%0d t%0d", filter, tap));
        end
      end
      for (int n = 0; n < 24; n++) begin
        int unsigned filter = env.rng.below(4);
        int unsigned tap = n < 4 ? 31 : env.rng.below(31);
        addr_t a = REG_BFLY_COEF + addr_t'(4 * (32 * filter + tap));
        pattern = word_t'(env.rng.next());
        if (tap == 31) begin
          env.host.wr(a, pattern, RESP_SLVERR);
          env.host.rd(a, data, RESP_SLVERR);
        end else begin
          env.host.wr(a, pattern);
          env.expect_reg(a, pattern, '1, $sformatf("BFLY_COEF f%0d t%0d", filter, tap));
        end
      end

      // unmapped addresses, and a refused write changes nothing
      foreach (unmapped[i]) begin
        env.host.wr(unmapped[i], '1, RESP_SLVERR);
        env.host.rd(unmapped[i], data, RESP_SLVERR);
      end
      env.host.wr(REG_MIMO_COEF + 20'h38, 32'h0000_1234);
      env.host.wr(REG_MIMO_COEF + 20'h40, 32'h0000_4321);
      env.host.wr(REG_MIMO_COEF + 20'h3C, '1, RESP_SLVERR);
      env.expect_reg(REG_MIMO_COEF + 20'h38, 32'h0000_1234, '1,
                     "MIMO_COEF f0 t14 after a refused write");
      env.expect_reg(REG_MIMO_COEF + 20'h40, 32'h0000_4321, '1,
                     "MIMO_COEF f1 t0 after a refused write");

      // readout windows: no coefficient snapshot yet, and writes are ignored
      foreach (readout_samples[i]) begin
        env.host.wr(readout_samples[i], '1);
        env.host.rd(readout_samples[i], data, RESP_SLVERR);
      end
      foreach (stats_samples[i]) begin
        env.host.wr(stats_samples[i], '1);
        env.expect_reg(stats_samples[i], 0, '1, $sformatf("window word 0x%05h after a write",
                                                          stats_samples[i]));
      end

      // action bits read as 0, and STATS_CLEAR clears the RAMs again
      env.host.wr(REG_CTRL, 32'h0000_0018);
      env.expect_reg(REG_CTRL, 0, '1, "CTRL after SNAP_TRIGGER and STATS_CLEAR");
      env.expect_reg(20'h00680, 32'h0000_0010, '1, "STATS_STATUS after STATS_CLEAR");
      env.host.rd(20'h10000, data, RESP_SLVERR);
      env.clocks(4096);
      env.expect_reg(20'h00680, 0, '1, "STATS_STATUS after the clear");
      env.expect_reg(20'h10000, 0, '1, "HIST after the clear");
      env.host.wr(20'h00328, 32'h0000_0001);
      env.host.wr(REG_CTRL, 32'h0000_0001);
      env.expect_reg(20'h00680, 32'h0000_0001, '1, "STATS_STATUS with HIST_RUN committed");
      env.host.rd(20'h10000, data, RESP_SLVERR);
      env.host.wr(20'h00328, 0);
      env.host.wr(REG_CTRL, 32'h0000_0001);
      env.expect_reg(20'h00680, 0, '1, "STATS_STATUS with HIST_RUN cleared");
      env.host.wr(REG_INT_STATUS, '1);
      env.host.wr(REG_CTRL, 32'h0000_0004);
      env.expect_reg(REG_CTRL, 0, '1, "CTRL after COEF_SNAP");
      env.expect_reg(20'h00420, 32'h0000_0100, '1, "ADAPT_STATUS with a snapshot pending");
      env.host.rd(20'h03000, data, RESP_SLVERR);

      // each write order, and reads overlapping writes
      foreach (orders[i]) begin
        env.host.random_order = 0;
        env.host.order = orders[i];
        for (int n = 0; n < 4; n++) begin
          pattern = word_t'(env.rng.next());
          env.host.max_skew = 1 + 3 * n;
          env.host.wr(20'h00108, pattern);
          env.expect_reg(20'h00108, pattern, '1, $sformatf("DESC_LENGTH order %0d", i));
        end
      end
      env.host.random_order = 1;
      env.host.wr(REG_REC_RATIO, 32'h1234_5678);
      for (int n = 0; n < 32; n++) begin
        word_t old_value;
        word_t after = word_t'(env.rng.next());
        env.host.rd(20'h00108, old_value);
        fork
          env.host.wr(20'h00108, after);
          env.host.rd_expect(REG_REC_RATIO, 32'h1234_5678, '1, "REC_RATIO during a write");
        join
        fork
          env.host.wr(REG_REC_RATIO, 32'h1234_5678);
          begin
            env.host.rd(20'h00108, data);
            if (data !== after)
              fail($sformatf("DESC_LENGTH read 0x%08h after writing 0x%08h", data, after));
          end
        join
        fork
          env.host.wr(20'h00110, word_t'(n));
          begin
            env.host.rd(20'h00110, data);
            if (data !== word_t'(n) && data !== word_t'(n == 0 ? 0 : n - 1))
              fail($sformatf("DESC_DST_SYM_HI read 0x%08h while writing %0d", data, n));
          end
        join
      end
      env.host.wr(REG_REC_RATIO, 32'h1000_0000);
      env.host.wr(20'h00110, 0);
      env.host.wr(20'h00108, 0);

      // refused pushes and the interrupt line
      env.host.wr(REG_INT_ENABLE, 32'h1 << IRQ_DESC_REJECT);
      env.expect_irq(0, "before a refused push");
      env.host.wr(REG_DESC_PUSH, 32'h1);
      env.expect_reg(REG_PUSH_STATUS, 32'h0000_0002, '1, "PUSH_STATUS for length 0");
      env.expect_reg(REG_INT_STATUS, 32'h1 << IRQ_DESC_REJECT, '1,
                     "INT_STATUS after a refused push");
      env.expect_irq(1, "after a refused push");
      env.host.wr(20'h00100, 32'h0000_0020);
      env.host.wr(20'h00108, 32'h0000_0006);
      env.host.wr(20'h0011C, 32'h0000_0003);
      env.host.wr(REG_REC_RATIO, 32'h0900_0000);
      env.host.wr(REG_REC_FORMAT, 32'h0000_0350);
      env.host.wr(20'h00208, 32'h0000_4100);
      env.host.wr(REG_DESC_PUSH, 32'h1);
      env.expect_reg(REG_PUSH_STATUS, 32'h0000_00FE, '1,
                     "PUSH_STATUS with every field out of range");
      env.expect_reg(REG_STATUS, 32'h0000_2000, '1, "STATUS after refused pushes");
      env.host.wr(REG_INT_STATUS, 32'h1 << IRQ_DESC_REJECT);
      env.expect_irq(0, "after clearing DESC_REJECT");
      env.expect_reg(REG_INT_STATUS, 0, '1, "INT_STATUS after clearing");
      foreach (staged[i]) env.host.wr(staged[i], 0);
      env.host.wr(REG_REC_RATIO, 32'h1000_0000);
      env.host.wr(REG_REC_FORMAT, 32'h0000_0080);

      // refused and direct commits
      env.host.wr(REG_INT_ENABLE, (32'h1 << IRQ_COMMIT_REJECT) | (32'h1 << IRQ_COMMIT_DONE));
      foreach (bad_addr[i]) begin
        addr_t a = bad_addr[i];
        word_t keep;
        env.host.rd(a, keep);
        env.host.wr(a, bad_value[i]);
        env.host.wr(REG_CTRL, 32'h1);
        env.expect_reg(REG_COMMIT_STATUS, bad_cause[i], 32'h0001_FF00, $sformatf(
                       "COMMIT_STATUS, case %0d", i));
        env.expect_reg(REG_INT_STATUS, 32'h1 << IRQ_COMMIT_REJECT, '1,
                       "INT_STATUS after a refused commit");
        env.expect_irq(1, "after a refused commit");
        env.host.wr(REG_INT_STATUS, 32'h1 << IRQ_COMMIT_REJECT);
        env.expect_irq(0, "after clearing COMMIT_REJECT");
        env.expect_reg(a + 20'h40, keep, '1, "pending copy after a refused commit");
        env.expect_reg(a + 20'h80, keep, '1, "active copy after a refused commit");
        env.host.wr(a, keep);
      end
      env.host.wr(20'h00308, 32'h0001_0905);
      env.host.wr(20'h00314, 32'h0000_4103);
      env.host.wr(REG_CTRL, 32'h1);
      env.expect_reg(REG_STATUS, 32'h0000_2000, '1, "STATUS after a direct commit");
      env.expect_reg(REG_COMMIT_STATUS, 32'h0000_4001, 32'h0000_7F01,
                     "COMMIT_STATUS after a direct commit keeps the last causes");
      env.expect_reg(REG_COMMIT_VIDX, 32'hFFFF_FFFF, '1, "COMMIT_VIDX after a direct commit");
      env.expect_reg(REG_INT_STATUS, 32'h1 << IRQ_COMMIT_DONE, '1,
                     "INT_STATUS after a direct commit");
      env.expect_reg(20'h00348, 32'h0001_0905, '1, "pending BLK_FILTER");
      env.expect_reg(20'h00388, 32'h0001_0905, '1, "active BLK_FILTER");
      env.expect_reg(20'h00394, 32'h0000_4103, '1, "active BLK_BPS");
      env.host.wr(REG_INT_STATUS, '1);
      env.expect_irq(0, "after clearing COMMIT_DONE");
      env.host.wr(REG_INT_ENABLE, 0);
      env.finish();
    endtask

    // wait until results are leaving, so a reset lands in mid-traffic
    task automatic wait_traffic(string what);
      longint unsigned start = env.cycle;
      longint unsigned base = env.mem != null ? longint'(env.mem.wr_beats) : longint'(env.snk.beats.size());
      forever begin
        longint unsigned now = env.mem != null ? longint'(env.mem.wr_beats) : longint'(env.snk.beats.size());
        if (now > base + 2) break;
        if (env.cycle - start > 400_000) begin
          fail($sformatf("%s: no output seen before the reset", what));
          break;
        end
        env.clocks(1);
      end
    endtask

    // a read and a write presented in the first cycle after a reset ends
    task automatic first_access(string what);
      fork
        env.host.rd_expect(REG_ID, 32'h564E_4551, '1, {"ID in the first cycle after ", what});
        env.host.wr(REG_BLOCK_LOG2, 32'h3);
      join
      env.expect_reg(REG_BLOCK_LOG2, 32'h3, '1, {
                     "BLOCK_LOG2 written in the first cycle after ", what});
    endtask

    // forget what the aborted traffic left behind
    task automatic drop_traffic();
      env.armed   = 0;
      env.pending = 0;
      env.expects.delete();
      if (env.mem != null) begin
        env.mem.written.delete();
        env.mem.bytes_written = 0;
      end
    endtask

    // an output packet open at a soft reset is closed by one abort beat
    task automatic check_abort_beat();
      sbeat_t b;
      if (env.snk.beats.size() == env.sink_position) begin
        fail("soft reset: no output beat seen from the aborted record");
        return;
      end
      b = env.snk.beats[$];
      if (!b.last || b.keep != 0 || b.user != 8'h0C)
        fail($sformatf(
             "soft reset: packet closed by TLAST %0b TKEEP 0x%016h TUSER 0x%02h",
             b.last,
             b.keep,
             b.user
             ));
      env.sink_position = env.snk.beats.size();
    endtask

    // hardware reset or soft reset in mid-traffic, then the case checked from there
    task automatic reset_test(bit soft_reset, bit staged = 0, bit calibrating = 0);
      run_opts_t opt = options();
      word_t value;
      word_t count_before;
      int unsigned sink_stall = 0;
      load_case();
      enable_interrupts();
      env.host.wr(REG_BLOCK_LOG2, 32'h0);
      env.start_record(0, env.case_dir, opt);
      wait_traffic(soft_reset ? "soft reset" : "hardware reset");

      // a staged case resets in its frequency stage, so that the reset has a stage to undo
      if (staged && !calibrating)
        env.poll(REG_ADAPT, 32'h700, 32'h300, "stage 3 before the reset", 2_000_000, 0);

      // a calibrating case resets between the skew load and the end of stage 0
      if (calibrating) begin
        env.poll(REG_CAL, 32'h1, 32'h1, "CAL_STATUS.DONE before the reset", 2_000_000, 0);
        env.expect_reg(REG_ADAPT, 32'h0, 32'h700, "stage 0 just before the reset");
      end

      if (!soft_reset) begin
        env.armed = 0;
        @(posedge env.sys.clk_i);
        env.sys.rst_ni <= 1'b0;
        if (env.src != null) env.src.abandon();
        env.clocks(10);
        env.sys.rst_ni <= 1'b1;
        first_access("hardware reset");
        env.expect_reg(REG_STATUS, 32'h0000_2000, '1, "STATUS after hardware reset");
        env.expect_reg(REG_REC_COUNT, 0, '1, "REC_COUNT after hardware reset");
        env.expect_reg(REG_INT_STATUS, 0, '1, "INT_STATUS after hardware reset");
        env.expect_reg(REG_INT_ENABLE, 0, '1, "INT_ENABLE after hardware reset");
        env.expect_reg(REG_REC_RATIO, 32'h1000_0000, '1, "REC_RATIO after hardware reset");
        for (int i = 0; i < BLK_WORDS; i++)
        env.expect_reg(blk_addr(REG_BLK_ACTIVE, i), BLK_RESET[i], '1, "active set after reset");
        env.rec_count = 0;
        if (env.snk != null) env.sink_position = env.snk.beats.size();
      end else begin
        env.rd(REG_REC_COUNT, count_before);

        // hold the output so the stream build's abort, which waits for the offered
        // beat, outlasts the refused push and commit below
        if (env.snk != null) begin
          sink_stall = env.snk.stall_pct;
          env.snk.stall_pct = 100;
        end
        env.host.wr(REG_CTRL, 32'h2);
        env.rd(REG_CTRL, value);
        if (!value[1]) fail("CTRL.SOFT_RESET does not read 1 while the soft reset runs");
        env.host.wr(REG_DESC_PUSH, 32'h1);
        env.host.wr(REG_CTRL, 32'h1);
        env.rd(REG_STATUS, value);
        if (value[ST_SRST_BUSY]) begin
          env.expect_reg(REG_PUSH_STATUS, 32'h1, 32'h1, "PUSH_STATUS.REJ_SRST");
          env.expect_reg(REG_COMMIT_STATUS, 32'h0200, 32'h0200, "COMMIT_STATUS.REJ_SRST");
        end else begin
          fail("soft reset ended before the push and commit could be refused");
        end
        if (env.snk != null) env.snk.stall_pct = sink_stall;
        env.poll(REG_STATUS, 32'h1 << ST_SRST_BUSY, 0, "soft reset", 400_000, 0);
        first_access("soft reset");
        env.rd(REG_INT_STATUS, value);
        if (!value[IRQ_SRST_DONE]) fail("INT_STATUS.SRST_DONE not set after the soft reset");
        if (value[IRQ_REC_DONE]) fail("the aborted record reported REC_DONE");
        if (!value[IRQ_DESC_REJECT] || !value[IRQ_COMMIT_REJECT])
          fail($sformatf("INT_STATUS 0x%08h after refused push and commit", value));
        env.expect_reg(REG_REC_COUNT, count_before, '1, "REC_COUNT after soft reset");
        env.expect_reg(REG_STATUS, 32'h0000_2000, '1, "STATUS after soft reset");
        env.expect_reg(REG_INT_ENABLE, IRQ_ALL, '1, "INT_ENABLE kept by soft reset");
        env.expect_reg(REG_REC_RATIO, env.shadow[REG_REC_RATIO], '1,
                       "REC_RATIO kept by soft reset");
        env.host.wr(REG_INT_STATUS, '1);
        env.rec_count = count_before;
        if (env.snk != null) check_abort_beat();
      end
      if (staged) begin
        env.expect_reg(REG_ADAPT, 32'h0000_0100, 32'h000F_773F, "ADAPT_STATUS after the reset");
        env.expect_reg(REG_STAGE_VIDX, 0, '1, "ADAPT_STAGE_VIDX after the reset");
      end
      if (calibrating) begin
        env.expect_reg(REG_CAL, 0, '1, "CAL_STATUS after the reset");
        env.expect_reg(REG_CAL + 20'h4, 0, '1, "CAL_SKEW after the reset");
        env.expect_reg(REG_CAL + 20'h8, 32'h4000_0000, '1, "CAL_X after the reset");
        env.expect_reg(REG_CAL + 20'hC, 32'h4000_0000, '1, "CAL_Y after the reset");
      end

      drop_traffic();
      enable_interrupts();
      monitors_on = 1;
      if (staged) acq_records(opt);
      else env.run_records(env.case_dir, opt);
      env.finish();
    endtask

    // soft reset with a commit marker inside the datapath
    task automatic commit_srst();
      run_opts_t opt = options();
      word_t active[BLK_WORDS];
      word_t value;
      int unsigned read_stall = 0;
      int unsigned source_gap = 0;
      int unsigned source_max_gap = 0;
      load_case();
      enable_interrupts();
      env.start_record(0, env.case_dir, opt);
      wait_traffic("commit in flight");
      for (int i = 0; i < BLK_WORDS; i++) env.rd(blk_addr(REG_BLK_ACTIVE, i), active[i]);

      env.host.wr(REG_BLOCK_LOG2, 32'h0);
      env.host.wr(20'h00308, 32'h0000_0905);
      env.host.wr(20'h00314, 32'h0000_0901);

      // starve the input so vectors trickle and the marker is still in the
      // phase-search look-ahead when the soft reset arrives
      if (env.mem != null) begin
        read_stall = env.mem.r_stall_pct;
        env.mem.r_stall_pct = 98;
      end
      if (env.src != null) begin
        source_gap = env.src.gap_pct;
        source_max_gap = env.src.max_gap;
        env.src.gap_pct = 98;
        env.src.max_gap = 64;
      end
      env.clocks(3000);
      env.host.wr(REG_CTRL, 32'h1);
      env.poll(REG_STATUS, 32'h1 << ST_COMMIT_LAUNCHED, 32'h1 << ST_COMMIT_LAUNCHED,
               "commit launch", 100_000, 0);
      env.host.wr(REG_CTRL, 32'h1);
      env.host.wr(REG_CTRL, 32'h2);
      if (env.mem != null) env.mem.r_stall_pct = read_stall;
      if (env.src != null) begin
        env.src.gap_pct = source_gap;
        env.src.max_gap = source_max_gap;
      end
      env.poll(REG_STATUS, 32'h1 << ST_SRST_BUSY, 0, "soft reset", 400_000, 0);

      env.rd(REG_INT_STATUS, value);
      if (!value[IRQ_COMMIT_ABORT])
        fail($sformatf("no COMMIT_ABORT (INT_STATUS 0x%08h): the marker was not in flight", value));
      if (value[IRQ_COMMIT_DONE]) fail("COMMIT_DONE set for an aborted commit");
      if (!value[IRQ_COMMIT_REJECT]) fail("no COMMIT_REJECT for the commit while busy");
      env.expect_reg(REG_COMMIT_STATUS, 32'h0000_0100, 32'h0001_FF00,
                     "COMMIT_STATUS.REJ_BUSY of the commit while busy");
      env.expect_reg(REG_STATUS, 32'h0000_2000, '1, "STATUS after the aborted commit");
      for (int i = 0; i < BLK_WORDS; i++)
        env.expect_reg(blk_addr(REG_BLK_ACTIVE, i), active[i], '1,
                       "active set after the abort");
      env.expect_reg(20'h00348, 32'h0000_0905, '1, "pending BLK_FILTER keeps the aborted set");
      env.expect_reg(20'h00354, 32'h0000_0901, '1, "pending BLK_BPS keeps the aborted set");
      env.host.wr(REG_INT_STATUS, '1);
      if (env.snk != null) check_abort_beat();

      // the record runs on the active set read back, with no new commit
      drop_traffic();
      enable_interrupts();
      monitors_on = 1;
      opt.skip_commits = 1;
      env.run_records(env.case_dir, opt);
      for (int i = 0; i < BLK_WORDS; i++)
        env.expect_reg(blk_addr(REG_BLK_ACTIVE, i), active[i], '1,
                       "active set after the record");
      env.finish();
    endtask

    task automatic data_test(bit back_to_back, bit noise);
      run_opts_t opt = options(back_to_back);
      opt.host_noise = noise;
      load_case();
      enable_interrupts();
      monitors_on = 1;
      env.run_records(env.case_dir, opt);
      if (back_to_back) check_queue_totals();
      env.finish();
    endtask

    // eight records queued behind a held one, then a push to the full queue
    task automatic queue_full();
      run_opts_t opt = options(1);
      word_t push_status;
      load_case();
      enable_interrupts();
      monitors_on = 1;
      if (env.records.size() != 9) begin
        fail("queue_full: the case must hold nine records");
        env.finish();
      end
      env.hold_input(1);
      env.start_record(0, env.case_dir, opt);
      env.poll(REG_STATUS, 32'h1 << ST_RUNNING, 32'h1 << ST_RUNNING, "record 0 start with its input held",
               100_000, 4);
      for (int unsigned k = 1; k < 9; k++) env.start_record(k, env.case_dir, opt);
      env.expect_reg(REG_STATUS, 32'h0000_1801, 32'h0000_3F01, "eight records queued behind a running one");
      env.rd(REG_PUSH_STATUS, push_status);

      // nothing can complete while the input is held, so the clear leaves the push's bit alone
      env.host.wr(REG_INT_STATUS, '1);
      env.expect_reg(REG_INT_STATUS, 0, IRQ_ALL, "INT_STATUS cleared before the push to the full queue");
      env.host.wr(REG_DESC_PUSH, 32'h1);
      env.expect_reg(REG_INT_STATUS, 32'h1 << IRQ_QUEUE_OVERFLOW, IRQ_ALL,
                     "INT_STATUS after a push to the full queue");
      env.expect_reg(REG_PUSH_STATUS, push_status, '1, "PUSH_STATUS after a push to the full queue");
      env.expect_reg(REG_STATUS, 32'h0000_1801, 32'h0000_3F01, "queue after the dropped push");
      env.expect_irq(1, "QUEUE_OVERFLOW set and enabled");
      env.host.wr(REG_INT_STATUS, 32'h1 << IRQ_QUEUE_OVERFLOW);
      env.expect_irq(0, "QUEUE_OVERFLOW cleared");

      // nine records and no tenth
      env.hold_input(0);
      env.queued = 1;
      for (int unsigned k = 0; k < 9; k++) env.wait_done(k, k != 8);
      env.queued = 0;
      env.expect_reg(REG_STATUS, 32'h0000_2000, 32'h0000_3F01, "idle and empty queue after the nine records");
      check_queue_totals();
      env.finish();
    endtask

    // first commit of each record requested with the input held, from the push or the first output
    task automatic held_commits(hold_e hold);
      run_opts_t opt = options();
      opt.hold = hold;
      load_case();
      enable_interrupts();
      monitors_on = 1;
      if (hold == HOLD_FROM_RUNNING) acq_records(opt);
      else env.run_records(env.case_dir, opt);
      env.finish();
    endtask

    // write responses slower than the output, and a memory that would take a seventeenth write
    task automatic slow_write_response();
      run_opts_t opt = options();
      load_case();
      enable_interrupts();
      monitors_on = 1;
      env.mem.wr_max_outstanding = 2 * MAX_OUTSTANDING;
      env.mem.b_lat_min = 900;
      env.mem.b_lat_max = 1200;
      env.run_records(env.case_dir, opt);
      if (env.mem.wr_outstanding_peak > MAX_OUTSTANDING)
        fail($sformatf("write DMA had %0d bursts outstanding, more than its limit of %0d",
                       env.mem.wr_outstanding_peak, MAX_OUTSTANDING));
      else if (env.mem.wr_outstanding_peak < MAX_OUTSTANDING)
        fail($sformatf("write DMA peaked at %0d outstanding bursts and never reached its limit of %0d",
                       env.mem.wr_outstanding_peak, MAX_OUTSTANDING));
      env.finish();
    endtask

    // back-to-back records: every byte written belongs to one record's regions
    task automatic check_queue_totals();
      longint unsigned total = 0;
      if (env.mem == null) return;
      foreach (env.expects[k]) total += 10 * env.expects[k].symbols;
      if (env.mem.bytes_written != total)
        fail($sformatf(
             "%0d bytes written, %0d inside the records' regions", env.mem.bytes_written, total));
    endtask

    // one record twice under different bus timing, results identical
    task automatic rerun();
      run_opts_t opt = options();
      load_case();
      enable_interrupts();
      monitors_on = 1;
      if (env.records.size() != 2) fail("rerun: the case must hold two records");
      opt.last = 0;
      env.run_records(env.case_dir, opt);
      if (env.mem != null) begin
        env.mem.reseed(env.seed + 77);
        env.mem.rd_lat_min   = 150;
        env.mem.rd_lat_max   = 320;
        env.mem.ar_stall_pct = 30;
        env.mem.r_stall_pct  = 30;
        env.mem.aw_stall_pct = 30;
        env.mem.w_stall_pct  = 30;
        env.mem.b_stall_pct  = 30;
      end else begin
        env.src.gap_pct   = 40;
        env.snk.stall_pct = 40;
      end
      opt.first = 1;
      opt.last  = 1;
      env.run_records(env.case_dir, opt);
      if (env.expects[0].digest != env.expects[1].digest || env.expects[0].symbols != env.expects[1].symbols)
        fail("rerun: the two runs of the record differ");
      env.finish();
    endtask

    // read errors: the record ends in error, the queue halts until the host clears it
    task automatic read_error(logic [1:0] resp);
      run_opts_t opt = options();
      load_case();
      enable_interrupts();
      monitors_on = 1;
      env.mem.rd_lat_min = 180;
      env.mem.rd_lat_max = 240;
      env.mem.r_stall_pct = 10;
      for (int k = 0; k < env.records.size(); k++) begin
        if (k == 0) begin
          env.rd_err_beat[k] = resp == RESP_SLVERR ? 37 : 0;
          env.rd_err_resp[k] = resp;
        end else if (k == 2) begin
          env.rd_err_beat[k] = 2;
          env.rd_err_resp[k] = resp;
        end
      end
      for (int unsigned k = 0; k < env.records.size(); k++) begin
        env.start_record(k, env.case_dir, opt);
        env.wait_done(k);
        if (env.rd_err_beat.exists(k)) begin
          word_t value;
          env.expect_reg(REG_STATUS, 32'h1 << ST_HALTED, 32'h1 << ST_HALTED, "STATUS.HALTED");
          if (env.mem.rd_outstanding() != 0 || env.mem.rd_err_at.size() != 0)
            fail("read error: bursts or the injected beat still pending after the record");
          if (k + 1 < env.records.size()) begin
            env.start_record(k + 1, env.case_dir, opt);
            env.clocks(600);
            env.expect_reg(REG_STATUS, 32'h0000_0104, 32'h0000_0F05, "halted queue with one entry");
            env.expect_reg(REG_REC_COUNT, env.rec_count, '1, "REC_COUNT while halted");
            env.host.wr(REG_INT_STATUS, 32'h1 << IRQ_RD_ERR);
            env.wait_done(k + 1);
            k++;
          end else begin
            env.host.wr(REG_INT_STATUS, 32'h1 << IRQ_RD_ERR);
          end
          env.rd(REG_STATUS, value);
          if (value[ST_HALTED]) fail("queue still halted after clearing RD_ERR");
        end
      end
      env.finish();
    endtask

    // write error: the record completes with WR_ERR, the input stops early, the queue halts
    task automatic write_error();
      run_opts_t opt = options();
      load_case();
      enable_interrupts();
      monitors_on = 1;
      env.mem.wr_err_store = 1;
      env.mem.b_lat_min = 20;
      env.mem.b_lat_max = 60;
      env.wr_err_beat[0] = 5;
      env.start_record(0, env.case_dir, opt);
      env.wait_done(0);
      env.expect_reg(REG_STATUS, 32'h1 << ST_HALTED, 32'h1 << ST_HALTED,
                     "STATUS.HALTED after a write error");
      if (env.expects[0].input_bytes >= env.expects[0].length)
        $display("record 0: the input had ended before the stop took effect");
      env.start_record(1, env.case_dir, opt);
      env.clocks(600);
      env.expect_reg(REG_REC_COUNT, env.rec_count, '1, "REC_COUNT while halted");
      env.host.wr(REG_INT_STATUS, 32'h1 << IRQ_WR_ERR);
      env.wait_done(1);
      env.finish();
    endtask

    // last symbol beat of a record, from its length and the ratio and format it is pushed with
    function automatic int unsigned last_symbol_beat(int unsigned k);
      word_t ratio = 32'h1000_0000;
      word_t format = 32'h80;
      real symbols;
      int unsigned low, high;
      foreach (env.records[k].cmds[i]) begin
        if (env.records[k].cmds[i].kind != CMD_WRITE) continue;
        if (env.records[k].cmds[i].addr == REG_REC_RATIO) ratio = env.records[k].cmds[i].data;
        if (env.records[k].cmds[i].addr == REG_REC_FORMAT) format = env.records[k].cmds[i].data;
      end
      symbols = real'(env.records[k].length) / (format[0] ? 8.0 : 4.0)
                / (2.0 * real'(ratio) / real'(64'h1 << RATIO_FRAC));
      low = (8 * int'(symbols - 1.0) - 1) / 64;
      high = (8 * int'(symbols + 1.0) - 1) / 64;
      if (low != high)
        fail($sformatf("case: record %0d ends too close to a beat boundary for the test", k));
      return high;
    endfunction

    // source stop from a write error, during the input and after it has ended
    task automatic source_stop();
      localparam int ST_SRC_STOP = 5;
      run_opts_t opt = options();
      word_t value;
      load_case();
      enable_interrupts();
      monitors_on = 1;
      if (env.records.size() < 4) fail("mem_stop: the case must hold four records");
      env.mem.wr_err_store = 1;
      env.mem.rd_lat_min = 150;
      env.mem.rd_lat_max = 300;
      env.mem.r_stall_pct = 20;
      env.mem.b_lat_min = 20;
      env.mem.b_lat_max = 60;
      env.wr_err_beat[0] = 2;
      env.wr_err_beat[2] = last_symbol_beat(2);

      for (int unsigned k = 0; k < 4; k += 2) begin
        env.start_record(k, env.case_dir, opt);

        // record 0 must still be reading when the stop rises
        if (k == 0) begin
          env.poll(REG_STATUS, 32'h1 << ST_SRC_STOP, 32'h1 << ST_SRC_STOP, "STATUS.SRC_STOP",
                   200_000, 4);
          if (env.mem.rd_outstanding() == 0)
            $display("record 0: no read burst outstanding when SRC_STOP was read");
          env.expect_reg(REG_STATUS, 32'h1 << ST_RUNNING, 32'h1 << ST_RUNNING,
                         "STATUS.RUNNING with SRC_STOP");
          env.expect_reg(REG_INT_STATUS, 32'h1 << IRQ_WR_ERR, 32'h1 << IRQ_WR_ERR,
                         "INT_STATUS.WR_ERR with SRC_STOP");
          if (env.sys.irq_o !== 1'b1) fail("irq_o low with WR_ERR set and enabled");
        end

        env.wait_done(k);
        env.expect_reg(REG_STATUS, 32'h1 << ST_HALTED,
                       (32'h1 << ST_RUNNING) | (32'h1 << ST_HALTED) | (32'h1 << ST_SRC_STOP),
                       $sformatf("STATUS after record %0d", k));
        if (env.mem.rd_outstanding() != 0)
          fail($sformatf("record %0d: %0d read bursts outstanding after completion", k,
                         env.mem.rd_outstanding()));
        if (k == 0 && !(env.expects[k].input_error && env.expects[k].input_bytes > 0 &&
                        env.expects[k].input_bytes < env.expects[k].length))
          fail($sformatf(
               "record 0: ingest took %0d of %0d bytes (error %0d), expected a cut with an error beat",
               env.expects[k].input_bytes, env.expects[k].length, env.expects[k].input_error));
        if (k == 2 && (env.expects[k].input_error || env.expects[k].input_bytes != env.expects[k].length))
          fail($sformatf(
               "record 2: ingest took %0d of %0d bytes (error %0d) from a stop after the input ended",
               env.expects[k].input_bytes, env.expects[k].length, env.expects[k].input_error));

        // the next record waits in the halted queue until the host clears WR_ERR
        env.start_record(k + 1, env.case_dir, opt);
        env.clocks(600);
        env.expect_reg(REG_STATUS, 32'h0000_0104, 32'h0000_0F27, "halted queue with one entry");
        env.expect_reg(REG_REC_COUNT, env.rec_count, '1, "REC_COUNT while halted");
        env.host.wr(REG_INT_STATUS, 32'h1 << IRQ_WR_ERR);
        env.rd(REG_STATUS, value);
        if (value[ST_HALTED]) fail("queue still halted after clearing WR_ERR");
        env.wait_done(k + 1);
      end
      env.finish();
    endtask

    // early and late TLAST, each followed by a good packet
    task automatic stream_tlast();
      run_opts_t opt = options();
      load_case();
      enable_interrupts();
      monitors_on = 1;
      if (env.records.size() < 5) fail("stream_tlast: the case must hold five records");
      env.stream_bytes[1] = (env.records[1].length / 2) / 64 * 64 + 24;
      env.stream_bytes[3] = env.records[3].length + 64 * 5 + 40;
      env.run_records(env.case_dir, opt);
      env.finish();
    endtask

    // early TLAST before the first whole instant, so records 0 and 2 are empty; finish_record
    // fails any beat without slots before TLAST, so each packet is one beat with TKEEP clear
    task automatic stream_empty();
      run_opts_t opt = options();
      int unsigned empty[2] = '{0, 2};
      load_case();
      enable_interrupts();
      monitors_on = 1;
      if (env.records.size() != 4) begin
        fail("stream_empty: the case must hold four records");
        env.finish();
      end
      env.stream_bytes[0] = 4;
      env.stream_bytes[2] = 3;
      env.run_records(env.case_dir, opt);
      foreach (empty[i])
        if (env.expects[empty[i]].symbols != 0)
          fail($sformatf("record %0d: %0d symbol times from an empty record", empty[i],
                         env.expects[empty[i]].symbols));
      env.finish();
    endtask

    // one million symbols at the specified bus conditions
    task automatic throughput();
      run_opts_t opt = options();
      longint unsigned start;
      real rate;
      load_case();
      enable_interrupts();
      env.mem.rd_lat_min  = 200;
      env.mem.rd_lat_max  = 200;
      env.mem.r_stall_pct = 10;
      env.mem.w_stall_pct = 10;
      env.start_record(0, env.case_dir, opt);
      start = env.cycle;
      env.wait_done(0);
      rate = real'(env.expects[0].symbols) / real'(env.cycle - start);
      $display(
          "throughput: %0d symbols per polarization in %0d clocks, %0.3f symbols per clock per polarization (target 3.8)",
          env.expects[0].symbols, env.cycle - start, rate);
      if (rate < 3.8) fail($sformatf("throughput %0.3f below the target of 3.8", rate));
      env.finish();
    endtask

    // strobed coefficient writes keep the lanes of their own word
    task automatic coef_access();
      word_t data;
      logic [1:0] resp;
      word_t bfly_words[4][31];
      word_t mimo_words[16][15];
      addr_t readout_base[2] = '{20'h03000, 20'h04000};

      env.host.random_order = 1;
      foreach (bfly_words[filter, tap]) begin
        bfly_words[filter][tap] = word_t'(env.rng.next());
        env.host.wr(REG_BFLY_COEF + addr_t'(4 * (32 * filter + tap)), bfly_words[filter][tap]);
      end
      foreach (mimo_words[filter, tap]) begin
        mimo_words[filter][tap] = word_t'(env.rng.next());
        env.host.wr(REG_MIMO_COEF + addr_t'(4 * (16 * filter + tap)), mimo_words[filter][tap]);
      end

      // butterfly: both halves of a tap hold storage in every lane
      for (int n = 0; n < 48; n++) begin
        int unsigned filter = env.rng.below(4);
        int unsigned tap = n < 8 ? (n % 2 == 0 ? 0 : 30) : env.rng.below(31);
        logic [3:0] strobe = 4'(1 + env.rng.below(14));
        word_t mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
        word_t pattern = word_t'(env.rng.next());
        addr_t a = REG_BFLY_COEF + addr_t'(4 * (32 * filter + tap));
        env.host.write(a, pattern, resp, strobe);
        if (resp != RESP_OKAY)
          fail($sformatf("strobed write of BFLY_COEF f%0d t%0d answered %0d", filter, tap, resp));
        bfly_words[filter][tap] = (bfly_words[filter][tap] & ~mask) | (pattern & mask);
        env.expect_reg(a, bfly_words[filter][tap], '1, $sformatf(
                       "BFLY_COEF f%0d t%0d after strobes %04b", filter, tap, strobe));
      end

      // first stage: lanes 2 and 3 hold no storage
      for (int n = 0; n < 32; n++) begin
        int unsigned filter = env.rng.below(16);
        int unsigned tap = n < 4 ? (n % 2 == 0 ? 0 : 14) : env.rng.below(15);
        logic [3:0] strobe = 4'(1 + env.rng.below(14));
        word_t mask = {16'h0000, {8{strobe[1]}}, {8{strobe[0]}}};
        word_t pattern = word_t'(env.rng.next());
        addr_t a = REG_MIMO_COEF + addr_t'(4 * (16 * filter + tap));
        word_t merged;
        env.host.write(a, pattern, resp, strobe);
        if (resp != RESP_OKAY)
          fail($sformatf("strobed write of MIMO_COEF f%0d t%0d answered %0d", filter, tap, resp));
        mimo_words[filter][tap] = (mimo_words[filter][tap] & ~mask) | (pattern & mask);
        merged = {{16{mimo_words[filter][tap][15]}}, mimo_words[filter][tap][15:0]};
        env.expect_reg(a, merged, '1, $sformatf(
                       "MIMO_COEF f%0d t%0d after strobes %04b", filter, tap, strobe));
      end

      // the tap words past the last tap of the readout windows are refused by the register file
      // itself, with the timing of a plain register read, and never wait for the unit
      for (int n = 0; n < 20; n++) begin
        bit first_stage = n < 16;
        int unsigned filter = first_stage ? n : n - 16;
        addr_t a = first_stage ? readout_base[0] + addr_t'(4 * (16 * filter + 15)) :
            readout_base[1] + addr_t'(4 * (32 * filter + 31));
        longint unsigned plain;
        longint unsigned start = env.cycle;
        env.host.rd(REG_ID, data);
        plain = env.cycle - start;
        start = env.cycle;
        env.host.rd(a, data, RESP_SLVERR);
        if (env.cycle - start != plain)
          fail($sformatf("read of 0x%05h took %0d clocks, a register read %0d", a,
                         env.cycle - start, plain));
      end
      env.finish();
    endtask

    // records one at a time, with the loop registers read after each
    task automatic loop_test();
      run_opts_t opt = options();
      load_case();
      enable_interrupts();
      monitors_on = 1;
      for (int unsigned k = 0; k < env.records.size(); k++) begin
        env.start_record(k, env.case_dir, opt);
        env.wait_done(k);
        write_loops(k);
      end
      env.finish();
    endtask

    // records one at a time: a coefficient snapshot read while the record runs, and the
    // adaptation registers and the guard interrupt after it
    localparam addr_t REG_ADAPT = 20'h00420;
    localparam addr_t REG_COEF_RD[2] = '{20'h03000, 20'h04000};
    localparam word_t IRQ_GUARD = 32'h0080_0000;

    task automatic adapt_test();
      run_opts_t opt = options();
      load_case();
      enable_interrupts();
      monitors_on = 1;
      for (int unsigned k = 0; k < env.records.size(); k++) begin
        string path = $sformatf("%s/result_%0d_adapt.txt", env.out_dir, env.records[k].index);
        int fd = $fopen(path, "w");
        word_t value;
        if (fd == 0) fail($sformatf("cannot write %s", path));
        env.start_record(k, env.case_dir, opt);
        env.wait_running(k);
        env.clocks(600);
        env.wr(REG_CTRL, 32'h4);
        env.poll(REG_ADAPT, 32'h40, 32'h40, $sformatf("record %0d snapshot", k), 20_000, 4);
        env.rd(REG_ADAPT + 20'hC, value);
        $fdisplay(fd, "adapt_snap_vidx %0d", value);
        for (int f = 0; f < 16; f++)
          for (int t = 0; t < 15; t++) begin
            env.rd(REG_COEF_RD[0] + addr_t'(4 * (16 * f + t)), value);
            $fdisplay(fd, "mimo_rd_%0d_%0d 0x%08h", f, t, value);
          end
        for (int f = 0; f < 4; f++)
          for (int t = 0; t < 31; t++) begin
            env.rd(REG_COEF_RD[1] + addr_t'(4 * (32 * f + t)), value);
            $fdisplay(fd, "bfly_rd_%0d_%0d 0x%08h", f, t, value);
          end
        // the record's end clears INT_STATUS, so the guard bit is read before it
        env.poll(REG_REC_COUNT, '1, env.rec_count + 1, $sformatf("record %0d completion", k), 20_000_000,
                 32);
        env.rd(REG_INT_STATUS, value);
        $fdisplay(fd, "int_guard %0d", (value & IRQ_GUARD) != 0);
        env.wait_done(k);
        env.rd(REG_ADAPT, value);
        $fdisplay(fd, "adapt_status 0x%08h", value);
        env.rd(REG_ADAPT + 20'h4, value);
        $fdisplay(fd, "adapt_updates %0d", value);
        env.rd(REG_ADAPT + 20'h8, value);
        $fdisplay(fd, "adapt_det %0d", value);
        $fclose(fd);
      end
      env.finish();
    endtask

    // staged records one at a time: the controller's state sampled while each runs, then its
    // registers and interrupt bits 23 and 24
    localparam addr_t REG_FOE_COARSE = 20'h0041C;
    localparam addr_t REG_STAGE_VIDX = 20'h00430;
    localparam addr_t REG_MEASURE = 20'h00434;
    localparam word_t IRQ_ACQ_FAIL = 32'h0100_0000;
    localparam addr_t REG_CAL = 20'h0043C;
    localparam string CAL_NAMES[4] = '{"cal_status", "cal_skew", "cal_x", "cal_y"};

    task automatic acq_test();
      run_opts_t opt = options();
      load_case();
      enable_interrupts();
      monitors_on = 1;
      acq_records(opt);
      env.finish();
    endtask

    task automatic acq_records(run_opts_t opt);
      env.host.wr(REG_INT_ENABLE, IRQ_ALL | IRQ_GUARD | IRQ_ACQ_FAIL);
      for (int unsigned k = opt.first; k < env.records.size(); k++) begin
        string path = $sformatf("%s/result_%0d_adapt.txt", env.out_dir, env.records[k].index);
        int fd = $fopen(path, "w");
        word_t value;
        if (fd == 0) begin
          fail($sformatf("cannot write %s", path));
          return;
        end
        env.start_record(k, env.case_dir, opt);
        sample_stages(k, fd);

        // the record's end clears INT_STATUS, so bits 23 and 24 are read before it
        env.rd(REG_INT_STATUS, value);
        $fdisplay(fd, "int_guard %0d", (value & IRQ_GUARD) != 0);
        $fdisplay(fd, "int_acq_fail %0d", (value & IRQ_ACQ_FAIL) != 0);
        if ((value & IRQ_ACQ_FAIL) != 0 && env.sys.irq_o !== 1'b1)
          fail($sformatf("record %0d: irq_o low with ACQ_FAIL set and enabled", k));
        env.wait_done(k);
        env.rd(REG_ADAPT, value);
        $fdisplay(fd, "adapt_status 0x%08h", value);
        env.rd(REG_ADAPT + 20'h4, value);
        $fdisplay(fd, "adapt_updates %0d", value);
        env.rd(REG_ADAPT + 20'h8, value);
        $fdisplay(fd, "adapt_det %0d", value);
        env.rd(REG_STAGE_VIDX, value);
        $fdisplay(fd, "adapt_stage_vidx %0d", value);
        env.rd(REG_MEASURE, value);
        $fdisplay(fd, "adapt_measure %0d", value);
        env.rd(REG_FOE_COARSE, value);
        $fdisplay(fd, "foe_coarse 0x%08h", value);
        for (int i = 0; i < 4; i++) begin
          env.rd(REG_CAL + addr_t'(4 * i), value);
          $fdisplay(fd, "%s 0x%08h", CAL_NAMES[i], value);
        end
        $fclose(fd);
        write_loops(k);
      end
    endtask

    // ADAPT_STATUS and ADAPT_STAGE_VIDX until the record completes, each change written once; a
    // pair whose two index reads differ straddled a stage change and is dropped
    task automatic sample_stages(int unsigned k, int fd);
      word_t last_status = '1;
      word_t last_vidx = '1;
      longint unsigned start = env.cycle;
      forever begin
        word_t count;
        word_t vidx_first;
        word_t status;
        word_t vidx_second;
        env.rd(REG_REC_COUNT, count);
        if (count != env.rec_count) break;
        env.rd(REG_STAGE_VIDX, vidx_first);
        env.rd(REG_ADAPT, status);
        env.rd(REG_STAGE_VIDX, vidx_second);
        if (vidx_first == vidx_second
            && (status[19:8] != last_status[19:8] || vidx_second != last_vidx)) begin
          $fdisplay(fd, "seen_vidx %0d", vidx_second);
          $fdisplay(fd, "seen_status 0x%08h", status);
          last_status = status;
          last_vidx = vidx_second;
        end
        if (env.cycle - start > 20_000_000) begin
          fail($sformatf("record %0d: never completed while the stages were sampled", k));
          break;
        end
      end
    endtask

    task automatic write_loops(int unsigned k);
      string names[3] = '{"timing_step", "timing_integ", "foe_est"};
      string path = $sformatf("%s/result_%0d_loops.txt", env.out_dir, env.records[k].index);
      word_t value;
      int fd = $fopen(path, "w");
      if (fd == 0) begin
        fail($sformatf("cannot write %s", path));
        return;
      end
      foreach (names[i]) begin
        env.rd(REG_EST + addr_t'(16 + 4 * i), value);
        $fdisplay(fd, "%s 0x%08h", names[i], value);
      end
      env.rd(REG_EST + 20'h38, value);
      $fdisplay(fd, "timing_rate 0x%08h", value);
      $fclose(fd);
    endtask

    // statistics registers, interrupt bits 16 to 22 and the two windows after a record
    localparam addr_t REG_STATS = 20'h00600;
    localparam addr_t REG_STATS_STATUS = 20'h00680;
    localparam addr_t REG_STATS_SNAP_VIDX = 20'h00684;
    localparam addr_t REG_SNAP = 20'h08000;
    localparam addr_t REG_HIST = 20'h10000;
    localparam int WINDOW_WORDS = 8192;

    task automatic wait_stats_clear(string what);
      env.poll(REG_STATS_STATUS, 32'h10, 0, what, 20_000, 4);
    endtask

    task automatic dump_window(addr_t base, string path);
      word_t data;
      int fd = $fopen(path, "w");
      for (int i = 0; i < WINDOW_WORDS; i++) begin
        env.host.rd(base + addr_t'(4 * i), data);
        $fdisplay(fd, "%08h", data);
      end
      $fclose(fd);
    endtask

    task automatic stats_dump(int unsigned k, bit host_trigger, logic [6:0] events);
      string base = $sformatf("%s/result_%0d", env.out_dir, env.records[k].index);
      string names[3] = '{"count", "sig_pow", "err_pow"};
      word_t status;
      word_t value;
      logic [47:0] wide;
      int fd = $fopen({base, "_stats.txt"}, "w");
      $fdisplay(fd, "snap_trigger_before %0d", host_trigger);
      for (int pol = 0; pol < NUM_POL; pol++)
        for (int i = 0; i < 3; i++) begin
          env.host.rd48(REG_STATS + addr_t'(64 * pol + 8 * i), wide);
          $fdisplay(fd, "stats_%s_%s %0d", pol == 0 ? "x" : "y", names[i], wide);
        end
      env.rd(REG_STATS_SNAP_VIDX, value);
      $fdisplay(fd, "stats_snap_vidx %0d", value);
      $fdisplay(fd, "int_stats 0x%02h", events);
      env.rd(REG_STATS_STATUS, status);
      $fdisplay(fd, "stats_status 0x%02h", status[4:0]);

      // the histogram answers only once counting has stopped
      if (status[0]) begin
        word_t active;
        env.host.rd(REG_HIST + addr_t'(4 * env.rng.below(WINDOW_WORDS)), value, RESP_SLVERR);
        $fdisplay(fd, "hist_refused 1");
        env.rd(REG_BLK_ACTIVE + 20'h28, active);
        env.wr(REG_BLK_SHADOW + 20'h28, active & ~32'h1);
        env.commit(0, k);
        env.expect_reg(REG_STATS_STATUS, 0, 32'h1, "STATS_STATUS.COUNTING after HIST_RUN 0");
      end
      dump_window(REG_HIST, {base, "_hist.hex"});

      // the snapshot answers only while no capture runs
      if (status[2]) begin
        env.host.rd(REG_SNAP + addr_t'(4 * env.rng.below(WINDOW_WORDS)), value, RESP_SLVERR);
        $fdisplay(fd, "snap_refused 1");
      end else begin
        dump_window(REG_SNAP, {base, "_snap.hex"});
      end
      $fclose(fd);
    endtask

    // every record of the case with its statistics, a host snapshot trigger before every third
    task automatic stats_records();
      run_opts_t opt = options();
      for (int unsigned k = 0; k < env.records.size(); k++) begin
        bit host_trigger = k % 3 == 1;
        word_t value;
        if (host_trigger) env.host.wr(REG_CTRL, 32'h8);
        env.start_record(k, env.case_dir, opt);

        // the record's own completion check clears every interrupt bit, so bits 16 to 22 are
        // read and cleared first
        env.poll(REG_REC_COUNT, '1, env.rec_count + 1, $sformatf("record %0d completion", k),
                 20_000_000, 32);
        env.rd(REG_INT_STATUS, value);
        env.host.wr(REG_INT_STATUS, 32'h007F_0000);
        env.wait_done(k);
        stats_dump(k, host_trigger, value[22:16]);
      end
    endtask

    task automatic stats_test();
      load_case();
      enable_interrupts();
      monitors_on = 1;
      wait_stats_clear("statistics clear after reset");
      env.host.wr(REG_INT_STATUS, '1);
      stats_records();
      env.finish();
    endtask

    // a reset while the histogram counts: an access in the first clock after it, the clear of
    // both RAMs, then the case from the start
    task automatic stats_reset(bit soft_reset);
      run_opts_t opt = options();
      word_t value;
      logic [47:0] wide;
      int unsigned sink_stall = 0;
      load_case();
      enable_interrupts();
      wait_stats_clear("statistics clear after reset");
      env.start_record(0, env.case_dir, opt);
      wait_traffic("statistics reset");
      env.expect_reg(REG_STATS_STATUS, 32'h1, 32'h1, "STATS_STATUS.COUNTING before the reset");

      if (!soft_reset) begin
        env.armed = 0;
        @(posedge env.sys.clk_i);
        env.sys.rst_ni <= 1'b0;
        if (env.src != null) env.src.abandon();
        env.clocks(10);
        env.sys.rst_ni <= 1'b1;
        env.rec_count = 0;
        if (env.snk != null) env.sink_position = env.snk.beats.size();
      end else begin
        if (env.snk != null) begin
          sink_stall = env.snk.stall_pct;
          env.snk.stall_pct = 100;
        end
        env.host.wr(REG_CTRL, 32'h2);
        if (env.snk != null) env.snk.stall_pct = sink_stall;
        env.poll(REG_STATUS, 32'h1 << ST_SRST_BUSY, 0, "soft reset", 400_000, 0);
      end
      env.host.rd(REG_HIST + 20'h20, value, RESP_SLVERR);
      env.expect_reg(REG_STATS_STATUS, 32'h10, 32'h1C, {
                     "STATS_STATUS while clearing after the ", soft_reset ? "soft" : "hardware",
                     " reset"});
      env.host.rd(REG_SNAP, value, RESP_SLVERR);
      wait_stats_clear("statistics clear after the reset");

      for (int pol = 0; pol < NUM_POL; pol++)
        for (int i = 0; i < 3; i++) begin
          env.host.rd48(REG_STATS + addr_t'(64 * pol + 8 * i), wide);
          if (wide != 0)
            fail($sformatf("statistics word %0d of polarization %0d is %0d after the reset", i,
                           pol, wide));
        end
      env.expect_reg(REG_STATS_SNAP_VIDX, 0, '1, "STATS_SNAP_VIDX after the reset");
      if (soft_reset) begin
        env.host.wr(REG_INT_STATUS, '1);
        if (env.snk != null) check_abort_beat();
        env.rd(REG_BLK_ACTIVE + 20'h28, value);
        env.wr(REG_BLK_SHADOW + 20'h28, value & ~32'h1);
        env.commit(0, 0);
      end
      for (int i = 0; i < WINDOW_WORDS; i += 1 + env.rng.below(64)) begin
        env.expect_reg(REG_HIST + addr_t'(4 * i), 0, '1, "HIST after the reset");
        env.expect_reg(REG_SNAP + addr_t'(4 * i), 0, '1, "SNAP after the reset");
      end

      drop_traffic();
      enable_interrupts();
      env.host.wr(REG_INT_STATUS, '1);
      monitors_on = 1;
      stats_records();
      env.finish();
    endtask

    // no stall and a fixed read latency, so that vectors follow one another at a steady clock
    task automatic back_to_back_vectors();
      if (env.mem != null) begin
        env.mem.rd_lat_min = 16;
        env.mem.rd_lat_max = 16;
        env.mem.ar_stall_pct = 0;
        env.mem.r_stall_pct = 0;
        env.mem.aw_stall_pct = 0;
        env.mem.w_stall_pct = 0;
        env.mem.b_stall_pct = 0;
      end
      if (env.src != null) env.src.gap_pct = 0;
      if (env.snk != null) env.snk.stall_pct = 0;
    endtask

    // clocks from the push to CTRL.COMMIT, and from CTRL.COMMIT to the BLOCK_LOG2 write
    localparam int unsigned GUARD_MIRROR_DELAY = 100;
    localparam int unsigned RESTART_STROBE_DELAY = 884;
    localparam int unsigned UPDATE_STROBE_DELAY = 168;
    localparam int unsigned BLOCK_WRITE_GAP = 0;

    // commits at set clocks after the push, with vectors back to back
    task automatic timed_commits(int unsigned delay, int unsigned record_step, int block_after = -1);
      run_opts_t opt = options();
      load_case();
      enable_interrupts();
      monitors_on = 1;
      back_to_back_vectors();

      for (int unsigned k = 0; k < env.records.size(); k++) begin
        cmd_t all[$] = env.records[k].cmds;
        cmd_t leading[$];
        cmd_t trailing[$];
        int push = -1;
        int first = -1;
        int unsigned number = 0;
        longint unsigned pushed;
        foreach (all[i]) begin
          if (all[i].kind == CMD_WRITE && all[i].addr == REG_DESC_PUSH) push = i;
          if (push >= 0 && first < 0 && all[i].kind == CMD_COMMIT) first = i;
        end
        if (push < 0) begin
          fail($sformatf("record %0d: no push in the case", k));
          break;
        end

        // the first commit's writes go ahead of the push, so that its CTRL.COMMIT alone is timed
        for (int i = 0; i < push; i++) leading.push_back(all[i]);
        for (int i = push + 1; i < first; i++) if (all[i].kind == CMD_WRITE) leading.push_back(all[i]);
        leading.push_back(all[push]);
        for (int i = (first < 0 ? push + 1 : first); i < all.size(); i++) trailing.push_back(all[i]);
        env.records[k].cmds = leading;
        env.start_record(k, env.case_dir, opt);
        env.records[k].cmds = all;
        pushed = env.cycle;

        foreach (trailing[i]) begin
          case (trailing[i].kind)
            CMD_WRITE: env.wr(trailing[i].addr, trailing[i].data);
            CMD_COMMIT: begin
              if (number == 0 && (delay == 0 || block_after >= 0)) begin
                env.wait_running(k);
              end else if (number == 0) begin
                longint unsigned offset = longint'(delay) + longint'(k) * longint'(record_step);
                longint unsigned due = pushed + offset;
                if (env.cycle > due)
                  fail($sformatf("record %0d: commit due %0d clocks after the push came late", k,
                                 offset));
                else env.clocks(32'(due - env.cycle));
              end
              // Each further commit is written one clock later, which moves the next block
              // boundary closer, so that one BLOCK_LOG2 write lands in the clock of its marker.
              if (block_after >= 0) begin
                env.clocks(number);
                env.host.wr(REG_CTRL, 32'h1);
                env.clocks(delay);
                env.wr(REG_BLOCK_LOG2, word_t'(block_after));
              end else begin
                env.host.wr(REG_CTRL, 32'h1);
              end
              env.commit_done(1, k);
              number++;
            end
            CMD_COMMIT_REJECT: fail("case: a refused commit cannot be timed");
            default: ;
          endcase
        end
        env.wait_done(k);
      end
      env.finish();
    endtask

    // soft resets at a sweep of clocks after the push, then the case against the model
    task automatic srst_sweep(int unsigned first, int unsigned step, int unsigned resets);
      run_opts_t opt = options();
      int unsigned locked = 0;
      load_case();
      enable_interrupts();
      back_to_back_vectors();
      for (int unsigned n = 0; n < resets; n++) begin
        word_t count_before;
        word_t lock_x;
        word_t lock_y;
        word_t value;
        env.rd(REG_REC_COUNT, count_before);
        env.start_record(0, env.case_dir, opt);
        env.clocks(first + n * step);
        env.rd(REG_BER_X, lock_x);
        env.rd(REG_BER_Y, lock_y);
        env.host.wr(REG_CTRL, 32'h2);
        if (lock_x[0] && lock_y[0]) locked++;
        env.poll(REG_STATUS, 32'h1 << ST_SRST_BUSY, 0, "soft reset", 400_000, 0);
        env.rd(REG_INT_STATUS, value);
        if (value[IRQ_REC_DONE])
          fail($sformatf("soft reset %0d: the record completed before it", n));
        env.expect_reg(REG_REC_COUNT, count_before, '1, "REC_COUNT after soft reset");
        env.host.wr(REG_INT_STATUS, '1);
        if (env.snk != null) check_abort_beat();
        drop_traffic();
      end

      // at least one reset must land with both checkers locked
      $display("%0d of %0d soft resets with both checkers locked", locked, resets);
      if (locked == 0) fail("no soft reset landed with both checkers locked");
      enable_interrupts();
      monitors_on = 1;
      env.run_records(env.case_dir, opt);
      env.finish();
    endtask

  endclass

endpackage
