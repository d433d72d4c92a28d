`include "vn_assert.svh"

module vn_prbs_check
  import vn_eq_pkg::*;
#(
    parameter int unsigned POL = 0
) (
    input  logic                                             clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                             clear_i,
    input  logic                                             data_i,
    input  logic                                             sor_i,
    input  logic         [        2:0]                       nsym_i,
    input  vn_mod_e                                          mod_i,
    input  vn_prbs_e                                         prbs_i,
    input  logic         [NUM_POL-1:0][VEC_SYMBOLS-1:0][2:0] gray_i_i,
    input  logic         [NUM_POL-1:0][VEC_SYMBOLS-1:0][2:0] gray_q_i,
    input  logic         [        2:0]                       slips_i,
    output logic                                             lock_o,
    output logic                                             loss_o,
    output logic         [        3:0]                       hyp_o,
    output logic                                             ref_valid_o,
    output vn_levels_t                                       ref_i_o,
    output vn_levels_t                                       ref_q_o,
    output vn_ber_stat_t                                     stat_o
);

  localparam int unsigned HYPS = 16;
  localparam int unsigned BITS = VEC_SYMBOLS * 2 * 3;
  localparam int unsigned HIST = 31;
  localparam int unsigned SEQ = HIST + BITS;
  localparam int unsigned CNT_BITS_W = 11;
  localparam int unsigned WINDOW_BITS = 1024;
  localparam int unsigned ERR_LIMIT = 128;
  localparam int unsigned ONES_MIN = 256;
  localparam int unsigned APPLY_DELAY = 4;
  localparam int unsigned PC_W = $clog2(BITS + 1);

  typedef logic [BITS-1:0] vn_bits_t;
  typedef logic [HIST-1:0] vn_hist_t;
  typedef logic [CNT_BITS_W-1:0] vn_cnt_t;
  typedef logic [PC_W-1:0] vn_pc_t;

  function automatic int unsigned poly_n(vn_prbs_e prbs);
    unique case (prbs)
      PRBS_7:  return 7;
      PRBS_15: return 15;
      PRBS_23: return 23;
      default: return 31;
    endcase
  endfunction

  // prediction of bit i of seq from the two polynomial taps
  function automatic logic predict(logic [SEQ-1:0] seq, int unsigned i, vn_prbs_e prbs);
    unique case (prbs)
      PRBS_7:  return seq[HIST+i-7] ^ seq[HIST+i-6];
      PRBS_15: return seq[HIST+i-15] ^ seq[HIST+i-14];
      PRBS_23: return seq[HIST+i-23] ^ seq[HIST+i-18];
      default: return seq[HIST+i-31] ^ seq[HIST+i-28];
    endcase
  endfunction

  // last HIST bits after nbits new ones; the zero padding keeps every 5-bit count in range
  function automatic vn_hist_t advance(logic [SEQ-1:0] seq, logic [4:0] nbits);
    logic [SEQ+HIST-1:0] padded;
    padded = {{HIST{1'b0}}, seq};
    return padded[7'(nbits)+:HIST];
  endfunction

  function automatic vn_pc_t popcount(vn_bits_t bits);
    logic [VEC_SYMBOLS*2-1:0][1:0] triple;
    logic [  VEC_SYMBOLS-1:0][2:0] quad;
    logic [              1:0][3:0] half;
    for (int g = 0; g < VEC_SYMBOLS * 2; g++) begin
      triple[g] = 2'(bits[3*g]) + 2'(bits[3*g+1]) + 2'(bits[3*g+2]);
    end
    for (int g = 0; g < VEC_SYMBOLS; g++) begin
      quad[g] = 3'(triple[2*g]) + 3'(triple[2*g+1]);
    end
    for (int g = 0; g < 2; g++) begin
      half[g] = 4'(quad[2*g]) + 4'(quad[2*g+1]);
    end
    return PC_W'(half[0]) + PC_W'(half[1]);
  endfunction

  function automatic logic [CNT_W-1:0] add_sat(logic [CNT_W-1:0] count, logic [CNT_W-1:0] inc);
    logic [CNT_W:0] sum;
    sum = {1'b0, count} + {1'b0, inc};
    return sum[CNT_W] ? '1 : sum[CNT_W-1:0];
  endfunction

  // hypothesis streams: source polarization, conjugation, rotation, then serialization
  logic [2:0] bits_per_dim;
  logic [2:0] msb;
  logic [4:0] nbits;

  always_comb begin
    unique case (mod_i)
      MOD_QAM16: bits_per_dim = 3'd2;
      MOD_QAM64: bits_per_dim = 3'd3;
      default:   bits_per_dim = 3'd1;
    endcase
    msb   = 3'b001 << (bits_per_dim - 3'd1);
    nbits = 5'(bits_per_dim) * 5'(nsym_i) * 5'd2;
  end

  vn_bits_t [HYPS-1:0] stream;

  always_comb begin
    for (int h = 0; h < HYPS; h++) begin
      stream[h] = '0;
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        logic [2:0] code_i;
        logic [2:0] code_q;
        logic [2:0] rot_i;
        logic [2:0] rot_q;
        logic       src;
        src    = 1'(POL) ^ h[3];
        code_i = gray_i_i[src][s];
        code_q = h[2] ? gray_q_i[src][s] ^ msb : gray_q_i[src][s];
        unique case (h[1:0])
          2'd1: begin
            rot_i = code_q ^ msb;
            rot_q = code_i;
          end
          2'd2: begin
            rot_i = code_i ^ msb;
            rot_q = code_q ^ msb;
          end
          2'd3: begin
            rot_i = code_q;
            rot_q = code_i ^ msb;
          end
          default: begin
            rot_i = code_i;
            rot_q = code_q;
          end
        endcase
        unique case (bits_per_dim)
          3'd2: begin
            stream[h][4*s+0] = rot_i[1];
            stream[h][4*s+1] = rot_i[0];
            stream[h][4*s+2] = rot_q[1];
            stream[h][4*s+3] = rot_q[0];
          end
          3'd3: begin
            stream[h][6*s+0] = rot_i[2];
            stream[h][6*s+1] = rot_i[1];
            stream[h][6*s+2] = rot_i[0];
            stream[h][6*s+3] = rot_q[2];
            stream[h][6*s+4] = rot_q[1];
            stream[h][6*s+5] = rot_q[0];
          end
          default: begin
            stream[h][2*s+0] = rot_i[0];
            stream[h][2*s+1] = rot_q[0];
          end
        endcase
      end
    end
  end

  // stream register
  logic                c_data_q;
  logic                c_sor_q;
  logic     [     4:0] c_nbits_q;
  logic     [     2:0] c_slips_q;
  vn_bits_t [HYPS-1:0] c_stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_data_q  <= 1'b0;
      c_sor_q   <= 1'b0;
      c_nbits_q <= '0;
      c_slips_q <= '0;
    end else begin
      c_data_q  <= data_i && !clear_i;
      c_sor_q   <= sor_i;
      c_nbits_q <= nbits;
      c_slips_q <= slips_i;
    end
  end

  always_ff @(posedge clk_i) begin
    c_stream_q <= stream;
  end

  // checker state
  logic                   lock_q;
  logic        [     3:0] hyp_q;
  vn_hist_t    [HYPS-1:0] hist_q;
  logic        [HYPS-1:0] seed_nonzero_q;
  vn_hist_t               ref_q;
  logic        [     4:0] fill_q;
  vn_cnt_t                count_q;
  logic                   start_q;
  logic                   pend_q;
  logic        [     1:0] pend_cnt_q;

  // decisions from the error pipeline
  logic                   any_pass_q;
  logic        [     3:0] select_q;
  logic                   loss_q;

  // this vector's position in the record
  int unsigned            n_taps;
  logic        [     4:0] fill;
  vn_hist_t    [HYPS-1:0] hist;
  logic        [     5:0] missing;
  logic        [     4:0] nchecked;
  vn_bits_t               checked;
  vn_bits_t               in_range;

  assign n_taps = poly_n(prbs_i);
  assign fill   = c_sor_q ? '0 : fill_q;
  assign hist   = c_sor_q ? '0 : hist_q;

  always_comb begin
    for (int i = 0; i < BITS; i++) begin
      in_range[i] = i < int'(c_nbits_q);
      checked[i]  = in_range[i] && (int'(fill) + i >= int'(n_taps));
    end
    missing  = (int'(fill) >= int'(n_taps)) ? '0 : 6'(n_taps - 32'(fill));
    nchecked = (6'(c_nbits_q) > missing) ? c_nbits_q - 5'(missing) : '0;
  end

  // decision due on this vector
  logic apply;
  logic apply_lock;
  logic apply_loss;
  logic lock_eff;
  logic [3:0] hyp_eff;
  logic first;

  // The all-zero seed test reads a flag registered with the history, to keep a 16-way mux of
  // 31-bit histories and its OR tree off the path into the lock and window logic.
  assign apply      = c_data_q && !c_sor_q && pend_q && (pend_cnt_q == '0);
  assign apply_lock = apply && !lock_q && any_pass_q && seed_nonzero_q[select_q];
  assign apply_loss = apply && lock_q && loss_q;
  assign lock_eff   = c_sor_q ? 1'b0 : ((lock_q && !apply_loss) || apply_lock);
  assign hyp_eff    = apply_lock ? select_q : hyp_q;
  assign first      = c_sor_q || apply_lock || apply_loss || start_q;

  // window and block bit count
  vn_cnt_t count_inc;
  vn_cnt_t count_sum;
  logic    count_end;

  assign count_inc = lock_eff ? vn_cnt_t'(c_nbits_q) : vn_cnt_t'(nchecked);
  assign count_sum = (first ? '0 : count_q) + count_inc;
  assign count_end = c_data_q && (count_sum >= vn_cnt_t'(WINDOW_BITS));

  // feed-forward mismatches and history shift
  vn_bits_t [HYPS-1:0] mismatch;
  vn_hist_t [HYPS-1:0] hist_next;

  always_comb begin
    for (int h = 0; h < HYPS; h++) begin
      logic [SEQ-1:0] seq;
      seq = {c_stream_q[h], hist[h]};
      for (int i = 0; i < BITS; i++) begin
        mismatch[h][i] = checked[i] && (seq[HIST+i] ^ predict(seq, i, prbs_i));
      end
      hist_next[h] = advance(seq, c_nbits_q);
    end
  end

  // reference generator in lock
  vn_hist_t           ref_seed;
  logic     [SEQ-1:0] ref_seq;
  vn_bits_t           ref_error;
  vn_hist_t           ref_next;

  assign ref_seed = apply_lock ? hist[select_q] : ref_q;

  always_comb begin
    ref_seq = {{BITS{1'b0}}, ref_seed};
    for (int i = 0; i < BITS; i++) begin
      ref_seq[HIST+i] = predict(ref_seq, i, prbs_i);
    end
    for (int i = 0; i < BITS; i++) begin
      ref_error[i] = lock_eff && in_range[i] && (c_stream_q[hyp_eff][i] ^ ref_seq[HIST+i]);
    end
    ref_next = advance(ref_seq, c_nbits_q);
  end

  // state update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q         <= 1'b0;
      hyp_q          <= '0;
      hist_q         <= '0;
      seed_nonzero_q <= '0;
      ref_q          <= '0;
      fill_q         <= '0;
      count_q        <= '0;
      start_q        <= 1'b1;
      pend_q         <= 1'b0;
      pend_cnt_q     <= '0;
    end else if (clear_i) begin
      lock_q         <= 1'b0;
      hyp_q          <= '0;
      hist_q         <= '0;
      seed_nonzero_q <= '0;
      ref_q          <= '0;
      fill_q         <= '0;
      count_q        <= '0;
      start_q        <= 1'b1;
      pend_q         <= 1'b0;
      pend_cnt_q     <= '0;
    end else if (c_data_q) begin
      lock_q  <= lock_eff;
      hyp_q   <= c_sor_q ? '0 : hyp_eff;
      hist_q  <= hist_next;
      ref_q   <= ref_next;
      fill_q  <= (6'(fill) + 6'(c_nbits_q) >= 6'(HIST)) ? 5'(HIST) : fill + c_nbits_q;
      count_q <= count_end ? '0 : count_sum;
      start_q <= count_end;
      for (int h = 0; h < HYPS; h++) begin
        seed_nonzero_q[h] <= hist_next[h] != '0;
      end
      if (count_end) begin
        pend_q     <= 1'b1;
        pend_cnt_q <= 2'(APPLY_DELAY - 1);
      end else if (c_sor_q || apply) begin
        pend_q <= 1'b0;
      end else if (pend_q) begin
        pend_cnt_q <= pend_cnt_q - 2'd1;
      end
    end
  end

  assign lock_o = c_data_q ? lock_eff : lock_q;
  assign loss_o = apply_loss;
  assign hyp_o  = !lock_o ? '0 : c_data_q ? hyp_eff : hyp_q;

  // reference symbols, levels taken back through the locked hypothesis
  logic [2:0] top;

  assign top         = msb | (msb - 3'd1);
  assign ref_valid_o = c_data_q && lock_eff;

  always_comb begin
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      logic [2:0] gray_i;
      logic [2:0] gray_q;
      logic [2:0] level_i;
      logic [2:0] level_q;
      unique case (bits_per_dim)
        3'd2: begin
          gray_i = {1'b0, ref_seq[HIST+4*s], ref_seq[HIST+4*s+1]};
          gray_q = {1'b0, ref_seq[HIST+4*s+2], ref_seq[HIST+4*s+3]};
        end
        3'd3: begin
          gray_i = {ref_seq[HIST+6*s], ref_seq[HIST+6*s+1], ref_seq[HIST+6*s+2]};
          gray_q = {ref_seq[HIST+6*s+3], ref_seq[HIST+6*s+4], ref_seq[HIST+6*s+5]};
        end
        default: begin
          gray_i = {2'b0, ref_seq[HIST+2*s]};
          gray_q = {2'b0, ref_seq[HIST+2*s+1]};
        end
      endcase
      level_i = gray_i ^ (gray_i >> 1) ^ (gray_i >> 2);
      level_q = gray_q ^ (gray_q >> 1) ^ (gray_q >> 2);
      unique case (hyp_eff[1:0])
        2'd1: begin
          ref_i_o[s] = level_q;
          ref_q_o[s] = level_i ^ top;
        end
        2'd2: begin
          ref_i_o[s] = level_i ^ top;
          ref_q_o[s] = level_q ^ top;
        end
        2'd3: begin
          ref_i_o[s] = level_q ^ top;
          ref_q_o[s] = level_i;
        end
        default: begin
          ref_i_o[s] = level_i;
          ref_q_o[s] = level_q;
        end
      endcase
      if (hyp_eff[2]) begin
        ref_q_o[s] = ref_q_o[s] ^ top;
      end
    end
  end

  // error pipeline: popcounts
  logic                e_hunt_q;
  logic                e_lock_q;
  logic                e_first_q;
  logic                e_end_q;
  logic                e_loss_q;
  logic     [     4:0] e_nbits_q;
  logic     [     2:0] e_slips_q;
  vn_bits_t [HYPS-1:0] e_mismatch_q;
  vn_bits_t [HYPS-1:0] e_stream_q;
  vn_bits_t            e_checked_q;
  vn_bits_t            e_ref_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_hunt_q  <= 1'b0;
      e_lock_q  <= 1'b0;
      e_first_q <= 1'b0;
      e_end_q   <= 1'b0;
      e_loss_q  <= 1'b0;
      e_nbits_q <= '0;
      e_slips_q <= '0;
    end else begin
      e_hunt_q  <= c_data_q && !clear_i && !lock_eff;
      e_lock_q  <= c_data_q && !clear_i && lock_eff;
      e_first_q <= first;
      e_end_q   <= count_end && !clear_i;
      e_loss_q  <= apply_loss && !clear_i;
      e_nbits_q <= c_nbits_q;
      e_slips_q <= (c_data_q && !clear_i) ? c_slips_q : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    e_mismatch_q  <= mismatch;
    // The ones are masked with checked a stage later, because checked already loads the
    // decoded prbs_i with every mismatch bit of the 16 hypotheses.
    e_stream_q    <= c_stream_q;
    e_checked_q   <= checked;
    e_ref_error_q <= ref_error;
  end

  logic              p_hunt_q;
  logic              p_lock_q;
  logic              p_first_q;
  logic              p_end_q;
  vn_pc_t [HYPS-1:0] p_count_q;
  vn_pc_t [HYPS-1:0] p_ones_q;
  vn_pc_t            p_ref_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_hunt_q  <= 1'b0;
      p_lock_q  <= 1'b0;
      p_first_q <= 1'b0;
      p_end_q   <= 1'b0;
    end else if (clear_i) begin
      p_hunt_q  <= 1'b0;
      p_lock_q  <= 1'b0;
      p_first_q <= 1'b0;
      p_end_q   <= 1'b0;
    end else begin
      p_hunt_q  <= e_hunt_q;
      p_lock_q  <= e_lock_q;
      p_first_q <= e_first_q;
      p_end_q   <= e_end_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < HYPS; h++) begin
      p_count_q[h] <= popcount(e_mismatch_q[h]);
      p_ones_q[h]  <= popcount(e_stream_q[h] & e_checked_q);
    end
    p_ref_count_q <= popcount(e_ref_error_q);
  end

  // error pipeline: window and block sums
  vn_cnt_t [HYPS-1:0] window_err_q;
  vn_cnt_t [HYPS-1:0] window_sum;
  vn_cnt_t [HYPS-1:0] window_ones_q;
  vn_cnt_t [HYPS-1:0] window_ones_sum;
  vn_cnt_t            block_err_q;
  vn_cnt_t            block_sum;
  vn_cnt_t [HYPS-1:0] final_q;
  vn_cnt_t [HYPS-1:0] final_ones_q;
  vn_cnt_t            block_final_q;
  logic               final_hunt_q;
  logic               final_lock_q;

  always_comb begin
    for (int h = 0; h < HYPS; h++) begin
      window_sum[h]      = (p_first_q ? '0 : window_err_q[h]) + vn_cnt_t'(p_count_q[h]);
      window_ones_sum[h] = (p_first_q ? '0 : window_ones_q[h]) + vn_cnt_t'(p_ones_q[h]);
    end
    block_sum = (p_first_q ? '0 : block_err_q) + vn_cnt_t'(p_ref_count_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_err_q  <= '0;
      window_ones_q <= '0;
      block_err_q   <= '0;
      final_q       <= '0;
      final_ones_q  <= '0;
      block_final_q <= '0;
      final_hunt_q  <= 1'b0;
      final_lock_q  <= 1'b0;
    end else if (clear_i) begin
      window_err_q  <= '0;
      window_ones_q <= '0;
      block_err_q   <= '0;
      final_q       <= '0;
      final_ones_q  <= '0;
      block_final_q <= '0;
      final_hunt_q  <= 1'b0;
      final_lock_q  <= 1'b0;
    end else begin
      final_hunt_q <= p_hunt_q && p_end_q;
      final_lock_q <= p_lock_q && p_end_q;
      if (p_hunt_q) begin
        for (int h = 0; h < HYPS; h++) begin
          window_err_q[h]  <= window_sum[h];
          window_ones_q[h] <= window_ones_sum[h];
        end
        if (p_end_q) begin
          for (int h = 0; h < HYPS; h++) begin
            final_q[h]      <= window_sum[h];
            final_ones_q[h] <= window_ones_sum[h];
          end
        end
      end
      if (p_lock_q) begin
        block_err_q <= block_sum;
        if (p_end_q) begin
          block_final_q <= block_sum;
        end
      end
    end
  end

  // decisions, the lowest passing hypothesis wins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_pass_q <= 1'b0;
      select_q   <= '0;
      loss_q     <= 1'b0;
    end else if (clear_i) begin
      any_pass_q <= 1'b0;
      select_q   <= '0;
      loss_q     <= 1'b0;
    end else begin
      if (final_hunt_q) begin
        any_pass_q <= 1'b0;
        select_q   <= '0;
        for (int h = HYPS - 1; h >= 0; h--) begin
          if (final_q[h] <= vn_cnt_t'(ERR_LIMIT) && final_ones_q[h] >= vn_cnt_t'(ONES_MIN)) begin
            any_pass_q <= 1'b1;
            select_q   <= 4'(h);
          end
        end
      end
      if (final_lock_q) begin
        loss_q <= block_final_q > vn_cnt_t'(ERR_LIMIT);
      end
    end
  end

  // counters
  logic [CNT_W-1:0] bits_q;
  logic [CNT_W-1:0] errors_q;
  logic [CNT_W-1:0] attempts_q;
  logic [CNT_W-1:0] losses_q;
  logic [CNT_W-1:0] slips_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q     <= '0;
      errors_q   <= '0;
      attempts_q <= '0;
      losses_q   <= '0;
      slips_q    <= '0;
    end else if (clear_i) begin
      bits_q     <= '0;
      errors_q   <= '0;
      attempts_q <= '0;
      losses_q   <= '0;
      slips_q    <= '0;
    end else begin
      if (e_lock_q) begin
        bits_q <= add_sat(bits_q, CNT_W'(e_nbits_q));
      end
      if (p_lock_q) begin
        errors_q <= add_sat(errors_q, CNT_W'(p_ref_count_q));
      end
      if (e_hunt_q && e_end_q) begin
        attempts_q <= add_sat(attempts_q, CNT_W'(1));
      end
      if (e_loss_q) begin
        losses_q <= add_sat(losses_q, CNT_W'(1));
      end
      slips_q <= add_sat(slips_q, CNT_W'(e_slips_q));
    end
  end

  assign stat_o.lock          = lock_q;
  assign stat_o.hypothesis    = hyp_q;
  assign stat_o.bits          = bits_q;
  assign stat_o.errors        = errors_q;
  assign stat_o.sync_attempts = attempts_q;
  assign stat_o.lock_losses   = losses_q;
  assign stat_o.slips         = slips_q;

  `VN_ASSERT_KNOWN(lock_known_a, lock_o)
  `VN_ASSERT(nbits_range_a, c_data_q |-> c_nbits_q <= 5'(BITS))
  `VN_ASSERT(one_decision_a, pend_q && c_data_q && !c_sor_q |-> !count_end || apply)
  `VN_ASSERT(decision_ready_a, apply |-> !final_hunt_q && !final_lock_q && !p_end_q && !e_end_q)
  `VN_ASSERT(lock_errors_a, apply_lock |-> final_q[select_q] <= vn_cnt_t'(ERR_LIMIT))
  `VN_ASSERT(lock_ones_a, apply_lock |-> final_ones_q[select_q] >= vn_cnt_t'(ONES_MIN))
  `VN_ASSERT(lock_seed_a, apply_lock |-> hist[select_q] != '0)
  `VN_COVER(lock_c, apply_lock)
  `VN_COVER(loss_c, apply_loss)
  `VN_COVER(
      few_ones_c,
      final_hunt_q && final_q[0] <= vn_cnt_t'(ERR_LIMIT) && final_ones_q[0] < vn_cnt_t'(ONES_MIN))
  `VN_COVER(zero_seed_c, apply && !lock_q && any_pass_q && !seed_nonzero_q[select_q])

endmodule
