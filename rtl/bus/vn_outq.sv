`include "vn_assert.svh"

module vn_outq
  import vn_eq_pkg::*;
(
    input  logic           clk_i,
    // the assertions also sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           clear_i,
    input  vn_vec_out_t    vec_i,
    output logic           entry_valid_o,
    output vn_outq_entry_t entry_o,
    input  logic           entry_ready_i,
    output logic           pop_credit_o
);

  localparam int unsigned ENTRY_W = $bits(vn_outq_entry_t);
  localparam int unsigned COUNT_W = $clog2(OUTQ_DEPTH + 1);

  vn_outq_entry_t               entry_in;
  vn_outq_entry_t               entry_out;
  logic                         push;
  logic                         pop;
  logic                         full;
  logic                         empty;
  logic           [COUNT_W-1:0] count;
  logic                         pop_credit_q;

  // data vectors only
  assign push = vec_i.valid && !vec_i.side.leadin && !vec_i.side.flush;

  always_comb begin
    entry_in.sor    = vec_i.side.sor;
    entry_in.eor    = vec_i.side.eor;
    entry_in.err    = vec_i.side.err;
    entry_in.nvalid = vec_i.side.nvalid;
    entry_in.lock   = vec_i.lock;
    entry_in.slip   = vec_i.slip;
    entry_in.sym    = vec_i.sym;
    entry_in.dec    = vec_i.dec;
  end

  vn_fifo_sp #(
      .WIDTH(ENTRY_W),
      .DEPTH(OUTQ_DEPTH)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (push && !clear_i),
      .data_i (entry_in),
      .full_o (full),
      .pop_i  (pop),
      .data_o (entry_out),
      .empty_o(empty),
      .count_o(count)
  );

  assign entry_valid_o = !empty;
  assign entry_o = entry_out;
  assign pop = entry_valid_o && entry_ready_i && !clear_i;

  // credit return
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_credit_q <= 1'b0;
    end else if (clear_i) begin
      pop_credit_q <= 1'b0;
    end else begin
      pop_credit_q <= pop;
    end
  end

  assign pop_credit_o = pop_credit_q;

  logic unused_commit;
  assign unused_commit = vec_i.side.commit;

  `VN_ASSERT(never_push_when_full, !(push && full && !clear_i))
  `VN_ASSERT(count_bound, count <= COUNT_W'(OUTQ_DEPTH))
  `VN_ASSERT(
      dropped_slot_unmarked,
      !(vec_i.valid && (vec_i.side.leadin || vec_i.side.flush)) || !(vec_i.side.sor || vec_i.side.eor || vec_i.side.err))
  `VN_ASSERT(entry_hold, entry_valid_o && !entry_ready_i && !clear_i |=> entry_valid_o && $stable
                         (entry_o))
  `VN_ASSERT(nvalid_in_range, !push || vec_i.side.nvalid <= NVALID_W'(VEC_SAMPLES))
  `VN_ASSERT(partial_only_at_end,
             !push || vec_i.side.eor || vec_i.side.nvalid == NVALID_W'(VEC_SAMPLES))
  `VN_ASSERT_KNOWN(entry_valid_known, entry_valid_o)
  `VN_ASSERT_KNOWN(push_known, push)

endmodule
