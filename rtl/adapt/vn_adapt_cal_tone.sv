`include "vn_assert.svh"

module vn_adapt_cal_tone
  import vn_eq_pkg::*;
#(
    parameter int unsigned S_W = 37,
    parameter int unsigned Q_W = 35
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    // entry of stage 0 and any record start or initializing commit
    input logic       enter_i,
    input logic       init_i,
    input logic [3:0] tone_log2_i,
    input logic [3:0] tone_blocks_i,

    // mimo input data vector and its tones
    input logic         data_i,
    // only the samples are read
    // verilator lint_off UNUSEDSIGNAL
    input vn_vec_rs_t   vec_i,
    input vn_rs_tones_t tones_i,
    // verilator lint_on UNUSEDSIGNAL

    // last vector of the tone run
    output logic run_end_o,

    // sums over the blocks, valid from the clock after done_o
    output logic                                 done_o,
    output logic signed [NUM_POL-1:0][1:0][S_W-1:0] s_o,
    output logic        [NUM_POL-1:0][Q_W-1:0]      q_o
);

  localparam int unsigned TONE_LAG = 4;
  localparam int unsigned RUN_COUNT_W = 13;
  localparam int unsigned SQ_W = 2 * RS_SAMP_W;
  localparam int unsigned POW_VEC_W = SQ_W + 3;
  // longest tone block, cal_tone_log2 at its maximum
  localparam int unsigned TONE_LOG2_MAX = 12;
  localparam int unsigned BLOCK_SUM_W = TONE_W + TONE_LOG2_MAX;
  localparam int unsigned POS_W = $clog2(BLOCK_SUM_W);
  localparam int unsigned NORM_W = 16;
  localparam int unsigned PROD_W = 2 * NORM_W;

  typedef logic signed [BLOCK_SUM_W-1:0] vn_block_sum_t;
  typedef logic signed [NORM_W-1:0] vn_norm_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic first_block;
    logic final_block;
  } vn_tone_tag_t;

  // tone blocks from the entry vector
  logic                           run_q;
  logic         [RUN_COUNT_W-1:0] count_q;
  logic         [            3:0] block_q;
  logic                           run;
  logic         [RUN_COUNT_W-1:0] count;
  logic         [            3:0] block;
  logic         [RUN_COUNT_W-1:0] last;
  vn_tone_tag_t                   tag;

  assign run   = enter_i || (run_q && !init_i);
  assign count = enter_i ? '0 : count_q;
  assign block = enter_i ? '0 : block_q;
  assign last  = (RUN_COUNT_W'(1) << tone_log2_i) - 1'b1;

  always_comb begin
    tag.valid       = data_i && run;
    tag.first       = count == '0;
    tag.last        = count == last;
    tag.first_block = block == '0;
    tag.final_block = tag.last && block == tone_blocks_i - 1'b1;
  end

  assign run_end_o = data_i && run && tag.final_block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      count_q <= '0;
      block_q <= '0;
    end else if (clear_i) begin
      run_q   <= 1'b0;
      count_q <= '0;
      block_q <= '0;
    end else if (data_i && run) begin
      count_q <= tag.last ? '0 : count + 1'b1;
      block_q <= tag.last ? block + 1'b1 : block;
      run_q   <= !tag.final_block;
    end else if (init_i) begin
      run_q <= 1'b0;
    end
  end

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
        square1_q[k][s] <= SQ_W'($signed(vec_i.samp[k][s]) * $signed(vec_i.samp[k][s]));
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
    else if (init_i) tag_q <= {{(TONE_LAG - 1) {vn_tone_tag_t'(0)}}, tag};
    else tag_q <= {tag_q[TONE_LAG-2:0], tag};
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
      vn_block_sum_t       magnitude;
      logic [POS_W-1:0]    top;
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
  logic                                  block_done3_q;
  logic                                  first3_q;
  logic                                  final3_q;
  logic [NUM_POL-1:0][3:0][PROD_W-1:0]   prod3_q;
  logic [NUM_POL-1:0][PROD_W-1:0]        power3_prod_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      prod3_q[p][0]    <= PROD_W'($signed(norm2_q[p][0]) * $signed(norm2_q[p][2]));
      prod3_q[p][1]    <= PROD_W'($signed(norm2_q[p][1]) * $signed(norm2_q[p][3]));
      prod3_q[p][2]    <= PROD_W'($signed(norm2_q[p][1]) * $signed(norm2_q[p][2]));
      prod3_q[p][3]    <= PROD_W'($signed(norm2_q[p][0]) * $signed(norm2_q[p][3]));
      power3_prod_q[p] <= PROD_W'($signed(norm2_q[p][4]) * $signed(norm2_q[p][5]));
    end
    first3_q <= first2_q;
    final3_q <= final2_q;
  end

  // sums over the blocks
  logic signed [NUM_POL-1:0][1:0][S_W-1:0] s_q;
  logic        [NUM_POL-1:0][Q_W-1:0]      q_q;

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
      block_done_q  <= 1'b0;
      block_done1_q <= 1'b0;
      block_done2_q <= 1'b0;
      block_done3_q <= 1'b0;
      done_o        <= 1'b0;
    end else if (clear_i || init_i) begin
      block_done_q  <= 1'b0;
      block_done1_q <= 1'b0;
      block_done2_q <= 1'b0;
      block_done3_q <= 1'b0;
      done_o        <= 1'b0;
    end else begin
      block_done_q  <= tag4.valid && tag4.last;
      block_done1_q <= block_done_q;
      block_done2_q <= block_done1_q;
      block_done3_q <= block_done2_q;
      done_o        <= block_done3_q && final3_q;
    end
  end

  assign s_o = s_q;
  assign q_o = q_q;

  if (POW_VEC_W + TONE_LOG2_MAX >= BLOCK_SUM_W) begin : g_power_sum_check
    $error("vn_adapt_cal_tone: the power sum of the longest tone block exceeds the sum width");
  end

  `VN_ASSERT(cal_tones_aligned, tag4.valid |-> tones_i.valid)

endmodule
