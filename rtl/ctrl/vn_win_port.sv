`include "vn_assert.svh"

module vn_win_port
  import vn_eq_pkg::*;
#(
    parameter int unsigned WAIT_MAX = 16
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // read from the register file
    input  logic                      start_i,
    input  vn_win_e                   win_i,
    input  logic    [WIN_INDEX_W-1:0] index_i,
    output logic                      done_o,
    output logic    [AXIL_DATA_W-1:0] data_o,
    output logic                      err_o,

    // units
    output vn_win_req_t win_req_o,
    input  vn_win_rsp_t adapt_rsp_i,
    input  vn_win_rsp_t stats_rsp_i
);

  localparam int unsigned AGE_W = $clog2(WAIT_MAX + 1);

  vn_win_rsp_t rsp;
  logic wait_q;
  logic [AGE_W-1:0] age_q;
  logic timeout;

  assign rsp = adapt_rsp_i | stats_rsp_i;
  assign timeout = age_q == AGE_W'(WAIT_MAX);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= 1'b0;
      age_q  <= '0;
    end else if (start_i) begin
      wait_q <= 1'b1;
      age_q  <= AGE_W'(1);
    end else if (wait_q) begin
      wait_q <= !(rsp.valid || timeout);
      age_q  <= age_q + AGE_W'(1);
    end
  end

  assign win_req_o = '{valid: start_i, win: win_i, index: index_i};

  // a read that no unit answers in time ends with SLVERR
  assign done_o = wait_q && (rsp.valid || timeout);
  assign data_o = rsp.valid && !rsp.err ? rsp.data : '0;
  assign err_o = !rsp.valid || rsp.err;

  `VN_ASSERT(one_read_at_a_time, start_i |-> !wait_q)
  `VN_ASSERT(answer_only_while_waiting, rsp.valid |-> wait_q)
  `VN_ASSERT(one_unit_answers, !(adapt_rsp_i.valid && stats_rsp_i.valid))
  `VN_ASSERT(age_bounded, wait_q |-> age_q <= AGE_W'(WAIT_MAX))
  `VN_ASSERT(read_ends_in_time, start_i |-> ##[1:WAIT_MAX] done_o)
  `VN_ASSERT_KNOWN(answer_known, {adapt_rsp_i.valid, stats_rsp_i.valid})
  `VN_COVER(read_timed_out, wait_q && timeout && !rsp.valid)

endmodule
