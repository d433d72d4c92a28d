`include "vn_assert.svh"

module vn_ted_pull
  import vn_eq_pkg::*;
  import vn_rs_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    // only the pull-in fields and the clamp are used
    // verilator lint_off UNUSEDSIGNAL
    input vn_blk_cfg_t               blk_pend_i,
    input vn_blk_cfg_t               blk_act_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [RATIO_W-1:0] step_rec_i,
    input logic                      closed_i,

    input vn_rs_tones_t tones_i,
    input logic         used_i,

    output logic                      valid_o,
    output logic                      sor_o,
    output logic                      commit_o,
    output vn_rs_loop_e               mode_o,
    output logic signed [       15:0] phase_o,
    output logic signed [       15:0] target_o,
    output logic signed [RATIO_W-1:0] load_o,
    output logic signed [RATIO_W-1:0] provisional_o,
    output logic signed [RATIO_W-1:0] rate_o
);

  localparam int unsigned SMOOTH_W = 47;
  localparam int unsigned TREE_W = 38;
  localparam int unsigned LAG_W = 41;
  localparam int unsigned REF_W = 36;
  localparam int unsigned INDEX_W = 20;
  localparam int unsigned BLOCKS_MAX = 12;
  localparam int unsigned HANDOVER = 63;
  localparam int unsigned HOLD = 16;
  localparam int unsigned PROVISIONAL = 64;
  localparam int unsigned DELAY = 32;
  localparam int unsigned PREDICT_W = 40;
  localparam int unsigned ANGLE_W = 33;
  localparam int unsigned ATAN_LATENCY = 7;
  // tones to the atan output: four pass stages and the arctangent
  localparam int unsigned TAG_DELAY = 4 + ATAN_LATENCY;

  typedef logic signed [SMOOTH_W-1:0] smooth_t;
  typedef logic signed [15:0] half_t;
  typedef logic signed [REF_W-1:0] ref_t;
  typedef logic [INDEX_W-1:0] index_t;
  // sub-block numbers of the provisional split reach 82 at the shortest sub-blocks
  typedef logic [6:0] block_t;

  typedef enum logic [1:0] {
    PASS_PROJECT,
    PASS_LAG,
    PASS_TURN,
    PASS_REFERENCE
  } pass_e;

  typedef struct packed {
    logic        valid;
    logic        sor;
    logic        commit;
    vn_rs_loop_e mode;
  } tag_t;

  function automatic logic [16:0] lag_inverse(logic [3:0] lag);
    case (lag)
      4'd1: return 17'd65536;
      4'd2: return 17'd32768;
      4'd3: return 17'd21845;
      4'd4: return 17'd16384;
      4'd5: return 17'd13107;
      4'd6: return 17'd10923;
      4'd7: return 17'd9362;
      4'd8: return 17'd8192;
      4'd9: return 17'd7282;
      4'd10: return 17'd6554;
      4'd11: return 17'd5958;
      4'd12: return 17'd5461;
      4'd13: return 17'd5041;
      4'd14: return 17'd4681;
      4'd15: return 17'd4369;
      default: return 17'd0;
    endcase
  endfunction

  // record settings from the copy of vector 0
  logic event_used;
  logic event_sor;
  vn_rs_pull_cfg_t copy, cfg_q;
  logic [4:0] copy_ramp;

  assign event_used = tones_i.valid && used_i;
  assign event_sor  = event_used && tones_i.sor;

  always_comb begin
    if (tones_i.commit) begin
      copy = '{
          blk_pend_i.timing_pull_enable,
          blk_pend_i.timing_pull_sub_log2,
          blk_pend_i.timing_pull_lag,
          blk_pend_i.timing_pull_blocks,
          blk_pend_i.timing_smooth_shift,
          blk_pend_i.timing_diagonal,
          blk_pend_i.timing_target,
          blk_pend_i.timing_closed,
          blk_pend_i.timing_hold && blk_pend_i.timing_closed,
          blk_pend_i.timing_clamp
      };
      copy_ramp = blk_pend_i.timing_ramp_shift;
    end else begin
      copy = '{
          blk_act_i.timing_pull_enable,
          blk_act_i.timing_pull_sub_log2,
          blk_act_i.timing_pull_lag,
          blk_act_i.timing_pull_blocks,
          blk_act_i.timing_smooth_shift,
          blk_act_i.timing_diagonal,
          blk_act_i.timing_target,
          blk_act_i.timing_closed,
          blk_act_i.timing_hold && blk_act_i.timing_closed,
          blk_act_i.timing_clamp
      };
      copy_ramp = blk_act_i.timing_ramp_shift;
    end
  end

  // vector counts of the pull-in, provisional rate, handover and tracking
  index_t count_q;
  index_t pull_q, handover_q, track_q;
  index_t provisional_vector_q, provisional_start_q;
  logic   project_q;
  index_t mask_q;
  logic signed [INDEX_W:0] lead_q, lead_first_q;
  index_t pull_d;
  logic [3:0] blocks_used;
  logic [2:0] first_block;
  index_t provisional_base;
  block_t post_block, pre_blocks, residual_block;
  block_t post_block_q, pre_blocks_q, residual_block_q;
  logic [2:0] first_block_q;

  assign blocks_used = (copy.blocks > 4'(BLOCKS_MAX)) ? 4'(BLOCKS_MAX) : copy.blocks;
  assign pull_d = index_t'(blocks_used) << copy.sub_log2;

  // sub-block of the provisional rate, the first one after its start and the first of the
  // residual lag sum
  assign first_block = 3'((5'(copy.lag) + 5'd1) >> 1);
  assign provisional_base = (index_t'(first_block) + index_t'(1)) << copy.sub_log2;

  // with the loop open at vector 0 every sub-block lies before the split and the lag sum starts
  // at g
  always_comb begin
    block_t edge_blocks, split_block;
    edge_blocks = (copy.sub_log2 >= 4'd6) ? block_t'(1) : block_t'(7'd64 >> copy.sub_log2);
    split_block = block_t'(first_block) + block_t'(1) + edge_blocks;
    post_block = copy.closed ? split_block : '1;
    pre_blocks = !copy.closed ? '1 : (copy.sub_log2 > 4'd6) ? split_block - block_t'(1) : split_block;
    residual_block = (copy.closed ? split_block : '0) + block_t'(copy.lag);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q                <= '0;
      count_q              <= '0;
      pull_q               <= '0;
      handover_q           <= '0;
      track_q              <= '0;
      provisional_vector_q <= '0;
      provisional_start_q  <= '0;
      first_block_q        <= '0;
      post_block_q         <= '0;
      pre_blocks_q         <= '0;
      residual_block_q     <= '0;
      mask_q               <= '0;
      lead_q               <= '0;
      project_q            <= 1'b0;
    end else if (clear_i) begin
      cfg_q                <= '0;
      count_q              <= '0;
      pull_q               <= '0;
      handover_q           <= '0;
      track_q              <= '0;
      provisional_vector_q <= '0;
      provisional_start_q  <= '0;
      first_block_q        <= '0;
      post_block_q         <= '0;
      pre_blocks_q         <= '0;
      residual_block_q     <= '0;
      mask_q               <= '0;
      lead_q               <= '0;
      project_q            <= 1'b0;
    end else if (event_sor) begin
      cfg_q <= copy;
      cfg_q.blocks <= blocks_used;
      count_q <= index_t'(1);
      pull_q <= pull_d;
      handover_q <= pull_d + index_t'(HANDOVER);
      track_q <= pull_d + index_t'(HANDOVER + HOLD);
      provisional_vector_q <= provisional_base + index_t'(PROVISIONAL);
      provisional_start_q <= copy.closed ? provisional_base + index_t'(PROVISIONAL - DELAY) : '1;
      first_block_q <= first_block;
      post_block_q <= post_block;
      pre_blocks_q <= pre_blocks;
      residual_block_q <= residual_block;
      mask_q <= (index_t'(1) << copy.sub_log2) - index_t'(1);
      lead_q <= (INDEX_W + 1)'(pull_d + index_t'(HANDOVER)) - ((INDEX_W + 1)'(1) << copy.smooth);
      project_q <= 1'b0;
    end else if (event_used) begin
      if (count_q != '1) begin
        count_q <= count_q + index_t'(1);
      end
      project_q <= project_q || (count_q + index_t'(1) == handover_q);
    end
  end

  // what this vector does
  logic sub_end, sub_first;
  logic [3:0] block;
  logic project;
  vn_rs_loop_e mode;

  always_comb begin
    if (tones_i.sor) begin
      sub_end   = (copy.sub_log2 == '0);
      sub_first = 1'b1;
      block     = '0;
      project   = 1'b0;
      mode      = LOOP_NONE;
    end else begin
      sub_end   = ((count_q & mask_q) == mask_q) && (count_q < pull_q);
      sub_first = (count_q & mask_q) == '0;
      block     = 4'(count_q >> cfg_q.sub_log2);
      project   = project_q;
      if (count_q < handover_q) begin
        mode = (count_q >= provisional_start_q) ? LOOP_PROVISIONAL : LOOP_NONE;
      end else if (count_q == handover_q) begin
        mode = LOOP_LOAD;
      end else if (count_q < track_q) begin
        mode = LOOP_HOLD;
      end else begin
        mode = LOOP_TRACK;
      end
    end
  end

  // smoother and sub-block sums
  // The smoother adds the tone and the negated leak in carry-save form, the one of the negation
  // entering as the carry of the final add.
  smooth_t [TONE_ENTRIES-1:0][1:0] smooth_q, block_q;
  smooth_t [TONE_ENTRIES-1:0][1:0] smooth_d, block_d;

  for (genvar e = 0; e < TONE_ENTRIES; e++) begin : g_entry
    for (genvar part = 0; part < 2; part++) begin : g_part
      smooth_t tone, leak, save_sum, save_carry;

      assign tone = SMOOTH_W'(tones_i.entry[e][part]);
      assign leak = ~(smooth_q[e][part] >>> cfg_q.smooth);

      vn_carry_save #(
          .WIDTH(SMOOTH_W)
      ) u_save (
          .a_i    (smooth_q[e][part]),
          .b_i    (leak),
          .c_i    (tone),
          .sum_o  (save_sum),
          .carry_o(save_carry)
      );

      vn_csel_add #(
          .WIDTH(SMOOTH_W)
      ) u_smooth (
          .a_i    (save_sum),
          .b_i    (save_carry),
          .carry_i(1'b1),
          .sum_o  (smooth_d[e][part])
      );

      vn_csel_add #(
          .WIDTH(SMOOTH_W)
      ) u_block (
          .a_i    (sub_first ? '0 : block_q[e][part]),
          .b_i    (tone),
          .carry_i(1'b0),
          .sum_o  (block_d[e][part])
      );

      // smoother and sub-block stay below 2**45
      // The sub-block sum runs on unread after the pull-in, where it is not bounded, so its range
      // is checked only while the lag passes can read it.
      `VN_ASSERT(pull_smooth_range,
                 event_used |-> smooth_d[e][part][SMOOTH_W-1] == smooth_d[e][part][SMOOTH_W-2])
      `VN_ASSERT(pull_block_range,
                 event_used && (tones_i.sor || count_q < pull_q) |->
                     block_d[e][part][SMOOTH_W-1] == block_d[e][part][SMOOTH_W-2])
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      smooth_q <= '0;
      block_q  <= '0;
    end else if (clear_i) begin
      smooth_q <= '0;
      block_q  <= '0;
    end else if (event_used) begin
      for (int e = 0; e < TONE_ENTRIES; e++) begin
        for (int part = 0; part < 2; part++) begin
          smooth_q[e][part] <= tones_i.sor ? SMOOTH_W'(tones_i.entry[e][part]) : smooth_d[e][part];
        end
      end
      block_q <= block_d;
    end
  end

  // passes through the shared multipliers
  logic lag_pending_q;
  logic [3:0] lag_block_q;
  logic turn_active_q;
  logic [3:0] turn_block_q;
  logic turn_pre_q, turn_post_q;
  logic reference_start_q;
  logic ready_q;

  half_t [BLOCKS_MAX-1:0][TONE_ENTRIES-1:0][1:0] store_q;
  half_t [TONE_ENTRIES-1:0][1:0] reference_q;
  ref_t [TONE_ENTRIES-1:0][1:0] turned_q;
  logic [ANGLE_W-1:0] pre_angle_q, pre_stride_q, post_angle_q, post_stride_q;

  logic pass_start;
  logic pass_normalize;
  logic lag_forward;
  logic lag_first, lag_residual;
  logic [3:0] lag_other;
  pass_e pass_kind;
  logic [TONE_ENTRIES-1:0][1:0][SMOOTH_W-1:0] pass_source;
  half_t [TONE_ENTRIES-1:0][1:0] pass_direct, pass_other;
  half_t [TONE_ENTRIES-1:0][1:0] pass_operand;
  logic pass_product_valid, pass_sum_valid;
  logic signed [TONE_ENTRIES-1:0][3:0][32:0] pass_product;
  logic signed [TREE_W-1:0] pass_sum_re, pass_sum_im;

  // partner of a lag pass: sub-block 0 for the provisional rate, g back for the residual one
  assign lag_first    = lag_block_q == 4'(first_block_q);
  assign lag_residual = block_t'(lag_block_q) >= residual_block_q;
  assign lag_other    = lag_first ? '0 : lag_block_q - cfg_q.lag;

  // turn of a sub-block from the frequency unit's quarter-wave table, none across the split
  half_t [1:0] turn;
  logic [9:0] turn_index;

  assign turn_index = turn_pre_q ? pre_angle_q[ANGLE_W-1-:10] : post_angle_q[ANGLE_W-1-:10];

  always_comb begin
    half_t cosine, sine;
    cosine = half_t'(vn_carrier_tab_pkg::FOE_COS[turn_index[7:0]]);
    sine   = half_t'(vn_carrier_tab_pkg::FOE_SIN[turn_index[7:0]]);
    case (turn_index[9:8])
      2'd0: turn = '{-sine, cosine};
      2'd1: turn = '{-cosine, -sine};
      2'd2: turn = '{sine, -cosine};
      default: turn = '{cosine, sine};
    endcase
    if (!turn_pre_q && !turn_post_q) begin
      turn = '0;
    end
  end

  always_comb begin
    pass_start     = 1'b0;
    pass_normalize = 1'b1;
    pass_kind      = PASS_PROJECT;
    pass_source    = smooth_q;
    pass_direct    = store_q[turn_block_q];
    pass_other     = reference_q;
    if (event_used && project) begin
      pass_start = 1'b1;
    end else if (lag_pending_q) begin
      pass_start  = 1'b1;
      pass_kind   = PASS_LAG;
      pass_source = block_q;
      if (!lag_first && !lag_residual) begin
        pass_other = '0;
      end else if (lag_forward) begin
        pass_other = pass_operand;
      end else begin
        pass_other = store_q[lag_other];
      end
    end else if (turn_active_q) begin
      pass_start     = 1'b1;
      pass_normalize = 1'b0;
      pass_kind      = PASS_TURN;
      // the pass multiplies by the conjugate of its second operand
      for (int e = 0; e < TONE_ENTRIES; e++) begin
        pass_other[e][0] = turn[0];
        pass_other[e][1] = -turn[1];
      end
    end else if (reference_start_q) begin
      pass_start = 1'b1;
      pass_kind  = PASS_REFERENCE;
      for (int e = 0; e < TONE_ENTRIES; e++) begin
        for (int part = 0; part < 2; part++) begin
          pass_source[e][part] = SMOOTH_W'(turned_q[e][part]);
        end
      end
    end
  end

  vn_ted_pass #(
      .SOURCE_W(SMOOTH_W),
      .TREE_W  (TREE_W)
  ) u_pass (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .start_i        (pass_start),
      .normalize_i    (pass_normalize),
      .source_i       (pass_source),
      .direct_i       (pass_direct),
      .other_i        (pass_other),
      .diagonal_i     (cfg_q.diagonal),
      .operand_o      (pass_operand),
      .product_valid_o(pass_product_valid),
      .product_o      (pass_product),
      .sum_valid_o    (pass_sum_valid),
      .sum_re_o       (pass_sum_re),
      .sum_im_o       (pass_sum_im)
  );

  // kind and sub-block of each pass along its stages
  pass_e [3:0] kind_q;
  logic [3:0][3:0] pass_block_q;

  always_ff @(posedge clk_i) begin
    kind_q[0] <= pass_kind;
    pass_block_q[0] <= (pass_kind == PASS_TURN) ? turn_block_q : lag_block_q;
    for (int stage = 1; stage < 4; stage++) begin
      kind_q[stage] <= kind_q[stage-1];
      pass_block_q[stage] <= pass_block_q[stage-1];
    end
  end

  logic [3:0] stage_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else if (clear_i) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[2:0], pass_start};
    end
  end

  // Take the partner from the pass while it is still on its way into the store, because
  // sub-blocks of one vector each, on back-to-back vectors, start their lag passes on
  // consecutive clocks.
  assign lag_forward = stage_valid_q[0] && kind_q[0] == PASS_LAG && pass_block_q[0] == lag_other;

  // residual lag sum
  logic signed [LAG_W-1:0] lag_re_q, lag_im_q, lag_re_d, lag_im_d;

  vn_rs_sum #(
      .N    (2),
      .WIDTH(LAG_W)
  ) u_lag_re (
      .term_i({LAG_W'(pass_sum_re), lag_re_q}),
      .sum_o (lag_re_d)
  );

  vn_rs_sum #(
      .N    (2),
      .WIDTH(LAG_W)
  ) u_lag_im (
      .term_i({LAG_W'(pass_sum_im), lag_im_q}),
      .sum_o (lag_im_d)
  );

  logic rate_start_q;
  logic last_lag;
  logic sum_lag, sum_first;

  assign sum_lag = pass_sum_valid && kind_q[3] == PASS_LAG;
  assign sum_first = sum_lag && pass_block_q[3] == 4'(first_block_q);
  assign last_lag  = stage_valid_q[3] && kind_q[3] == PASS_LAG &&
                     pass_block_q[3] == cfg_q.blocks - 4'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_pending_q <= 1'b0;
      lag_block_q   <= '0;
      lag_re_q      <= '0;
      lag_im_q      <= '0;
      rate_start_q  <= 1'b0;
      store_q       <= '0;
    end else if (clear_i) begin
      lag_pending_q <= 1'b0;
      lag_block_q   <= '0;
      lag_re_q      <= '0;
      lag_im_q      <= '0;
      rate_start_q  <= 1'b0;
      store_q       <= '0;
    end else begin
      lag_pending_q <= event_used && sub_end;
      if (event_used && sub_end) begin
        lag_block_q <= block;
      end
      if (stage_valid_q[0] && kind_q[0] == PASS_LAG) begin
        store_q[pass_block_q[0]] <= pass_operand;
      end
      if (sum_lag && block_t'(pass_block_q[3]) >= residual_block_q) begin
        lag_re_q <= lag_re_d;
        lag_im_q <= lag_im_d;
      end
      rate_start_q <= last_lag;
    end
  end

  // phase of the provisional product, of the residual lag sum or of the projection
  logic atan_valid;
  logic atan_rate;
  logic signed [LAG_W-1:0] atan_x, atan_y;
  logic signed [15:0] atan_phase;
  logic [ATAN_LATENCY-1:0] atan_rate_q, atan_first_q;

  assign atan_rate = rate_start_q;
  assign atan_x = atan_rate ? lag_re_q : LAG_W'(pass_sum_re);
  assign atan_y = atan_rate ? lag_im_q : LAG_W'(pass_sum_im);

  vn_atan #(
      .IN_W(LAG_W)
  ) u_atan (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .valid_i(atan_rate || sum_first || (pass_sum_valid && kind_q[3] == PASS_PROJECT)),
      .x_i    (atan_x),
      .y_i    (atan_y),
      .valid_o(atan_valid),
      .phase_o(atan_phase)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atan_rate_q  <= '0;
      atan_first_q <= '0;
    end else if (clear_i) begin
      atan_rate_q  <= '0;
      atan_first_q <= '0;
    end else begin
      atan_rate_q  <= {atan_rate_q[ATAN_LATENCY-2:0], atan_rate};
      atan_first_q <= {atan_first_q[ATAN_LATENCY-2:0], sum_first};
    end
  end

  // provisional rate, residual rate and their sum
  logic first_ready, residual_ready;
  logic signed [15:0] rate_phase;
  logic [16:0] first_inverse_q, lag_inverse_q;
  logic signed [32:0] rate_product_q;
  logic product_first_q, product_residual_q;
  logic first_valid_q, residual_valid_q, rate_valid_q;
  logic first_done_q;
  logic signed [RATIO_W-1:0] rate_first_q, rate_residual_q, rate_q;
  logic signed [RATIO_W:0] rate_sum;

  assign first_ready    = atan_valid && atan_first_q[ATAN_LATENCY-1];
  // the provisional rate is 0 with the loop open at vector 0
  assign rate_phase     = (cfg_q.enable && (cfg_q.closed || !first_ready)) ? atan_phase : '0;
  assign residual_ready = atan_valid && atan_rate_q[ATAN_LATENCY-1];
  assign rate_sum       = (RATIO_W + 1)'(rate_first_q) + (RATIO_W + 1)'(rate_residual_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_inverse_q    <= '0;
      lag_inverse_q      <= '0;
      rate_product_q     <= '0;
      product_first_q    <= 1'b0;
      product_residual_q <= 1'b0;
      first_valid_q      <= 1'b0;
      residual_valid_q   <= 1'b0;
      rate_valid_q       <= 1'b0;
      first_done_q       <= 1'b0;
      rate_first_q       <= '0;
      rate_residual_q    <= '0;
      rate_q             <= '0;
    end else if (clear_i) begin
      first_inverse_q    <= '0;
      lag_inverse_q      <= '0;
      rate_product_q     <= '0;
      product_first_q    <= 1'b0;
      product_residual_q <= 1'b0;
      first_valid_q      <= 1'b0;
      residual_valid_q   <= 1'b0;
      rate_valid_q       <= 1'b0;
      first_done_q       <= 1'b0;
      rate_first_q       <= '0;
      rate_residual_q    <= '0;
      rate_q             <= '0;
    end else begin
      first_done_q       <= first_done_q || first_valid_q;
      first_inverse_q    <= lag_inverse(4'(first_block_q));
      lag_inverse_q      <= lag_inverse(cfg_q.lag);
      product_first_q    <= first_ready;
      product_residual_q <= residual_ready;
      first_valid_q      <= product_first_q;
      residual_valid_q   <= product_residual_q;
      rate_valid_q       <= residual_valid_q;
      if (first_ready || residual_ready) begin
        rate_product_q <= 33'(rate_phase) *
            $signed({1'b0, first_ready ? first_inverse_q : lag_inverse_q});
      end
      if (product_first_q) begin
        rate_first_q <= RATIO_W'(rate_product_q >>> cfg_q.sub_log2);
      end
      if (product_residual_q) begin
        rate_residual_q <= RATIO_W'(rate_product_q >>> cfg_q.sub_log2);
      end
      if (residual_valid_q) begin
        rate_q <= RATIO_W'(rate_sum);
      end
    end
  end

  assign rate_o = rate_q;

  // shift amounts of the angles, settled long before the rates
  logic [2:0] first_span_q;
  logic [2:0][4:0] split_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_span_q  <= '0;
      split_shift_q <= '0;
    end else if (clear_i) begin
      first_span_q  <= '0;
      split_shift_q <= '0;
    end else begin
      first_span_q <= first_block_q + 3'd1;
      for (int j = 0; j < 3; j++) begin
        split_shift_q[j] <= 5'(cfg_q.sub_log2) + 5'(j + 1);
      end
    end
  end

  // twice the provisional rate times its start vector, mod 2**33, from the bits of a + 1
  logic split_valid_q, split_done_q;
  logic [3:0][ANGLE_W-1:0] split_term_q;
  logic [ANGLE_W-1:0] split_angle, split_angle_q;

  vn_rs_sum #(
      .N    (4),
      .WIDTH(ANGLE_W)
  ) u_split (
      .term_i(split_term_q),
      .sum_o (split_angle)
  );

  // angles of sub-block 0 before and after the split, with the half step that rounds the table
  // index and the one that completes the negated rate
  logic angle_start_q;
  logic [ANGLE_W-1:0] pre_shifted_q, pre_stride_first_q, post_shifted_q, post_stride_first_q;
  logic [ANGLE_W-1:0] pre_first, post_first;

  vn_rs_sum #(
      .N    (3),
      .WIDTH(ANGLE_W)
  ) u_pre (
      .term_i({pre_shifted_q, ~ANGLE_W'(rate_q), (ANGLE_W'(1) << 22) + 1'b1}),
      .sum_o (pre_first)
  );

  vn_rs_sum #(
      .N    (4),
      .WIDTH(ANGLE_W)
  ) u_post (
      .term_i({
        split_angle_q, post_shifted_q, ~ANGLE_W'(rate_residual_q), (ANGLE_W'(1) << 22) + 1'b1
      }),
      .sum_o(post_first)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q       <= 1'b0;
      split_done_q        <= 1'b0;
      split_term_q        <= '0;
      split_angle_q       <= '0;
      angle_start_q       <= 1'b0;
      pre_shifted_q       <= '0;
      pre_stride_first_q  <= '0;
      post_shifted_q      <= '0;
      post_stride_first_q <= '0;
      pre_angle_q         <= '0;
      pre_stride_q        <= '0;
      post_angle_q        <= '0;
      post_stride_q       <= '0;
      turn_active_q       <= 1'b0;
      turn_block_q        <= '0;
      turn_pre_q          <= 1'b0;
      turn_post_q         <= 1'b0;
    end else if (clear_i) begin
      split_valid_q       <= 1'b0;
      split_done_q        <= 1'b0;
      split_term_q        <= '0;
      split_angle_q       <= '0;
      angle_start_q       <= 1'b0;
      pre_shifted_q       <= '0;
      pre_stride_first_q  <= '0;
      post_shifted_q      <= '0;
      post_stride_first_q <= '0;
      pre_angle_q         <= '0;
      pre_stride_q        <= '0;
      post_angle_q        <= '0;
      post_stride_q       <= '0;
      turn_active_q       <= 1'b0;
      turn_block_q        <= '0;
      turn_pre_q          <= 1'b0;
      turn_post_q         <= 1'b0;
    end else begin
      split_valid_q <= first_valid_q;
      split_done_q  <= split_done_q || split_valid_q;
      angle_start_q <= rate_valid_q;
      if (first_valid_q) begin
        for (int j = 0; j < 3; j++) begin
          split_term_q[j] <= first_span_q[j] ? ANGLE_W'(rate_first_q) << split_shift_q[j] : '0;
        end
        split_term_q[3] <= ANGLE_W'(rate_first_q) << 7;
      end
      if (split_valid_q) begin
        split_angle_q <= split_angle;
      end
      if (rate_valid_q) begin
        pre_shifted_q <= ANGLE_W'(rate_q) << cfg_q.sub_log2;
        pre_stride_first_q <= ANGLE_W'(rate_q) << split_shift_q[0];
        post_shifted_q <= ANGLE_W'(rate_residual_q) << cfg_q.sub_log2;
        post_stride_first_q <= ANGLE_W'(rate_residual_q) << split_shift_q[0];
      end
      if (angle_start_q) begin
        pre_angle_q   <= pre_first;
        pre_stride_q  <= pre_stride_first_q;
        post_angle_q  <= post_first;
        post_stride_q <= post_stride_first_q;
        turn_active_q <= 1'b1;
        turn_block_q  <= '0;
        turn_pre_q    <= pre_blocks_q != '0;
        turn_post_q   <= post_block_q == '0;
      end else if (turn_active_q) begin
        pre_angle_q  <= pre_angle_q + pre_stride_q;
        post_angle_q <= post_angle_q + post_stride_q;
        if (turn_block_q == cfg_q.blocks - 4'd1) begin
          turn_active_q <= 1'b0;
        end else begin
          turn_block_q <= turn_block_q + 4'd1;
          turn_pre_q   <= block_t'(turn_block_q) + block_t'(1) < pre_blocks_q;
          turn_post_q  <= block_t'(turn_block_q) + block_t'(1) >= post_block_q;
        end
      end
    end
  end

  // turned sub-blocks summed per entry, then normalized into the reference
  ref_t [TONE_ENTRIES-1:0][1:0] turned_d;

  for (genvar e = 0; e < TONE_ENTRIES; e++) begin : g_turned
    for (genvar part = 0; part < 2; part++) begin : g_part
      ref_t base;

      assign base = (pass_block_q[1] == '0) ? '0 : turned_q[e][part];

      vn_rs_sum #(
          .N    (3),
          .WIDTH(REF_W)
      ) u_sum (
          .term_i({
            REF_W'($signed(pass_product[e][2*part+1])),
            REF_W'($signed(pass_product[e][2*part])),
            base
          }),
          .sum_o(turned_d[e][part])
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turned_q          <= '0;
      reference_start_q <= 1'b0;
      reference_q       <= '0;
      ready_q           <= 1'b0;
    end else if (clear_i) begin
      turned_q          <= '0;
      reference_start_q <= 1'b0;
      reference_q       <= '0;
      ready_q           <= 1'b0;
    end else begin
      reference_start_q <= pass_product_valid && kind_q[1] == PASS_TURN &&
                           pass_block_q[1] == cfg_q.blocks - 4'd1;
      if (pass_product_valid && kind_q[1] == PASS_TURN) begin
        turned_q <= turned_d;
      end
      if (stage_valid_q[0] && kind_q[0] == PASS_REFERENCE) begin
        reference_q <= pass_operand;
        ready_q     <= 1'b1;
      end
    end
  end

  // provisional correction and integrator load, both from the negated step, then the phase
  // predicted for the handover
  logic load_valid, load_start;
  logic [3:0] load_first_q;
  logic signed [65:0] load_product;
  logic signed [RATIO_W-1:0] load_q, provisional_q;
  logic load_ready_q, provisional_ready_q;

  assign load_start = first_valid_q || rate_valid_q;

  logic signed [RATIO_W:0] step_negated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_negated_q <= '0;
    end else begin
      step_negated_q <= -$signed({1'b0, step_rec_i});
    end
  end

  vn_rs_mult #(
      .A_W(RATIO_W),
      .B_W(RATIO_W + 1)
  ) u_load (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear_i),
      .valid_i  (load_start),
      .a_i      (rate_valid_q ? rate_q : rate_first_q),
      .b_i      (step_negated_q),
      .valid_o  (load_valid),
      .product_o(load_product)
  );

  logic predict_valid, predict_first_valid;
  // only the low bits of the two products reach the prediction, which is taken mod 2**40
  // verilator lint_off UNUSEDSIGNAL
  logic signed [65:0] predict_first_product, predict_product;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [PREDICT_W-1:0] predict_sum;
  logic signed [23:0] predict_q;
  logic predict_ready_q;

  vn_rs_mult #(
      .A_W(RATIO_W),
      .B_W(INDEX_W + 1)
  ) u_predict_first (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear_i),
      .valid_i  (rate_valid_q),
      .a_i      (rate_first_q),
      .b_i      (lead_first_q),
      .valid_o  (predict_first_valid),
      .product_o(predict_first_product)
  );

  vn_rs_mult #(
      .A_W(RATIO_W),
      .B_W(INDEX_W + 1)
  ) u_predict (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear_i),
      .valid_i  (rate_valid_q),
      .a_i      (rate_residual_q),
      .b_i      (lead_q),
      .valid_o  (predict_valid),
      .product_o(predict_product)
  );

  assign predict_sum = PREDICT_W'(predict_first_product) + PREDICT_W'(predict_product);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_first_q        <= '0;
      load_first_q        <= '0;
      load_q              <= '0;
      provisional_q       <= '0;
      load_ready_q        <= 1'b0;
      provisional_ready_q <= 1'b0;
      predict_q           <= '0;
      predict_ready_q     <= 1'b0;
    end else if (clear_i) begin
      lead_first_q        <= '0;
      load_first_q        <= '0;
      load_q              <= '0;
      provisional_q       <= '0;
      load_ready_q        <= 1'b0;
      provisional_ready_q <= 1'b0;
      predict_q           <= '0;
      predict_ready_q     <= 1'b0;
    end else begin
      lead_first_q <= (lead_q < $signed(
          {1'b0, provisional_vector_q}
      )) ? lead_q : {1'b0, provisional_vector_q};
      load_first_q <= {load_first_q[2:0], first_valid_q};
      if (load_valid && load_first_q[3]) begin
        provisional_q       <= RATIO_W'(load_product >>> 34);
        provisional_ready_q <= 1'b1;
      end
      if (load_valid && !load_first_q[3]) begin
        load_q       <= RATIO_W'(load_product >>> 34);
        load_ready_q <= 1'b1;
      end
      if (predict_valid) begin
        predict_q       <= 24'(predict_sum >>> 16);
        predict_ready_q <= 1'b1;
      end
    end
  end

  // vector tags to the loop filter, aligned with the phase
  tag_t [TAG_DELAY-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (clear_i) begin
      tag_q <= '0;
    end else begin
      tag_q <= {
        tag_q[TAG_DELAY-2:0],
        tag_t'{valid: event_used, sor: tones_i.sor, commit: tones_i.commit, mode: mode}
      };
    end
  end

  // target of the tracked phase
  tag_t tag_out;
  logic hand_event, track_event;
  logic signed [15:0] target;
  logic target_busy;

  assign tag_out     = tag_q[TAG_DELAY-1];
  assign hand_event  = tag_out.valid && tag_out.mode == LOOP_LOAD;
  assign track_event = tag_out.valid && tag_out.mode == LOOP_TRACK;

  vn_ted_target u_target (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .start_i   (event_sor),
      .ramp_i    (copy_ramp),
      .clamp_i   (cfg_q.clamp),
      .final_i   (cfg_q.target),
      .closed_i  (cfg_q.closed),
      .hold_i    (cfg_q.hold),
      .step_rec_i(step_rec_i),
      .predict_i (predict_q),
      .hand_i    (hand_event),
      .track_i   (track_event),
      .phase_i   (atan_phase),
      .target_o  (target),
      .busy_o    (target_busy)
  );

  assign valid_o  = tag_out.valid;
  assign sor_o    = tag_out.sor;
  assign commit_o = tag_out.commit;
  assign mode_o   = tag_out.mode;
  assign phase_o  = atan_phase;
  assign target_o = target;
  assign load_o   = load_q;

  assign provisional_o = provisional_q;

  // checks
  `VN_ASSERT(pull_project_index,
             event_used && !tones_i.sor |-> project_q == (count_q >= handover_q))
  `VN_ASSERT(pull_pass_one, $onehot0({event_used && project, lag_pending_q, turn_active_q,
                                      reference_start_q}))
  `VN_ASSERT(pull_reference_ready, event_used && project |-> ready_q)
  `VN_ASSERT(pull_phase_aligned,
             tag_out.valid && tag_out.mode inside {LOOP_LOAD, LOOP_HOLD, LOOP_TRACK} |-> atan_valid)
  `VN_ASSERT(pull_provisional_ready,
             tag_out.valid && tag_out.mode == LOOP_PROVISIONAL |-> provisional_ready_q)
  `VN_ASSERT(pull_load_ready, hand_event |-> load_ready_q && predict_ready_q)
  `VN_ASSERT(pull_closed_copy, event_used && !tones_i.sor |-> cfg_q.closed == closed_i)
  `VN_ASSERT(pull_first_before_residual, residual_valid_q |-> first_done_q)
  `VN_ASSERT(pull_predict_pair, predict_valid == predict_first_valid)
  `VN_ASSERT(pull_first_alone, sum_first |-> !rate_start_q)
  `VN_ASSERT(pull_load_one, !(first_valid_q && rate_valid_q))
  `VN_ASSERT(pull_split_ready, angle_start_q |-> split_done_q)
  `VN_ASSERT(pull_rate_sum_range, residual_valid_q |-> rate_sum[RATIO_W] == rate_sum[RATIO_W-1])
  `VN_ASSERT(pull_lag_other,
             lag_pending_q && (lag_first || lag_residual) |-> lag_other < lag_block_q)
  `VN_ASSERT(
      pull_first_block,
      event_used && !tones_i.sor |-> first_block_q >= 3'd1 && first_block_q <= 3'd6 && block_t'(first_block_q) < block_t'(cfg_q.blocks))
  `VN_ASSERT(pull_target_ready, track_event |-> !target_busy)
  `VN_ASSERT(pull_rate_alone, rate_start_q |-> !(pass_sum_valid && kind_q[3] == PASS_PROJECT))
  `VN_ASSERT(pull_blocks_range, cfg_q.blocks <= 4'(BLOCKS_MAX))
  `VN_ASSERT(pull_lag_index, lag_pending_q |-> lag_block_q < 4'(BLOCKS_MAX))
  `VN_ASSERT(pull_turn_index, turn_active_q |-> turn_block_q < 4'(BLOCKS_MAX))
  `VN_ASSERT(pull_store_index,
             stage_valid_q[0] && kind_q[0] == PASS_LAG |-> pass_block_q[0] < 4'(BLOCKS_MAX))
  `VN_ASSERT(pull_used_not_last, used_i |-> tones_i.valid && !tones_i.eor)
  `VN_ASSERT_KNOWN(pull_valid_known, valid_o)
  `VN_COVER(pull_cover_load, hand_event)
  `VN_COVER(pull_cover_track, track_event)
  `VN_COVER(pull_cover_provisional, tag_out.valid && tag_out.mode == LOOP_PROVISIONAL)
  `VN_COVER(pull_cover_split, turn_active_q && !turn_pre_q && !turn_post_q)
  `VN_COVER(pull_cover_turn_quadrant1,
            turn_active_q && (turn_pre_q || turn_post_q) && turn_index[9:8] == 2'd1)
  `VN_COVER(pull_cover_turn_quadrant2,
            turn_active_q && (turn_pre_q || turn_post_q) && turn_index[9:8] == 2'd2)
  `VN_COVER(pull_cover_residual, sum_lag && block_t'(pass_block_q[3]) >= residual_block_q)

endmodule
