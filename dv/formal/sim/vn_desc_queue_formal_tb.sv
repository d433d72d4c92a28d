module vn_desc_queue_formal_tb;

  import vn_eq_pkg::*;
  import vn_formal_sim_pkg::*;

  localparam int unsigned TALLY_W = 5;
  localparam int unsigned COVERS = 4;
  localparam int unsigned CLOCKS = 20000;

  logic                      clk;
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

  vn_formal_sim_harness #(
      .COVERS(COVERS),
      .CLOCKS(CLOCKS),
      .NAME  ("vn_desc_queue_formal_tb")
  ) u_harness (
      .clk_o   (clk),
      .rst_ni  (rst_n),
      .covers_i(u_wrap.covers)
  );

  // pushes ignore fullness, so overflow is exercised, and pops wait for an entry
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
      clear = $urandom_range(299) == 0;
      if (clear) begin
        watch = TALLY_W'($urandom);
      end
      push = $urandom_range(99) < push_pct;
      push_desc = vn_desc_t'(random_bits(1024));
      push_cfg = vn_rec_cfg_t'(random_bits(1024));
      pop = !u_wrap.empty && $urandom_range(99) < pop_pct;
    end
    @(negedge clk);

    u_harness.finish(u_harness.covers_missed());
  end

endmodule
