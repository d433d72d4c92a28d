`include "vn_assert.svh"

module vn_dcgain
  import vn_eq_pkg::*;
(
    input  logic                                        clk_i,
    // the assertions also sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                        clear_i,
    input  logic                                        load_i,
    input  logic                                        dc_enable_i,
    input  logic                                        dc_freeze_i,
    input  logic     [            3:0]                  dc_shift_i,
    input  logic     [   NUM_TRIB-1:0][           15:0] dc_preset_i,
    input  logic                                        gain_enable_i,
    input  logic                                        gain_per_trib_i,
    input  logic                                        gain_freeze_i,
    input  logic     [            3:0]                  gain_shift_i,
    input  logic     [           15:0]                  gain_target_i,
    input  logic     [   NUM_TRIB-1:0][           15:0] gain_preset_i,
    input  logic                                        valid_i,
    input  logic                                        last_i,
    input  logic     [GRP_COUNT_W-1:0]                  count_i,
    input  vn_samp_t [   NUM_TRIB-1:0][GRP_SAMPLES-1:0] samp_i,
    output vn_samp_t [   NUM_TRIB-1:0][GRP_SAMPLES-1:0] samp_o,
    output logic     [   NUM_TRIB-1:0][           15:0] dc_est_o,
    output logic     [   NUM_TRIB-1:0][           15:0] gain_est_o
);

  localparam int unsigned DC_W = 33;
  localparam int unsigned GAIN_W = 32;
  localparam int unsigned EST_W = 16;
  localparam int unsigned APPLY_FRAC = 12;
  localparam int unsigned PART_LANES = 4;
  localparam int unsigned PARTS = GRP_SAMPLES / PART_LANES;
  localparam int unsigned MAG_W = SAMP_W;
  localparam int unsigned GAIN_OP_W = EST_W + 1;
  localparam int unsigned PROD_W = SAMP_W + GAIN_OP_W;
  localparam int unsigned DC_PART_W = SAMP_W + 2;
  localparam int unsigned DC_SUM_W = SAMP_W + 5;
  localparam int unsigned DC_ERR_W = SAMP_W + 6;
  localparam int unsigned MAG_PART_W = MAG_W + 2;
  localparam int unsigned MAG_SUM_W = MAG_W + 4;
  localparam int unsigned MAG_ALL_W = MAG_W + 6;
  localparam int unsigned TARGET_W = GRP_COUNT_W + 16 + 2;
  localparam int unsigned MAG_PROD_W = MAG_ALL_W + EST_W;
  localparam int unsigned GERR_W = 18;
  localparam int unsigned GERR_RAW_W = TARGET_W + 2;
  localparam int unsigned UPD_W = 34;
  localparam int unsigned ACC_W = UPD_W + 1;
  localparam logic [EST_W-1:0] UNITY_GAIN = EST_W'(1 << APPLY_FRAC);

  typedef logic signed [DC_W-1:0] dc_state_t;
  typedef logic [GAIN_W-1:0] gain_state_t;
  typedef logic signed [UPD_W-1:0] upd_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [DC_PART_W-1:0] dc_part_t;
  typedef logic signed [DC_SUM_W-1:0] dc_sum_t;
  typedef logic signed [DC_ERR_W-1:0] dc_err_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  dc_state_t   [   NUM_TRIB-1:0] dc_q;
  gain_state_t [   NUM_TRIB-1:0] gain_q;

  logic                          tail_x_q;
  logic                          valid_y_q;
  logic                          last_y_q;
  logic                          tail_y_q;
  logic        [GRP_COUNT_W-1:0] count_y_q;
  logic                          adv_x;
  logic                          adv_y;

  assign adv_x = valid_i || tail_x_q;
  assign adv_y = valid_y_q || tail_y_q;

  // dc stage
  vn_samp_t [NUM_TRIB-1:0]                             dc_apply;
  vn_samp_t [NUM_TRIB-1:0][GRP_SAMPLES-1:0]            dc_out;
  logic     [NUM_TRIB-1:0][GRP_SAMPLES-1:0][MAG_W-1:0] dc_mag;

  always_comb begin
    for (int k = 0; k < NUM_TRIB; k++) begin
      dc_apply[k] = dc_enable_i ? vn_samp_t'(dc_q[k][DC_W-1-:SAMP_W]) : '0;
      for (int i = 0; i < GRP_SAMPLES; i++) begin
        logic signed [SAMP_W:0] diff;
        vn_samp_t               clipped;

        diff = (SAMP_W + 1)'($signed(samp_i[k][i])) - (SAMP_W + 1)'($signed(dc_apply[k]));
        if (diff[SAMP_W] != diff[SAMP_W-1]) begin
          clipped = {diff[SAMP_W], {(SAMP_W - 1) {!diff[SAMP_W]}}};
        end else begin
          clipped = diff[SAMP_W-1:0];
        end

        if (i < int'(count_i)) begin
          dc_out[k][i] = clipped;
          dc_mag[k][i] = clipped[SAMP_W-1] ? MAG_W'(-(SAMP_W + 1)'(clipped)) : MAG_W'(clipped);
        end else begin
          dc_out[k][i] = '0;
          dc_mag[k][i] = '0;
        end
      end
    end
  end

  vn_samp_t [NUM_TRIB-1:0][GRP_SAMPLES-1:0]            dc_out_q;
  logic     [NUM_TRIB-1:0][GRP_SAMPLES-1:0][MAG_W-1:0] dc_mag_q;

  always_ff @(posedge clk_i) begin
    dc_out_q <= dc_out;
    dc_mag_q <= dc_mag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_y_q <= 1'b0;
      last_y_q  <= 1'b0;
      count_y_q <= '0;
    end else if (clear_i) begin
      valid_y_q <= 1'b0;
      last_y_q  <= 1'b0;
      count_y_q <= '0;
    end else begin
      valid_y_q <= valid_i;
      last_y_q  <= valid_i && last_i;
      count_y_q <= valid_i ? count_i : '0;
    end
  end

  // dc loop, advanced once per group
  dc_part_t  [NUM_TRIB-1:0][PARTS-1:0] dc_part_d;
  dc_part_t  [NUM_TRIB-1:0][PARTS-1:0] dc_part_q;
  dc_err_t   [NUM_TRIB-1:0]            dc_offset_d;
  dc_err_t   [NUM_TRIB-1:0]            dc_offset_q;
  dc_sum_t   [NUM_TRIB-1:0]            dc_sum_d;
  dc_sum_t   [NUM_TRIB-1:0]            dc_sum_q;
  dc_err_t   [NUM_TRIB-1:0]            dc_offset2_q;
  dc_err_t   [NUM_TRIB-1:0]            dc_err;
  upd_t      [NUM_TRIB-1:0]            dc_upd_d;
  upd_t      [NUM_TRIB-1:0]            dc_upd_q;
  dc_state_t [NUM_TRIB-1:0]            dc_next;
  logic                                dc_adapt;

  assign dc_adapt = dc_enable_i && !dc_freeze_i;

  always_comb begin
    for (int k = 0; k < NUM_TRIB; k++) begin
      for (int p = 0; p < PARTS; p++) begin
        dc_part_d[k][p] = '0;
        for (int l = 0; l < PART_LANES; l++) begin
          dc_part_d[k][p] += DC_PART_W'($signed(samp_i[k][p*PART_LANES+l]));
        end
        if (!valid_i) begin
          dc_part_d[k][p] = '0;
        end
      end
      dc_offset_d[k] = valid_i ? DC_ERR_W'($signed({1'b0, count_i}) * $signed(dc_apply[k])) : '0;

      dc_sum_d[k] = '0;
      for (int p = 0; p < PARTS; p++) begin
        dc_sum_d[k] += DC_SUM_W'(dc_part_q[k][p]);
      end

      dc_err[k]   = dc_err_t'(dc_sum_q[k]) - dc_offset2_q[k];
      dc_upd_d[k] = upd_t'(dc_err[k]) <<< (4'd15 - dc_shift_i);

      begin
        acc_t sum;
        sum = ACC_W'(dc_q[k]) + ACC_W'(dc_upd_q[k]);
        if (sum > ACC_W'(dc_state_t'({1'b0, {(DC_W - 1) {1'b1}}}))) begin
          dc_next[k] = {1'b0, {(DC_W - 1) {1'b1}}};
        end else if (sum < ACC_W'(dc_state_t'({1'b1, {(DC_W - 1) {1'b0}}}))) begin
          dc_next[k] = {1'b1, {(DC_W - 1) {1'b0}}};
        end else begin
          dc_next[k] = dc_state_t'(sum);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_part_q    <= '0;
      dc_offset_q  <= '0;
      dc_sum_q     <= '0;
      dc_offset2_q <= '0;
      dc_upd_q     <= '0;
      dc_q         <= '0;
    end else if (clear_i) begin
      dc_part_q    <= '0;
      dc_offset_q  <= '0;
      dc_sum_q     <= '0;
      dc_offset2_q <= '0;
      dc_upd_q     <= '0;
      dc_q         <= '0;
    end else if (load_i) begin
      dc_part_q    <= '0;
      dc_offset_q  <= '0;
      dc_sum_q     <= '0;
      dc_offset2_q <= '0;
      dc_upd_q     <= '0;
      for (int k = 0; k < NUM_TRIB; k++) begin
        dc_q[k] <= dc_state_t'({dc_preset_i[k], 17'b0});
      end
    end else if (adv_x) begin
      dc_part_q    <= dc_part_d;
      dc_offset_q  <= dc_offset_d;
      dc_sum_q     <= dc_sum_d;
      dc_offset2_q <= dc_offset_q;
      dc_upd_q     <= dc_upd_d;
      if (dc_adapt) begin
        dc_q <= dc_next;
      end
    end
  end

  // gain stage
  logic [NUM_TRIB-1:0][EST_W-1:0] gain_apply;

  always_comb begin
    for (int k = 0; k < NUM_TRIB; k++) begin
      gain_est_o[k] = gain_per_trib_i ? gain_q[k][GAIN_W-1-:EST_W] : gain_q[0][GAIN_W-1-:EST_W];
      gain_apply[k] = gain_enable_i ? gain_est_o[k] : UNITY_GAIN;
      dc_est_o[k]   = dc_q[k][DC_W-1-:EST_W];
    end
  end

  prod_t [NUM_TRIB-1:0][GRP_SAMPLES-1:0] prod_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NUM_TRIB; k++) begin
      for (int i = 0; i < GRP_SAMPLES; i++) begin
        prod_q[k][i] <= $signed(dc_out_q[k][i]) * $signed({1'b0, gain_apply[k]});
      end
    end
  end

  // round and saturate
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NUM_TRIB; k++) begin
      for (int i = 0; i < GRP_SAMPLES; i++) begin
        prod_t                               bias;
        logic signed [PROD_W-APPLY_FRAC-1:0] rounded;
        bias = prod_t'(2 ** (APPLY_FRAC - 1)) - prod_t'(prod_q[k][i] < 0);
        rounded = (PROD_W - APPLY_FRAC)'((prod_q[k][i] + bias) >>> APPLY_FRAC);
        if (rounded > (PROD_W - APPLY_FRAC)'(2 ** (SAMP_W - 1) - 1)) begin
          samp_o[k][i] <= vn_samp_t'(2 ** (SAMP_W - 1) - 1);
        end else if (rounded < -(PROD_W - APPLY_FRAC)'(2 ** (SAMP_W - 1))) begin
          samp_o[k][i] <= vn_samp_t'(-(2 ** (SAMP_W - 1)));
        end else begin
          samp_o[k][i] <= vn_samp_t'(rounded);
        end
      end
    end
  end

  // gain loop, advanced once per group
  logic        [NUM_TRIB-1:0][     PARTS-1:0][MAG_PART_W-1:0] mag_part_d;
  logic        [NUM_TRIB-1:0][     PARTS-1:0][MAG_PART_W-1:0] mag_part_q;
  logic        [NUM_TRIB-1:0][ MAG_SUM_W-1:0]                 mag_sum_d;
  logic        [NUM_TRIB-1:0][ MAG_SUM_W-1:0]                 mag_sum_q;
  logic        [NUM_TRIB-1:0][ MAG_ALL_W-1:0]                 mag_all_d;
  logic        [NUM_TRIB-1:0][ MAG_ALL_W-1:0]                 mag_all_q;
  logic        [NUM_TRIB-1:0][MAG_PROD_W-1:0]                 mag_prod_d;
  logic        [NUM_TRIB-1:0][MAG_PROD_W-1:0]                 mag_prod_q;
  logic        [TARGET_W-1:0]                                 target_d;
  logic        [TARGET_W-1:0]                                 target1_q;
  logic        [TARGET_W-1:0]                                 target2_q;
  logic        [TARGET_W-1:0]                                 target3_q;
  logic        [TARGET_W-1:0]                                 target4_q;
  logic        [NUM_TRIB-1:0][     EST_W-1:0]                 gain1_q;
  logic        [NUM_TRIB-1:0][     EST_W-1:0]                 gain2_q;
  logic        [NUM_TRIB-1:0][     EST_W-1:0]                 gain3_q;
  upd_t        [NUM_TRIB-1:0]                                 gain_upd_d;
  upd_t        [NUM_TRIB-1:0]                                 gain_upd_q;
  gain_state_t [NUM_TRIB-1:0]                                 gain_next;
  logic                                                       gain_adapt;

  assign gain_adapt = gain_enable_i && !gain_freeze_i;

  always_comb begin
    target_d = TARGET_W'(count_y_q * gain_target_i);

    for (int k = 0; k < NUM_TRIB; k++) begin
      for (int p = 0; p < PARTS; p++) begin
        mag_part_d[k][p] = '0;
        for (int l = 0; l < PART_LANES; l++) begin
          mag_part_d[k][p] += MAG_PART_W'(dc_mag_q[k][p*PART_LANES+l]);
        end
        if (!valid_y_q) begin
          mag_part_d[k][p] = '0;
        end
      end

      mag_sum_d[k] = '0;
      for (int p = 0; p < PARTS; p++) begin
        mag_sum_d[k] += MAG_SUM_W'(mag_part_q[k][p]);
      end

      mag_all_d[k]  = MAG_ALL_W'(mag_sum_q[k]);
      mag_prod_d[k] = MAG_PROD_W'(mag_all_q[k] * gain3_q[k]);
    end

    if (!gain_per_trib_i) begin
      mag_all_d[0] = '0;
      for (int k = 0; k < NUM_TRIB; k++) begin
        mag_all_d[0] += MAG_ALL_W'(mag_sum_q[k]);
      end
    end

    for (int k = 0; k < NUM_TRIB; k++) begin
      logic signed [GERR_RAW_W-1:0] raw;
      logic signed [    GERR_W-1:0] err;

      raw = GERR_RAW_W'(target4_q) - GERR_RAW_W'(mag_prod_q[k] >> APPLY_FRAC);
      if (raw > GERR_RAW_W'(2 ** (GERR_W - 1) - 1)) begin
        err = GERR_W'(2 ** (GERR_W - 1) - 1);
      end else if (raw < -GERR_RAW_W'(2 ** (GERR_W - 1))) begin
        err = GERR_W'(-(2 ** (GERR_W - 1)));
      end else begin
        err = GERR_W'(raw);
      end
      gain_upd_d[k] = upd_t'(err) <<< (4'd15 - gain_shift_i);

      begin
        acc_t sum;
        sum = ACC_W'({1'b0, gain_q[k]}) + ACC_W'(gain_upd_q[k]);
        if (sum < 0) begin
          gain_next[k] = '0;
        end else if (sum > ACC_W'({1'b0, {GAIN_W{1'b1}}})) begin
          gain_next[k] = '1;
        end else begin
          gain_next[k] = GAIN_W'(sum);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_part_q <= '0;
      mag_sum_q  <= '0;
      mag_all_q  <= '0;
      mag_prod_q <= '0;
      target1_q  <= '0;
      target2_q  <= '0;
      target3_q  <= '0;
      target4_q  <= '0;
      gain1_q    <= '0;
      gain2_q    <= '0;
      gain3_q    <= '0;
      gain_upd_q <= '0;
      gain_q     <= '0;
    end else if (clear_i) begin
      mag_part_q <= '0;
      mag_sum_q  <= '0;
      mag_all_q  <= '0;
      mag_prod_q <= '0;
      target1_q  <= '0;
      target2_q  <= '0;
      target3_q  <= '0;
      target4_q  <= '0;
      gain1_q    <= '0;
      gain2_q    <= '0;
      gain3_q    <= '0;
      gain_upd_q <= '0;
      gain_q     <= '0;
    end else if (load_i) begin
      mag_part_q <= '0;
      mag_sum_q  <= '0;
      mag_all_q  <= '0;
      mag_prod_q <= '0;
      target1_q  <= '0;
      target2_q  <= '0;
      target3_q  <= '0;
      target4_q  <= '0;
      gain1_q    <= '0;
      gain2_q    <= '0;
      gain3_q    <= '0;
      gain_upd_q <= '0;
      for (int k = 0; k < NUM_TRIB; k++) begin
        gain_q[k] <= {gain_per_trib_i ? gain_preset_i[k] : gain_preset_i[0], 16'b0};
      end
    end else if (adv_y) begin
      mag_part_q <= mag_part_d;
      mag_sum_q  <= mag_sum_d;
      mag_all_q  <= mag_all_d;
      mag_prod_q <= mag_prod_d;
      target1_q  <= target_d;
      target2_q  <= target1_q;
      target3_q  <= gain_per_trib_i ? target2_q : target2_q << 2;
      target4_q  <= target3_q;
      gain1_q    <= gain_apply;
      gain2_q    <= gain1_q;
      gain3_q    <= gain2_q;
      gain_upd_q <= gain_upd_d;
      if (gain_adapt) begin
        for (int k = 0; k < NUM_TRIB; k++) begin
          if (gain_per_trib_i || k == 0) begin
            gain_q[k] <= gain_next[k];
          end
        end
      end
    end
  end

  // after the last group the loops keep advancing on empty input, so the estimates take
  // the updates of every group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_x_q <= 1'b0;
      tail_y_q <= 1'b0;
    end else if (clear_i || load_i) begin
      tail_x_q <= 1'b0;
      tail_y_q <= 1'b0;
    end else begin
      if (valid_i && last_i) begin
        tail_x_q <= 1'b1;
      end
      if (valid_y_q && last_y_q) begin
        tail_y_q <= 1'b1;
      end
    end
  end

  `VN_ASSERT(count_in_range, !valid_i || count_i <= GRP_COUNT_W'(GRP_SAMPLES))
  `VN_ASSERT(no_group_in_tail, !(valid_i && tail_x_q))
  `VN_ASSERT(no_load_mid_group, !(load_i && (valid_i || valid_y_q)))

endmodule
