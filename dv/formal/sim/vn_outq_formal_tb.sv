module vn_outq_formal_tb;

  import vn_eq_pkg::*;

  localparam int unsigned COVERS = 4;
  localparam int unsigned CLOCKS = 200000;
  localparam int unsigned WATCHDOG = 2 * CLOCKS;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        clear = 1'b0;
  vn_vec_out_t vec = '0;
  logic        entry_ready = 1'b0;

  vn_outq_formal u_wrap (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .clear_i      (clear),
      .vec_i        (vec),
      .entry_ready_i(entry_ready)
  );

  always #1 clk = ~clk;

  // cover points, and clocks with every credit spent, which the bounded cover task cannot reach
  int unsigned hits[COVERS];
  int unsigned clocks = 0;
  int unsigned spent = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      clocks <= clocks + 1;
      spent  <= spent + 32'(u_wrap.credits_q == '0);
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

  function automatic vn_vec_out_t random_vec();
    logic [2047:0] bits;
    for (int i = 0; i < 2048; i += 32) begin
      bits[i+:32] = $urandom;
    end
    return vn_vec_out_t'(bits);
  endfunction

  // the entries popped are compared in order with the data vectors sent
  vn_outq_entry_t sent[$];
  vn_outq_entry_t expected;
  int unsigned    compared = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (clear) begin
        sent.delete();
      end else begin
        if (u_wrap.pop) begin
          if (sent.size() == 0) begin
            $error("entry popped with none sent");
          end else begin
            expected = sent.pop_front();
            compared <= compared + 1;
            if (u_wrap.entry != expected) begin
              $error("entry %0d differs from its data vector", compared);
            end
          end
        end
        if (u_wrap.data_vec) begin
          sent.push_back(u_wrap.entry_expected);
        end
      end
    end
  end

  // data vectors only within the output credits, with stretches of a stalled sink
  int unsigned seed = 1;
  int unsigned missed = 0;
  int unsigned vec_pct = 50;
  int unsigned ready_pct = 50;
  logic        eor;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned clock = 0; clock < CLOCKS; clock++) begin
      @(negedge clk);
      if (clock % 1024 == 0) begin
        vec_pct   = $urandom_range(10, 100);
        ready_pct = ($urandom_range(3) == 0) ? $urandom_range(5) : $urandom_range(10, 100);
      end

      clear = $urandom_range(4999) == 0;
      vec = random_vec();
      vec.valid = !clear && u_wrap.credits_q != '0 && $urandom_range(99) < vec_pct;
      vec.side.leadin = $urandom_range(15) == 0;
      vec.side.flush = $urandom_range(15) == 0;
      eor = vec.side.eor;
      vec.side.nvalid = eor ? NVALID_W'($urandom_range(VEC_SAMPLES)) : NVALID_W'(VEC_SAMPLES);
      if (vec.side.leadin || vec.side.flush) begin
        vec.side.sor = 1'b0;
        vec.side.eor = 1'b0;
        vec.side.err = 1'b0;
        vec.side.nvalid = NVALID_W'(VEC_SAMPLES);
      end
      entry_ready = $urandom_range(99) < ready_pct;
    end
    @(negedge clk);

    for (int i = 0; i < COVERS; i++) begin
      $display("cover %0d reached %0d times", i, hits[i]);
      if (hits[i] == 0) begin
        missed++;
      end
    end
    $display("entries compared %0d, clocks with every credit spent %0d", compared, spent);
    if (spent == 0) begin
      missed++;
    end
    $display("clocks %0d covers %0d of %0d", clocks, COVERS - missed, COVERS);
    if (missed != 0) begin
      $error("%0d cover points not reached", missed);
    end else begin
      $display("PASS vn_outq_formal_tb");
    end
    $finish;
  end

endmodule
