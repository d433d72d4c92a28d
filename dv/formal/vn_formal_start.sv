module vn_formal_start #(
    parameter int unsigned WATCH_W = 1
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [WATCH_W-1:0] watch_i
);

  // hardware reset in the first clock only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // the watched index is one constant of the run
  logic [WATCH_W-1:0] watch_first_q;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      watch_first_q <= watch_i;
    end
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (!init_q) begin
      assume (watch_i == watch_first_q);
    end
  end

endmodule
