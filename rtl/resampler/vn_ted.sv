`include "vn_assert.svh"

module vn_ted
  import vn_eq_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    input vn_vec_rs_t vec_i,

    output vn_rs_tones_t tones_o,
    output logic         used_o
);

  localparam int unsigned HISTORY = 3;
  localparam int unsigned WINDOW = VEC_SAMPLES + HISTORY;
  localparam int unsigned EDGES = VEC_SAMPLES + 1;
  localparam int unsigned EDGE_W = RS_SAMP_W + 1;
  localparam int unsigned PROD_W = 2 * EDGE_W - 1;
  localparam int unsigned GROUP_W = PROD_W + 2;
  localparam int unsigned SUM_W = TONE_W + 1;
  localparam int unsigned DIAGONAL = NUM_TRIB;
  localparam int unsigned CROSS = TONE_ENTRIES - DIAGONAL;

  typedef logic signed [EDGE_W-1:0] edge_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [GROUP_W-1:0] group_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  typedef struct packed {
    logic valid;
    logic used;
    logic sor;
    logic eor;
    logic commit;
  } tag_t;

  // tributary pair of each entry, in the order of the tone port
  function automatic int unsigned first_of(int unsigned entry);
    case (entry)
      0, 4, 5, 6: return 0;
      1, 7, 8: return 1;
      2, 9: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic int unsigned second_of(int unsigned entry);
    case (entry)
      0: return 0;
      1, 4: return 1;
      2, 5, 7: return 2;
      default: return 3;
    endcase
  endfunction

  // input vector and history
  logic used;
  vn_rs_samp_t [NUM_TRIB-1:0][HISTORY-1:0] history_q;
  vn_rs_samp_t [NUM_TRIB-1:0][WINDOW-1:0] window;

  assign used = vec_i.valid && !vec_i.side.flush && !vec_i.side.eor;

  always_comb begin
    for (int k = 0; k < NUM_TRIB; k++) begin
      for (int i = 0; i < HISTORY; i++) begin
        window[k][i] = vec_i.side.sor ? '0 : history_q[k][i];
      end
      for (int s = 0; s < VEC_SAMPLES; s++) begin
        window[k][HISTORY+s] = vec_i.samp[k][s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (clear_i) begin
      history_q <= '0;
    end else if (used) begin
      for (int k = 0; k < NUM_TRIB; k++) begin
        for (int i = 0; i < HISTORY; i++) begin
          history_q[k][i] <= window[k][VEC_SAMPLES+i];
        end
      end
    end
  end

  // band-edge differences a(j) = x(j) - x(j-2) for j = 8n-1 to 8n+7, and their negatives
  tag_t tag_edge_q;
  edge_t [NUM_TRIB-1:0][EDGES-1:0] edge_q, edge_neg_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NUM_TRIB; k++) begin
      for (int m = 0; m < EDGES; m++) begin
        edge_q[k][m] <= EDGE_W'(window[k][m+2]) - EDGE_W'(window[k][m]);
        edge_neg_q[k][m] <= EDGE_W'(window[k][m]) - EDGE_W'(window[k][m+2]);
      end
    end
  end

  // products with the demodulating sign taken from the negated operand
  // The real part telescopes to 2 * sum of (-1)**s * P(s) for s = 0 to 6, minus P(7) and P(-1),
  // with P(s) = a_k(8n+s) * a_l(8n+s), so it needs nine products instead of sixteen.
  tag_t tag_prod_q;
  prod_t [TONE_ENTRIES-1:0][EDGES-1:0] re_prod_q;
  prod_t [TONE_ENTRIES-1:0][VEC_SAMPLES-1:0] im_prod_q;
  prod_t [CROSS-1:0][VEC_SAMPLES-1:0] im_swap_q;

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < TONE_ENTRIES; e++) begin
      int unsigned k, l;
      k = first_of(e);
      l = second_of(e);
      for (int m = 0; m < EDGES; m++) begin
        if (m == 0 || m == EDGES - 1 || m % 2 == 0) begin
          re_prod_q[e][m] <= PROD_W'(edge_q[k][m] * edge_neg_q[l][m]);
        end else begin
          re_prod_q[e][m] <= PROD_W'(edge_q[k][m] * edge_q[l][m]);
        end
      end
      for (int s = 0; s < VEC_SAMPLES; s++) begin
        if (s % 2 == 1) begin
          im_prod_q[e][s] <= PROD_W'(edge_q[k][s+1] * edge_neg_q[l][s]);
        end else begin
          im_prod_q[e][s] <= PROD_W'(edge_q[k][s+1] * edge_q[l][s]);
        end
        if (e >= DIAGONAL) begin
          if (s % 2 == 1) begin
            im_swap_q[e-DIAGONAL][s] <= PROD_W'(edge_q[k][s] * edge_neg_q[l][s+1]);
          end else begin
            im_swap_q[e-DIAGONAL][s] <= PROD_W'(edge_q[k][s] * edge_q[l][s+1]);
          end
        end
      end
    end
  end

  // group sums
  tag_t tag_group_q;
  group_t [TONE_ENTRIES-1:0][2:0] re_group_q;
  group_t [TONE_ENTRIES-1:0][3:0] im_group_q;
  group_t [TONE_ENTRIES-1:0][2:0] re_group_d;
  group_t [TONE_ENTRIES-1:0][3:0] im_group_d;

  for (genvar e = 0; e < TONE_ENTRIES; e++) begin : g_group
    vn_rs_sum #(
        .N    (4),
        .WIDTH(GROUP_W)
    ) u_re_low (
        .term_i({
          GROUP_W'(re_prod_q[e][4]),
          GROUP_W'(re_prod_q[e][3]),
          GROUP_W'(re_prod_q[e][2]),
          GROUP_W'(re_prod_q[e][1])
        }),
        .sum_o(re_group_d[e][0])
    );

    vn_rs_sum #(
        .N    (3),
        .WIDTH(GROUP_W)
    ) u_re_high (
        .term_i({GROUP_W'(re_prod_q[e][7]), GROUP_W'(re_prod_q[e][6]), GROUP_W'(re_prod_q[e][5])}),
        .sum_o (re_group_d[e][1])
    );

    vn_rs_sum #(
        .N    (2),
        .WIDTH(GROUP_W)
    ) u_re_ends (
        .term_i({GROUP_W'(re_prod_q[e][EDGES-1]), GROUP_W'(re_prod_q[e][0])}),
        .sum_o (re_group_d[e][2])
    );

    // a diagonal entry has equal swapped products, so it sums one set and doubles it later
    for (genvar g = 0; g < 4; g++) begin : g_im
      if (e < DIAGONAL && g >= 2) begin : g_unused
        assign im_group_d[e][g] = '0;
      end else if (e < DIAGONAL || g < 2) begin : g_direct
        vn_rs_sum #(
            .N    (4),
            .WIDTH(GROUP_W)
        ) u_im (
            .term_i({
              GROUP_W'(im_prod_q[e][4*(g%2)+3]),
              GROUP_W'(im_prod_q[e][4*(g%2)+2]),
              GROUP_W'(im_prod_q[e][4*(g%2)+1]),
              GROUP_W'(im_prod_q[e][4*(g%2)])
            }),
            .sum_o(im_group_d[e][g])
        );
      end else begin : g_swap
        vn_rs_sum #(
            .N    (4),
            .WIDTH(GROUP_W)
        ) u_im (
            .term_i({
              GROUP_W'(im_swap_q[e-DIAGONAL][4*(g%2)+3]),
              GROUP_W'(im_swap_q[e-DIAGONAL][4*(g%2)+2]),
              GROUP_W'(im_swap_q[e-DIAGONAL][4*(g%2)+1]),
              GROUP_W'(im_swap_q[e-DIAGONAL][4*(g%2)])
            }),
            .sum_o(im_group_d[e][g])
        );
      end
    end
  end

  always_ff @(posedge clk_i) begin
    re_group_q <= re_group_d;
    im_group_q <= im_group_d;
  end

  // tones
  sum_t [TONE_ENTRIES-1:0] re_sum_d, im_sum_d;
  vn_tone_part_t [TONE_ENTRIES-1:0][1:0] tone_q;

  for (genvar e = 0; e < TONE_ENTRIES; e++) begin : g_tone
    vn_rs_sum #(
        .N    (3),
        .WIDTH(SUM_W)
    ) u_re (
        .term_i({
          SUM_W'(re_group_q[e][2]), SUM_W'(re_group_q[e][1]) <<< 1, SUM_W'(re_group_q[e][0]) <<< 1
        }),
        .sum_o(re_sum_d[e])
    );

    if (e < DIAGONAL) begin : g_diagonal
      vn_rs_sum #(
          .N    (2),
          .WIDTH(SUM_W)
      ) u_im (
          .term_i({SUM_W'(im_group_q[e][1]) <<< 1, SUM_W'(im_group_q[e][0]) <<< 1}),
          .sum_o (im_sum_d[e])
      );
    end else begin : g_cross
      vn_rs_sum #(
          .N    (4),
          .WIDTH(SUM_W)
      ) u_im (
          .term_i({
            SUM_W'(im_group_q[e][3]),
            SUM_W'(im_group_q[e][2]),
            SUM_W'(im_group_q[e][1]),
            SUM_W'(im_group_q[e][0])
          }),
          .sum_o(im_sum_d[e])
      );
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < TONE_ENTRIES; e++) begin
      tone_q[e][0] <= TONE_W'(re_sum_d[e]);
      tone_q[e][1] <= TONE_W'(im_sum_d[e]);
    end
  end

  // tags
  tag_t tag_tone_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_edge_q  <= '0;
      tag_prod_q  <= '0;
      tag_group_q <= '0;
      tag_tone_q  <= '0;
    end else if (clear_i) begin
      tag_edge_q  <= '0;
      tag_prod_q  <= '0;
      tag_group_q <= '0;
      tag_tone_q  <= '0;
    end else begin
      tag_edge_q <= '{
          valid: vec_i.valid && !vec_i.side.flush,
          used: used,
          sor: vec_i.side.sor,
          eor: vec_i.side.eor,
          commit: vec_i.side.commit
      };
      tag_prod_q <= tag_edge_q;
      tag_group_q <= tag_prod_q;
      tag_tone_q <= tag_group_q;
    end
  end

  assign tones_o.valid  = tag_tone_q.valid;
  assign tones_o.sor    = tag_tone_q.sor;
  assign tones_o.eor    = tag_tone_q.eor;
  assign tones_o.commit = tag_tone_q.commit;
  assign tones_o.entry  = tone_q;
  assign used_o         = tag_tone_q.used;

  for (genvar e = 0; e < TONE_ENTRIES; e++) begin : g_range
    `VN_ASSERT(ted_tone_range,
               tag_group_q.valid |-> re_sum_d[e][SUM_W-1] == re_sum_d[e][TONE_W-1] &&
                                                   im_sum_d[e][SUM_W-1] == im_sum_d[e][TONE_W-1])
  end
  `VN_ASSERT_KNOWN(ted_valid_known, {tones_o.valid, used_o})
  `VN_ASSERT_KNOWN(ted_tone_known, tones_o.valid ? tones_o.entry : '0)
  `VN_ASSERT(ted_used_valid, used_o |-> tones_o.valid && !tones_o.eor)

endmodule
