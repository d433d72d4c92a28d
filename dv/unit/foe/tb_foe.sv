module tb_foe;
  import vn_eq_pkg::*;

  localparam int unsigned SIDE_N = 7;
  localparam int unsigned SYM_N = NUM_POL * VEC_SYMBOLS * 2;
  localparam int unsigned SLOT_N = NUM_POL * VEC_SYMBOLS;
  // frequency unit and phase search together, from a vector to the search's output
  localparam int unsigned SEARCH_DELAY = 29;
  localparam int unsigned LOOKAHEAD = 8;
  // clocks from a block end vector to its coarse estimate at the arctangent, with room
  localparam int unsigned ESTIMATE_WAIT = 64;

  logic                                         clk_i = 1'b0;
  logic                                         rst_ni = 1'b0;
  logic                                         clear_i = 1'b0;
  vn_rec_cfg_t                                  rec_cfg;
  vn_blk_cfg_t                                  blk_act;
  vn_blk_cfg_t                                  blk_pend;
  vn_acq_event_t                                acq_event;
  vn_vec_ceq_t                                  vec_in;
  vn_vec_bps_t                                  bps_in;
  vn_vec_ceq_t                                  vec_out;
  logic          [VEC_SYMBOLS-1:0][PHASE_W-1:0] phase_out;
  logic          [     FREQ_W-1:0]              foe_est;
  logic          [     FREQ_W-1:0]              foe_coarse;

  always #1 clk_i = ~clk_i;

  vn_foe dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .rec_cfg_i   (rec_cfg),
      .blk_pend_i  (blk_pend),
      .blk_act_i   (blk_act),
      .acq_event_i (acq_event),
      .vec_i       (vec_in),
      .bps_vec_i   (bps_in),
      .vec_o       (vec_out),
      .phase_o     (phase_out),
      .foe_est_o   (foe_est),
      .foe_coarse_o(foe_coarse)
  );

  // phase search stand-in: every vector, lead-in slots included, enters a line of 8 and pushes
  // out the vector that entered 8 places before it, and a sor vector clears the line to lead-in
  // slots
  vn_vec_bps_t search_q[SEARCH_DELAY];
  vn_vec_bps_t search_in;
  vn_vec_bps_t line[LOOKAHEAD];

  // clear_i empties the pipeline, as in the phase search
  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      for (int d = 0; d < SEARCH_DELAY; d++) search_q[d] <= '0;
    end else begin
      search_q[0] <= search_in;
      for (int d = 1; d < SEARCH_DELAY; d++) search_q[d] <= search_q[d-1];
    end
  end

  assign bps_in = search_q[SEARCH_DELAY-1];

  function automatic vn_vec_bps_t leadin_out();
    vn_vec_bps_t out;
    out = '0;
    out.valid = 1'b1;
    out.side.leadin = 1'b1;
    return out;
  endfunction

  string stim_name, exp_name;
  int stim_fd, exp_fd;
  int sent = 0, checked = 0, errors = 0, clears = 0;

  function automatic vn_side_t make_side(int fields[SIDE_N]);
    vn_side_t side;
    side.sor    = fields[0][0];
    side.eor    = fields[1][0];
    side.commit = fields[2][0];
    side.err    = fields[3][0];
    side.flush  = fields[4][0];
    side.leadin = fields[5][0];
    side.nvalid = NVALID_W'(fields[6]);
    return side;
  endfunction

  task automatic set_cfg(ref vn_blk_cfg_t cfg);
    int unsigned mode, freq, log2, shift, margin, coef_load;
    void'($fscanf(stim_fd, "%d %d %d %d %d %d", mode, freq, log2, shift, margin, coef_load));
    cfg.foe_mode         = vn_foe_mode_e'(mode[1:0]);
    cfg.foe_freq         = freq;
    cfg.foe_block_log2   = log2[3:0];
    cfg.foe_track_shift  = shift[4:0];
    cfg.foe_alias_margin = margin;
    cfg.coef_load        = coef_load[0];
  endtask

  // the word of a vector stands on foe_est_o in the clock after it entered
  task automatic check_vector();
    int unsigned want_word, want_coarse;
    if ($fscanf(exp_fd, "%d %d", want_word, want_coarse) != 2) begin
      $display("error: vector %0d has no expected values", sent);
      errors++;
      return;
    end
    if (foe_est !== want_word || foe_coarse !== want_coarse) begin
      if (errors < 20) begin
        $display("error: vector %0d: word 0x%08h coarse 0x%08h, expected 0x%08h 0x%08h", sent,
                 foe_est, foe_coarse, want_word, want_coarse);
      end
      errors++;
    end
    checked++;
  endtask

  initial begin
    string kind;
    int side_fields[SIDE_N];
    int values[SYM_N];
    int phases[SLOT_N];
    int count, modulation, clocks, offset;
    int unsigned vidx, stage, attempt, restart, timeout;

    if (!$value$plusargs("stim=%s", stim_name)) $fatal(1, "no +stim file given");
    if (!$value$plusargs("exp=%s", exp_name)) $fatal(1, "no +exp file given");
    stim_fd = $fopen(stim_name, "r");
    exp_fd  = $fopen(exp_name, "r");
    if (stim_fd == 0 || exp_fd == 0) $fatal(1, "cannot open %s or %s", stim_name, exp_name);

    rec_cfg   = '0;
    blk_act   = '0;
    blk_pend  = '0;
    acq_event = '0;
    vec_in    = '0;
    search_in = '0;
    for (int d = 0; d < LOOKAHEAD; d++) line[d] = leadin_out();
    repeat (4) @(posedge clk_i);
    rst_ni = 1'b1;
    @(posedge clk_i);
    @(negedge clk_i);

    // Every line drives at a falling edge with blocking assignments and waits through the
    // rising edge, so that no wait resumes on the edge it started at.
    while ($fscanf(
        stim_fd, "%s", kind
    ) == 1) begin
      case (kind)
        "A": set_cfg(blk_act);
        "P": set_cfg(blk_pend);
        "M": begin
          void'($fscanf(stim_fd, "%d", modulation));
          rec_cfg.modulation = vn_mod_e'(modulation[1:0]);
        end
        "G": begin
          void'($fscanf(stim_fd, "%d", clocks));
          repeat (clocks) begin
            @(posedge clk_i);
            @(negedge clk_i);
          end
        end
        "C": begin
          // clear_i offset clocks after a coarse estimate enters the arctangent
          void'($fscanf(stim_fd, "%d", offset));
          clocks = 0;
          while (!dut.u_est.norm_valid_q && clocks < ESTIMATE_WAIT) begin
            @(posedge clk_i);
            @(negedge clk_i);
            clocks++;
          end
          if (!dut.u_est.norm_valid_q) begin
            $display("error: clear %0d: no coarse estimate within %0d clocks", clears,
                     ESTIMATE_WAIT);
            errors++;
          end
          repeat (offset) begin
            @(posedge clk_i);
            @(negedge clk_i);
          end
          clear_i = 1'b1;
          for (int d = 0; d < LOOKAHEAD; d++) line[d] = leadin_out();
          @(posedge clk_i);
          @(negedge clk_i);
          clear_i = 1'b0;
          clears++;
        end
        "E": begin
          void'($fscanf(stim_fd, "%d %d %d %d %d", vidx, stage, attempt, restart, timeout));
          acq_event.valid   = 1'b1;
          acq_event.vidx    = vidx;
          acq_event.stage   = vn_acq_stage_e'(stage[2:0]);
          acq_event.attempt = attempt[2:0];
          acq_event.restart = restart[0];
          acq_event.timeout = timeout[0];
          @(posedge clk_i);
          @(negedge clk_i);
          acq_event.valid = 1'b0;
        end
        "V": begin
          vn_vec_ceq_t vec;
          vn_vec_bps_t out;
          vn_vec_bps_t entry;
          for (int k = 0; k < SIDE_N; k++) void'($fscanf(stim_fd, "%d", side_fields[k]));
          for (int k = 0; k < SYM_N; k++) void'($fscanf(stim_fd, "%d", values[k]));
          for (int k = 0; k < SLOT_N; k++) void'($fscanf(stim_fd, "%d", phases[k]));
          vec.valid = 1'b1;
          vec.side  = make_side(side_fields);
          count = 0;
          for (int p = 0; p < NUM_POL; p++) begin
            for (int s = 0; s < VEC_SYMBOLS; s++) begin
              vec.sym[p][s].re = EQ_W'(values[count]);
              vec.sym[p][s].im = EQ_W'(values[count+1]);
              count += 2;
            end
          end

          // what the phase search emits as this vector enters it
          entry = '0;
          entry.valid = 1'b1;
          entry.side = vec.side;
          if (!vec.side.leadin) begin
            for (int p = 0; p < NUM_POL; p++) begin
              for (int s = 0; s < VEC_SYMBOLS; s++) begin
                entry.phase[p][s] = PHASE_W'(phases[p*VEC_SYMBOLS+s] << 8);
              end
            end
          end
          out = vec.side.sor ? leadin_out() : line[LOOKAHEAD-1];
          for (int d = LOOKAHEAD - 1; d > 0; d--) begin
            line[d] = vec.side.sor ? leadin_out() : line[d-1];
          end
          line[0] = entry;

          vec_in    = vec;
          search_in = out;
          @(posedge clk_i);
          @(negedge clk_i);
          vec_in    = '0;
          search_in = '0;
          check_vector();
          sent++;
        end
        default: $fatal(1, "unknown stimulus line %s", kind);
      endcase
    end

    repeat (80) @(posedge clk_i);
    if ($fscanf(exp_fd, "%d %d", vidx, stage) == 2) begin
      $display("error: expected values left over after %0d vectors", sent);
      errors++;
    end
    $display("tb_foe %s: %0d vectors, %0d checked, %0d clears, %0d errors", stim_name, sent,
             checked, clears, errors);
    if (errors != 0 || checked == 0) $fatal(1, "tb_foe failed");
    $finish;
  end

endmodule
