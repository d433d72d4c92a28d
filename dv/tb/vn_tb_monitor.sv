module vn_tb_monitor #(
    parameter int unsigned WIDTH = 1,
    parameter string       NAME  = "unit"
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             valid_i,
    input logic [WIDTH-1:0] data_i
);

  int fd = 0;
  int unsigned lines = 0;

  initial begin
    string dir;
    if ($value$plusargs("MON_DIR=%s", dir)) begin
      fd = $fopen({dir, "/mon_", NAME, ".hex"}, "w");
      if (fd == 0) $error("monitor %s: cannot open %s", NAME, dir);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && $isunknown(valid_i))
      vn_tb_pkg::fail($sformatf("monitor %s: unknown valid", NAME));
    if (rst_ni && valid_i && fd != 0 && vn_tb_pkg::monitors_on) begin
      logic [WIDTH-1:0] clean;
      if ($isunknown(data_i))
        vn_tb_pkg::fail($sformatf("monitor %s: unknown bits in entry %0d", NAME, lines));
      foreach (clean[i]) clean[i] = data_i[i] === 1'b1;
      $fdisplay(fd, "%h", clean);
      lines++;
    end
  end

  final begin
    if (fd != 0) $fclose(fd);
  end

endmodule

module vn_tb_coef_monitor #(
    parameter int unsigned INC_WIDTH = 1,
    parameter int unsigned WR_WIDTH  = 1,
    parameter int          LOOKAHEAD = 1,
    parameter string       NAME      = "unit"
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 vec_valid_i,
    input logic                 sor_i,
    input logic                 leadin_i,
    input logic                 inc_valid_i,
    input logic [INC_WIDTH-1:0] inc_i,
    input logic                 wr_valid_i,
    input logic [ WR_WIDTH-1:0] wr_i
);

  int fd = 0;
  int record = -1;
  int vector = 0;

  initial begin
    string dir;
    if ($value$plusargs("MON_DIR=%s", dir)) begin
      fd = $fopen({dir, "/mon_coef_", NAME, ".txt"}, "w");
      if (fd == 0) $error("coefficient monitor %s: cannot open %s", NAME, dir);
    end
  end

  // updates are logged against the output vector they take effect on
  always @(posedge clk_i) begin
    if (rst_ni && vec_valid_i) begin
      int index;
      // records are counted as the other monitors see them, from the first one logged
      if (sor_i) begin
        if (vn_tb_pkg::monitors_on) record++;
        index = 0;
      end else begin
        index = leadin_i ? vector : vector + 1;
      end
      if (!leadin_i || sor_i) vector = index;
      if ($isunknown({inc_valid_i, wr_valid_i}))
        vn_tb_pkg::fail($sformatf("coefficient monitor %s: unknown strobe", NAME));
      if (fd != 0 && vn_tb_pkg::monitors_on && (inc_valid_i || wr_valid_i)) begin
        if (inc_valid_i && $isunknown(inc_i))
          vn_tb_pkg::fail($sformatf("coefficient monitor %s: unknown increments", NAME));
        if (wr_valid_i && $isunknown(wr_i))
          vn_tb_pkg::fail($sformatf("coefficient monitor %s: unknown write", NAME));
        if (inc_valid_i) $fdisplay(fd, "inc %0d %0d %0d %h", record, index - LOOKAHEAD, leadin_i, inc_i);
        if (wr_valid_i) $fdisplay(fd, "wr %0d %0d %0d %h", record, index - LOOKAHEAD, leadin_i, wr_i);
      end
    end
  end

  final begin
    if (fd != 0) $fclose(fd);
  end

endmodule
