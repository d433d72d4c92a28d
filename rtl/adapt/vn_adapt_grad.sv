`include "vn_assert.svh"

module vn_adapt_grad
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
(
    input  logic                       clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                       clear_i,
    input  vn_vec_rs_t                 rs_vec_i,
    input  vn_vec_mimo_t               mimo_vec_i,
    input  logic                       err_valid_i,
    input  logic         [ VIDX_W-1:0] err_vidx_i,
    input  logic                       err_first_i,
    input  vn_cerr_t     [NUM_POL-1:0] err_i,
    input  vn_ctap_t                   ctap_i,
    input  logic                       int_end_i,
    input  logic                       upd_i,
    input  logic         [SHIFT_W-1:0] bfly_shift_i,
    input  logic         [SHIFT_W-1:0] mimo_shift_i,
    output logic                       inc_valid_o,
    output vn_mimo_acc_t               mimo_inc_o,
    output vn_bfly_acc_t               bfly_inc_o
);

  localparam int unsigned CHUNKS = 8;
  localparam int unsigned CHUNK_W = $clog2(CHUNKS);
  localparam int unsigned BFLY_DEPTH = 128;
  localparam int unsigned MIMO_DEPTH = 128;

  // error register
  logic                   valid1_q;
  logic                   first1_q;
  logic                   end1_q;
  logic                   upd1_q;
  logic     [ VIDX_W-1:0] vidx1_q;
  vn_cerr_t [NUM_POL-1:0] err1_q;
  vn_ctap_t               ctap1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      first1_q <= 1'b0;
      end1_q   <= 1'b0;
      upd1_q   <= 1'b0;
    end else if (clear_i) begin
      valid1_q <= 1'b0;
      first1_q <= 1'b0;
      end1_q   <= 1'b0;
      upd1_q   <= 1'b0;
    end else begin
      valid1_q <= err_valid_i;
      first1_q <= err_valid_i && err_first_i;
      end1_q   <= err_valid_i && int_end_i;
      upd1_q   <= err_valid_i && int_end_i && upd_i;
    end
  end

  always_ff @(posedge clk_i) begin
    vidx1_q <= err_vidx_i;
    err1_q  <= err_i;
    ctap1_q <= ctap_i;
  end

  // step shifts, taken by the engines at the end of an interval that makes an update
  logic step_load;

  assign step_load = err_valid_i && int_end_i && upd_i;

  // engines
  logic held;
  logic held_bfly;
  logic scan_q;

  vn_adapt_grad_bfly #(
      .CHUNKS    (CHUNKS),
      .DEPTH     (BFLY_DEPTH),
      .READ_AHEAD(1'b0)
  ) u_bfly (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .vec_i       (mimo_vec_i),
      .read_i      (err_valid_i),
      .read_vidx_i (err_vidx_i),
      .read_first_i(err_first_i),
      .read_next_i ('0),
      .valid_i     (valid1_q),
      .first_i     (first1_q),
      .end_i       (end1_q),
      .upd_i       (upd1_q),
      .err_i       (err1_q),
      .step_load_i (step_load),
      .step_i      (bfly_shift_i),
      .scan_i      (scan_q),
      .held_o      (held_bfly),
      .inc_o       (bfly_inc_o)
  );

  vn_adapt_grad_mimo #(
      .CHUNKS(CHUNKS),
      .DEPTH (MIMO_DEPTH)
  ) u_mimo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .vec_i      (rs_vec_i),
      .valid_i    (valid1_q),
      .vidx_i     (vidx1_q),
      .first_i    (first1_q),
      .end_i      (end1_q),
      .upd_i      (upd1_q),
      .err_i      (err1_q),
      .ctap_i     (ctap1_q),
      .held_o     (held),
      .step_load_i(step_load),
      .step_i     (mimo_shift_i),
      .scan_i     (scan_q),
      .inc_o      (mimo_inc_o)
  );

  // chunk scan once both sums are held, then the strobe after the last chunk lands
  logic [CHUNK_W-1:0] chunk_q;
  logic               last_q;
  logic               inc_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q      <= 1'b0;
      chunk_q     <= '0;
      last_q      <= 1'b0;
      inc_valid_q <= 1'b0;
    end else if (clear_i) begin
      scan_q      <= 1'b0;
      chunk_q     <= '0;
      last_q      <= 1'b0;
      inc_valid_q <= 1'b0;
    end else begin
      if (held) begin
        scan_q  <= 1'b1;
        chunk_q <= '0;
      end else if (scan_q) begin
        scan_q  <= chunk_q != CHUNK_W'(CHUNKS - 1);
        chunk_q <= chunk_q + 1'b1;
      end
      last_q      <= scan_q && chunk_q == CHUNK_W'(CHUNKS - 1);
      inc_valid_q <= last_q;
    end
  end

  assign inc_valid_o = inc_valid_q;

  `VN_ASSERT_KNOWN(inc_valid_known_a, inc_valid_o)
  `VN_ASSERT_KNOWN(err_valid_known_a, err_valid_i)
  `VN_ASSERT(one_update_at_a_time_a, held |-> !scan_q && !last_q)
  `VN_ASSERT(bfly_held_in_scan_a, held_bfly |-> !scan_q && !last_q)
  `VN_COVER(update_c, inc_valid_o)

endmodule
