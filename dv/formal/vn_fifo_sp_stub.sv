// stands in for the landing buffer in the read DMA proof: it keeps the count, full and empty
// rules that the FIFO proof establishes and leaves the head word and its timing free
module vn_fifo_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       push_i,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [          WIDTH-1:0] data_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                       full_o,
    input  logic                       pop_i,
    output logic [          WIDTH-1:0] data_o,
    output logic                       empty_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [COUNT_W-1:0] count_q;
  logic               push;
  logic               pop;

  (* anyseq *)logic               head_late;
  (* anyseq *)logic [  WIDTH-1:0] head_word;

  assign push = push_i && !full_o;
  assign pop  = pop_i && !empty_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else if (push && !pop) begin
      count_q <= count_q + 1'b1;
    end else if (pop && !push) begin
      count_q <= count_q - 1'b1;
    end
  end

  assign full_o  = (count_q == COUNT_W'(DEPTH));
  assign empty_o = (count_q == '0) || head_late;
  assign data_o  = head_word;
  assign count_o = count_q;

endmodule
