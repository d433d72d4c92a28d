`include "vn_assert.svh"

module vn_adapt_grad_drain
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
#(
    parameter int unsigned WORDS  = 248,
    parameter int unsigned CHUNKS = 8,
    parameter int unsigned SUM_W  = 38
) (
    input  logic                             clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                             clear_i,
    input  logic                             step_load_i,
    input  logic    [SHIFT_W-1:0]            step_i,
    input  logic                             load_i,
    input  logic    [  WORDS-1:0][SUM_W-1:0] sum_i,
    input  logic                             scan_i,
    output vn_acc_t [  WORDS-1:0]            inc_o
);

  localparam int unsigned LANES = WORDS / CHUNKS;

  // hold and scan out one chunk a clock, lowest words first
  logic    [WORDS-1:0][SUM_W-1:0] hold_q;
  logic    [LANES-1:0][SUM_W-1:0] chunk;
  logic                           scaled_valid;
  vn_acc_t [LANES-1:0]            scaled;
  vn_acc_t [WORDS-1:0]            inc_q;

  assign chunk = hold_q[LANES-1:0];

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      hold_q <= sum_i;
    end else if (scan_i) begin
      hold_q <= {{(LANES * SUM_W) {1'b0}}, hold_q[WORDS-1:LANES]};
    end
  end

  vn_adapt_grad_scale #(
      .LANES  (LANES),
      .IN_W   (SUM_W),
      .SHIFT_W(SHIFT_W)
  ) u_scale (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .step_load_i(step_load_i),
      .step_i     (step_i),
      .valid_i    (scan_i),
      .value_i    (chunk),
      .valid_o    (scaled_valid),
      .value_o    (scaled)
  );

  // shift the scaled chunks in, the last one lands at the top
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= '0;
    end else if (scaled_valid) begin
      inc_q <= {scaled, inc_q[WORDS-1:LANES]};
    end
  end

  assign inc_o = inc_q;

  if (WORDS % CHUNKS != 0) begin : g_chunk_check
    $error("vn_adapt_grad_drain: CHUNKS must divide the word count");
  end

  // a new hold may replace the register while its last chunk is read
`ifndef SYNTHESIS
  logic [$clog2(CHUNKS+1)-1:0] scans_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) scans_q <= '0;
    else if (load_i) scans_q <= '0;
    else if (scan_i) scans_q <= scans_q + 1'b1;
  end

  `VN_ASSERT(scan_after_load_a, load_i |-> !scan_i || scans_q == ($clog2(CHUNKS+1))'(CHUNKS - 1))
  `VN_ASSERT(scan_bound_a, scans_q <= ($clog2(CHUNKS+1))'(CHUNKS))
`endif
  `VN_ASSERT_KNOWN(load_known_a, load_i)
  `VN_ASSERT_KNOWN(scan_known_a, scan_i)

endmodule
