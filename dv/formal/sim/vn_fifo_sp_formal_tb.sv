module vn_fifo_sp_formal_tb;

  import vn_formal_sim_pkg::*;

  localparam int unsigned WIDTH = 2;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned TALLY_W = 5;
  localparam int unsigned COVERS = 3;
  localparam int unsigned CLOCKS = 20000;

  logic               clk;
  logic               rst_n = 1'b0;
  logic               clear = 1'b0;
  logic               push = 1'b0;
  logic [  WIDTH-1:0] data = '0;
  logic               pop = 1'b0;
  logic [TALLY_W-1:0] watch = '0;

  vn_fifo_sp_formal #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .TALLY_W(TALLY_W)
  ) u_wrap (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(clear),
      .push_i (push),
      .data_i (data),
      .pop_i  (pop),
      .watch_i(watch)
  );

  vn_formal_sim_harness #(
      .COVERS(COVERS),
      .CLOCKS(CLOCKS),
      .NAME  ("vn_fifo_sp_formal_tb")
  ) u_harness (
      .clk_o   (clk),
      .rst_ni  (rst_n),
      .covers_i(u_wrap.covers)
  );

  // stimulus in phases of fill, drain and balance, so the full and empty ends are both visited
  int unsigned push_pct = 50;
  int unsigned pop_pct = 50;

  initial begin
    seed_random();
    watch = TALLY_W'($urandom);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned clock = 0; clock < CLOCKS; clock++) begin
      @(negedge clk);
      if (clock % 64 == 0) begin
        push_pct = $urandom_range(100);
        pop_pct  = $urandom_range(100);
      end
      clear = $urandom_range(499) == 0;
      if (clear) begin
        watch = TALLY_W'($urandom);
      end
      push = !u_wrap.full && $urandom_range(99) < push_pct;
      pop  = !u_wrap.empty && $urandom_range(99) < pop_pct;
      data = WIDTH'($urandom);
    end
    @(negedge clk);

    u_harness.finish(u_harness.covers_missed());
  end

endmodule
