module vn_outq_formal_tb;

  import vn_eq_pkg::*;
  import vn_formal_sim_pkg::*;

  localparam int unsigned COVERS = 4;
  localparam int unsigned CLOCKS = 200000;

  logic        clk;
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

  vn_formal_sim_harness #(
      .COVERS(COVERS),
      .CLOCKS(CLOCKS),
      .NAME  ("vn_outq_formal_tb")
  ) u_harness (
      .clk_o   (clk),
      .rst_ni  (rst_n),
      .covers_i(u_wrap.covers)
  );

  // clocks with every credit spent, which the bounded cover task cannot reach
  int unsigned spent = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      spent <= spent + 32'(u_wrap.credits_q == '0);
    end
  end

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
  int unsigned missed = 0;
  int unsigned vec_pct = 50;
  int unsigned ready_pct = 50;
  logic        eor;

  initial begin
    seed_random();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned clock = 0; clock < CLOCKS; clock++) begin
      @(negedge clk);
      if (clock % 1024 == 0) begin
        vec_pct   = $urandom_range(10, 100);
        ready_pct = ($urandom_range(3) == 0) ? $urandom_range(5) : $urandom_range(10, 100);
      end

      clear = $urandom_range(4999) == 0;
      vec = vn_vec_out_t'(random_bits(2048));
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

    missed = u_harness.covers_missed();
    $display("entries compared %0d, clocks with every credit spent %0d", compared, spent);
    if (spent == 0) begin
      missed++;
    end
    u_harness.finish(missed);
  end

endmodule
