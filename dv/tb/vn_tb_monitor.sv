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
