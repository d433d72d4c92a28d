`include "vn_assert.svh"

module vn_decide
  import vn_eq_pkg::*;
(
    input  logic                       clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                       clear_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the modulation and the two polynomials are record settings of this unit
    input  vn_rec_cfg_t                rec_cfg_i,
    // the phase search's phase per symbol is for the adaptation engine
    input  vn_vec_bps_t                vec_i,
    // verilator lint_on UNUSEDSIGNAL
    output vn_vec_out_t                vec_o,
    output vn_dec_ref_t                ref_o,
    output vn_ber_stat_t [NUM_POL-1:0] ber_stat_o
);

  localparam int unsigned LEVEL_QAM16 = 916;
  localparam int unsigned LEVEL_QAM64 = 447;

  typedef logic signed [SYM_W-1:0] vn_dim_t;
  typedef logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][2:0] vn_codes_t;

  function automatic logic [2:0] level(vn_dim_t v, vn_mod_e modulation);
    logic [2:0] count;
    count = '0;
    unique case (modulation)
      MOD_QAM16: begin
        for (int t = -1; t <= 1; t++) begin
          count = count + 3'(v >= vn_dim_t'(2 * t * int'(LEVEL_QAM16)));
        end
      end
      MOD_QAM64: begin
        for (int t = -3; t <= 3; t++) begin
          count = count + 3'(v >= vn_dim_t'(2 * t * int'(LEVEL_QAM64)));
        end
      end
      default: count = 3'(v >= 0);
    endcase
    return count;
  endfunction

  function automatic logic [2:0] gray(logic [2:0] j);
    return j ^ (j >> 1);
  endfunction

  function automatic logic [7:0] decision(logic [2:0] code_i, logic [2:0] code_q,
                                          vn_mod_e modulation);
    unique case (modulation)
      MOD_QAM16: return {4'b0, code_i[1:0], code_q[1:0]};
      MOD_QAM64: return {2'b0, code_i, code_q};
      default:   return {6'b0, code_i[0], code_q[0]};
    endcase
  endfunction

  // input register
  logic                                    in_valid_q;
  vn_side_t                                in_side_q;
  vn_sym_t  [NUM_POL-1:0][VEC_SYMBOLS-1:0] in_sym_q;
  logic     [NUM_POL-1:0][VEC_SYMBOLS-1:0] in_slip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_side_q  <= '0;
      in_slip_q  <= '0;
    end else begin
      in_valid_q <= vec_i.valid && !clear_i;
      in_side_q  <= vec_i.side;
      in_slip_q  <= vec_i.slip;
    end
  end

  always_ff @(posedge clk_i) begin
    in_sym_q <= vec_i.sym;
  end

  // slicer and gray codes
  vn_mod_e                                       modulation;
  vn_codes_t                                     code_i;
  vn_codes_t                                     code_q;
  logic      [NUM_POL-1:0][VEC_SYMBOLS-1:0][7:0] dec;
  logic                                          data_in;
  logic      [        2:0]                       nsym;
  logic      [NUM_POL-1:0][            2:0]      slips;

  assign modulation = rec_cfg_i.modulation;
  assign data_in    = in_valid_q && !in_side_q.leadin && !in_side_q.flush;
  assign nsym       = 3'((in_side_q.nvalid + NVALID_W'(1)) >> 1);

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      slips[p] = '0;
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        code_i[p][s] = gray(level(in_sym_q[p][s].re, modulation));
        code_q[p][s] = gray(level(in_sym_q[p][s].im, modulation));
        dec[p][s]    = decision(code_i[p][s], code_q[p][s], modulation);
        slips[p]     = slips[p] + 3'(in_slip_q[p][s] && (s < int'(nsym)));
      end
    end
  end

  logic                                          b_valid_q;
  logic                                          b_data_q;
  vn_side_t                                      b_side_q;
  logic      [NUM_POL-1:0][VEC_SYMBOLS-1:0]      b_slip_q;
  logic      [NUM_POL-1:0][            2:0]      b_slips_q;
  logic      [        2:0]                       b_nsym_q;
  vn_sym_t   [NUM_POL-1:0][VEC_SYMBOLS-1:0]      b_sym_q;
  logic      [NUM_POL-1:0][VEC_SYMBOLS-1:0][7:0] b_dec_q;
  vn_codes_t                                     b_code_i_q;
  vn_codes_t                                     b_code_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_data_q  <= 1'b0;
      b_side_q  <= '0;
      b_slip_q  <= '0;
      b_slips_q <= '0;
      b_nsym_q  <= '0;
    end else begin
      b_valid_q <= in_valid_q && !clear_i;
      b_data_q  <= data_in && !clear_i;
      b_side_q  <= in_side_q;
      b_slip_q  <= in_slip_q;
      b_slips_q <= slips;
      b_nsym_q  <= nsym;
    end
  end

  always_ff @(posedge clk_i) begin
    b_sym_q    <= in_sym_q;
    b_dec_q    <= dec;
    b_code_i_q <= code_i;
    b_code_q_q <= code_q;
  end

  // checkers, one per output polarization
  logic       [NUM_POL-1:0]      lock;
  logic       [NUM_POL-1:0]      loss;
  logic       [NUM_POL-1:0][3:0] hyp;
  logic       [NUM_POL-1:0]      ref_valid;
  vn_levels_t [NUM_POL-1:0]      ref_i;
  vn_levels_t [NUM_POL-1:0]      ref_q;

  for (genvar p = 0; p < NUM_POL; p++) begin : g_check
    vn_prbs_check #(
        .POL(p)
    ) u_prbs_check (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i),
        .data_i     (b_data_q),
        .sor_i      (b_side_q.sor),
        .nsym_i     (b_nsym_q),
        .mod_i      (modulation),
        .prbs_i     ((p == 0) ? rec_cfg_i.prbs_x : rec_cfg_i.prbs_y),
        .gray_i_i   (b_code_i_q),
        .gray_q_i   (b_code_q_q),
        .slips_i    (b_slips_q[p]),
        .lock_o     (lock[p]),
        .loss_o     (loss[p]),
        .hyp_o      (hyp[p]),
        .ref_valid_o(ref_valid[p]),
        .ref_i_o    (ref_i[p]),
        .ref_q_o    (ref_q[p]),
        .stat_o     (ber_stat_o[p])
    );
  end

  // reference per output polarization, the y checker wins when both name the same one
  logic       [NUM_POL-1:0] aided;
  vn_levels_t [NUM_POL-1:0] level_i;
  vn_levels_t [NUM_POL-1:0] level_q;

  always_comb begin
    for (int q = 0; q < NUM_POL; q++) begin
      aided[q]   = 1'b0;
      level_i[q] = '0;
      level_q[q] = '0;
      for (int p = 0; p < NUM_POL; p++) begin
        if (ref_valid[p] && (1'(p) ^ hyp[p][3]) == 1'(q)) begin
          aided[q]   = 1'b1;
          level_i[q] = ref_i[p];
          level_q[q] = ref_q[p];
        end
      end
    end
  end

  // pass-through stage, aligned with the checkers' own register
  logic                                         c_valid_q;
  vn_side_t                                     c_side_q;
  logic     [NUM_POL-1:0][VEC_SYMBOLS-1:0]      c_slip_q;
  vn_sym_t  [NUM_POL-1:0][VEC_SYMBOLS-1:0]      c_sym_q;
  logic     [NUM_POL-1:0][VEC_SYMBOLS-1:0][7:0] c_dec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_side_q  <= '0;
      c_slip_q  <= '0;
    end else begin
      c_valid_q <= b_valid_q && !clear_i;
      c_side_q  <= b_side_q;
      c_slip_q  <= b_slip_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c_sym_q <= b_sym_q;
    c_dec_q <= b_dec_q;
  end

  // output register
  logic                                            out_valid_q;
  vn_side_t                                        out_side_q;
  logic        [NUM_POL-1:0][VEC_SYMBOLS-1:0]      out_slip_q;
  logic        [NUM_POL-1:0]                       out_lock_q;
  vn_dec_ref_t                                     out_ref_q;
  vn_sym_t     [NUM_POL-1:0][VEC_SYMBOLS-1:0]      out_sym_q;
  logic        [NUM_POL-1:0][VEC_SYMBOLS-1:0][7:0] out_dec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_side_q  <= '0;
      out_slip_q  <= '0;
      out_lock_q  <= '0;
      out_ref_q   <= '0;
    end else if (clear_i) begin
      out_valid_q <= 1'b0;
      out_side_q  <= '0;
      out_slip_q  <= '0;
      out_lock_q  <= '0;
      out_ref_q   <= '0;
    end else begin
      out_valid_q          <= c_valid_q;
      out_side_q           <= c_side_q;
      out_slip_q           <= c_slip_q;
      out_lock_q           <= lock;
      out_ref_q.valid      <= c_valid_q;
      out_ref_q.lock       <= lock;
      out_ref_q.loss       <= loss;
      out_ref_q.hypothesis <= hyp;
      out_ref_q.aided      <= aided;
      out_ref_q.level_i    <= level_i;
      out_ref_q.level_q    <= level_q;
    end
  end

  always_ff @(posedge clk_i) begin
    out_sym_q <= c_sym_q;
    out_dec_q <= c_dec_q;
  end

  assign vec_o.valid = out_valid_q;
  assign vec_o.side  = out_side_q;
  assign vec_o.sym   = out_sym_q;
  assign vec_o.dec   = out_dec_q;
  assign vec_o.slip  = out_slip_q;
  assign vec_o.lock  = out_lock_q;
  assign ref_o       = out_ref_q;

  `VN_ASSERT_KNOWN(valid_known_a, vec_o.valid)
  `VN_ASSERT_KNOWN(side_known_a, vec_o.valid ? vec_o.side : '0)
  `VN_ASSERT(nvalid_range_a, in_valid_q |-> in_side_q.nvalid <= NVALID_W'(VEC_SAMPLES))
  `VN_ASSERT(dec_upper_zero_a, vec_o.valid |-> vec_o.dec[0][0][7:6] == 2'b00)
  `VN_COVER(lock_both_c, vec_o.valid && vec_o.lock == '1)
  `VN_ASSERT(ref_aided_lock_a, ref_o.aided != '0 |-> ref_o.valid && ref_o.lock != '0)
  `VN_ASSERT(ref_x_zero_a, !ref_o.aided[0] |-> {ref_o.level_i[0], ref_o.level_q[0]} == '0)
  `VN_ASSERT(ref_y_zero_a, !ref_o.aided[1] |-> {ref_o.level_i[1], ref_o.level_q[1]} == '0)
  `VN_COVER(ref_aided_both_c, ref_o.aided == '1)
  `VN_COVER(ref_swapped_c, ref_o.aided[0] && ref_o.hypothesis[1][3])

endmodule
