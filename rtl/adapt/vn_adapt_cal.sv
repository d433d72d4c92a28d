`include "vn_assert.svh"

module vn_adapt_cal
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
(
    input logic        clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic        clear_i,
    // the calibration fields, adapt_mode and coef_load are used
    // verilator lint_off UNUSEDSIGNAL
    input vn_blk_cfg_t blk_act_i,
    input vn_blk_cfg_t blk_pend_i,
    // verilator lint_on UNUSEDSIGNAL

    // mimo input vector, its record index and its tones
    input logic              rs_valid_i,
    // only the sideband and the samples are read
    // verilator lint_off UNUSEDSIGNAL
    input vn_vec_rs_t        rs_vec_i,
    input vn_rs_tones_t      tones_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [VIDX_W-1:0] rs_idx_i,

    // mimo output vector and its record index
    input logic              bf_valid_i,
    input vn_vec_mimo_t      mimo_vec_i,
    input logic [VIDX_W-1:0] bf_idx_i,

    // restart of the controller that advances the alias index, from vector w on
    input logic              alias_valid_i,
    input logic [ GEN_W-1:0] alias_gen_i,
    input logic [VIDX_W-1:0] alias_vidx_i,

    // restart load of the mimo, which takes the image as a first-stage load does
    input logic restart_load_i,

    // first-stage loads, with mimo input vector w + 1
    output logic         load_valid_o,
    output vn_mimo_acc_t image_o,

    // end of stage 0 for the sequencer
    output logic              end_valid_o,
    output logic [VIDX_W-1:0] end_vidx_o,

    // alias list length and whether an alias restart reruns the imbalance step
    output logic [2:0] alias_count_o,
    output logic       rerun_o,

    // host view
    output logic                           done_o,
    output logic [NUM_POL-1:0]             weak_o,
    output logic [NUM_POL-1:0]             cand_o,
    output logic [NUM_POL-1:0]             flip_o,
    output logic [        1:0]             alias_o,
    output logic [NUM_POL-1:0][      15:0] skew_o,
    output logic [NUM_POL-1:0][COEF_W-1:0] cross_o,
    output logic [NUM_POL-1:0][COEF_W-1:0] gain_o
);

  localparam int unsigned TONE_LAG = 4;
  localparam int unsigned LOAD_GAP = 32;
  localparam int unsigned RUN_COUNT_W = 13;
  localparam int unsigned SQ_W = 2 * RS_SAMP_W;
  localparam int unsigned POW_VEC_W = SQ_W + 3;
  // longest tone block, cal_tone_log2 at its maximum
  localparam int unsigned TONE_LOG2_MAX = 12;
  localparam int unsigned BLOCK_SUM_W = TONE_W + TONE_LOG2_MAX;
  localparam int unsigned POS_W = $clog2(BLOCK_SUM_W);
  localparam int unsigned NORM_W = 16;
  localparam int unsigned PROD_W = 2 * NORM_W;
  localparam int unsigned S_W = 37;
  localparam int unsigned Q_W = 35;
  localparam int unsigned STEP_W = 18;
  localparam logic signed [COEF_W-1:0] GAIN_ONE = COEF_W'(1 << COEF_FRAC);
  localparam logic signed [COEF_W-1:0] GAIN_MAX = {1'b0, {(COEF_W - 1) {1'b1}}};

  typedef logic signed [BLOCK_SUM_W-1:0] vn_block_sum_t;
  typedef logic signed [NORM_W-1:0] vn_norm_t;

  typedef struct packed {
    logic [3:0] tone_log2;
    logic [3:0] tone_blocks;
    logic [3:0] iq_log2;
    logic [3:0] iq_blocks;
    logic [2:0] iq_shift;
    logic [7:0] tone_min;
    logic [7:0] alias_skew;
    logic       alias_zero;
  } vn_run_cfg_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic first_block;
    logic final_block;
  } vn_tone_tag_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic vn_run_cfg_t run_cfg(vn_blk_cfg_t blk);
    vn_run_cfg_t cfg;
    cfg.tone_log2   = blk.cal_tone_log2;
    cfg.tone_blocks = blk.cal_tone_blocks;
    cfg.iq_log2     = blk.cal_iq_log2;
    cfg.iq_blocks   = blk.cal_iq_blocks;
    cfg.iq_shift    = blk.cal_iq_shift;
    cfg.tone_min    = blk.cal_tone_min;
    cfg.alias_skew  = blk.cal_alias_skew;
    cfg.alias_zero  = blk.cal_alias_zero;
    return cfg;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // record start and initializing commit, which enter stage 0 when their settings enable it
  logic        rs_data;
  logic        init;
  logic        enter;
  vn_blk_cfg_t entry_blk;
  vn_run_cfg_t cfg_q;
  vn_run_cfg_t cfg;

  assign rs_data   = rs_valid_i && !rs_vec_i.side.flush;
  assign init      = rs_valid_i && (rs_vec_i.side.sor || (rs_vec_i.side.commit && blk_pend_i.coef_load));
  assign entry_blk = rs_vec_i.side.commit ? blk_pend_i : blk_act_i;
  assign enter     = init && entry_blk.adapt_mode == ADAPT_AUTO && entry_blk.cal_enable;
  assign cfg       = enter ? run_cfg(entry_blk) : cfg_q;

  // Record starts and initializing commits are counted as the sequencer counts them, but earlier.
  // A restart decided for an update of an older count belongs to a run that this unit has
  // already left, and the sequencer drops it, so it is dropped here too. A soft reset sets the
  // count to 0 in both, because it can drop an initializing vector that this unit has counted
  // before the sequencer sees it.
  logic [GEN_W-1:0] gen_q;
  logic             alias_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) gen_q <= '0;
    else if (clear_i) gen_q <= '0;
    else if (init) gen_q <= gen_q + 1'b1;
  end

  assign alias_live = alias_valid_i && alias_gen_i == gen_q && !init;

  // tone blocks from the entry vector
  logic                           tone_run_q;
  logic         [RUN_COUNT_W-1:0] tone_count_q;
  logic         [            3:0] tone_block_q;
  logic                           tone_run;
  logic         [RUN_COUNT_W-1:0] tone_count;
  logic         [            3:0] tone_block;
  logic         [RUN_COUNT_W-1:0] tone_last;
  vn_tone_tag_t                   tone_tag;

  assign tone_run   = enter || (tone_run_q && !init);
  assign tone_count = enter ? '0 : tone_count_q;
  assign tone_block = enter ? '0 : tone_block_q;
  assign tone_last  = (RUN_COUNT_W'(1) << cfg.tone_log2) - 1'b1;

  always_comb begin
    tone_tag.valid       = rs_data && tone_run;
    tone_tag.first       = tone_count == '0;
    tone_tag.last        = tone_count == tone_last;
    tone_tag.first_block = tone_block == '0;
    tone_tag.final_block = tone_tag.last && tone_block == cfg.tone_blocks - 1'b1;
  end

  // load and imbalance schedule
  logic                   load_pend_q;
  logic [     VIDX_W-1:0] load_vidx_q;
  logic                   load_skew_q;
  logic                   iq_wait_q;
  logic                   iq_active_q;
  logic [     VIDX_W-1:0] iq_start_q;
  logic [RUN_COUNT_W-1:0] iq_count_q;
  logic [            3:0] iq_block_q;
  logic                   iq_result_q;
  logic                   bf_data;
  logic                   iq_begin;
  logic                   iq_in;
  logic [RUN_COUNT_W-1:0] iq_count;
  logic                   iq_first;
  logic                   iq_last;
  logic                   iq_final;

  assign bf_data  = bf_valid_i && !mimo_vec_i.side.flush;
  assign iq_begin = bf_data && iq_wait_q && bf_idx_i == iq_start_q;
  assign iq_in    = bf_data && (iq_active_q || iq_begin) && !init;
  assign iq_count = iq_begin ? '0 : iq_count_q;
  assign iq_first = iq_count == '0;
  assign iq_last  = iq_count == (RUN_COUNT_W'(1) << cfg_q.iq_log2) - 1'b1;
  assign iq_final = iq_last && iq_block_q == cfg_q.iq_blocks - 1'b1;

  assign load_valid_o = rs_valid_i && load_pend_q && rs_idx_i == load_vidx_q && !init;

  // sample power per vector, aligned with the tones
  logic         [NUM_TRIB-1:0][VEC_SAMPLES-1:0][SQ_W-1:0] square1_q;
  logic         [NUM_TRIB-1:0][1:0][POW_VEC_W-1:0]        power2_q;
  logic         [NUM_TRIB-1:0][POW_VEC_W-1:0]             power3_q;
  logic         [NUM_TRIB-1:0][POW_VEC_W-1:0]             power4_q;
  vn_tone_tag_t [TONE_LAG-1:0]                            tag_q;
  vn_tone_tag_t                                           tag4;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NUM_TRIB; k++) begin
      for (int s = 0; s < VEC_SAMPLES; s++) begin
        square1_q[k][s] <= SQ_W'($signed(rs_vec_i.samp[k][s]) * $signed(rs_vec_i.samp[k][s]));
      end
      for (int h = 0; h < 2; h++) begin
        power2_q[k][h] <= POW_VEC_W'(square1_q[k][4*h]) + POW_VEC_W'(square1_q[k][4*h+1]) +
            POW_VEC_W'(square1_q[k][4*h+2]) + POW_VEC_W'(square1_q[k][4*h+3]);
      end
      power3_q[k] <= power2_q[k][0] + power2_q[k][1];
      power4_q[k] <= power3_q[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tag_q <= '0;
    else if (clear_i) tag_q <= '0;
    else if (init) tag_q <= {{(TONE_LAG - 1) {vn_tone_tag_t'(0)}}, tone_tag};
    else tag_q <= {tag_q[TONE_LAG-2:0], tone_tag};
  end

  assign tag4 = tag_q[TONE_LAG-1];

  // block sums of the diagonal tones and of the powers
  vn_block_sum_t [NUM_TRIB-1:0][1:0] tone_sum_q;
  vn_block_sum_t [NUM_TRIB-1:0][1:0] tone_sum;
  vn_block_sum_t [NUM_TRIB-1:0]      power_sum_q;
  vn_block_sum_t [NUM_TRIB-1:0]      power_sum;
  logic                              block_done_q;
  logic                              block_first_q;
  logic                              block_final_q;

  for (genvar k = 0; k < NUM_TRIB; k++) begin : g_block_sum
    for (genvar part = 0; part < 2; part++) begin : g_tone
      vn_csel_add #(
          .WIDTH(BLOCK_SUM_W)
      ) u_add (
          .a_i    (tag4.first ? '0 : tone_sum_q[k][part]),
          .b_i    (BLOCK_SUM_W'(tones_i.entry[k][part])),
          .carry_i(1'b0),
          .sum_o  (tone_sum[k][part])
      );
    end

    vn_csel_add #(
        .WIDTH(BLOCK_SUM_W)
    ) u_power_add (
        .a_i    (tag4.first ? '0 : power_sum_q[k]),
        .b_i    (BLOCK_SUM_W'(power4_q[k])),
        .carry_i(1'b0),
        .sum_o  (power_sum[k])
    );
  end

  always_ff @(posedge clk_i) begin
    if (tag4.valid) begin
      tone_sum_q  <= tone_sum;
      power_sum_q <= power_sum;
    end
    block_first_q <= tag4.first_block;
    block_final_q <= tag4.final_block;
  end

  // norm16 of the six sums of each polarization: capture and leading one, then the shift
  logic                                   block_done1_q;
  logic                                   first1_q;
  logic                                   final1_q;
  vn_block_sum_t [NUM_POL-1:0][5:0]       set1_q;
  logic          [NUM_POL-1:0]            zero1_q;
  logic          [NUM_POL-1:0][POS_W-1:0] top1_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      vn_block_sum_t magnitude;
      logic [POS_W-1:0] top;
      vn_block_sum_t [5:0] set;
      set = {power_sum_q[2*p+1], power_sum_q[2*p], tone_sum_q[2*p+1][1], tone_sum_q[2*p+1][0],
             tone_sum_q[2*p][1], tone_sum_q[2*p][0]};
      magnitude = '0;
      for (int v = 0; v < 6; v++) magnitude = magnitude | (set[v] ^ {BLOCK_SUM_W{set[v][BLOCK_SUM_W-1]}});
      top = '0;
      for (int b = 0; b < BLOCK_SUM_W; b++) begin
        if (magnitude[b]) top = POS_W'(b);
      end
      set1_q[p]  <= set;
      zero1_q[p] <= magnitude == '0;
      top1_q[p]  <= top;
    end
    first1_q <= block_first_q;
    final1_q <= block_final_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_done_q  <= 1'b0;
      block_done1_q <= 1'b0;
    end else if (clear_i || init) begin
      block_done_q  <= 1'b0;
      block_done1_q <= 1'b0;
    end else begin
      block_done_q  <= tag4.valid && tag4.last;
      block_done1_q <= block_done_q;
    end
  end

  logic                        block_done2_q;
  logic                        first2_q;
  logic                        final2_q;
  vn_norm_t [NUM_POL-1:0][5:0] norm2_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int v = 0; v < 6; v++) begin
        if (zero1_q[p]) begin
          norm2_q[p][v] <= NORM_W'($signed(set1_q[p][v]) <<< (NORM_W - 1));
        end else if (top1_q[p] >= POS_W'(NORM_W - 2)) begin
          norm2_q[p][v] <= NORM_W'($signed(set1_q[p][v]) >>> (top1_q[p] - POS_W'(NORM_W - 2)));
        end else begin
          norm2_q[p][v] <= NORM_W'($signed(set1_q[p][v]) <<< (POS_W'(NORM_W - 2) - top1_q[p]));
        end
      end
    end
    first2_q <= first1_q;
    final2_q <= final1_q;
  end

  // products a conj(q) and pi pq
  logic                                         block_done3_q;
  logic                                         first3_q;
  logic                                         final3_q;
  logic        [NUM_POL-1:0][3:0][PROD_W-1:0]   prod3_q;
  logic        [NUM_POL-1:0][PROD_W-1:0]        power3_prod_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      prod3_q[p][0] <= PROD_W'($signed(norm2_q[p][0]) * $signed(norm2_q[p][2]));
      prod3_q[p][1] <= PROD_W'($signed(norm2_q[p][1]) * $signed(norm2_q[p][3]));
      prod3_q[p][2] <= PROD_W'($signed(norm2_q[p][1]) * $signed(norm2_q[p][2]));
      prod3_q[p][3] <= PROD_W'($signed(norm2_q[p][0]) * $signed(norm2_q[p][3]));
      power3_prod_q[p] <= PROD_W'($signed(norm2_q[p][4]) * $signed(norm2_q[p][5]));
    end
    first3_q <= first2_q;
    final3_q <= final2_q;
  end

  // sums over the blocks
  logic        [NUM_POL-1:0][1:0][S_W-1:0] s_q;
  logic        [NUM_POL-1:0][Q_W-1:0]      q_q;
  logic                                    read_go_q;

  always_ff @(posedge clk_i) begin
    if (block_done3_q) begin
      for (int p = 0; p < NUM_POL; p++) begin
        s_q[p][0] <= (first3_q ? '0 : s_q[p][0]) + S_W'($signed(prod3_q[p][0])) +
            S_W'($signed(prod3_q[p][1]));
        s_q[p][1] <= (first3_q ? '0 : s_q[p][1]) + S_W'($signed(prod3_q[p][2])) -
            S_W'($signed(prod3_q[p][3]));
        q_q[p] <= (first3_q ? '0 : q_q[p]) + Q_W'(power3_prod_q[p]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_done2_q <= 1'b0;
      block_done3_q <= 1'b0;
      read_go_q     <= 1'b0;
    end else if (clear_i || init) begin
      block_done2_q <= 1'b0;
      block_done3_q <= 1'b0;
      read_go_q     <= 1'b0;
    end else begin
      block_done2_q <= block_done1_q;
      block_done3_q <= block_done2_q;
      read_go_q     <= block_done3_q && final3_q;
    end
  end

  // skew: the angle of each sum, and the weak-tone test beside it
  logic        [NUM_POL-1:0]            atan_valid;
  logic signed [NUM_POL-1:0][     15:0] phase;
  logic        [NUM_POL-1:0][  S_W-1:0] abs_re5_q;
  logic        [NUM_POL-1:0][  S_W-1:0] abs_im5_q;
  logic        [NUM_POL-1:0][  S_W-1:0] mag6_q;
  logic        [NUM_POL-1:0][Q_W+8-1:0] limit6_q;
  logic        [NUM_POL-1:0]            weak7_q;

  for (genvar p = 0; p < NUM_POL; p++) begin : g_atan
    vn_atan #(
        .IN_W(S_W)
    ) u_atan (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear_i || init),
        .valid_i(read_go_q),
        .x_i    ($signed(s_q[p][0])),
        .y_i    ($signed(s_q[p][1])),
        .valid_o(atan_valid[p]),
        .phase_o(phase[p])
    );
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      logic [S_W-1:0] larger;
      logic [S_W-1:0] smaller;
      abs_re5_q[p] <= s_q[p][0][S_W-1] ? S_W'(-s_q[p][0]) : S_W'(s_q[p][0]);
      abs_im5_q[p] <= s_q[p][1][S_W-1] ? S_W'(-s_q[p][1]) : S_W'(s_q[p][1]);
      larger = abs_re5_q[p] > abs_im5_q[p] ? abs_re5_q[p] : abs_im5_q[p];
      smaller = abs_re5_q[p] > abs_im5_q[p] ? abs_im5_q[p] : abs_re5_q[p];
      mag6_q[p] <= larger + (smaller >> 1);
      limit6_q[p] <= (Q_W + 8)'(cfg_q.tone_min) * (Q_W + 8)'(q_q[p]);
      weak7_q[p] <= {mag6_q[p], 12'b0} <= (S_W + 12)'(limit6_q[p]);
    end
  end

  // stored results
  logic signed [NUM_POL-1:0][15:0]       phi_q;
  logic        [NUM_POL-1:0]             weak_q;
  logic        [NUM_POL-1:0]             cand_q;
  logic        [        2:0]             count_q;
  logic                                  order_q;
  logic        [        1:0]             alias_q;
  logic signed [NUM_POL-1:0][COEF_W-1:0] cross_q;
  logic signed [NUM_POL-1:0][COEF_W-1:0] gain_q;
  logic                                  done_q;
  logic                                  reading_q;

  // flip set of alias index j: none, the polarization nearer half a symbol, the other, both
  function automatic logic [NUM_POL-1:0] flips(logic [1:0] j, logic [NUM_POL-1:0] cand,
                                               logic [2:0] count, logic order);
    logic [NUM_POL-1:0] first;
    logic [NUM_POL-1:0] second;
    first  = order ? 2'b10 : 2'b01;
    second = order ? 2'b01 : 2'b10;
    if (count == 3'd2) return j == 2'd1 ? cand : '0;
    if (count == 3'd4) begin
      unique case (j)
        2'd1:    return first;
        2'd2:    return second;
        2'd3:    return 2'b11;
        default: return '0;
      endcase
    end
    return '0;
  endfunction

  logic [NUM_POL-1:0] flip;

  assign flip = flips(alias_q, cand_q, count_q, order_q);

  // a new entry clears the stored results one clock late, so that a restart load taken with the
  // entry vector still reads the image of the run it belongs to
  logic reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_q <= 1'b0;
    else reset_q <= init && !clear_i;
  end

  // image of the first stage from the stored results
  logic rows_go;
  logic image_go;
  logic image_busy;

  vn_adapt_cal_image u_image (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .reset_i   (reset_q),
      .stop_i    (init),
      .rows_i    (rows_go),
      .nudge_i   (image_go),
      .phi_i     (phi_q),
      .flip_i    (flip),
      .cand_i    (cand_q),
      .zero_i    (cfg_q.alias_zero),
      .cross_i   (cross_q),
      .gain_i    (gain_q),
      .busy_o    (image_busy),
      .image_o   (image_o)
  );

  // imbalance moments of the first stage's output
  logic                                  nudge_valid;
  logic        [NUM_POL-1:0]             nudge_ok;
  logic signed [NUM_POL-1:0][STEP_W-1:0] nudge_cross;
  logic signed [NUM_POL-1:0][STEP_W-1:0] nudge_gain;

  vn_adapt_cal_iq #(
      .STEP_W(STEP_W)
  ) u_iq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .valid_i(iq_in),
      .first_i(iq_in && iq_first),
      .last_i (iq_in && iq_last),
      .vec_i  (mimo_vec_i),
      .shift_i(cfg_q.iq_shift),
      .valid_o(nudge_valid),
      .ok_o   (nudge_ok),
      .cross_o(nudge_cross),
      .gain_o (nudge_gain)
  );

  function automatic logic signed [COEF_W-1:0] nudge_c(logic signed [COEF_W-1:0] value,
                                                       logic signed [STEP_W-1:0] step);
    logic signed [STEP_W:0] sum;
    sum = (STEP_W + 1)'(value) + (STEP_W + 1)'(step);
    if (sum > (STEP_W + 1)'(GAIN_MAX)) return GAIN_MAX;
    if (sum < -(STEP_W + 1)'(1 <<< (COEF_W - 1))) return {1'b1, {(COEF_W - 1) {1'b0}}};
    return COEF_W'(sum);
  endfunction

  function automatic logic signed [COEF_W-1:0] nudge_g(logic signed [COEF_W-1:0] value,
                                                       logic signed [STEP_W-1:0] step);
    logic signed [STEP_W:0] sum;
    sum = (STEP_W + 1)'(value) - (STEP_W + 1)'(step);
    if (sum > (STEP_W + 1)'(GAIN_MAX)) return GAIN_MAX;
    if (sum < 0) return '0;
    return COEF_W'(sum);
  endfunction

  // controller of stage 0
  logic                     read;
  logic signed [NUM_POL-1:0][15:0] phi;
  logic [NUM_POL-1:0]       cand;
  logic [NUM_POL-1:0][16:0] phi_mag;
  logic [1:0]               alias_next;
  logic [NUM_POL-1:0]       flip_next;

  assign read = &atan_valid;

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      phi[p]     = weak7_q[p] ? '0 : phase[p];
      phi_mag[p] = phi[p][15] ? 17'(-17'($signed(phi[p]))) : 17'(phi[p]);
      cand[p]    = !weak7_q[p] && phi_mag[p] > {1'b0, cfg_q.alias_skew, 8'b0};
    end
    alias_next = count_q == 3'd4 ? alias_q + 1'b1 : (count_q == 3'd2 ? alias_q ^ 2'd1 : '0);
    flip_next  = flips(alias_next, cand_q, count_q, order_q);
  end

  assign rows_go  = read || alias_live;
  assign image_go = nudge_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q        <= '0;
      tone_run_q   <= 1'b0;
      tone_count_q <= '0;
      tone_block_q <= '0;
      load_pend_q  <= 1'b0;
      load_vidx_q  <= '0;
      load_skew_q  <= 1'b0;
      iq_wait_q    <= 1'b0;
      iq_active_q  <= 1'b0;
      iq_start_q   <= '0;
      iq_count_q   <= '0;
      iq_block_q   <= '0;
      iq_result_q  <= 1'b0;
      end_valid_o  <= 1'b0;
      end_vidx_o   <= '0;
      phi_q        <= '0;
      weak_q       <= '0;
      cand_q       <= '0;
      count_q      <= 3'd1;
      order_q      <= 1'b0;
      alias_q      <= '0;
      cross_q      <= '0;
      gain_q       <= {NUM_POL{GAIN_ONE}};
      done_q       <= 1'b0;
      reading_q    <= 1'b0;
    end else if (clear_i) begin
      cfg_q        <= '0;
      tone_run_q   <= 1'b0;
      tone_count_q <= '0;
      tone_block_q <= '0;
      load_pend_q  <= 1'b0;
      load_skew_q  <= 1'b0;
      iq_wait_q    <= 1'b0;
      iq_active_q  <= 1'b0;
      iq_result_q  <= 1'b0;
      end_valid_o  <= 1'b0;
      phi_q        <= '0;
      weak_q       <= '0;
      cand_q       <= '0;
      count_q      <= 3'd1;
      order_q      <= 1'b0;
      alias_q      <= '0;
      cross_q      <= '0;
      gain_q       <= {NUM_POL{GAIN_ONE}};
      done_q       <= 1'b0;
      reading_q    <= 1'b0;
    end else begin
      end_valid_o <= 1'b0;

      // tone run
      if (init) cfg_q <= cfg;
      if (rs_data && tone_run) begin
        tone_count_q <= tone_tag.last ? '0 : tone_count + 1'b1;
        tone_block_q <= tone_tag.last ? tone_block + 1'b1 : tone_block;
        tone_run_q   <= !tone_tag.final_block;
      end else if (init) begin
        tone_run_q <= 1'b0;
      end

      // loads: the skew load after the tone run, then one after each imbalance block
      if (read || init) reading_q <= 1'b0;
      else if (rs_data && tone_run && tone_tag.final_block) reading_q <= 1'b1;
      if (init) begin
        load_pend_q <= 1'b0;
        iq_wait_q   <= 1'b0;
        iq_active_q <= 1'b0;
        iq_result_q <= 1'b0;
      end else begin
        if (load_valid_o) begin
          load_pend_q <= 1'b0;
          if (load_skew_q) done_q <= 1'b1;
        end
        if (rs_data && tone_run && tone_tag.final_block) begin
          load_pend_q <= 1'b1;
          load_vidx_q <= rs_idx_i + VIDX_W'(LOAD_GAP + 1);
          load_skew_q <= 1'b1;
          if (cfg.iq_blocks == '0) begin
            end_valid_o <= 1'b1;
            end_vidx_o  <= rs_idx_i + VIDX_W'(LOAD_GAP);
          end else begin
            iq_wait_q  <= 1'b1;
            iq_start_q <= rs_idx_i + VIDX_W'(LOAD_GAP);
            iq_block_q <= '0;
          end
        end
        if (iq_in) begin
          iq_wait_q   <= 1'b0;
          iq_active_q <= !iq_last;
          iq_count_q  <= iq_last ? '0 : iq_count + 1'b1;
          if (iq_last) begin
            iq_block_q  <= iq_block_q + 1'b1;
            iq_result_q <= 1'b1;
            load_pend_q <= 1'b1;
            load_vidx_q <= bf_idx_i + VIDX_W'(LOAD_GAP + 1);
            load_skew_q <= 1'b0;
            if (iq_final) begin
              end_valid_o <= 1'b1;
              end_vidx_o  <= bf_idx_i + VIDX_W'(LOAD_GAP);
            end else begin
              iq_wait_q  <= 1'b1;
              iq_start_q <= bf_idx_i + VIDX_W'(LOAD_GAP);
            end
          end
        end
        if (alias_live && cfg_q.iq_blocks != '0) begin
          iq_wait_q  <= 1'b1;
          iq_start_q <= alias_vidx_i;
          iq_block_q <= '0;
        end
      end

      // stored results
      if (reset_q) begin
        phi_q   <= '0;
        weak_q  <= '0;
        cand_q  <= '0;
        count_q <= 3'd1;
        order_q <= 1'b0;
        alias_q <= '0;
        cross_q <= '0;
        gain_q  <= {NUM_POL{GAIN_ONE}};
        done_q  <= 1'b0;
      end else if (read) begin
        phi_q   <= phi;
        weak_q  <= weak7_q;
        cand_q  <= cand;
        count_q <= cand == 2'b11 ? 3'd4 : (cand != '0 ? 3'd2 : 3'd1);
        order_q <= phi_mag[1] > phi_mag[0];
        alias_q <= '0;
      end else if (alias_live) begin
        alias_q <= alias_next;
        for (int p = 0; p < NUM_POL; p++) begin
          if (flip[p] != flip_next[p]) cross_q[p] <= '0;
        end
      end else if (nudge_valid && iq_result_q) begin
        for (int p = 0; p < NUM_POL; p++) begin
          if (nudge_ok[p]) begin
            cross_q[p] <= nudge_c(cross_q[p], nudge_cross[p]);
            gain_q[p]  <= nudge_g(gain_q[p], nudge_gain[p]);
          end
        end
      end
      if (nudge_valid) iq_result_q <= 1'b0;
    end
  end

  assign alias_count_o = count_q;
  assign rerun_o       = cfg_q.iq_blocks != '0;
  // the host sees the results of the latest load taken
  logic        [NUM_POL-1:0]             shown_weak_q;
  logic        [NUM_POL-1:0]             shown_cand_q;
  logic signed [NUM_POL-1:0][      15:0] shown_phi_q;
  logic signed [NUM_POL-1:0][COEF_W-1:0] shown_cross_q;
  logic signed [NUM_POL-1:0][COEF_W-1:0] shown_gain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_weak_q  <= '0;
      shown_cand_q  <= '0;
      shown_phi_q   <= '0;
      shown_cross_q <= '0;
      shown_gain_q  <= {NUM_POL{GAIN_ONE}};
    end else if (clear_i || reset_q) begin
      shown_weak_q  <= '0;
      shown_cand_q  <= '0;
      shown_phi_q   <= '0;
      shown_cross_q <= '0;
      shown_gain_q  <= {NUM_POL{GAIN_ONE}};
    end else if (load_valid_o || restart_load_i) begin
      shown_weak_q  <= weak_q;
      shown_cand_q  <= cand_q;
      shown_phi_q   <= phi_q;
      shown_cross_q <= cross_q;
      shown_gain_q  <= gain_q;
    end
  end

  assign done_o        = done_q;
  assign weak_o        = shown_weak_q;
  assign cand_o        = shown_cand_q;
  assign flip_o        = flip;
  assign alias_o       = alias_q;
  assign skew_o        = shown_phi_q;
  assign cross_o       = shown_cross_q;
  assign gain_o        = shown_gain_q;

  if (POW_VEC_W + TONE_LOG2_MAX >= BLOCK_SUM_W) begin : g_power_sum_check
    $error("vn_adapt_cal: the power sum of the longest tone block exceeds the sum width");
  end

  `VN_ASSERT(cal_tones_aligned, tag4.valid |-> tones_i.valid)
  `VN_ASSERT(cal_image_ready, load_valid_o |-> !reading_q && !iq_result_q && !image_busy)
  `VN_ASSERT(cal_load_ahead, rs_data && tone_run && tone_tag.final_block |-> !load_pend_q)
  `VN_ASSERT(cal_iq_load_ahead, iq_in && iq_last |-> !load_pend_q)
  `VN_ASSERT(cal_alias_idle, alias_live |-> !load_pend_q && !iq_active_q && !iq_wait_q)
  `VN_ASSERT(cal_alias_from_list, alias_live |-> count_q > 3'd1)
  `VN_ASSERT(cal_restart_load_idle, restart_load_i |-> !image_busy)
  `VN_COVER(cal_skew_load_c, load_valid_o && load_skew_q)
  `VN_COVER(cal_iq_load_c, load_valid_o && !load_skew_q)
  `VN_COVER(cal_alias_c, alias_live)

endmodule
