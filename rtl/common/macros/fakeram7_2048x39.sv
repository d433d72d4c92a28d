module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [38:0] wd_in,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic        ce_in,
    input  logic        clk
);

  vn_sram_model #(
      .WIDTH(39),
      .DEPTH(2048)
  ) u_model (
      .clk_i  (clk),
      .ce_i   (ce_in),
      .we_i   (we_in),
      .addr_i (addr_in),
      .wdata_i(wd_in),
      .rdata_o(rd_out)
  );

endmodule
