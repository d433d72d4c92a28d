module vn_fifo_sp_formal_tb;

  localparam int unsigned WIDTH = 2;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned TALLY_W = 5;
  localparam int unsigned COVERS = 3;
  localparam int unsigned CLOCKS = 20000;
  localparam int unsigned WATCHDOG = 2 * CLOCKS;

  logic               clk = 1'b0;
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

  always #1 clk = ~clk;

  // cover points
  int unsigned hits[COVERS];
  int unsigned clocks = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      clocks <= clocks + 1;
      for (int i = 0; i < COVERS; i++) begin
        if (u_wrap.covers[i]) begin
          hits[i] <= hits[i] + 1;
        end
      end
    end
  end

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "watchdog: %0d clocks", WATCHDOG);
  end

  // stimulus in phases of fill, drain and balance, so the full and empty ends are both visited
  int unsigned seed = 1;
  int unsigned push_pct = 50;
  int unsigned pop_pct = 50;
  int unsigned missed = 0;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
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

    for (int i = 0; i < COVERS; i++) begin
      $display("cover %0d reached %0d times", i, hits[i]);
      if (hits[i] == 0) begin
        missed++;
      end
    end
    $display("clocks %0d covers %0d of %0d", clocks, COVERS - missed, COVERS);
    if (missed != 0) begin
      $error("%0d cover points not reached", missed);
    end else begin
      $display("PASS vn_fifo_sp_formal_tb");
    end
    $finish;
  end

endmodule
