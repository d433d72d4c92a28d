module tb_aaf;
  import vn_eq_pkg::*;

  localparam int unsigned DRAIN = 8;

  logic                 clk_i = 1'b0;
  logic                 rst_ni = 1'b0;
  logic                 clear = 1'b0;
  logic                 load = 1'b0;
  logic [RATIO_W-1:0]   ratio = '0;
  vn_grp_t              grp_in = '0;
  vn_grp_t              grp_out;

  int errors = 0;
  int groups = 0;
  int samples = 0;
  int peak = 0;

  always #1 clk_i = ~clk_i;

  vn_aaf dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear),
      .load_i (load),
      .ratio_i(ratio),
      .grp_i  (grp_in),
      .grp_o  (grp_out)
  );

  function automatic void error(string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endfunction

  // one clock of stimulus, false at the end of the file
  function automatic bit read_stim(int fd);
    logic [31:0] field[8];
    logic [31:0] value;

    for (int f = 0; f < 8; f++) begin
      if ($fscanf(fd, "%h", field[f]) != 1) return 1'b0;
    end
    clear        = field[0][0];
    load         = field[1][0];
    ratio        = field[2];
    grp_in.valid = field[3][0];
    grp_in.first = field[4][0];
    grp_in.last  = field[5][0];
    grp_in.err   = field[6][0];
    grp_in.count = GRP_COUNT_W'(field[7]);
    for (int k = 0; k < NUM_TRIB; k++) begin
      for (int i = 0; i < GRP_SAMPLES; i++) begin
        if ($fscanf(fd, "%h", value) != 1) begin
          error("stimulus line cut short");
          return 1'b0;
        end
        grp_in.samp[k][i] = vn_rs_samp_t'(value);
      end
    end
    return 1'b1;
  endfunction

  // the next expected group against grp_o in this clock
  function automatic void check_group(int fd, int clock);
    logic [31:0] field[5];
    logic [31:0] value;
    vn_rs_samp_t expect_samp;
    int          magnitude;

    for (int f = 0; f < 5; f++) begin
      if ($fscanf(fd, "%h", field[f]) != 1) begin
        error($sformatf("clock %0d: group out with none expected", clock));
        return;
      end
    end
    groups++;
    if (int'(field[0]) != clock)
      error($sformatf("clock %0d: group out, expected in clock %0d", clock, field[0]));
    if (grp_out.first !== field[1][0] || grp_out.last !== field[2][0] || grp_out.err !== field[3][0] ||
        grp_out.count !== GRP_COUNT_W'(field[4]))
      error($sformatf("clock %0d: first %b last %b err %b count %0d, expected %0d %0d %0d %0d", clock,
                      grp_out.first, grp_out.last, grp_out.err, grp_out.count, field[1][0], field[2][0],
                      field[3][0], field[4]));
    for (int k = 0; k < NUM_TRIB; k++) begin
      for (int i = 0; i < GRP_SAMPLES; i++) begin
        if ($fscanf(fd, "%h", value) != 1) begin
          error("expected line cut short");
          return;
        end
        expect_samp = vn_rs_samp_t'(value);
        samples++;
        if (grp_out.samp[k][i] !== expect_samp)
          error($sformatf("clock %0d: tributary %0d lane %0d is %0d, expected %0d", clock, k, i,
                          $signed(grp_out.samp[k][i]), $signed(expect_samp)));
        magnitude = int'(expect_samp) < 0 ? -int'(expect_samp) : int'(expect_samp);
        if (magnitude > peak) peak = magnitude;
      end
    end
  endfunction

  initial begin
    string stim_name;
    string exp_name;
    int    stim_fd;
    int    exp_fd;
    int    clock;
    int    left;
    logic [31:0] value;

    if (!$value$plusargs("stim=%s", stim_name) || !$value$plusargs("exp=%s", exp_name)) begin
      $display("FAIL tb_aaf: +stim= and +exp= are required");
      $finish;
    end
    stim_fd = $fopen(stim_name, "r");
    exp_fd  = $fopen(exp_name, "r");
    if (stim_fd == 0 || exp_fd == 0) begin
      $display("FAIL tb_aaf: cannot open %s or %s", stim_name, exp_name);
      $finish;
    end

    // reset
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    // one stimulus line per clock, outputs checked in the same clock
    clock = 0;
    left  = DRAIN;
    while (left > 0) begin
      @(negedge clk_i);
      if (!read_stim(stim_fd)) begin
        clear  = 1'b0;
        load   = 1'b0;
        grp_in = '0;
        left--;
      end
      if (grp_out.valid === 1'b1) begin
        check_group(exp_fd, clock);
      end else if (grp_out.valid !== 1'b0) begin
        error($sformatf("clock %0d: grp_o.valid unknown", clock));
      end
      clock++;
    end

    if ($fscanf(exp_fd, "%h", value) == 1) error("expected groups left over at the end");
    $display("tb_aaf %s: clocks %0d groups %0d samples %0d peak %0d errors %0d", stim_name, clock, groups,
             samples, peak, errors);
    if (errors == 0 && groups > 0) $display("PASS tb_aaf");
    else $display("FAIL tb_aaf");
    $finish;
  end

endmodule
