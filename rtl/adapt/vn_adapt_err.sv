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
    // verilator lint_on UNUSEDSIGNAL

    // data vector leaving the phase search, to the sequencer
    output logic                                vec_valid_o,
    output logic                                vec_sor_o,
    output logic                                vec_commit_o,
    output logic [VIDX_W-1:0]                   vec_idx_o,

    // mode in use from the sequencer, one clock after vec_valid_o
    input  vn_adapt_mode_e                      mode_i,

    output logic                                err_valid_o,
    output logic [VIDX_W-1:0]                   err_vidx_o,
    output logic                                err_first_o,
    output vn_cerr_t [NUM_POL-1:0]              err_o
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
  localparam int unsigned SQ_W = 28;
  localparam int unsigned RING_W = 25;
  localparam int unsigned DIFF_W = 29;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned DEC_LEVEL_W = 13;
  localparam int unsigned W_W = SYM_W + 1;
  localparam int unsigned TAB_W = 16;
  localparam int unsigned ROT_PROD_W = W_W + TAB_W;
  localparam int unsigned ROT_SUM_W = ROT_PROD_W + 1;
  localparam int unsigned CMA_PROD_W = EQ_W + GAIN_W;
  localparam int unsigned INDEX_W = 10;

  // target energies
  localparam logic [RING_W-1:0] R2_QPSK = RING_W'(8388608);
  localparam logic [RING_W-1:0] R2_QAM16 = RING_W'(11075539);
  localparam logic [RING_W-1:0] R2_QAM64 = RING_W'(11588922);

  localparam logic [RING_W-1:0] RING16[3] = '{
      RING_W'(1678112),
      RING_W'(8390560),
      RING_W'(15103008)
  };
  localparam logic [SQ_W-1:0] THRESH16[2] = '{SQ_W'(5034336), SQ_W'(11746784)};

  localparam logic [RING_W-1:0] RING64[9] = '{
      RING_W'(399618),
      RING_W'(1998090),
      RING_W'(3596562),
      RING_W'(5195034),
      RING_W'(6793506),
      RING_W'(9990450),
      RING_W'(11588922),
      RING_W'(14785866),
      RING_W'(19581282)
  };
  localparam logic [SQ_W-1:0] THRESH64[8] = '{
      SQ_W'(1198854),
      SQ_W'(2797326),
      SQ_W'(4395798),
      SQ_W'(5994270),
      SQ_W'(8391978),
      SQ_W'(10789686),
      SQ_W'(13187394),
      SQ_W'(17183574)
  };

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

  function automatic logic [RING_W-1:0] ring(vn_mod_e modulation, logic [SQ_W-1:0] energy);
    int unsigned count;
    count = 0;
    unique case (modulation)
      MOD_QAM16: begin
        for (int t = 0; t < 2; t++) count += int'(energy >= THRESH16[t]);
        return RING16[count];
      end
      MOD_QAM64: begin
        for (int t = 0; t < 8; t++) count += int'(energy >= THRESH64[t]);
        return RING64[count];
      end
      default: begin
        return R2_QPSK;
      end
    endcase
  endfunction

  function automatic logic [RING_W-1:0] cma_radius(vn_mod_e modulation);
    unique case (modulation)
      MOD_QAM16: return R2_QAM16;
      MOD_QAM64: return R2_QAM64;
      default:   return R2_QPSK;
    endcase
  endfunction

  // valid and sideband alignment
  logic [LATENCY-1:0] valid_q;
  logic [LATENCY-1:0] first_q;
  logic [LATENCY-1:0] contrib_q;
  logic [LATENCY-1:0][VIDX_W-1:0] vidx_q;
  vn_mod_e [2:0] modulation_q;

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
    modulation_q <= {modulation_q[1:0], modulation_i};
  end

  // stage 1: used slot
  vn_ceq_t [NUM_POL-1:0]                    y1_q;
  vn_sym_t [NUM_POL-1:0]                    z1_q;
  logic    [NUM_POL-1:0][PHASE_W-1:0]       pb1_q;
  logic    [PHASE_W-1:0]                    pf1_q;

  always_ff @(posedge clk_i) begin
    y1_q  <= y_pop;
    pf1_q <= phase_pop;
    for (int p = 0; p < NUM_POL; p++) begin
      z1_q[p]  <= bps_vec_i.sym[p][bps_slot];
      pb1_q[p] <= bps_vec_i.phase[p][bps_slot];
    end
  end

  vn_adapt_mode_e [LATENCY-1:1] mode_q;

  always_ff @(posedge clk_i) begin
    mode_q[1] <= mode_i;
    for (int d = 2; d < LATENCY; d++) mode_q[d] <= mode_q[d-1];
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

  // stage 3: energy, decision difference, table index
  vn_ceq_t [NUM_POL-1:0]              y3_q;
  logic    [NUM_POL-1:0][SQ_W-1:0]    energy3_q;
  diff_t   [NUM_POL-1:0]              w_re3_q, w_im3_q;
  logic    [NUM_POL-1:0][INDEX_W-1:0] index3_q;

  always_ff @(posedge clk_i) begin
    y3_q <= y2_q;
    for (int p = 0; p < NUM_POL; p++) begin
      energy3_q[p] <= sq_re2_q[p] + sq_im2_q[p];
      w_re3_q[p]   <= diff_t'(d_re2_q[p]) - diff_t'(z2_q[p].re);
      w_im3_q[p]   <= diff_t'(d_im2_q[p]) - diff_t'(z2_q[p].im);
      index3_q[p]  <= INDEX_W'((phase2_q[p] + PHASE_W'(32)) >> 6);
    end
  end

  // stage 4: target energy, quarter turn, table
  vn_ceq_t [NUM_POL-1:0]             y4_q;
  logic    [NUM_POL-1:0][SQ_W-1:0]   energy4_q;
  logic    [NUM_POL-1:0][RING_W-1:0] target4_q;
  diff_t   [NUM_POL-1:0]             u_re4_q, u_im4_q;
  tab_t    [NUM_POL-1:0]             cos4_q, sin4_q;

  always_ff @(posedge clk_i) begin
    y4_q      <= y3_q;
    energy4_q <= energy3_q;
    for (int p = 0; p < NUM_POL; p++) begin
      target4_q[p] <= (mode_q[2] == ADAPT_RDE) ? ring(modulation_q[2], energy3_q[p]) :
                                                 cma_radius(modulation_q[2]);
      unique case (index3_q[p][INDEX_W-1-:2])
        2'd0: begin
          u_re4_q[p] <= w_re3_q[p];
          u_im4_q[p] <= w_im3_q[p];
        end
        2'd1: begin
          u_re4_q[p] <= -w_im3_q[p];
          u_im4_q[p] <= w_re3_q[p];
        end
        2'd2: begin
          u_re4_q[p] <= -w_re3_q[p];
          u_im4_q[p] <= -w_im3_q[p];
        end
        default: begin
          u_re4_q[p] <= w_im3_q[p];
          u_im4_q[p] <= -w_re3_q[p];
        end
      endcase
      cos4_q[p] <= tab_t'({1'b0, FOE_COS[index3_q[p][INDEX_W-3:0]]});
      sin4_q[p] <= tab_t'({1'b0, FOE_SIN[index3_q[p][INDEX_W-3:0]]});
    end
  end

  // stage 5: energy error, rotation products
  function automatic gain_t energy_gain(logic [RING_W-1:0] target, logic [SQ_W-1:0] energy);
    logic signed [DIFF_W-1:0] diff;
    logic signed [DIFF_W-1:0] sum;
    logic signed [DIFF_W-1:0] shifted;
    diff    = $signed({4'b0, target}) - $signed({1'b0, energy});
    sum     = diff + DIFF_W'(256) - DIFF_W'(diff < 0);
    shifted = sum >>> 9;
    if (shifted > $signed(DIFF_W'(32767))) return gain_t'(16'h7fff);
    if (shifted < -$signed(DIFF_W'(32768))) return gain_t'(16'h8000);
    return gain_t'(shifted);
  endfunction

  vn_ceq_t   [NUM_POL-1:0] y5_q;
  gain_t     [NUM_POL-1:0] gain5_q;
  rot_prod_t [NUM_POL-1:0] re_cos5_q, im_sin5_q, im_cos5_q, re_sin5_q;

  always_ff @(posedge clk_i) begin
    y5_q <= y4_q;
    for (int p = 0; p < NUM_POL; p++) begin
      gain5_q[p]   <= energy_gain(target4_q[p], energy4_q[p]);
      re_cos5_q[p] <= rot_prod_t'(u_re4_q[p] * cos4_q[p]);
      im_sin5_q[p] <= rot_prod_t'(u_im4_q[p] * sin4_q[p]);
      im_cos5_q[p] <= rot_prod_t'(u_im4_q[p] * cos4_q[p]);
      re_sin5_q[p] <= rot_prod_t'(u_re4_q[p] * sin4_q[p]);
    end
  end

  // stage 6: modulus products, rotation sums
  cma_prod_t [NUM_POL-1:0] cma_re6_q, cma_im6_q;
  rot_sum_t  [NUM_POL-1:0] rot_re6_q, rot_im6_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      cma_re6_q[p] <= cma_prod_t'(y5_q[p].re * gain5_q[p]);
      cma_im6_q[p] <= cma_prod_t'(y5_q[p].im * gain5_q[p]);
      rot_re6_q[p] <= rot_sum_t'(re_cos5_q[p]) - rot_sum_t'(im_sin5_q[p]);
      rot_im6_q[p] <= rot_sum_t'(im_cos5_q[p]) + rot_sum_t'(re_sin5_q[p]);
    end
  end

  // stage 7: rounding
  function automatic logic signed [ERR_W-1:0] round_cma(cma_prod_t value);
    cma_prod_t sum;
    sum = value + CMA_PROD_W'(8192) - CMA_PROD_W'(value < 0);
    return ERR_W'(sum >>> 14);
  endfunction

  function automatic logic signed [ERR_W-1:0] round_rot(rot_sum_t value);
    rot_sum_t sum;
    rot_sum_t shifted;
    sum     = value + ROT_SUM_W'(8192) - ROT_SUM_W'(value < 0);
    shifted = sum >>> 14;
    if (shifted > $signed(ROT_SUM_W'(32767))) return ERR_W'(16'h7fff);
    if (shifted < -$signed(ROT_SUM_W'(32768))) return ERR_W'(16'h8000);
    return ERR_W'(shifted);
  endfunction

  vn_cerr_t [NUM_POL-1:0] cma7_q, dd7_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      cma7_q[p].re <= round_cma(cma_re6_q[p]);
      cma7_q[p].im <= round_cma(cma_im6_q[p]);
      dd7_q[p].re  <= round_rot(rot_re6_q[p]);
      dd7_q[p].im  <= round_rot(rot_im6_q[p]);
    end
  end

  // stage 8: mode select
  vn_cerr_t [NUM_POL-1:0] err8_q;

  always_ff @(posedge clk_i) begin
    if (!contrib_q[LATENCY-2] || mode_q[LATENCY-2] == ADAPT_FROZEN) err8_q <= '0;
    else if (mode_q[LATENCY-2] == ADAPT_DD) err8_q <= dd7_q;
    else err8_q <= cma7_q;
  end

  assign err_valid_o = valid_q[LATENCY-1];
  assign err_vidx_o  = vidx_q[LATENCY-1];
  assign err_first_o = first_q[LATENCY-1];
  assign err_o       = err8_q;

  `VN_ASSERT_KNOWN(err_valid_known, err_valid_o)
  `VN_ASSERT(err_y_no_overflow, bfly_data |-> !y_full)
  `VN_ASSERT(err_phase_no_overflow, foe_data |-> !phase_full)
  `VN_ASSERT(err_y_present, bps_data |-> !y_empty)
  `VN_ASSERT(err_y_wait_bound, y_count <= ($clog2(Y_DEPTH+1))'(Y_MAX_WAIT))
  `VN_ASSERT(err_phase_wait_bound, phase_count <= ($clog2(PHASE_DEPTH+1))'(PHASE_MAX_WAIT))
  `VN_ASSERT(err_phase_present, bps_data |-> !phase_empty)
  `VN_ASSERT(err_mode_known, valid_q[0] |-> !$isunknown(mode_i))
  `VN_COVER(err_dd_c, err_valid_o && mode_q[LATENCY-1] == ADAPT_DD)
  `VN_COVER(err_skip_slot_c, err_valid_o && !contrib_q[LATENCY-1])

endmodule
