module tb_add_tree;
  localparam int unsigned VARIANTS = 9;
  localparam int unsigned LANES = 2;
  localparam int unsigned IN_W = 16;
  localparam int unsigned ROUNDS = 3000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int unsigned errors = 0;
  int unsigned checks[VARIANTS];
  bit done[VARIANTS];

  always #5 clk_i = ~clk_i;

  function automatic int unsigned terms(int unsigned variant);
    int unsigned table_n[VARIANTS] = '{1, 2, 3, 5, 8, 17, 31, 60, 62};
    return table_n[variant];
  endfunction

  for (genvar v = 0; v < VARIANTS; v++) begin : g_variant
    localparam int unsigned N = terms(v);
    localparam int unsigned OUT_W = IN_W + $clog2(N) + 1;
    localparam int unsigned LEVELS = (N > 1) ? $clog2(N) : 1;
    localparam int unsigned LATENCY = (LEVELS + 1) / 2;

    logic [LANES-1:0][N-1:0][IN_W-1:0] term;
    logic [LANES-1:0][OUT_W-1:0] sum;
    logic [1:0] tag;
    logic signed [OUT_W-1:0] expected[$];

    vn_add_tree #(
        .LANES(LANES),
        .N    (N),
        .IN_W (IN_W),
        .OUT_W(OUT_W),
        .TAG_W(2)
    ) u_dut (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(1'b0),
        .tag_i  (2'(v)),
        .term_i (term),
        .tag_o  (tag),
        .sum_o  (sum)
    );

    // terms at both ends of their range and at random, one set per clock
    initial begin
      @(posedge rst_ni);
      for (int unsigned round = 0; round < ROUNDS + LATENCY; round++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          automatic logic signed [OUT_W-1:0] total = '0;
          for (int unsigned k = 0; k < N; k++) begin
            case ($urandom_range(0, 3))
              0: term[lane][k] = {1'b1, {(IN_W - 1) {1'b0}}};
              1: term[lane][k] = {1'b0, {(IN_W - 1) {1'b1}}};
              default: term[lane][k] = IN_W'($urandom);
            endcase
            total += OUT_W'($signed(term[lane][k]));
          end
          expected.push_back(total);
        end

        @(posedge clk_i);
        #1;
        if (round + 1 >= LATENCY && round < ROUNDS + LATENCY - 1) begin
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            automatic logic signed [OUT_W-1:0] want = expected.pop_front();
            checks[v]++;
            if ($signed(sum[lane]) !== want) begin
              errors++;
              if (errors <= 10)
                $display("N %0d lane %0d set %0d: expected %0d, seen %0d", N, lane,
                         round + 1 - LATENCY, want, $signed(sum[lane]));
            end
          end
          if (tag !== 2'(v)) begin
            errors++;
            $display("N %0d: tag %0d after %0d clocks", N, tag, LATENCY);
          end
        end
      end
      done[v] = 1'b1;
    end
  end

  initial begin
    int unsigned total = 0;
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    fork
      wait (done.and() == 1'b1);
      begin
        repeat (4 * ROUNDS) @(posedge clk_i);
        $fatal(1, "watchdog: %0d clocks", 4 * ROUNDS);
      end
    join_any
    foreach (checks[v]) begin
      if (checks[v] != LANES * ROUNDS) $fatal(1, "variant %0d checked %0d sums", v, checks[v]);
      total += checks[v];
    end
    $display("add_tree: %0d sums over %0d term counts, %0d mismatches", total, VARIANTS, errors);
    if (errors != 0) $fatal(1, "adder tree mismatches");
    $finish;
  end
endmodule
