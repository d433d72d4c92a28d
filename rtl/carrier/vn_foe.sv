`include "vn_assert.svh"

module vn_foe
  import vn_eq_pkg::*;
  import vn_foe_pkg::*;
  import vn_carrier_tab_pkg::*;
(
    input  logic                                         clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                         clear_i,
    // only the modulation, coef_load, the frequency fields and the event's own fields are used
    // verilator lint_off UNUSEDSIGNAL
    input  vn_rec_cfg_t                                  rec_cfg_i,
    input  vn_blk_cfg_t                                  blk_pend_i,
    input  vn_blk_cfg_t                                  blk_act_i,
    input  vn_acq_event_t                                acq_event_i,
    // verilator lint_on UNUSEDSIGNAL
    input  vn_vec_ceq_t                                  vec_i,
    input  vn_vec_bps_t                                  bps_vec_i,
    output vn_vec_ceq_t                                  vec_o,
    output logic          [VEC_SYMBOLS-1:0][PHASE_W-1:0] phase_o,
    output logic          [     FREQ_W-1:0]              foe_est_o,
    output logic          [     FREQ_W-1:0]              foe_coarse_o
);

  localparam int unsigned LATENCY = 7;
  localparam int unsigned INDEX_W = 10;
  localparam logic [FREQ_W-1:0] ROUND_OFFSET = FREQ_W'(1) << (FREQ_W - INDEX_W - 1);

  localparam int unsigned AGE_W = 16;
  localparam logic [AGE_W-1:0] AGE_MAX = AGE_W'(1) << (AGE_W - 1);
  localparam int unsigned HOLD_W = $clog2(FOE_INIT_HOLD + 1);
  localparam logic [HOLD_W-1:0] HOLD_DONE = HOLD_W'(FOE_INIT_HOLD);
  localparam int unsigned EVENT_DEPTH = 4;
  localparam int unsigned EVENT_LAG = 8;
  localparam int unsigned RESULT_DEPTH = 4;
  localparam int unsigned EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);
  localparam int unsigned RESULT_COUNT_W = $clog2(RESULT_DEPTH + 1);
  localparam int unsigned WIDE_W = FREQ_W + 2;
  localparam logic [FREQ_W-1:0] QUARTER_TURN = FREQ_W'(1) << (FREQ_W - 2);
  localparam logic signed [WIDE_W-1:0] EIGHTH_TURN = WIDE_W'(1) << (FREQ_W - 3);

  typedef vn_ceq_t [NUM_POL-1:0][VEC_SYMBOLS-1:0] sym_block_t;

  // vector class and index
  logic valid;
  logic sor;
  logic commit;
  logic init_commit;
  logic indexed;
  logic reload;
  logic in_record;
  logic [VIDX_W-1:0] next_vidx;
  logic [VIDX_W-1:0] vidx;

  assign valid = vec_i.valid;
  assign sor = valid && vec_i.side.sor;
  assign commit = valid && vec_i.side.commit;
  assign init_commit = commit && blk_pend_i.coef_load;
  assign reload = sor || (commit && (blk_pend_i.coef_load || blk_pend_i.foe_mode != FOE_STAGED));

  vn_foe_vidx u_vidx (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .valid_i    (valid),
      .sor_i      (vec_i.side.sor),
      .leadin_i   (vec_i.side.leadin),
      .indexed_o  (indexed),
      .vidx_o     (vidx),
      .in_record_o(in_record),
      .next_vidx_o(next_vidx)
  );

  // settings copy
  vn_foe_cfg_t cfg_q, cfg_d;

  always_comb begin
    cfg_d = cfg_q;
    if (commit) begin
      cfg_d = '{
          blk_pend_i.foe_mode,
          blk_pend_i.foe_freq,
          blk_pend_i.foe_block_log2,
          blk_pend_i.foe_track_shift,
          blk_pend_i.foe_alias_margin
      };
    end else if (sor) begin
      cfg_d = '{
          blk_act_i.foe_mode,
          blk_act_i.foe_freq,
          blk_act_i.foe_block_log2,
          blk_act_i.foe_track_shift,
          blk_act_i.foe_alias_margin
      };
    end
  end

  // records entered
  vn_foe_record_t record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) record_q <= '0;
    else if (clear_i) record_q <= '0;
    else if (sor) record_q <= record_q + 1'b1;
  end

  // record of the controller's events
  // The controller sends a record's last decisions up to the clock after the next sor leaves the
  // phase search, long after that sor has entered this unit. Its first decision for the new
  // record comes 16 clocks or more after that sor leaves, because the first interval ends at
  // vector 7 or later and an error is formed 8 clocks after its vector leaves. An event is
  // therefore counted to the record that the phase search emitted EVENT_LAG clocks earlier, and
  // it is dropped once a later record has begun to enter.
  logic [EVENT_LAG-1:0] out_sor_q;
  vn_foe_record_t event_record_q;
  logic event_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_sor_q      <= '0;
      event_record_q <= '0;
    end else if (clear_i) begin
      out_sor_q      <= '0;
      event_record_q <= '0;
    end else begin
      out_sor_q <= {out_sor_q[EVENT_LAG-2:0], bps_vec_i.valid && bps_vec_i.side.sor};
      if (out_sor_q[EVENT_LAG-1]) event_record_q <= event_record_q + 1'b1;
    end
  end

  assign event_push = acq_event_i.valid && event_record_q == record_q;

  // controller events, applied at their vector
  // verilator lint_off UNUSEDSIGNAL
  vn_acq_event_t event_head;
  // verilator lint_on UNUSEDSIGNAL
  logic event_empty;
  logic event_full;
  logic [EVENT_COUNT_W-1:0] event_count;
  logic event_due;
  logic event_apply;
  logic [HOLD_W-1:0] hold_q, hold_d;

  // The sor vector drops the events still held. They belong to the record before, because the
  // controller decides no event of a record before its sor vector has passed this unit.
  vn_fifo_flop #(
      .WIDTH($bits(vn_acq_event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_events (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i || sor),
      .push_i (event_push),
      .data_i (acq_event_i),
      .full_o (event_full),
      .pop_i  (event_due),
      .data_o (event_head),
      .empty_o(event_empty),
      .count_o(event_count)
  );

  // vectors since the latest initializing commit, whose earlier decisions the controller voids
  always_comb begin
    hold_d = hold_q;
    if (init_commit) hold_d = '0;
    else if (sor) hold_d = HOLD_DONE;
    else if (indexed && hold_q != HOLD_DONE) hold_d = hold_q + HOLD_W'(1);
  end

  assign event_due   = indexed && !event_empty && event_head.vidx == vidx;
  assign event_apply = event_due && !sor && hold_d == HOLD_DONE;

  // stage, attempt and epoch
  vn_acq_stage_e stage_q, stage_d;
  logic [2:0] attempt_q, attempt_d;
  logic staged;
  logic restart;
  logic epoch_start;
  vn_foe_epoch_t epoch_q;
  logic [AGE_W-1:0] age_q, age_d;

  assign staged      = cfg_d.mode == FOE_STAGED;
  assign restart     = event_apply && staged && event_head.restart;
  assign epoch_start = reload || (event_apply && staged);

  always_comb begin
    stage_d   = stage_q;
    attempt_d = attempt_q;
    if (sor || init_commit) begin
      stage_d   = STAGE_CMA;
      attempt_d = '0;
    end else if (event_apply) begin
      stage_d   = event_head.stage;
      attempt_d = event_head.attempt;
    end
    age_d = age_q;
    if (epoch_start) age_d = '0;
    else if (indexed && age_q != AGE_MAX) age_d = age_q + AGE_W'(1);
  end

  // block results waiting for their vector
  vn_foe_result_t coarse_in, coarse_head;
  vn_foe_result_t track_in, track_head;
  logic coarse_push, coarse_empty, coarse_full, coarse_hit, coarse_live, coarse_apply;
  logic track_push, track_empty, track_full, track_hit, track_live, track_apply;
  logic [RESULT_COUNT_W-1:0] coarse_count, track_count;

  assign coarse_hit   = indexed && !coarse_empty && coarse_head.vidx == vidx;
  assign coarse_live  = coarse_head.epoch == epoch_q;
  assign coarse_apply = coarse_hit && coarse_live && !epoch_start;
  assign track_hit    = indexed && !track_empty && track_head.vidx == vidx;
  assign track_live   = track_head.epoch == epoch_q;
  assign track_apply  = track_hit && track_live && !epoch_start;

  // a result of an earlier epoch can never apply and leaves at once
  vn_fifo_flop #(
      .WIDTH($bits(vn_foe_result_t)),
      .DEPTH(RESULT_DEPTH)
  ) u_coarse (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (coarse_push),
      .data_i (coarse_in),
      .full_o (coarse_full),
      .pop_i  (coarse_hit || (!coarse_empty && !coarse_live)),
      .data_o (coarse_head),
      .empty_o(coarse_empty),
      .count_o(coarse_count)
  );

  vn_fifo_flop #(
      .WIDTH($bits(vn_foe_result_t)),
      .DEPTH(RESULT_DEPTH)
  ) u_track (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (track_push),
      .data_i (track_in),
      .full_o (track_full),
      .pop_i  (track_hit || (!track_empty && !track_live)),
      .data_o (track_head),
      .empty_o(track_empty),
      .count_o(track_count)
  );

  // frequency word, start word and coarse register
  logic [FREQ_W-1:0] freq_q, freq_d;
  logic [FREQ_W-1:0] start_q, start_d;
  logic [FREQ_W-1:0] coarse_q, coarse_d;
  logic [FREQ_W-1:0] plain_word_q, alias_word_q, alias_word_d;
  logic [FREQ_W-1:0] restart_word;

  assign restart_word = event_head.timeout ? alias_word_q : plain_word_q;

  always_comb begin
    freq_d   = freq_q;
    start_d  = start_q;
    coarse_d = coarse_q;
    if (reload) begin
      freq_d   = cfg_d.freq;
      start_d  = cfg_d.freq;
      coarse_d = cfg_d.freq;
    end else if (restart) begin
      freq_d   = restart_word;
      start_d  = restart_word;
      coarse_d = restart_word;
    end else if (coarse_apply) begin
      freq_d   = coarse_head.value;
      coarse_d = coarse_head.value;
    end else if (track_apply) begin
      freq_d = freq_q + track_head.value;
    end
  end

  // start word of a timeout restart at the next vector, from the state after this one
  logic signed [WIDE_W-1:0] above, below;

  assign above = WIDE_W'(signed'(coarse_d)) + signed'(WIDE_W'(cfg_d.margin));
  assign below = signed'(WIDE_W'(cfg_d.margin)) - WIDE_W'(signed'(coarse_d));

  always_comb begin
    if (above > EIGHTH_TURN) alias_word_d = coarse_d - QUARTER_TURN;
    else if (below > EIGHTH_TURN) alias_word_d = coarse_d + QUARTER_TURN;
    else alias_word_d = cfg_d.freq;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q        <= '0;
      freq_q       <= '0;
      start_q      <= '0;
      coarse_q     <= '0;
      plain_word_q <= '0;
      alias_word_q <= '0;
      stage_q      <= STAGE_CAL;
      attempt_q    <= '0;
      epoch_q      <= '0;
      age_q        <= '0;
      hold_q       <= HOLD_DONE;
    end else if (clear_i) begin
      cfg_q        <= '0;
      freq_q       <= '0;
      start_q      <= '0;
      coarse_q     <= '0;
      plain_word_q <= '0;
      alias_word_q <= '0;
      stage_q      <= STAGE_CAL;
      attempt_q    <= '0;
      epoch_q      <= '0;
      age_q        <= '0;
      hold_q       <= HOLD_DONE;
    end else begin
      cfg_q        <= cfg_d;
      freq_q       <= freq_d;
      start_q      <= start_d;
      coarse_q     <= coarse_d;
      plain_word_q <= cfg_d.freq;
      alias_word_q <= alias_word_d;
      stage_q      <= stage_d;
      attempt_q    <= attempt_d;
      age_q        <= age_d;
      hold_q       <= hold_d;
      if (epoch_start) epoch_q <= epoch_q + 1'b1;
    end
  end

  assign foe_est_o    = freq_q;
  assign foe_coarse_o = coarse_q;

  // block ends, a clock after the vector from the state it left
  logic indexed1_q;
  logic start1_q;
  logic [AGE_W-1:0] block_mask;
  logic [3:0] block_log2;
  logic block_end;
  logic ripe;
  logic coarse_kind;
  logic track_kind;
  vn_foe_coarse_tag_t coarse_tag;
  vn_foe_block_t block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      indexed1_q <= 1'b0;
      start1_q   <= 1'b0;
    end else if (clear_i) begin
      indexed1_q <= 1'b0;
      start1_q   <= 1'b0;
    end else begin
      indexed1_q <= indexed;
      start1_q   <= epoch_start;
    end
  end

  assign block_log2 = (cfg_q.block_log2 < 4'(FOE_LOG2_MIN)) ? 4'(FOE_LOG2_MIN) : cfg_q.block_log2;
  assign block_mask = (AGE_W'(1) << block_log2) - AGE_W'(1);
  // the vector after a block end starts at a multiple of the block
  assign block_end = indexed1_q && (next_vidx[AGE_W-1:0] & block_mask) == '0;
  assign ripe = age_q >= block_mask;
  assign coarse_kind = cfg_q.mode == FOE_COARSE || (cfg_q.mode == FOE_STAGED && stage_q == STAGE_FOE);
  assign track_kind = cfg_q.mode == FOE_TRACK || (cfg_q.mode == FOE_STAGED && stage_q == STAGE_DD);

  always_comb begin
    coarse_tag.add        = indexed1_q && coarse_kind;
    coarse_tag.start      = start1_q;
    coarse_tag.write      = block_end && ripe && coarse_kind;
    coarse_tag.epoch      = epoch_q;
    coarse_tag.target     = next_vidx + VIDX_W'(FOE_DELAY - 1);
    coarse_tag.start_word = start_q;
    block.record          = record_q;
    block.vidx            = next_vidx - VIDX_W'(1);
    block.write           = ripe && track_kind;
    block.shift           = FOE_SHIFT_W'(block_log2) + FOE_SHIFT_W'(cfg_q.track_shift);
    block.epoch           = epoch_q;
  end

  // coarse estimate from the butterfly output
  vn_foe_est u_est (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .modulation_i  (rec_cfg_i.modulation),
      .vec_i         (vec_i),
      .tag_i         (coarse_tag),
      .result_valid_o(coarse_push),
      .result_o      (coarse_in)
  );

  // fine tracking from the phase search
  vn_foe_track u_track_est (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .record_i      (record_q),
      .block_valid_i (block_end),
      .block_i       (block),
      .bps_vec_i     (bps_vec_i),
      .result_valid_o(track_push),
      .result_o      (track_in)
  );

  // valid and sideband alignment
  logic     [LATENCY-1:0] valid_q;
  vn_side_t [LATENCY-1:0] side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      side_q  <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      side_q  <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], vec_i.valid};
      side_q  <= {side_q[LATENCY-2:0], vec_i.side};
    end
  end

  // input and frequency
  sym_block_t              sym1_q;
  logic       [FREQ_W-1:0] freq1_q;

  always_ff @(posedge clk_i) begin
    sym1_q  <= vec_i.sym;
    freq1_q <= freq_d;
  end

  // nco, kept with the rounding offset of the table index
  logic [FREQ_W-1:0] theta_q, theta_base;

  assign theta_base = side_q[0].sor ? ROUND_OFFSET : theta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) theta_q <= ROUND_OFFSET;
    else if (clear_i) theta_q <= ROUND_OFFSET;
    else if (valid_q[0]) theta_q <= theta_base + (freq1_q << 2);
  end

  // base phase and slot steps
  sym_block_t sym2_q;
  logic [FREQ_W-1:0] base2_q, step1_q, step3_q;

  always_ff @(posedge clk_i) begin
    sym2_q  <= sym1_q;
    base2_q <= theta_base;
    step1_q <= freq1_q;
    step3_q <= freq1_q + (freq1_q << 1);
  end

  // slot phases
  sym_block_t                                sym3_q;
  logic       [VEC_SYMBOLS-1:0][INDEX_W-1:0] index3_q;
  logic       [VEC_SYMBOLS-1:0][ FREQ_W-1:0] slot_phase;

  assign slot_phase[0] = base2_q;
  assign slot_phase[1] = base2_q + step1_q;
  assign slot_phase[2] = base2_q + (step1_q << 1);
  assign slot_phase[3] = base2_q + step3_q;

  always_ff @(posedge clk_i) begin
    sym3_q <= sym2_q;
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      index3_q[s] <= slot_phase[s][FREQ_W-1-:INDEX_W];
    end
  end

  // slot phases for the output, without the rounding offset
  localparam int unsigned PHASE_DELAY = LATENCY - 2;
  localparam logic [PHASE_W-1:0] PHASE_OFFSET = PHASE_W'(ROUND_OFFSET >> (FREQ_W - PHASE_W));

  logic [PHASE_DELAY-1:0][VEC_SYMBOLS-1:0][PHASE_W-1:0] phase_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      phase_q[0][s] <= slot_phase[s][FREQ_W-1-:PHASE_W];
      phase_q[1][s] <= phase_q[0][s] - PHASE_OFFSET;
    end
    for (int d = 2; d < PHASE_DELAY; d++) begin
      phase_q[d] <= phase_q[d-1];
    end
  end

  assign phase_o = phase_q[PHASE_DELAY-1];

  // table and rotation
  sym_block_t sym_out;

  for (genvar p = 0; p < NUM_POL; p++) begin : g_pol
    for (genvar s = 0; s < VEC_SYMBOLS; s++) begin : g_slot
      vn_carrier_rot #(
          .OUT_W(EQ_W)
      ) u_rot (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .sym_i     (sym3_q[p][s]),
          .quadrant_i(index3_q[s][INDEX_W-1-:2]),
          .cos_i     (FOE_COS[index3_q[s][INDEX_W-3:0]]),
          .sin_i     (FOE_SIN[index3_q[s][INDEX_W-3:0]]),
          .re_o      (sym_out[p][s].re),
          .im_o      (sym_out[p][s].im)
      );
    end
  end

  assign vec_o.valid = valid_q[LATENCY-1];
  assign vec_o.side  = side_q[LATENCY-1];
  assign vec_o.sym   = sym_out;

  `VN_ASSERT_KNOWN(foe_valid_known, vec_o.valid)
  `VN_ASSERT(foe_event_in_time, event_push && in_record |-> acq_event_i.vidx >= next_vidx)
  `VN_ASSERT(foe_event_room, event_push && !sor |-> !event_full)
  `VN_ASSERT(foe_event_lag, acq_event_i.valid |-> out_sor_q[EVENT_LAG-1:1] == '0)
  `VN_ASSERT(foe_event_not_missed, indexed && !event_empty |-> event_head.vidx >= vidx)
  `VN_ASSERT(foe_coarse_not_missed,
             indexed && !coarse_empty && coarse_live |-> coarse_head.vidx >= vidx)
  `VN_ASSERT(foe_track_not_missed,
             indexed && !track_empty && track_live |-> track_head.vidx >= vidx)
  `VN_ASSERT(foe_one_result, !(coarse_apply && track_apply))
  `VN_ASSERT(foe_coarse_room, coarse_push |-> !coarse_full)
  `VN_ASSERT(foe_track_room, track_push |-> !track_full)
  `VN_COVER(foe_cover_coarse, coarse_apply)
  `VN_COVER(foe_cover_track, track_apply && track_head.value != '0)
  `VN_COVER(foe_cover_alias, restart && event_head.timeout && restart_word != plain_word_q)
  `VN_COVER(foe_cover_stale, !coarse_empty && !coarse_live)
  `VN_COVER(foe_cover_events, event_count > EVENT_COUNT_W'(1))
  `VN_COVER(foe_cover_event_dropped, acq_event_i.valid && !event_push)
  `VN_COVER(foe_cover_coarse_depth, coarse_count > RESULT_COUNT_W'(1))
  `VN_COVER(foe_cover_track_depth, track_count > RESULT_COUNT_W'(1))
  `VN_ASSERT(foe_latency, vec_i.valid && !clear_i ##1 !clear_i [* LATENCY] |-> vec_o.valid)
  `VN_ASSERT(foe_no_extra, vec_o.valid |-> $past(vec_i.valid, LATENCY))
  `VN_ASSERT(foe_side_delay, vec_o.valid |-> vec_o.side == $past(vec_i.side, LATENCY))

endmodule
