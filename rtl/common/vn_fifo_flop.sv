`include "vn_assert.svh"

module vn_fifo_flop #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                       clear_i,
    input  logic                       push_i,
    input  logic [          WIDTH-1:0] data_i,
    output logic                       full_o,
    input  logic                       pop_i,
    output logic [          WIDTH-1:0] data_o,
    output logic                       empty_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);

  logic [  WIDTH-1:0] store_q  [DEPTH];
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;

  logic               push;
  logic               pop;

  assign push = push_i && !full_o;
  assign pop  = pop_i && !empty_o;

  // pointers and count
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
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LAST_SLOT) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST_SLOT) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      store_q[wr_ptr_q] <= data_i;
    end
  end

  assign data_o  = store_q[rd_ptr_q];
  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == COUNT_W'(DEPTH));
  assign count_o = count_q;

  `VN_ASSERT(no_push_when_full, !(push_i && full_o && !clear_i))
  `VN_ASSERT(no_pop_when_empty, !(pop_i && empty_o && !clear_i))
  `VN_ASSERT(count_in_range, count_q <= COUNT_W'(DEPTH))
  `VN_ASSERT_KNOWN(control_known, {push_i, pop_i, clear_i})

  // Checked only where the depth is not a power of two, because otherwise the pointers have no
  // code past the last entry.
  if (DEPTH != 2 ** PTR_W) begin : g_ptr_check
    `VN_ASSERT(wr_ptr_in_range, wr_ptr_q <= LAST_SLOT)
    `VN_ASSERT(rd_ptr_in_range, rd_ptr_q <= LAST_SLOT)
  end

endmodule
