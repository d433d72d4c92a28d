`include "vn_assert.svh"

module vn_adapt_ctap
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
(
    input  logic                      clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                      clear_i,

    // vector accepted by the butterfly and its record index
    input  logic                      vec_valid_i,
    // only the block position is used
    // verilator lint_off UNUSEDSIGNAL
    input  logic [VIDX_W-1:0]         vec_idx_i,
    // verilator lint_on UNUSEDSIGNAL
    // only the center taps are read
    // verilator lint_off UNUSEDSIGNAL
    input  vn_bfly_acc_t              bfly_coef_i,
    // verilator lint_on UNUSEDSIGNAL

    // per block parity
    output vn_ctap_t [1:0]            ctap_o,
    output logic [1:0][DET_W-1:0]     det_mag_o
);

  localparam int unsigned PROD_W = 2 * COEF_W;
  localparam int unsigned DET_SUM_W = PROD_W + 2;
  localparam int unsigned DET_STAGES = 4;
  localparam logic [CTAP_BLOCK_LOG2-1:0] CAPTURE_POS = CTAP_BLOCK_LOG2'(2);

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [DET_SUM_W-1:0] det_sum_t;

  function automatic vn_coef_t round_coef(vn_acc_t value);
    vn_acc_t sum;
    vn_acc_t shifted;
    sum     = value + COEF_ACC_W'(32768) - COEF_ACC_W'(value < 0);
    shifted = sum >>> 16;
    // an add overflow can only come from the largest positive values
    if (value > 0 && sum < 0) return vn_coef_t'(16'h7fff);
    if (shifted > $signed(COEF_ACC_W'(32767))) return vn_coef_t'(16'h7fff);
    if (shifted < -$signed(COEF_ACC_W'(32768))) return vn_coef_t'(16'h8000);
    return vn_coef_t'(shifted);
  endfunction

  // capture strobe, delayed until coef_o shows the vector
  logic [COEF_O_LAT-1:0] capture_q;
  logic [COEF_O_LAT-1:0] slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= '0;
      slot_q    <= '0;
    end else if (clear_i) begin
      capture_q <= '0;
      slot_q    <= '0;
    end else begin
      capture_q <= {capture_q[COEF_O_LAT-2:0],
                    vec_valid_i && vec_idx_i[CTAP_BLOCK_LOG2-1:0] == CAPTURE_POS};
      slot_q    <= {slot_q[COEF_O_LAT-2:0], vec_idx_i[CTAP_BLOCK_LOG2]};
    end
  end

  // rounded center taps
  vn_ctap_t [1:0] ctap_q;
  logic           capture;
  logic           capture_slot;

  assign capture      = capture_q[COEF_O_LAT-1];
  assign capture_slot = slot_q[COEF_O_LAT-1];

  always_ff @(posedge clk_i) begin
    if (capture) begin
      for (int f = 0; f < BFLY_FILTERS; f++) begin
        ctap_q[capture_slot][f].re <= round_coef(bfly_coef_i[f][BFLY_CENTER].re);
        ctap_q[capture_slot][f].im <= round_coef(bfly_coef_i[f][BFLY_CENTER].im);
      end
    end
  end

  assign ctap_o = ctap_q;

  // determinant of the new capture
  logic [DET_STAGES-1:0] det_valid_q;
  logic [DET_STAGES-1:0] det_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      det_valid_q <= '0;
      det_slot_q  <= '0;
    end else if (clear_i) begin
      det_valid_q <= '0;
      det_slot_q  <= '0;
    end else begin
      det_valid_q <= {det_valid_q[DET_STAGES-2:0], capture};
      det_slot_q  <= {det_slot_q[DET_STAGES-2:0], capture_slot};
    end
  end

  vn_ctap_t ctap_new;
  assign ctap_new = ctap_q[det_slot_q[0]];

  // products
  prod_t [7:0] prod_q;

  always_ff @(posedge clk_i) begin
    prod_q[0] <= ctap_new[0].re * ctap_new[3].re;
    prod_q[1] <= ctap_new[0].im * ctap_new[3].im;
    prod_q[2] <= ctap_new[0].re * ctap_new[3].im;
    prod_q[3] <= ctap_new[0].im * ctap_new[3].re;
    prod_q[4] <= ctap_new[1].re * ctap_new[2].re;
    prod_q[5] <= ctap_new[1].im * ctap_new[2].im;
    prod_q[6] <= ctap_new[1].re * ctap_new[2].im;
    prod_q[7] <= ctap_new[1].im * ctap_new[2].re;
  end

  // complex determinant
  det_sum_t det_re_q, det_im_q;

  always_ff @(posedge clk_i) begin
    det_re_q <= (det_sum_t'(prod_q[0]) - det_sum_t'(prod_q[1]))
              - (det_sum_t'(prod_q[4]) - det_sum_t'(prod_q[5]));
    det_im_q <= (det_sum_t'(prod_q[2]) + det_sum_t'(prod_q[3]))
              - (det_sum_t'(prod_q[6]) + det_sum_t'(prod_q[7]));
  end

  // 16-bit value, 1.0 at 2**14
  function automatic vn_coef_t round_det(det_sum_t value);
    det_sum_t sum;
    det_sum_t shifted;
    sum     = value + DET_SUM_W'(8192) - DET_SUM_W'(value < 0);
    shifted = sum >>> 14;
    if (shifted > $signed(DET_SUM_W'(32767))) return vn_coef_t'(16'h7fff);
    if (shifted < -$signed(DET_SUM_W'(32768))) return vn_coef_t'(16'h8000);
    return vn_coef_t'(shifted);
  endfunction

  vn_coef_t det16_re_q, det16_im_q;

  always_ff @(posedge clk_i) begin
    det16_re_q <= round_det(det_re_q);
    det16_im_q <= round_det(det_im_q);
  end

  // magnitude measure
  logic [DET_W:0]        abs_re;
  logic [DET_W:0]        abs_im;
  logic [DET_W+1:0]      mag_sum;
  logic [1:0][DET_W-1:0] det_mag_q;

  assign abs_re  = det16_re_q[COEF_W-1] ? (DET_W + 1)'(-(DET_W + 1)'(det16_re_q)) :
                                          (DET_W + 1)'(det16_re_q);
  assign abs_im  = det16_im_q[COEF_W-1] ? (DET_W + 1)'(-(DET_W + 1)'(det16_im_q)) :
                                          (DET_W + 1)'(det16_im_q);
  assign mag_sum = (DET_W + 2)'(abs_re) + (DET_W + 2)'(abs_im);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      det_mag_q <= '0;
    end else if (clear_i) begin
      det_mag_q <= '0;
    end else if (det_valid_q[DET_STAGES-1]) begin
      det_mag_q[det_slot_q[DET_STAGES-1]] <= (mag_sum > (DET_W + 2)'(16'hffff)) ? 16'hffff :
                                                                              DET_W'(mag_sum);
    end
  end

  assign det_mag_o = det_mag_q;

  `VN_ASSERT_KNOWN(ctap_capture_known, capture)
  `VN_ASSERT(ctap_det_slot_stable, det_valid_q[0] |-> !capture)
  `VN_COVER(ctap_capture_c, capture)

endmodule
