`include "vn_assert.svh"

module vn_adapt_cal_image
  import vn_eq_pkg::*;
  import vn_adapt_cal_tab_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    // center taps one clock after a record start or initializing commit, which stops the rest
    input logic reset_i,
    input logic stop_i,

    // new table rows from the skews and flips, or new factors alone
    input logic                                  rows_i,
    input logic                                  nudge_i,
    input logic signed [NUM_POL-1:0][      15:0] phi_i,
    input logic        [NUM_POL-1:0]             flip_i,
    input logic signed [NUM_POL-1:0][COEF_W-1:0] cross_i,
    input logic signed [NUM_POL-1:0][COEF_W-1:0] gain_i,

    output logic         busy_o,
    output vn_mimo_acc_t image_o
);

  localparam int unsigned IDX_W = 8;
  localparam int unsigned LAM_W = 18;
  localparam int unsigned PROD_W = 2 * COEF_W;

  typedef logic signed [15:0] vn_fd_row_t[CAL_FD_TAPS];

  function automatic vn_mimo_acc_t center_image();
    vn_mimo_acc_t set;
    set = '0;
    for (int t = 0; t < NUM_TRIB; t++) begin
      set[t*NUM_TRIB+t][MIMO_CENTER] = vn_acc_t'(1) <<< (COEF_FRAC + COEF_ACC_W - COEF_W);
    end
    return set;
  endfunction

  localparam vn_mimo_acc_t CENTER_IMAGE = center_image();

  // steps: table index, table rows, products, image
  logic rows1_q;
  logic rows2_q;
  logic rows3_q;
  logic image1_q;
  logic image2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows1_q  <= 1'b0;
      rows2_q  <= 1'b0;
      rows3_q  <= 1'b0;
      image1_q <= 1'b0;
      image2_q <= 1'b0;
    end else if (clear_i || stop_i) begin
      rows1_q  <= 1'b0;
      rows2_q  <= 1'b0;
      rows3_q  <= 1'b0;
      image1_q <= 1'b0;
      image2_q <= 1'b0;
    end else begin
      rows1_q  <= rows_i;
      rows2_q  <= rows1_q;
      rows3_q  <= rows2_q;
      image1_q <= rows3_q || nudge_i;
      image2_q <= image1_q;
    end
  end

  assign busy_o = rows1_q || rows2_q || rows3_q || image1_q || image2_q;

  // table rows of the loaded skews
  logic       [NUM_POL-1:0][IDX_W-1:0] idx1_q;
  vn_fd_row_t                          fd_pos_q[NUM_POL];
  vn_fd_row_t                          fd_neg_q[NUM_POL];

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      logic signed [LAM_W-1:0] lam;
      logic [LAM_W-1:0] magnitude;
      logic [IDX_W-1:0] rounded;
      if (flip_i[p]) begin
        lam = $signed(phi_i[p]) > 0 ? LAM_W'($signed(phi_i[p])) - LAM_W'(65536) :
            LAM_W'($signed(phi_i[p])) + LAM_W'(65536);
      end else begin
        lam = LAM_W'($signed(phi_i[p]));
      end
      magnitude = lam[LAM_W-1] ? LAM_W'(-lam) : LAM_W'(lam);
      rounded = IDX_W'((magnitude + LAM_W'(512)) >> 10);
      idx1_q[p] <= lam[LAM_W-1] ? -IDX_W'(rounded) : IDX_W'(rounded);
    end
    if (rows2_q) begin
      for (int p = 0; p < NUM_POL; p++) begin
        fd_pos_q[p] <= CAL_FD[IDX_W'(CAL_FD_STEPS)+idx1_q[p]];
        fd_neg_q[p] <= CAL_FD[IDX_W'(CAL_FD_STEPS)-idx1_q[p]];
      end
    end else if (reset_i) begin
      for (int p = 0; p < NUM_POL; p++) begin
        fd_pos_q[p] <= CAL_FD[CAL_FD_STEPS];
        fd_neg_q[p] <= CAL_FD[CAL_FD_STEPS];
      end
    end
  end

  // image: the diagonal delays, q scaled by g and c times the deskewed i taken from q
  logic         [NUM_POL-1:0][CAL_FD_TAPS-1:0][PROD_W-1:0] gained_q;
  logic         [NUM_POL-1:0][CAL_FD_TAPS-1:0][PROD_W-1:0] crossed_q;
  vn_mimo_acc_t                                            image_d;
  vn_mimo_acc_t                                            image_q;

  function automatic vn_acc_t sat_times4(logic signed [PROD_W-1:0] value);
    logic signed [PROD_W+1:0] wide;
    wide = (PROD_W + 2)'(value) <<< 2;
    if (wide > (PROD_W + 2)'(32'sh7FFF_FFFF)) return 32'sh7FFF_FFFF;
    if (wide < -(PROD_W + 2)'(34'sh0_8000_0000)) return 32'sh8000_0000;
    return vn_acc_t'(wide);
  endfunction

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int k = 0; k < CAL_FD_TAPS; k++) begin
        gained_q[p][k]  <= PROD_W'(fd_neg_q[p][k] * $signed(gain_i[p]));
        crossed_q[p][k] <= PROD_W'(-(fd_pos_q[p][k] * $signed(cross_i[p])));
      end
    end
  end

  always_comb begin
    image_d = '0;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int k = 0; k < CAL_FD_TAPS; k++) begin
        image_d[(NUM_TRIB+1)*(2*p)][k]   = vn_acc_t'(fd_pos_q[p][k]) <<< (COEF_ACC_W - COEF_W);
        image_d[(NUM_TRIB+1)*(2*p+1)][k] = sat_times4($signed(gained_q[p][k]));
        image_d[NUM_TRIB*(2*p+1)+2*p][k] = sat_times4($signed(crossed_q[p][k]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      image_q <= CENTER_IMAGE;
    end else if (clear_i || reset_i) begin
      image_q <= CENTER_IMAGE;
    end else if (image2_q) begin
      image_q <= image_d;
    end
  end

  assign image_o = image_q;

  `VN_ASSERT(cal_index_in_table,
             rows2_q |-> $signed(idx1_q[0]) >= -8'sd64 && $signed(idx1_q[0]) <= 8'sd64 &&
             $signed(idx1_q[1]) >= -8'sd64 && $signed(idx1_q[1]) <= 8'sd64)

endmodule

