`include "vn_assert.svh"

module vn_adapt_short_err
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
(
    input logic        clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic        clear_i,
    input vn_mod_e     modulation_i,

    // butterfly output, and the data vector's index and contribution
    // verilator lint_off UNUSEDSIGNAL
    input vn_vec_ceq_t       bfly_vec_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic              vec_valid_i,
    input logic [VIDX_W-1:0] vec_idx_i,
    input logic              vec_contrib_i,

    // mode in use from the sequencer, one clock after vec_valid_i
    input vn_adapt_mode_e mode_i,

    // error of that vector, LATENCY clocks after vec_valid_i
    output logic                       err_valid_o,
    output logic         [VIDX_W-1:0]  err_vidx_o,
    output vn_cerr_t     [NUM_POL-1:0] err_o
);

  localparam int unsigned LATENCY = 7;
  localparam int unsigned SQ_W = ADAPT_SQ_W;
  localparam int unsigned RING_W = ADAPT_RING_W;
  localparam int unsigned GAIN_W = ADAPT_GAIN_W;
  localparam int unsigned PROD_W = EQ_W + GAIN_W;


  typedef logic signed [GAIN_W-1:0] gain_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  function automatic logic [RING_W-1:0] target(vn_mod_e modulation, vn_adapt_mode_e mode,
                                               logic [SQ_W-1:0] energy);
    return (mode == ADAPT_RDE) ? adapt_ring(modulation, energy) : adapt_cma_radius(modulation);
  endfunction

  function automatic logic signed [ERR_W-1:0] round_err(prod_t value);
    logic signed [PROD_W:0] sum;
    sum = (PROD_W + 1)'(value) + (PROD_W + 1)'(8192) - (PROD_W + 1)'(value < 0);
    return ERR_W'(sum >>> 14);
  endfunction

  // valid and sideband alignment
  logic [LATENCY-1:0]             valid_q;
  logic [LATENCY-1:0][VIDX_W-1:0] vidx_q;
  logic [LATENCY-3:0]             contrib_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else if (clear_i) valid_q <= '0;
    else valid_q <= {valid_q[LATENCY-2:0], vec_valid_i};
  end

  always_ff @(posedge clk_i) begin
    vidx_q    <= {vidx_q[LATENCY-2:0], vec_idx_i};
    contrib_q <= {contrib_q[LATENCY-4:0], vec_contrib_i};
  end

  // 1: used slot
  vn_ceq_t [NUM_POL-1:0] y1_q;
  vn_mod_e               modulation1_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) y1_q[p] <= bfly_vec_i.sym[p][vec_idx_i[1:0]];
    modulation1_q <= modulation_i;
  end

  // 2: squares
  vn_ceq_t        [NUM_POL-1:0]           y2_q;
  logic           [NUM_POL-1:0][SQ_W-1:0] sq_re2_q;
  logic           [NUM_POL-1:0][SQ_W-1:0] sq_im2_q;
  vn_mod_e                                modulation2_q;
  vn_adapt_mode_e                         mode2_q;

  always_ff @(posedge clk_i) begin
    y2_q          <= y1_q;
    modulation2_q <= modulation1_q;
    mode2_q       <= mode_i;
    for (int p = 0; p < NUM_POL; p++) begin
      sq_re2_q[p] <= SQ_W'(y1_q[p].re * y1_q[p].re);
      sq_im2_q[p] <= SQ_W'(y1_q[p].im * y1_q[p].im);
    end
  end

  // 3: energy
  vn_ceq_t        [NUM_POL-1:0]           y3_q;
  logic           [NUM_POL-1:0][SQ_W-1:0] energy3_q;
  vn_mod_e                                modulation3_q;
  vn_adapt_mode_e                         mode3_q;

  always_ff @(posedge clk_i) begin
    y3_q          <= y2_q;
    modulation3_q <= modulation2_q;
    mode3_q       <= mode2_q;
    for (int p = 0; p < NUM_POL; p++) energy3_q[p] <= sq_re2_q[p] + sq_im2_q[p];
  end

  // 4: target energy
  vn_ceq_t        [NUM_POL-1:0]             y4_q;
  logic           [NUM_POL-1:0][  SQ_W-1:0] energy4_q;
  logic           [NUM_POL-1:0][RING_W-1:0] target4_q;
  vn_adapt_mode_e                           mode4_q;

  always_ff @(posedge clk_i) begin
    y4_q      <= y3_q;
    energy4_q <= energy3_q;
    mode4_q   <= mode3_q;
    for (int p = 0; p < NUM_POL; p++) begin
      target4_q[p] <= target(modulation3_q, mode3_q, energy3_q[p]);
    end
  end

  // 5: energy error
  vn_ceq_t        [NUM_POL-1:0] y5_q;
  gain_t          [NUM_POL-1:0] gain5_q;
  vn_adapt_mode_e               mode5_q;

  always_ff @(posedge clk_i) begin
    y5_q    <= y4_q;
    mode5_q <= mode4_q;
    for (int p = 0; p < NUM_POL; p++) gain5_q[p] <= adapt_energy_gain(target4_q[p], energy4_q[p]);
  end

  // 6: products, zero for a frozen mode or a slot that does not contribute
  prod_t [NUM_POL-1:0] re6_q;
  prod_t [NUM_POL-1:0] im6_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      if (!contrib_q[4] || mode5_q == ADAPT_FROZEN) begin
        re6_q[p] <= '0;
        im6_q[p] <= '0;
      end else begin
        re6_q[p] <= prod_t'(y5_q[p].re * gain5_q[p]);
        im6_q[p] <= prod_t'(y5_q[p].im * gain5_q[p]);
      end
    end
  end

  // 7: rounding, which never saturates a modulus error
  vn_cerr_t [NUM_POL-1:0] err7_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      err7_q[p].re <= round_err(re6_q[p]);
      err7_q[p].im <= round_err(im6_q[p]);
    end
  end

  assign err_valid_o = valid_q[LATENCY-1];
  assign err_vidx_o  = vidx_q[LATENCY-1];
  assign err_o       = err7_q;

  `VN_ASSERT_KNOWN(short_err_valid_known, err_valid_o)
  `VN_ASSERT(short_err_mode_known, valid_q[0] |-> !$isunknown(mode_i))

endmodule
