`include "vn_assert.svh"

module vn_desc_queue
  import vn_eq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic        push_i,
    input  vn_desc_t    push_desc_i,
    input  vn_rec_cfg_t push_cfg_i,
    input  logic        pop_i,
    output vn_desc_t    head_desc_o,
    output vn_rec_cfg_t head_cfg_o,

    output logic [$clog2(DESC_QUEUE_DEPTH+1)-1:0] count_o,
    output logic                                  full_o,
    output logic                                  empty_o
);

  localparam int unsigned PTR_W = $clog2(DESC_QUEUE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(DESC_QUEUE_DEPTH + 1);

  vn_desc_t    desc_q [DESC_QUEUE_DEPTH];
  vn_rec_cfg_t cfg_q  [DESC_QUEUE_DEPTH];
  logic [PTR_W-1:0] wr_ptr_q, rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic do_push, do_pop;

  assign full_o  = count_q == COUNT_W'(DESC_QUEUE_DEPTH);
  assign empty_o = count_q == '0;
  assign count_o = count_q;

  assign do_push = push_i && !full_o;
  assign do_pop  = pop_i && !empty_o;

  // pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (clear_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (do_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      case ({
        do_push, do_pop
      })
        2'b10:   count_q <= count_q + 1'b1;
        2'b01:   count_q <= count_q - 1'b1;
        default: count_q <= count_q;
      endcase
    end
  end

  // entry storage needs no reset because count guards every read
  always_ff @(posedge clk_i) begin
    if (do_push) begin
      desc_q[wr_ptr_q] <= push_desc_i;
      cfg_q[wr_ptr_q]  <= push_cfg_i;
    end
  end

  assign head_desc_o = desc_q[rd_ptr_q];
  assign head_cfg_o  = cfg_q[rd_ptr_q];

  // verilator lint_off SYNCASYNCNET
  // disable iff in the assertions samples the asynchronous reset
  `VN_ASSERT(count_in_range, count_q <= COUNT_W'(DESC_QUEUE_DEPTH))
  `VN_ASSERT(no_push_when_full, push_i && full_o && !pop_i && !clear_i |=> $stable(count_q))
  `VN_ASSERT(no_pop_when_empty, pop_i |-> !empty_o)
  `VN_ASSERT(pointers_agree, wr_ptr_q == PTR_W'(rd_ptr_q + count_q))
  // verilator lint_on SYNCASYNCNET

endmodule
