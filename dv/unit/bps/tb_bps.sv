module tb_bps;
  import vn_eq_pkg::*;

  localparam int unsigned SIDE_N = 7;
  localparam int unsigned SYM_N = NUM_POL * VEC_SYMBOLS * 2;
  localparam int unsigned SLOT_N = NUM_POL * VEC_SYMBOLS;
  localparam int unsigned DRAIN = 64;

  logic        clk_i = 1'b0;
  logic        rst_ni = 1'b0;
  logic        clear_i = 1'b0;
  vn_rec_cfg_t rec_cfg;
  vn_blk_cfg_t blk_act;
  vn_blk_cfg_t blk_pend;
  vn_vec_ceq_t vec_in;
  vn_vec_bps_t vec_out;

  always #1 clk_i = ~clk_i;

  vn_bps dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .rec_cfg_i (rec_cfg),
      .blk_pend_i(blk_pend),
      .blk_act_i (blk_act),
      .vec_i     (vec_in),
      .vec_o     (vec_out)
  );

  string stim_name, exp_name;
  int stim_fd, exp_fd;
  int sent = 0, checked = 0, errors = 0, clears = 0;
  bit stim_done = 1'b0;

  // skip the expected outputs that a clear dropped, up to the next stream
  task automatic skip_dropped();
    int marker, dropped;
    string rest;
    dropped = 0;
    while (!$feof(
        exp_fd
    )) begin
      if ($fscanf(exp_fd, "%d", marker) != 1) break;
      if (marker == -1) break;
      void'($fgets(rest, exp_fd));
      dropped++;
    end
    $display("clear %0d dropped %0d expected outputs", clears, dropped);
  endtask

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

  // stimulus
  initial begin
    int gap, modulation, act_phases, act_window, pend_phases, pend_window;
    int side_fields[SIDE_N];
    int values[SYM_N];
    int count;

    if (!$value$plusargs("stim=%s", stim_name)) $fatal(1, "no +stim file given");
    if (!$value$plusargs("exp=%s", exp_name)) $fatal(1, "no +exp file given");
    stim_fd = $fopen(stim_name, "r");
    exp_fd  = $fopen(exp_name, "r");
    if (stim_fd == 0 || exp_fd == 0) $fatal(1, "cannot open %s or %s", stim_name, exp_name);

    rec_cfg  = '0;
    blk_act  = '0;
    blk_pend = '0;
    vec_in   = '0;
    repeat (4) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);

    while (!$feof(
        stim_fd
    )) begin
      if ($fscanf(stim_fd, "%d", gap) != 1) break;
      if (gap < 0) begin
        int wait_clocks;
        if ($fscanf(stim_fd, "%d", wait_clocks) != 1) $fatal(1, "short clear line");
        vec_in.valid <= 1'b0;
        repeat (wait_clocks) @(posedge clk_i);
        if (gap == -2) begin
          rst_ni <= 1'b0;
          repeat (2) @(posedge clk_i);
          rst_ni <= 1'b1;
        end else begin
          clear_i <= 1'b1;
          @(posedge clk_i);
          clear_i <= 1'b0;
        end
        @(posedge clk_i);
        skip_dropped();
        clears++;
        continue;
      end
      count = 1 + $fscanf(stim_fd, "%d %d %d %d %d", modulation, act_phases, act_window,
                          pend_phases, pend_window);
      if (count != 6) $fatal(1, "short stimulus line after %0d vectors", sent);
      for (int i = 0; i < SIDE_N; i++) count += $fscanf(stim_fd, "%d", side_fields[i]);
      for (int i = 0; i < SYM_N; i++) count += $fscanf(stim_fd, "%d", values[i]);
      if (count != 6 + SIDE_N + SYM_N) $fatal(1, "short stimulus line after %0d vectors", sent);

      repeat (gap) begin
        vec_in.valid <= 1'b0;
        @(posedge clk_i);
      end
      rec_cfg.modulation  <= vn_mod_e'(modulation);
      blk_act.bps_phases  <= vn_bps_phases_e'(act_phases);
      blk_act.bps_window  <= BPS_WIN_W'(act_window);
      blk_pend.bps_phases <= vn_bps_phases_e'(pend_phases);
      blk_pend.bps_window <= BPS_WIN_W'(pend_window);
      vec_in.valid        <= 1'b1;
      vec_in.side         <= make_side(side_fields);
      for (int p = 0; p < NUM_POL; p++) begin
        for (int s = 0; s < VEC_SYMBOLS; s++) begin
          vec_in.sym[p][s].re <= EQ_W'(values[(p*VEC_SYMBOLS+s)*2]);
          vec_in.sym[p][s].im <= EQ_W'(values[(p*VEC_SYMBOLS+s)*2+1]);
        end
      end
      sent++;
      @(posedge clk_i);
    end
    vec_in.valid <= 1'b0;
    stim_done = 1'b1;
  end

  // compare every output vector with the reference, in order
  always @(posedge clk_i) begin
    if (rst_ni && vec_out.valid) begin
      int side_fields[SIDE_N];
      int values[SYM_N];
      int phases[SLOT_N];
      int slips[SLOT_N];
      int count;
      vn_side_t side;
      count = 0;
      for (int i = 0; i < SIDE_N; i++) count += $fscanf(exp_fd, "%d", side_fields[i]);
      if (side_fields[0] == -1) begin
        $display("error: output vector %0d beyond the expected outputs of its stream", checked);
        errors++;
      end
      for (int i = 0; i < SYM_N; i++) count += $fscanf(exp_fd, "%d", values[i]);
      for (int i = 0; i < SLOT_N; i++) count += $fscanf(exp_fd, "%d", phases[i]);
      for (int i = 0; i < SLOT_N; i++) count += $fscanf(exp_fd, "%d", slips[i]);
      if (count != SIDE_N + SYM_N + 2 * SLOT_N) begin
        $display("error: output vector %0d has no expected value", checked);
        errors++;
      end else begin
        side = make_side(side_fields);
        if (vec_out.side != side) begin
          $display("error: vector %0d: sideband %h, expected %h", checked, vec_out.side, side);
          errors++;
        end
        for (int p = 0; p < NUM_POL; p++) begin
          for (int s = 0; s < VEC_SYMBOLS; s++) begin
            int slot;
            slot = p * VEC_SYMBOLS + s;
            if (int'(vec_out.sym[p][s].re) != values[2*slot]
                || int'(vec_out.sym[p][s].im) != values[2*slot+1]
                || int'(vec_out.phase[p][s]) != phases[slot]
                || int'(vec_out.slip[p][s]) != slips[slot]) begin
              if (errors < 20) begin
                $display("error: vector %0d pol %0d slot %0d: (%0d, %0d) phase %0d slip %0d,",
                         checked, p, s, int'(vec_out.sym[p][s].re), int'(vec_out.sym[p][s].im),
                         int'(vec_out.phase[p][s]), int'(vec_out.slip[p][s]));
                $display("       expected (%0d, %0d) phase %0d slip %0d", values[2*slot],
                         values[2*slot+1], phases[slot], slips[slot]);
              end
              errors++;
            end
          end
        end
      end
      checked++;
    end
  end

  initial begin
    wait (stim_done);
    repeat (DRAIN) @(posedge clk_i);
    begin
      int extra;
      if ($fscanf(exp_fd, "%d", extra) == 1) begin
        $display("error: expected outputs left over after the last stream");
        errors++;
      end
    end
    if (clears == 0 && checked != sent) begin
      $display("error: %0d vectors sent, %0d came out", sent, checked);
      errors++;
    end
    if (checked == 0) begin
      $display("error: no output vector was checked");
      errors++;
    end
    $display("%s: %0d vectors sent, %0d checked, %0d clears, %0d mismatches", stim_name, sent,
             checked, clears, errors);
    if (errors == 0) begin
      $display("1 passed, 0 failed");
      $finish;
    end else begin
      $display("0 passed, 1 failed");
      $fatal(1, "%0d mismatches", errors);
    end
  end

  initial begin
    #2000000;
    $fatal(1, "watchdog expired");
  end

endmodule
