`include "vn_assert.svh"

module vn_adapt_err
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
  import vn_carrier_tab_pkg::*;
(
    input  logic                                clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                clear_i,
    input  vn_mod_e                             modulation_i,

    input  vn_vec_ceq_t                         bfly_vec_i,
    // the frequency unit's vector only marks its phases, the slip flags are not used
    // verilator lint_off UNUSEDSIGNAL
    input  vn_vec_ceq_t                         foe_vec_i,
    input  logic [VEC_SYMBOLS-1:0][PHASE_W-1:0] foe_phase_i,
    input  vn_vec_bps_t                         bps_vec_i,
    // the decision unit's state of the same vector, four clocks after it left the phase search
    input  vn_dec_ref_t                         ref_i,
    // verilator lint_on UNUSEDSIGNAL

    // data vector leaving the phase search, to the sequencer
    output logic                                vec_valid_o,
    output logic                                vec_sor_o,
    output logic                                vec_commit_o,
    output logic [VIDX_W-1:0]                   vec_idx_o,

    // mode in use from the sequencer, one clock after vec_valid_o
    input  vn_adapt_mode_e                      mode_i,
    input  logic                                aid_i,

    output logic                                err_valid_o,
    output logic [VIDX_W-1:0]                   err_vidx_o,
    output logic                                err_first_o,
    output vn_cerr_t [NUM_POL-1:0]              err_o,
    output logic                                err_contrib_o,
    output logic [NUM_POL-1:0]                  err_lock_o,
    output logic [NUM_POL-1:0]                  err_aided_o,
    output logic [NUM_POL-1:0][EYE_W-1:0]       err_eye_o,
    output logic [NUM_POL-1:0][DISP_W-1:0]      err_disp_o
);

  localparam int unsigned LATENCY = 8;
  localparam int unsigned Y_DEPTH = 40;
  localparam int unsigned PHASE_DEPTH = 32;
  // most vectors waiting for the phase search: its look-ahead plus the clocks in between
  localparam int unsigned FOE_LATENCY = 7;
  localparam int unsigned BPS_LATENCY = 22;
  localparam int unsigned BPS_LOOKAHEAD = 8;
  localparam int unsigned Y_MAX_WAIT = BPS_LOOKAHEAD + FOE_LATENCY + BPS_LATENCY;
  localparam int unsigned PHASE_MAX_WAIT = BPS_LOOKAHEAD + BPS_LATENCY;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned Y_W = NUM_POL * $bits(vn_ceq_t);
  localparam int unsigned SQ_W = ADAPT_SQ_W;
  localparam int unsigned RING_W = ADAPT_RING_W;
  localparam int unsigned DIFF_W = ADAPT_DIFF_W;
  localparam int unsigned GAIN_W = ADAPT_GAIN_W;
  localparam int unsigned DEC_LEVEL_W = 13;
  localparam int unsigned W_W = SYM_W + 1;
  localparam int unsigned TAB_W = 16;
  localparam int unsigned ROT_PROD_W = W_W + TAB_W;
  localparam int unsigned ROT_SUM_W = ROT_PROD_W + 1;
  localparam int unsigned CMA_PROD_W = EQ_W + GAIN_W;
  localparam int unsigned DECIDE_LATENCY = 4;
  localparam int unsigned INDEX_W = 10;


  // decision levels, indexed by the number of thresholds reached
  localparam logic signed [DEC_LEVEL_W-1:0] LEVEL_QPSK[2] = '{-13'sd2048, 13'sd2048};
  localparam logic signed [DEC_LEVEL_W-1:0] LEVEL_QAM16[4] = '{
      -13'sd2748,
      -13'sd916,
      13'sd916,
      13'sd2748
  };
  localparam logic signed [DEC_LEVEL_W-1:0] LEVEL_QAM64[8] = '{
      -13'sd3129,
      -13'sd2235,
      -13'sd1341,
      -13'sd447,
      13'sd447,
      13'sd1341,
      13'sd2235,
      13'sd3129
  };
  localparam logic signed [SYM_W-1:0] CUT_QAM16[3] = '{-16'sd1832, 16'sd0, 16'sd1832};
  localparam logic signed [SYM_W-1:0] CUT_QAM64[7] = '{
      -16'sd2682,
      -16'sd1788,
      -16'sd894,
      16'sd0,
      16'sd894,
      16'sd1788,
      16'sd2682
  };

  function automatic logic signed [DEC_LEVEL_W-1:0] decide(vn_mod_e modulation,
                                                           logic signed [SYM_W-1:0] value);
    int unsigned count;
    count = 0;
    unique case (modulation)
      MOD_QAM16: begin
        for (int t = 0; t < 3; t++) count += int'(value >= CUT_QAM16[t]);
        return LEVEL_QAM16[count];
      end
      MOD_QAM64: begin
        for (int t = 0; t < 7; t++) count += int'(value >= CUT_QAM64[t]);
        return LEVEL_QAM64[count];
      end
      default: begin
        return LEVEL_QPSK[value >= 0];
      end
    endcase
  endfunction

  function automatic logic signed [DEC_LEVEL_W-1:0] level_value(vn_mod_e modulation,
                                                                logic [2:0] index);
    unique case (modulation)
      MOD_QAM16: return LEVEL_QAM16[index[1:0]];
      MOD_QAM64: return LEVEL_QAM64[index];
      default:   return LEVEL_QPSK[index[0]];
    endcase
  endfunction


  // valid and sideband alignment
  logic [LATENCY-1:0] valid_q;
  logic [LATENCY-1:0] first_q;
  logic [LATENCY-1:0] contrib_q;
  logic [LATENCY-1:0][VIDX_W-1:0] vidx_q;
  logic [DECIDE_LATENCY-1:0][SLOT_W-1:0] slot_q;
  vn_mod_e [DECIDE_LATENCY-1:0] modulation_q;

  // butterfly symbols of the used slot
  logic                  bfly_data;
  logic [SLOT_W-1:0]     bfly_slot_q;
  logic [SLOT_W-1:0]     bfly_slot;
  logic [Y_W-1:0]        y_push;
  logic [Y_W-1:0]        y_pop;
  logic                  y_full;
  logic                  y_empty;
  logic [$clog2(Y_DEPTH+1)-1:0] y_count;

  assign bfly_data = bfly_vec_i.valid && !bfly_vec_i.side.leadin && !bfly_vec_i.side.flush;
  assign bfly_slot = bfly_vec_i.side.sor ? '0 : bfly_slot_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bfly_slot_q <= '0;
    else if (clear_i) bfly_slot_q <= '0;
    else if (bfly_data) bfly_slot_q <= bfly_slot;
  end

  assign y_push = {bfly_vec_i.sym[1][bfly_slot], bfly_vec_i.sym[0][bfly_slot]};

  // frequency-unit phase of the used slot
  logic                  foe_data;
  logic [SLOT_W-1:0]     foe_slot_q;
  logic [SLOT_W-1:0]     foe_slot;
  logic [PHASE_W-1:0]    phase_pop;
  logic                  phase_full;
  logic                  phase_empty;
  logic [$clog2(PHASE_DEPTH+1)-1:0] phase_count;

  assign foe_data = foe_vec_i.valid && !foe_vec_i.side.leadin && !foe_vec_i.side.flush;
  assign foe_slot = foe_vec_i.side.sor ? '0 : foe_slot_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) foe_slot_q <= '0;
    else if (clear_i) foe_slot_q <= '0;
    else if (foe_data) foe_slot_q <= foe_slot;
  end

  // phase-search vector index
  logic                  bps_data;
  logic [VIDX_W-1:0]     bps_idx_q;
  logic [VIDX_W-1:0]     bps_idx;
  logic [SLOT_W-1:0]     bps_slot;
  logic                  contrib;

  assign bps_data = bps_vec_i.valid && !bps_vec_i.side.leadin && !bps_vec_i.side.flush;
  assign bps_idx  = bps_vec_i.side.sor ? '0 : bps_idx_q + 1'b1;
  assign bps_slot = bps_idx[SLOT_W-1:0];
  assign contrib  = !(bps_vec_i.side.eor && NVALID_W'({bps_slot, 1'b0}) >= bps_vec_i.side.nvalid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bps_idx_q <= '0;
    else if (clear_i) bps_idx_q <= '0;
    else if (bps_data) bps_idx_q <= bps_idx;
  end

  assign vec_valid_o  = bps_data && !clear_i;
  assign vec_sor_o    = bps_vec_i.side.sor;
  assign vec_commit_o = bps_vec_i.side.commit;
  assign vec_idx_o    = bps_idx;

  // y and phase wait for their vector at the phase-search output
  vn_fifo_flop #(
      .WIDTH(Y_W),
      .DEPTH(Y_DEPTH)
  ) u_y_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (bfly_data),
      .data_i (y_push),
      .full_o (y_full),
      .pop_i  (bps_data),
      .data_o (y_pop),
      .empty_o(y_empty),
      .count_o(y_count)
  );

  vn_fifo_flop #(
      .WIDTH(PHASE_W),
      .DEPTH(PHASE_DEPTH)
  ) u_phase_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (foe_data),
      .data_i (foe_phase_i[foe_slot]),
      .full_o (phase_full),
      .pop_i  (bps_data),
      .data_o (phase_pop),
      .empty_o(phase_empty),
      .count_o(phase_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], bps_data};
    end
  end

  always_ff @(posedge clk_i) begin
    first_q      <= {first_q[LATENCY-2:0], bps_vec_i.side.sor};
    contrib_q    <= {contrib_q[LATENCY-2:0], contrib};
    vidx_q       <= {vidx_q[LATENCY-2:0], bps_idx};
    slot_q       <= {slot_q[DECIDE_LATENCY-2:0], bps_slot};
    modulation_q <= {modulation_q[DECIDE_LATENCY-2:0], modulation_i};
  end

  // stage 1: used slot
  vn_ceq_t [NUM_POL-1:0]              y1_q;
  vn_sym_t [NUM_POL-1:0]              z1_q;
  logic    [NUM_POL-1:0][PHASE_W-1:0] pb1_q;
  logic    [PHASE_W-1:0]              pf1_q;

  always_ff @(posedge clk_i) begin
    y1_q  <= y_pop;
    pf1_q <= phase_pop;
    for (int p = 0; p < NUM_POL; p++) begin
      z1_q[p]  <= bps_vec_i.sym[p][bps_slot];
      pb1_q[p] <= bps_vec_i.phase[p][bps_slot];
    end
  end

  vn_adapt_mode_e [LATENCY-1:1] mode_q;
  logic           [LATENCY-1:1] aid_q;

  always_ff @(posedge clk_i) begin
    mode_q[1] <= mode_i;
    aid_q[1]  <= aid_i;
    for (int d = 2; d < LATENCY; d++) begin
      mode_q[d] <= mode_q[d-1];
      aid_q[d]  <= aid_q[d-1];
    end
  end

  // stage 2: squares, decisions, total phase
  typedef logic signed [DEC_LEVEL_W-1:0] level_t;
  typedef logic signed [W_W-1:0] diff_t;
  typedef logic signed [TAB_W-1:0] tab_t;
  typedef logic signed [ROT_PROD_W-1:0] rot_prod_t;
  typedef logic signed [ROT_SUM_W-1:0] rot_sum_t;
  typedef logic signed [CMA_PROD_W-1:0] cma_prod_t;
  typedef logic signed [GAIN_W-1:0] gain_t;

  vn_ceq_t [NUM_POL-1:0]              y2_q;
  vn_sym_t [NUM_POL-1:0]              z2_q;
  logic    [NUM_POL-1:0][SQ_W-1:0]    sq_re2_q, sq_im2_q;
  level_t  [NUM_POL-1:0]              d_re2_q, d_im2_q;
  logic    [NUM_POL-1:0][PHASE_W-1:0] phase2_q;

  always_ff @(posedge clk_i) begin
    y2_q <= y1_q;
    z2_q <= z1_q;
    for (int p = 0; p < NUM_POL; p++) begin
      sq_re2_q[p] <= SQ_W'(y1_q[p].re * y1_q[p].re);
      sq_im2_q[p] <= SQ_W'(y1_q[p].im * y1_q[p].im);
      d_re2_q[p]  <= decide(modulation_q[0], z1_q[p].re);
      d_im2_q[p]  <= decide(modulation_q[0], z1_q[p].im);
      phase2_q[p] <= pf1_q + pb1_q[p];
    end
  end

  // stage 3: energy, slicer difference, table index
  vn_ceq_t [NUM_POL-1:0]              y3_q;
  vn_sym_t [NUM_POL-1:0]              z3_q;
  level_t  [NUM_POL-1:0]              d_re3_q, d_im3_q;
  logic    [NUM_POL-1:0][SQ_W-1:0]    energy3_q;
  diff_t   [NUM_POL-1:0]              w_re3_q, w_im3_q;
  logic    [NUM_POL-1:0][INDEX_W-1:0] index3_q;

  always_ff @(posedge clk_i) begin
    y3_q    <= y2_q;
    z3_q    <= z2_q;
    d_re3_q <= d_re2_q;
    d_im3_q <= d_im2_q;
    for (int p = 0; p < NUM_POL; p++) begin
      energy3_q[p] <= sq_re2_q[p] + sq_im2_q[p];
      w_re3_q[p]   <= diff_t'(d_re2_q[p]) - diff_t'(z2_q[p].re);
      w_im3_q[p]   <= diff_t'(d_im2_q[p]) - diff_t'(z2_q[p].im);
      index3_q[p]  <= INDEX_W'((phase2_q[p] + PHASE_W'(32)) >> 6);
    end
  end

  // stage 4: target energy, table, eye squares
  vn_ceq_t [NUM_POL-1:0]              y4_q;
  vn_sym_t [NUM_POL-1:0]              z4_q;
  level_t  [NUM_POL-1:0]              d_re4_q, d_im4_q;
  logic    [NUM_POL-1:0][SQ_W-1:0]    energy4_q;
  logic    [NUM_POL-1:0][RING_W-1:0]  target4_q;
  logic    [NUM_POL-1:0][1:0]         quarter4_q;
  tab_t    [NUM_POL-1:0]              cos4_q, sin4_q;
  logic    [NUM_POL-1:0][EYE_W-1:0]   eye_re4_q, eye_im4_q;

  always_ff @(posedge clk_i) begin
    y4_q      <= y3_q;
    z4_q      <= z3_q;
    d_re4_q   <= d_re3_q;
    d_im4_q   <= d_im3_q;
    energy4_q <= energy3_q;
    for (int p = 0; p < NUM_POL; p++) begin
      target4_q[p]  <= (mode_q[2] == ADAPT_RDE) ? adapt_ring(modulation_q[2], energy3_q[p]) :
                                                  adapt_cma_radius(modulation_q[2]);
      quarter4_q[p] <= index3_q[p][INDEX_W-1-:2];
      cos4_q[p]     <= tab_t'({1'b0, FOE_COS[index3_q[p][INDEX_W-3:0]]});
      sin4_q[p]     <= tab_t'({1'b0, FOE_SIN[index3_q[p][INDEX_W-3:0]]});
      eye_re4_q[p]  <= EYE_W'(w_re3_q[p] * w_re3_q[p]);
      eye_im4_q[p]  <= EYE_W'(w_im3_q[p] * w_im3_q[p]);
    end
  end

  // stage 5: reference select, quarter turn, energy error, measures
  function automatic logic [DISP_W-1:0] dispersion(logic [RING_W-1:0] target,
                                                   logic [SQ_W-1:0] energy);
    logic signed [DIFF_W-1:0] under;
    logic signed [DIFF_W-1:0] over;
    under = $signed({4'b0, target}) - $signed({1'b0, energy});
    over  = $signed({1'b0, energy}) - $signed({4'b0, target});
    return DISP_W'(under < 0 ? over : under);
  endfunction

  logic    [SLOT_W-1:0]           ref_slot;
  logic    [NUM_POL-1:0]          aided4;
  level_t  [NUM_POL-1:0]          ref_re4, ref_im4;
  level_t  [NUM_POL-1:0]          dsel_re4, dsel_im4;
  diff_t   [NUM_POL-1:0]          w_re4, w_im4;
  logic                           aid4;

  assign ref_slot = slot_q[DECIDE_LATENCY-1];
  assign aid4     = aid_q[DECIDE_LATENCY-1] && mode_q[DECIDE_LATENCY-1] == ADAPT_DD;

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      aided4[p]   = aid4 && ref_i.aided[p];
      ref_re4[p]  = level_value(modulation_q[DECIDE_LATENCY-1], ref_i.level_i[p][ref_slot]);
      ref_im4[p]  = level_value(modulation_q[DECIDE_LATENCY-1], ref_i.level_q[p][ref_slot]);
      dsel_re4[p] = aided4[p] ? ref_re4[p] : d_re4_q[p];
      dsel_im4[p] = aided4[p] ? ref_im4[p] : d_im4_q[p];
      w_re4[p]    = diff_t'(dsel_re4[p]) - diff_t'(z4_q[p].re);
      w_im4[p]    = diff_t'(dsel_im4[p]) - diff_t'(z4_q[p].im);
    end
  end

  vn_ceq_t [NUM_POL-1:0]              y5_q;
  gain_t   [NUM_POL-1:0]              gain5_q;
  diff_t   [NUM_POL-1:0]              u_re5_q, u_im5_q;
  tab_t    [NUM_POL-1:0]              cos5_q, sin5_q;
  logic    [NUM_POL-1:0][EYE_W-1:0]   eye5_q;
  logic    [NUM_POL-1:0][DISP_W-1:0]  disp5_q;
  logic    [NUM_POL-1:0]              aided5_q;
  logic    [NUM_POL-1:0]              lock5_q;

  // The negated differences are formed beside the plain ones so that the quarter turn is a
  // mux behind a single adder.
  always_ff @(posedge clk_i) begin
    y5_q    <= y4_q;
    cos5_q  <= cos4_q;
    sin5_q  <= sin4_q;
    lock5_q <= ref_i.lock;
    for (int p = 0; p < NUM_POL; p++) begin
      gain5_q[p]  <= adapt_energy_gain(target4_q[p], energy4_q[p]);
      eye5_q[p]   <= contrib_q[DECIDE_LATENCY-1] ? eye_re4_q[p] + eye_im4_q[p] : '0;
      disp5_q[p]  <= contrib_q[DECIDE_LATENCY-1] ? dispersion(target4_q[p], energy4_q[p]) : '0;
      aided5_q[p] <= contrib_q[DECIDE_LATENCY-1] && aided4[p];
      unique case (quarter4_q[p])
        2'd0: begin
          u_re5_q[p] <= w_re4[p];
          u_im5_q[p] <= w_im4[p];
        end
        2'd1: begin
          u_re5_q[p] <= diff_t'(z4_q[p].im) - diff_t'(dsel_im4[p]);
          u_im5_q[p] <= w_re4[p];
        end
        2'd2: begin
          u_re5_q[p] <= diff_t'(z4_q[p].re) - diff_t'(dsel_re4[p]);
          u_im5_q[p] <= diff_t'(z4_q[p].im) - diff_t'(dsel_im4[p]);
        end
        default: begin
          u_re5_q[p] <= w_im4[p];
          u_im5_q[p] <= diff_t'(z4_q[p].re) - diff_t'(dsel_re4[p]);
        end
      endcase
    end
  end

  // stage 6: modulus and rotation products
  cma_prod_t [NUM_POL-1:0]              cma_re6_q, cma_im6_q;
  rot_prod_t [NUM_POL-1:0]              re_cos6_q, im_sin6_q, im_cos6_q, re_sin6_q;
  logic      [NUM_POL-1:0][EYE_W-1:0]   eye6_q;
  logic      [NUM_POL-1:0][DISP_W-1:0]  disp6_q;
  logic      [NUM_POL-1:0]              aided6_q;
  logic      [NUM_POL-1:0]              lock6_q;

  always_ff @(posedge clk_i) begin
    eye6_q   <= eye5_q;
    disp6_q  <= disp5_q;
    aided6_q <= aided5_q;
    lock6_q  <= lock5_q;
    for (int p = 0; p < NUM_POL; p++) begin
      cma_re6_q[p] <= cma_prod_t'(y5_q[p].re * gain5_q[p]);
      cma_im6_q[p] <= cma_prod_t'(y5_q[p].im * gain5_q[p]);
      re_cos6_q[p] <= rot_prod_t'(u_re5_q[p] * cos5_q[p]);
      im_sin6_q[p] <= rot_prod_t'(u_im5_q[p] * sin5_q[p]);
      im_cos6_q[p] <= rot_prod_t'(u_im5_q[p] * cos5_q[p]);
      re_sin6_q[p] <= rot_prod_t'(u_re5_q[p] * sin5_q[p]);
    end
  end

  // stage 7: rotation sums and mode select
  rot_sum_t [NUM_POL-1:0]              rot_re6, rot_im6;
  rot_sum_t [NUM_POL-1:0]              sel_re7_q, sel_im7_q;
  logic     [NUM_POL-1:0][EYE_W-1:0]   eye7_q;
  logic     [NUM_POL-1:0][DISP_W-1:0]  disp7_q;
  logic     [NUM_POL-1:0]              aided7_q;
  logic     [NUM_POL-1:0]              lock7_q;

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      rot_re6[p] = rot_sum_t'(re_cos6_q[p]) - rot_sum_t'(im_sin6_q[p]);
      rot_im6[p] = rot_sum_t'(im_cos6_q[p]) + rot_sum_t'(re_sin6_q[p]);
    end
  end

  always_ff @(posedge clk_i) begin
    eye7_q   <= eye6_q;
    disp7_q  <= disp6_q;
    aided7_q <= aided6_q;
    lock7_q  <= lock6_q;
    for (int p = 0; p < NUM_POL; p++) begin
      if (!contrib_q[LATENCY-3] || mode_q[LATENCY-3] == ADAPT_FROZEN) begin
        sel_re7_q[p] <= '0;
        sel_im7_q[p] <= '0;
      end else if (mode_q[LATENCY-3] == ADAPT_DD) begin
        sel_re7_q[p] <= rot_re6[p];
        sel_im7_q[p] <= rot_im6[p];
      end else begin
        sel_re7_q[p] <= rot_sum_t'(cma_re6_q[p]);
        sel_im7_q[p] <= rot_sum_t'(cma_im6_q[p]);
      end
    end
  end

  // stage 8: rounding, which never saturates a modulus error
  function automatic logic signed [ERR_W-1:0] round_err(rot_sum_t value);
    rot_sum_t sum;
    rot_sum_t shifted;
    sum     = value + ROT_SUM_W'(8192) - ROT_SUM_W'(value < 0);
    shifted = sum >>> 14;
    if (shifted > $signed(ROT_SUM_W'(32767))) return ERR_W'(16'h7fff);
    if (shifted < -$signed(ROT_SUM_W'(32768))) return ERR_W'(16'h8000);
    return ERR_W'(shifted);
  endfunction

  vn_cerr_t [NUM_POL-1:0]              err8_q;
  logic     [NUM_POL-1:0][EYE_W-1:0]   eye8_q;
  logic     [NUM_POL-1:0][DISP_W-1:0]  disp8_q;
  logic     [NUM_POL-1:0]              aided8_q;
  logic     [NUM_POL-1:0]              lock8_q;

  always_ff @(posedge clk_i) begin
    eye8_q   <= eye7_q;
    disp8_q  <= disp7_q;
    aided8_q <= aided7_q;
    lock8_q  <= lock7_q;
    for (int p = 0; p < NUM_POL; p++) begin
      err8_q[p].re <= round_err(sel_re7_q[p]);
      err8_q[p].im <= round_err(sel_im7_q[p]);
    end
  end

  assign err_valid_o   = valid_q[LATENCY-1];
  assign err_vidx_o    = vidx_q[LATENCY-1];
  assign err_first_o   = first_q[LATENCY-1];
  assign err_contrib_o = contrib_q[LATENCY-1];
  assign err_o         = err8_q;
  assign err_lock_o    = lock8_q;
  assign err_aided_o   = aided8_q;
  assign err_eye_o     = eye8_q;
  assign err_disp_o    = disp8_q;

  `VN_ASSERT_KNOWN(err_valid_known, err_valid_o)
  `VN_ASSERT(err_y_no_overflow, bfly_data |-> !y_full)
  `VN_ASSERT(err_phase_no_overflow, foe_data |-> !phase_full)
  `VN_ASSERT(err_y_present, bps_data |-> !y_empty)
  `VN_ASSERT(err_y_wait_bound, y_count <= ($clog2(Y_DEPTH+1))'(Y_MAX_WAIT))
  `VN_ASSERT(err_phase_wait_bound, phase_count <= ($clog2(PHASE_DEPTH+1))'(PHASE_MAX_WAIT))
  `VN_ASSERT(err_phase_present, bps_data |-> !phase_empty)
  `VN_ASSERT(err_mode_known, valid_q[0] |-> !$isunknown(mode_i) && !$isunknown(aid_i))
  `VN_ASSERT(err_ref_aligned, valid_q[DECIDE_LATENCY-1] |-> ref_i.valid)
  `VN_ASSERT(err_ref_known, valid_q[DECIDE_LATENCY-1] |-> !$isunknown({ref_i.aided, ref_i.lock}))
  `VN_ASSERT(err_aided_dd, err_valid_o && err_aided_o != '0 |-> mode_q[LATENCY-1] == ADAPT_DD)
  `VN_ASSERT(err_quiet_slot, err_valid_o && !err_contrib_o |-> err_eye_o == '0 && err_disp_o == '0)
  `VN_COVER(err_dd_c, err_valid_o && mode_q[LATENCY-1] == ADAPT_DD)
  `VN_COVER(err_aided_c, err_valid_o && err_aided_o == '1)
  `VN_COVER(err_aided_one_c, err_valid_o && err_aided_o == 2'b01 && mode_q[LATENCY-1] == ADAPT_DD)
  `VN_COVER(err_skip_slot_c, err_valid_o && !contrib_q[LATENCY-1])

endmodule
