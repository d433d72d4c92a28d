module tb_ingest_start;
  import vn_eq_pkg::*;

  localparam int unsigned ROUNDS = 40;

  logic        clk_i = 1'b0;
  logic        rst_ni = 1'b1;
  logic        clear = 1'b0;
  logic        abort = 1'b0;
  logic        rec_start = 1'b0;
  vn_rec_cfg_t rec_cfg = '0;
  logic        beat_valid = 1'b0;
  vn_beat_t    beat = '0;
  logic        beat_ready;
  vn_grp_t     grp;
  logic [4:0]  samp_credit_ret = '0;
  logic        ocred_ret_valid = 1'b0;
  logic [15:0] ocred_ret = '0;
  logic        ocred_pop = 1'b0;
  logic [5:0]  s_min = '0;
  logic        s_min_valid = 1'b0;
  logic [NUM_TRIB-1:0][15:0] dc_est;
  logic [NUM_TRIB-1:0][15:0] gain_est;

  int errors = 0;

  always #1 clk_i = ~clk_i;

  vn_ingest dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear),
      .abort_i          (abort),
      .rec_start_i      (rec_start),
      .rec_cfg_i        (rec_cfg),
      .beat_valid_i     (beat_valid),
      .beat_i           (beat),
      .beat_ready_o     (beat_ready),
      .grp_o            (grp),
      .samp_credit_ret_i(samp_credit_ret),
      .ocred_ret_valid_i(ocred_ret_valid),
      .ocred_ret_i      (ocred_ret),
      .ocred_pop_i      (ocred_pop),
      .s_min_i          (s_min),
      .s_min_valid_i    (s_min_valid),
      .dc_est_o         (dc_est),
      .gain_est_o       (gain_est)
  );

  function automatic void error(string message);
    errors++;
    $error("%s", message);
  endfunction

  // no record: estimates at zero, nothing popped, no group out
  task automatic expect_idle(int unsigned cycles, string what);
    repeat (cycles) begin
      @(posedge clk_i);
      if (dc_est !== '0 || gain_est !== '0)
        error($sformatf("%s: estimates 0x%016h 0x%016h without a record", what, dc_est, gain_est));
      if (beat_ready !== 1'b0) error($sformatf("%s: beat_ready_o high without a record", what));
      if (grp.valid !== 1'b0) error($sformatf("%s: group out without a record", what));
    end
  endtask

  task automatic random_config();
    logic [$bits(vn_rec_cfg_t)-1:0] bits;
    for (int i = 0; i < $bits(bits); i += 32) bits[i+:32] = $urandom;
    rec_cfg <= bits;
    @(posedge clk_i);
    rec_cfg.pack <= vn_pack_e'(1'b0);
    for (int k = 0; k < NUM_TRIB; k++) begin
      rec_cfg.deskew[k] <= '0;
      rec_cfg.dc_preset[k] <= 16'(1 + $urandom_range(16'hFFFE, 0));
      rec_cfg.gain_preset[k] <= 16'(1 + $urandom_range(16'hFFFE, 0));
    end
  endtask

  // a record start loads both presets into the estimates
  task automatic start_record(string what);
    logic [NUM_TRIB-1:0][15:0] gain_expected;
    rec_start <= 1'b1;
    @(posedge clk_i);
    rec_start <= 1'b0;
    s_min <= 6'd8;
    s_min_valid <= 1'b1;
    repeat (4) @(posedge clk_i);
    for (int k = 0; k < NUM_TRIB; k++)
      gain_expected[k] = rec_cfg.gain_per_trib ? rec_cfg.gain_preset[k] : rec_cfg.gain_preset[0];
    if (dc_est !== rec_cfg.dc_preset)
      error($sformatf("%s: DC estimates 0x%016h after a record start, presets 0x%016h", what,
                      dc_est, rec_cfg.dc_preset));
    if (gain_est !== gain_expected)
      error($sformatf("%s: gain estimates 0x%016h after a record start, expected 0x%016h", what,
                      gain_est, gain_expected));
    if (beat_ready !== 1'b1) error($sformatf("%s: no beat_ready_o once credits loaded", what));
  endtask

  task automatic hardware_reset();
    rst_ni <= 1'b0;
    repeat (1 + $urandom_range(5, 0)) @(posedge clk_i);
    rst_ni <= 1'b1;
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    // rec_cfg_i holds a full set across every reset, and only rec_start_i may load it
    #0.5 rst_ni <= 1'b0;
    for (int round = 0; round < ROUNDS; round++) begin
      random_config();
      s_min_valid <= 1'b0;
      beat_valid <= $urandom_range(1, 0);
      if (round == 0) repeat (4) @(posedge clk_i);
      else hardware_reset();
      rst_ni <= 1'b1;
      expect_idle(20, $sformatf("round %0d after reset", round));
      s_min <= 6'd8;
      s_min_valid <= 1'b1;
      expect_idle(20, $sformatf("round %0d with S_min valid", round));
      start_record($sformatf("round %0d", round));

      clear <= 1'b1;
      @(posedge clk_i);
      clear <= 1'b0;
      expect_idle(20, $sformatf("round %0d after clear", round));
      start_record($sformatf("round %0d after clear", round));
    end

    $display("rounds %0d, errors %0d", ROUNDS, errors);
    if (errors != 0) $fatal(1, "FAIL tb_ingest_start: %0d errors", errors);
    $display("PASS tb_ingest_start");
    $finish;
  end

endmodule
