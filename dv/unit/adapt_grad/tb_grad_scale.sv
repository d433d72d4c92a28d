module tb_grad_scale;
  import vn_eq_pkg::*;

  localparam int unsigned LANES = 31;
  localparam int unsigned IN_W = 38;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned MAX_LATENCY = 64;
  localparam int unsigned ROUNDS = 3000;

  typedef logic signed [IN_W-1:0] sum_t;

  logic                              clk_i = 1'b0;
  logic                              rst_ni = 1'b0;
  logic                              step_load;
  logic    [SHIFT_W-1:0]             step;
  logic                              valid_in;
  logic    [  LANES-1:0][IN_W-1:0]   value_in;
  logic                              valid_out;
  vn_acc_t [  LANES-1:0]             value_out;

  always #1 clk_i = ~clk_i;

  vn_adapt_grad_scale #(
      .LANES  (LANES),
      .IN_W   (IN_W),
      .SHIFT_W(SHIFT_W)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .step_load_i(step_load),
      .step_i     (step),
      .valid_i    (valid_in),
      .value_i    (value_in),
      .valid_o    (valid_out),
      .value_o    (value_out)
  );

  int errors = 0, checked = 0, ties = 0, saturated = 0, pulses = 0;
  int latency = -1;

  function automatic longint rounded(longint value, int shift);
    longint magnitude;
    if (shift == 0) return value;
    magnitude = ((value < 0 ? -value : value) + (longint'(1) << (shift - 1))) >>> shift;
    return value < 0 ? -magnitude : magnitude;
  endfunction

  function automatic longint saturated32(longint value);
    if (value > 64'sd2147483647) return 64'sd2147483647;
    if (value < -64'sd2147483648) return -64'sd2147483648;
    return value;
  endfunction

  function automatic sum_t draw(int shift);
    longint value;
    longint top = (longint'(1) << (IN_W - 1)) - 1;
    case ($urandom_range(0, 9))
      0: value = $urandom_range(0, 1) == 1 ? top : -top - 1;
      1, 2: begin
        // exactly half way between two steps
        value = (longint'($urandom_range(0, 1 << 20)) << shift) + (shift == 0 ? 0 : longint'(1) << (shift - 1));
        if ($urandom_range(0, 1) == 1) value = -value;
      end
      3: begin
        // around the saturation bound of the output
        value = ((longint'(1) << 31) << shift) + longint'($urandom_range(0, 8)) - 4 - (longint'(1) << shift);
        if ($urandom_range(0, 1) == 1) value = -value;
      end
      4: value = longint'($urandom_range(0, 64)) - 32;
      default: value = {$urandom(), $urandom()};
    endcase
    if (value > top || value < -top - 1) value = {$urandom(), $urandom()};
    return sum_t'(value);
  endfunction

  task automatic check(logic [LANES-1:0][IN_W-1:0] values, int shift);
    int clocks = 0;
    while (!valid_out) begin
      @(posedge clk_i);
      clocks++;
      if (clocks > MAX_LATENCY) $fatal(1, "no valid_o within %0d clocks after valid_i", MAX_LATENCY);
    end
    if (latency < 0) latency = clocks;
    else if (clocks != latency) begin
      $display("error: latency %0d, earlier %0d", clocks, latency);
      errors++;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      longint value = longint'(sum_t'(values[lane]));
      longint want = saturated32(rounded(value, shift));
      if (shift > 0 && (value < 0 ? -value : value) % (longint'(1) << shift) == longint'(1) << (shift - 1)) ties++;
      if (want != rounded(value, shift)) saturated++;
      if (longint'(value_out[lane]) != want) begin
        if (errors < 20)
          $display("error: shift %0d lane %0d: %0d gave %0d, expected %0d", shift, lane, value, value_out[lane], want);
        errors++;
      end
    end
    checked++;
  endtask

  initial begin
    step_load = 1'b0;
    step      = '0;
    valid_in  = 1'b0;
    value_in  = '0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (3) @(posedge clk_i);

    for (int round = 0; round < ROUNDS; round++) begin
      int shift;
      logic [LANES-1:0][IN_W-1:0] values;
      shift = round < 64 ? round % 32 : $urandom_range(0, 31);
      for (int lane = 0; lane < LANES; lane++) values[lane] = draw(shift);

      // step loaded while idle
      step_load <= 1'b1;
      step      <= SHIFT_W'(shift);
      @(posedge clk_i);
      step_load <= 1'b0;
      step      <= SHIFT_W'($urandom());
      repeat (2) @(posedge clk_i);

      valid_in <= 1'b1;
      value_in <= values;
      @(posedge clk_i);
      valid_in <= 1'b0;
      value_in <= '0;
      check(values, shift);
      repeat ($urandom_range(0, 3)) @(posedge clk_i);
    end

    repeat (MAX_LATENCY) @(posedge clk_i);
    if (pulses != checked) begin
      $display("error: %0d valid_o clocks for %0d valid_i clocks", pulses, checked);
      errors++;
    end
    $display("grad_scale: %0d sets of %0d lanes, latency %0d clocks, %0d ties, %0d saturated, %0d mismatches",
             checked, LANES, latency, ties, saturated, errors);
    if (errors != 0 || ties == 0 || saturated == 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS tb_grad_scale");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "watchdog expired");
  end

  always @(posedge clk_i)
    if (rst_ni && $isunknown(valid_out)) begin
      $display("error: unknown valid_o");
      errors++;
    end else if (rst_ni && valid_out) begin
      pulses++;
    end

endmodule
