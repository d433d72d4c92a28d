`include "vn_assert.svh"

module vn_ingest
  import vn_eq_pkg::*;
(
    input  logic                                clk_i,
    // the assertions also sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                clear_i,
    input  logic                                abort_i,
    input  logic                                rec_start_i,
    input  vn_rec_cfg_t                         rec_cfg_i,
    input  logic                                beat_valid_i,
    input  vn_beat_t                            beat_i,
    output logic                                beat_ready_o,
    output vn_grp_t                             grp_o,
    input  logic        [GRP_COUNT_W-1:0]       samp_credit_ret_i,
    input  logic                                ocred_ret_valid_i,
    input  logic        [   CREDIT_W-1:0]       ocred_ret_i,
    input  logic                                ocred_pop_i,
    input  logic        [            5:0]       s_min_i,
    input  logic                                s_min_valid_i,
    output logic        [   NUM_TRIB-1:0][15:0] dc_est_o,
    output logic        [   NUM_TRIB-1:0][15:0] gain_est_o
);

  // the end vector of a record may retire fewer than S_min samples, so one queue entry stays
  // out of the output credits for it and one more is kept spare
  localparam int unsigned OCRED_MARGIN = 2;
  localparam int unsigned OCRED_ENTRIES = OUTQ_DEPTH - OCRED_MARGIN;
  localparam int unsigned OCRED_W = CREDIT_W + 2;
  localparam int unsigned SCRED_W = $clog2(RS_BUF_SAMPLES + 1);
  localparam int unsigned OFFSET_W = 8;
  localparam int unsigned STAGES = 5;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_LOAD,
    ST_RUN
  } state_e;

  typedef logic signed [OCRED_W-1:0] ocred_t;

  typedef struct packed {
    logic                   valid;
    logic                   first;
    logic                   last;
    logic                   err;
    logic [GRP_COUNT_W-1:0] count;
  } tag_t;

  state_e                                      state_q;
  logic                                        halt_q;
  logic                                        start_q;
  logic                                        first_q;
  logic                                        done_q;
  vn_rec_cfg_t                                 cfg_q;
  logic        [    SCRED_W-1:0]               scred_q;
  ocred_t                                      ocred_q;
  ocred_t                                      ocred_start_q;
  logic        [            5:0]               s_min_q;
  logic        [   NUM_TRIB-1:0][OFFSET_W-1:0] offset_q;
  logic        [     SAMP_W-1:0]               mask_q;
  tag_t        [     STAGES-1:0]               tag_q;

  logic                                        pack16;
  logic        [GRP_COUNT_W-1:0]               full_charge;
  logic        [GRP_COUNT_W-1:0]               beat_count;
  logic        [GRP_COUNT_W-1:0]               charge;
  logic                                        credit_ok;
  logic                                        pop;
  logic                                        rec_end;

  assign pack16 = (cfg_q.pack == PACK_16);
  assign full_charge = pack16 ? GRP_COUNT_W'(GRP_SAMPLES / 2) : GRP_COUNT_W'(GRP_SAMPLES);

  always_comb begin
    if (beat_i.err) begin
      beat_count = '0;
    end else if (pack16) begin
      beat_count = GRP_COUNT_W'(beat_i.nbytes >> 3);
    end else begin
      beat_count = GRP_COUNT_W'(beat_i.nbytes >> 2);
    end
  end

  // issue against both credits
  assign credit_ok = (scred_q >= SCRED_W'(full_charge)) &&
                     (ocred_q >= ocred_t'({1'b0, full_charge}));
  assign beat_ready_o = (state_q == ST_RUN) && !halt_q && !abort_i && credit_ok;
  assign pop = beat_valid_i && beat_ready_o;
  assign charge = pop ? beat_count : '0;
  assign rec_end = pop && (beat_i.last || beat_i.err);

  // record control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      halt_q  <= 1'b0;
      start_q <= 1'b0;
      first_q <= 1'b0;
      done_q  <= 1'b0;
      cfg_q   <= '0;
    end else if (clear_i) begin
      state_q <= ST_IDLE;
      halt_q  <= 1'b0;
      start_q <= 1'b0;
      first_q <= 1'b0;
      done_q  <= 1'b0;
      cfg_q   <= '0;
    end else begin
      start_q <= rec_start_i;
      if (rec_start_i) begin
        state_q <= ST_LOAD;
        halt_q  <= 1'b0;
        first_q <= 1'b1;
        done_q  <= 1'b0;
        cfg_q   <= rec_cfg_i;
      end else begin
        if (abort_i) begin
          halt_q <= 1'b1;
          done_q <= 1'b0;
        end
        if (state_q == ST_LOAD && s_min_valid_i) begin
          state_q <= ST_RUN;
        end
        if (pop) begin
          first_q <= 1'b0;
        end
        if (rec_end) begin
          state_q <= ST_IDLE;
          done_q  <= 1'b1;
        end
      end
    end
  end

  // sample and output credits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scred_q       <= SCRED_W'(RS_BUF_SAMPLES);
      ocred_q       <= '0;
      ocred_start_q <= '0;
      s_min_q       <= '0;
    end else if (clear_i) begin
      scred_q       <= SCRED_W'(RS_BUF_SAMPLES);
      ocred_q       <= '0;
      ocred_start_q <= '0;
      s_min_q       <= '0;
    end else begin
      scred_q <= scred_q + SCRED_W'(samp_credit_ret_i) - SCRED_W'(charge);
      if (state_q == ST_LOAD && s_min_valid_i && !rec_start_i) begin
        ocred_q       <= ocred_t'(OCRED_ENTRIES * s_min_i);
        ocred_start_q <= ocred_t'(OCRED_ENTRIES * s_min_i);
        s_min_q       <= s_min_i;
      end else begin
        ocred_q <= ocred_q - ocred_t'({1'b0, charge}) +
            (ocred_ret_valid_i ? ocred_t'($signed(ocred_ret_i)) : '0) +
            (ocred_pop_i ? ocred_t'({1'b0, s_min_q}) : '0);
      end
    end
  end

  // per-record deskew offsets and sample mask
  logic [NUM_TRIB-1:0][OFFSET_W-1:0] offset_d;
  logic [  SAMP_W-1:0]               mask_d;

  always_comb begin
    logic signed [OFFSET_W-1:0]               lead;
    logic signed [NUM_TRIB-1:0][OFFSET_W-1:0] skew;
    logic        [         3:0]               bits;

    lead = -OFFSET_W'(DESKEW_MAX);
    for (int k = 0; k < NUM_TRIB; k++) begin
      logic signed [OFFSET_W-1:0] raw;
      raw = $signed(cfg_q.deskew[k]);
      if (raw > $signed(OFFSET_W'(DESKEW_MAX))) begin
        skew[k] = OFFSET_W'(DESKEW_MAX);
      end else if (raw < -$signed(OFFSET_W'(DESKEW_MAX))) begin
        skew[k] = -OFFSET_W'(DESKEW_MAX);
      end else begin
        skew[k] = raw;
      end
      if ($signed(skew[k]) > lead) begin
        lead = skew[k];
      end
    end
    for (int k = 0; k < NUM_TRIB; k++) begin
      offset_d[k] = OFFSET_W'(2 * DESKEW_MAX) + skew[k] - lead;
    end

    if (cfg_q.adc_bits < 4'(ADC_BITS_MIN)) begin
      bits = 4'(ADC_BITS_MIN);
    end else if (cfg_q.adc_bits > 4'(ADC_BITS_MAX)) begin
      bits = 4'(ADC_BITS_MAX);
    end else begin
      bits = cfg_q.adc_bits;
    end
    if (!pack16 && bits > 4'd8) begin
      bits = 4'd8;
    end
    mask_d = ~((SAMP_W'(1) << (4'(SAMP_W) - bits)) - SAMP_W'(1));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
      mask_q   <= '0;
    end else if (clear_i) begin
      offset_q <= '0;
      mask_q   <= '0;
    end else if (start_q) begin
      offset_q <= offset_d;
      mask_q   <= mask_d;
    end
  end

  // unpack
  vn_samp_t [NUM_TRIB-1:0][GRP_SAMPLES-1:0] unpacked;
  vn_samp_t [NUM_TRIB-1:0][GRP_SAMPLES-1:0] unp_samp_q;

  always_comb begin
    logic [NUM_TRIB-1:0][GRP_SAMPLES-1:0][SAMP_W-1:0] raw;

    for (int t = 0; t < GRP_SAMPLES; t++) begin
      for (int k = 0; k < NUM_TRIB; k++) begin
        raw[k][t] = {beat_i.data[8*(NUM_TRIB*t+k)+:8], 4'b0000};
      end
    end
    if (pack16) begin
      raw = '0;
      for (int t = 0; t < GRP_SAMPLES / 2; t++) begin
        for (int k = 0; k < NUM_TRIB; k++) begin
          raw[k][t] = beat_i.data[16*(NUM_TRIB*t+k)+4+:SAMP_W];
        end
      end
    end

    for (int t = 0; t < GRP_SAMPLES; t++) begin
      for (int k = 0; k < NUM_TRIB; k++) begin
        unpacked[k][t] = (t < int'(beat_count)) ? vn_samp_t'(raw[k][t] & mask_q) : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      unp_samp_q <= unpacked;
    end
  end

  // group tags along the pipeline
  tag_t tag_in;

  always_comb begin
    tag_in.valid = pop;
    tag_in.first = first_q;
    tag_in.last  = beat_i.last || beat_i.err;
    tag_in.err   = beat_i.err;
    tag_in.count = beat_count;
    if (!pop) begin
      tag_in = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (clear_i) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[STAGES-2:0], tag_in};
    end
  end

  // deskew
  vn_samp_t [NUM_TRIB-1:0][GRP_SAMPLES-1:0] aligned;

  vn_deskew u_deskew (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (rec_start_i || clear_i),
      .pack16_i(pack16),
      .offset_i(offset_q),
      .valid_i (tag_q[0].valid),
      .count_i (tag_q[0].count),
      .samp_i  (unp_samp_q),
      .samp_o  (aligned)
  );

  // dc removal and gain
  vn_samp_t [NUM_TRIB-1:0][GRP_SAMPLES-1:0] scaled;

  vn_dcgain u_dcgain (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .load_i         (start_q),
      .dc_enable_i    (cfg_q.dc_enable),
      .dc_freeze_i    (cfg_q.dc_freeze),
      .dc_shift_i     (cfg_q.dc_shift),
      .dc_preset_i    (cfg_q.dc_preset),
      .gain_enable_i  (cfg_q.gain_enable),
      .gain_per_trib_i(cfg_q.gain_per_trib),
      .gain_freeze_i  (cfg_q.gain_freeze),
      .gain_shift_i   (cfg_q.gain_shift),
      .gain_target_i  (cfg_q.gain_target),
      .gain_preset_i  (cfg_q.gain_preset),
      .valid_i        (tag_q[1].valid),
      .last_i         (tag_q[1].last),
      .count_i        (tag_q[1].count),
      .samp_i         (aligned),
      .samp_o         (scaled),
      .dc_est_o       (dc_est_o),
      .gain_est_o     (gain_est_o)
  );

  vn_grp_t scaled_grp;

  always_comb begin
    scaled_grp.valid = tag_q[STAGES-1].valid;
    scaled_grp.first = tag_q[STAGES-1].first;
    scaled_grp.last  = tag_q[STAGES-1].last;
    scaled_grp.err   = tag_q[STAGES-1].err;
    scaled_grp.count = tag_q[STAGES-1].count;
    for (int k = 0; k < NUM_TRIB; k++) begin
      for (int i = 0; i < GRP_SAMPLES; i++) begin
        scaled_grp.samp[k][i] = vn_rs_samp_t'(scaled[k][i]);
      end
    end
  end

  // anti-alias filter
  vn_aaf u_aaf (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .load_i (start_q),
      .ratio_i(cfg_q.ratio),
      .grp_i  (scaled_grp),
      .grp_o  (grp_o)
  );

  logic unused_cfg;
  assign unused_cfg = ^{cfg_q.modulation, cfg_q.prbs_x, cfg_q.prbs_y};

  `VN_ASSERT(start_when_idle, rec_start_i |-> state_q == ST_IDLE)
  `VN_ASSERT(beat_hold,
             beat_valid_i && !beat_ready_o && !abort_i && !clear_i |=> beat_valid_i && $stable
             (beat_i))
  `VN_ASSERT(beat_bytes_in_range, !beat_valid_i || beat_i.nbytes <= BEAT_BYTES_W'(BEAT_BYTES))
  `VN_ASSERT(error_beat_empty, !(beat_valid_i && beat_i.err) || beat_i.nbytes == '0)
  `VN_ASSERT(s_min_nonzero, !(state_q == ST_LOAD && s_min_valid_i) || s_min_i != '0)
  `VN_ASSERT(sample_credit_bound, scred_q <= SCRED_W'(RS_BUF_SAMPLES))
  `VN_ASSERT(sample_credit_covers_pop, !pop || SCRED_W'(charge) <= scred_q)
  `VN_ASSERT(output_credit_floor, ocred_q + ocred_t'({1'b0, s_min_q}) >= 0)
  `VN_ASSERT(output_credit_ceiling, ocred_q <= ocred_start_q)
  `VN_ASSERT(
      credits_balance_at_record_end,
      rec_start_i && done_q |-> ocred_q == ocred_start_q && scred_q == SCRED_W'(RS_BUF_SAMPLES))
  `VN_ASSERT(
      group_count_fits,
      !grp_o.valid || grp_o.count <= (pack16 ? GRP_COUNT_W'(GRP_SAMPLES / 2) : GRP_COUNT_W'(GRP_SAMPLES)))
  `VN_ASSERT(error_group_is_last, !(grp_o.valid && grp_o.err) || grp_o.last)
  `VN_ASSERT_KNOWN(ready_known, beat_ready_o)
  `VN_ASSERT_KNOWN(group_valid_known, grp_o.valid)
  `VN_ASSERT(group_samples_known, !grp_o.valid || !$isunknown(grp_o.samp))

endmodule
