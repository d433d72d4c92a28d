module vn_desc_queue_formal_tb;

  import vn_eq_pkg::*;

  localparam int unsigned TALLY_W = 5;
  localparam int unsigned COVERS = 4;
  localparam int unsigned CLOCKS = 20000;
  localparam int unsigned WATCHDOG = 2 * CLOCKS;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      clear = 1'b0;
  logic                      push = 1'b0;
  vn_desc_t                  push_desc = '0;
  vn_rec_cfg_t               push_cfg = '0;
  logic                      pop = 1'b0;
  logic        [TALLY_W-1:0] watch = '0;

  vn_desc_queue_formal #(
      .TALLY_W(TALLY_W)
  ) u_wrap (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .clear_i    (clear),
      .push_i     (push),
      .push_desc_i(push_desc),
      .push_cfg_i (push_cfg),
      .pop_i      (pop),
      .watch_i    (watch)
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

  function automatic logic [1023:0] random_bits();
    logic [1023:0] bits;
    for (int i = 0; i < 1024; i += 32) begin
      bits[i+:32] = $urandom;
    end
    return bits;
  endfunction

  // pushes ignore fullness, so overflow is exercised, and pops wait for an entry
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
      clear = $urandom_range(299) == 0;
      if (clear) begin
        watch = TALLY_W'($urandom);
      end
      push = $urandom_range(99) < push_pct;
      push_desc = vn_desc_t'(random_bits());
      push_cfg = vn_rec_cfg_t'(random_bits());
      pop = !u_wrap.empty && $urandom_range(99) < pop_pct;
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
      $display("PASS vn_desc_queue_formal_tb");
    end
    $finish;
  end

endmodule
